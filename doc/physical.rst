Physical design
===============

We synthesize the whole design at full size for ASAP7 at the slow corner, and
lay it out unit by unit. The clock is 2.5 ns (400 MHz) in both steps. The
register files and the RAMs of the memory path are the platform's
``fakeregfile_64x64`` and ``fakeregfile_128x64`` macros, which the ASAP7 build
of ``bv_ram_1r1w`` tiles (``BV_ASAP7``). The installed tools behind each step
are listed in ``tools/README.rst``.

Synthesis
---------

``make synth`` synthesizes ``bv_vpu`` with the nine units kept as modules and
the macros as black boxes timed by their Liberty models. ``make synth_unit
UNIT=...`` synthesizes one module alone with the same constraints
(``syn/bv_vpu.sdc``): 500 ps of every port's budget belongs to the
neighbouring unit on each side, and 50 ps of clock uncertainty.

Synthesis gives two figures, and we quote both:

* the endpoint report (``build/synth/endpoints.rpt``), which times every
  path with an ideal clock and wires by fan-out alone, with less repair than
  the layout will do,
* the layout estimate (a note in ``build/synth/synth.log``, paths in
  ``build/synth/estimate.rpt``), which the synthesis aims at and which counts
  wires, the clock tree and the port buffers.

The endpoint report is the pessimistic one. On the units laid out below, the
router met the clock with far more slack than either figure.
``syn/synth_summary.py`` condenses the reports into cells, area and worst
endpoint slack per unit.

The last ``make synth`` ran on this release's RTL, on two threads
(``SYNTH_THREADS=2``), in 5 min 31 s at a peak of 1.7 GB. It gave 1,309,715
cells, 214,391 of them registers, and 188,491 um2. The endpoint report misses
the clock by 433.5 ps, inside the FP converter of lane 2, from the register
of the destination width (``u_cvt.ctrl_pack_reg``, which fans out to the
rounding masks, a carry chain and the output width select) into the result
register (``u_cvt.data_reg``). The same path misses by 230, 175 and 163 ps in
the other lanes. 8,630 of 219,077 endpoints are negative. The layout
estimate misses by 255 ps, on the 58-bit decrement of the element store's
step counter (``u_element.step_last_reg``), register to register inside the
store unit. By unit, with the unit that holds the endpoint:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst endpoint slack (ps)
     - Start and end of that path
   * - bv_lane (x4, all copies)
     - 403,350
     - 56,966
     - -433
     - inside the FP converter of lane 2
   * - bv_perm
     - 337,499
     - 44,706
     - -163
     - scheduler permute queue ready to the shuffle engine's read index
   * - bv_lane_seq
     - 186,759
     - 26,712
     - -367
     - its registered kill to the collector's group registers
   * - bv_sched
     - 129,991
     - 18,106
     - 569
     - sequencer write reservations to a load queue ready bit
   * - bv_load
     - 82,223
     - 14,475
     - -110
     - line ring number, inside the load unit
   * - bv_dispatch
     - 68,344
     - 9,550
     - -184
     - store unit's vstart to the ROB's trap value
   * - bv_store
     - 66,278
     - 11,800
     - -390
     - element store step counter, inside the store unit
   * - bv_axi
     - 18,138
     - 3,820
     - -286
     - store drain queue head to the write placement
   * - bv_tlb
     - 17,131
     - 2,356
     - -91
     - store base address to the lookup

Other groups of failing endpoints: the sequencer's write reservations into
its collector and start slots (1,896 endpoints, -327 ps), the scheduler's lane
queues into the sequencer's pattern stage (-348 ps, -406 on the earlier RTL),
the sequencer's chain and start stages into the lanes' ALU result (-244 ps,
-506 on the earlier RTL) and the permute queue's ready bits across the
scheduler, permute and store units into the store's data tags and drain
queue (3,945 endpoints, -193 ps). No failing path starts at the ROB's kill
mask.

Synthesized alone (``make synth_unit UNIT=bv_lane``), the lane is 90,715
cells and misses by 216 ps in the endpoint report, from the integer
instruction bits through the ALU's decode into its main adder. Its endpoints
move by about 150 ps between runs. Laid out, the lane meets the clock with
278.1 ps to spare at the slow corner (table below).

Layout
------

``make pnr UNIT=bv_tlb`` lays out one unit and ``make pnr_units`` the units of
``PNR_UNITS``. Each run synthesizes the unit alone, keeping the inner stages
that guide the equivalence check, and hands the netlist to the stock
OpenROAD-flow-scripts flow for the ``asap7`` platform with one configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/bv_unit.sdc``).
Results are in ``build/pnr/<unit>``. The machine was shared when the figures
below were taken, so we ran synthesis on three threads (``SYNTH_THREADS=3``)
and the layout on three cores (``PNR_CORES=3``), one or two units at a time.

The configuration adds the two register-file macros, times the slow (WC) and
fast (BC) corners together, places the macros with a halo of 10 um, keeps
signal wires on M5 off their bodies and fills the core to 40%. The router may
slide wires off the tracks and move tracks to the pins.

The macros are the hard part of the route. Each has its 210 pins on one
33.6 um edge of M4, with the macro's supply rails on M4 from 48 nm inside
that edge. Where the router reaches a pin from an M5 track inside the macro,
its wire ends beside a rail. On the memory port we measured:

* halos of 2 and 4 um, 50% and 40% full: 0 in one run, then 345, 707 and
  355 violations as the placement moved,
* a halo of 10 um: 3 violations, at one pin,
* a halo of 10 um with wires off the tracks: 3 violations, at one pin, and
  3 again under two other router seeds,
* each macro moved by less than one pitch so that an M5 track runs down the
  middle of its pins: 579 violations, because the vias' M4 enclosure then
  reaches the rails. This hook was taken out again.

A hook before global routing (``syn/pnr/macro_keepout.tcl``) now blocks M5
for signal wires over each macro's body, all but the strip of its pin edge.
The route of that last placement, 579 violations without it, closed with
none.

The constraint file gives every port but the clock, the reset included, a
maximum delay of 500 ps and a minimum delay of 50 ps. Port delays count from a
virtual clock that the layout aligns with the unit's own clock tree, because
the neighbouring units are on the same tree. Against the ideal clock the
tree's latency of about 250 ps made every input a hold miss. Setup
uncertainty is 50 ps and hold uncertainty 10 ps. A register that holds its own
value through an enable has about 50 ps from clock to input at the fast
corner, so a hold uncertainty of 50 ps asked for a hold buffer on nearly
every such register.

After the final report a hook (``syn/pnr/signoff.tcl``) writes the worst setup
and hold slack at each corner, counts the signal nets that have no wire and
runs a DRC check of the final layout. ``syn/pnr_summary.py`` reads that file
and the router's metrics and fails on a negative slack, an unrouted net, a
DRC violation of the router or of the final check, or a missing report. The routed netlist is then proved equal to the unit's RTL
(``tools/equiv_unit.sh``), with registers free to be merged or copied, the
macros compared at their pins and tap cells left out.

Units
-----

Every unit below ran at full size on this release's RTL. The slack is that
of the final report, with parasitics extracted from the routed wires, over
every path group (the unit's clock and the ports' virtual clock), and the
nets are those of the router's count. ``make pnr UNIT=<unit>`` measured each
row, with synthesis on two threads and the layout on two cores
(``SYNTH_THREADS=2 PNR_CORES=2``) on a shared machine. Every row has no
unrouted net and no DRC violation, from the router or from the final check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Cell area / die (um2)
     - Routed nets
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Equivalence
   * - bv_lane (4 macros)
     - 113,028
     - 15,122 / 36,995
     - 116,578
     - 278.1 / 32.2
     - 1,016.7 / 9.4
     - proved, 150 s
   * - bv_lane_seq
     - 303,355
     - 36,246 / 71,150
     - 299,700
     - 205.3 / 27.0
     - 792.4 / 3.8
     - proved, 4,316 s (see below)
   * - bv_dispatch
     - 75,636
     - 9,875 / 24,071
     - 74,177
     - 431.3 / 28.2
     - 1,126.4 / 15.4
     - proved
   * - bv_sched
     - 162,335
     - 20,317 / 46,576
     - 158,224
     - 526.8 / 21.6
     - 1,096.8 / 23.0
     - proved, 95 s
   * - bv_perm
     - 400,838
     - 49,192 / 114,915
     - 394,400
     - 77.9 / 25.6
     - 695.9 / 9.2
     - proved, 544 s (see below)
   * - bv_load (12 macros)
     - 99,532
     - 15,558 / 37,420
     - 96,112
     - 84.5 / 32.9
     - 689.2 / 17.9
     - proved
   * - bv_store (8 macros)
     - 79,724
     - 12,651 / 30,696
     - 76,420
     - 90.7 / 35.2
     - 712.5 / 17.5
     - proved, 76 s
   * - bv_tlb
     - 19,651
     - 2,526 / 6,496
     - 18,793
     - 1,084.4 / 47.4
     - 1,251.7 / 21.0
     - proved
   * - bv_axi (5 macros)
     - 24,111
     - 4,277 / 10,387
     - 23,374
     - 248.9 / 33.0
     - 823.2 / 15.8
     - proved

The lane was laid out once, as lane 0. The four copies differ only in their
``LANE`` parameter, which offsets the element index of each word.

The worst setup paths at the slow corner:

* the permute unit, from the micro-op input (``s_uop``) straight to the
  read-port output (``m_rd_preg``), with no register between,
* the load and store units, from the other unit's line input
  (``s_stchk_line``, ``s_ldchk_line``) through the address overlap check to
  its block output (``m_stchk_block``, ``m_ldchk_block``), about 1.2 ns of
  logic inside the unit,
* the memory port, from the write address input (``s_wr_addr``) to its
  write ready output (``s_wr_ready``),
* the lane, inside the FMA from the multiplier's product register to the
  magnitude register of the 32-bit path,
* the scheduler, from a lane queue's micro-op register to its group-op output
  (``m_gop``).

An earlier version of the sign-off hook took only the worst path of the
first path group, the unit's own clock, and left out the paths timed against
the ports' virtual clock. Its setup figures were too high on the memory
port, the load, store and scheduler units, the TLB and the permute unit (for the
permute unit 141.7 ps where the fixed hook gives 77.9). Every row above comes
from the fixed hook. The TLB, memory port, dispatch and load unit were run
again for it, and their cells, area and nets repeated the earlier run
exactly, which shows that the earlier figures held for the unit's own clock
and only the port paths were missing. Their RTL is unchanged since their earlier layout, because no file
of their module trees changed, and of the shared constants only the lane and
sequencer fields moved.

The equivalence check of the permute unit, started by ``make pnr`` on its
default of eight threads on a loaded machine, dropped the hints of the
synthesis stages when it passed its share of time or memory, and ended
undecided after 3,108 s with 2,713 registers unpaired. Run again on three
threads (``EQUIV_THREADS=3 bash tools/equiv_unit.sh bv_perm
build/pnr/bv_perm``) it kept the hints and proved the routed netlist equal to
the RTL in 544 s, at a peak of 9.4 GB.

The sequencer's check inside ``make pnr`` was stopped because it took every
core. A listing of what stays open (two threads, 1,500 s) proved 201,996 of
238,570 goals and left about 300 register cells of the stage registers
unpaired, cells that synthesis had merged from several RTL registers. With
map hints for those cells (``tools/equiv_merge_hints.py``, 2,778 maps, each
proved by the checker), three threads, a wall budget of 5,700 s and no
memory budget, the check run by itself proved the routed netlist equal to the RTL in 4,316 s
of wall time and 7,268 processor seconds, at a peak of 8.0 GB, with 0 of
82,108 compare points open. A run with a memory budget of 8 GB gave up the
stage hints after about 540 s and was stopped. The other units were proved
before the map hints were added to the script, with the stage hints alone.

The sequencer's layout is the densest. Synthesized for it, the unit is 195,942
cells, and the layout adds 93,246 buffers and 8,567 inverters, so its core
ends 53% full. Its least hold slack is 3.8 ps at the fast corner, on a
path from the chain stage's speculative command register to the lane
command output (``m_lane_cmd``).

Netlist checks
--------------

``make netlist_reset`` simulates the netlist of ``make synth`` (1,309,715
cells) with the kit's cell models and simulation models of the two macros
(``dv/netlist``), from unknown state. It holds reset for eight cycles with
idle inputs and then checks, in each of 64 cycles, that every valid and ready
output and ``idle`` are known, that the payload of the status and done ports
is known whenever its valid is asserted, and that no valid output rises. The
run took 13 s on two threads (``NETLIST_THREADS=2``), building included.

The check passes on the netlist of the last ``make synth`` above. The
payloads themselves are not reset, and they stay unknown while their valid is
low: the status port reads the ROB
entry at the report pointer, whose fields have no reset, and the done tag
register copies the head entry's tag in every cycle (``rtl/bv_rob.v``). The
interface leaves a payload undefined while its valid is low.

``make netlist_test`` runs one top-level test (``mem_unit_stride`` by
default, seed 10, with the L2 model stalling) on the same netlist. The
netlist keeps no register names that the testbench's probe could read, so
``dv/netlist/bv_probe.sv`` stands in for it and the testbench leaves the
register checks out and says so. The probe also lists the transfers between
units that the kill sweep watches, and reports none of them, and it answers
the store-rate measure's count of store data reads with zero, so a netlist
run of that measure fails. The ports, the
scalar results, status, done and flags, and the final memory image are still
checked against Spike. On the netlist of the last ``make synth`` the test
passed (340 instructions, 8 scalar loads, memory image equal to Spike's) in
2 min 37 s on two threads of a loaded machine.
