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

The last ``make synth`` ran on the RTL of this release before the sequencer,
scheduler, store and permute changes, on three threads (``SYNTH_THREADS=3``).
It gave 1,240,994 cells, 205,596 of them registers, and 179,320 um2. The
layout estimate misses the clock by 232 ps, on a path from a ready bit of the
scheduler's permute queue (``u_perm_queue...ready_reg``) across three unit
borders into the store unit's drain queue (``u_back.u_drain.drain_low_reg``).
The endpoint report misses by 506 ps, on 192 endpoints from the sequencer's
chain stage (``u_chain.common_reg``) into the ALU result register of lane 3
(``u_alu.data_reg``), and 9,456 endpoints are negative in all. No failing
path starts at the ROB's kill mask. By unit, with the unit that holds the
endpoint:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst endpoint slack (ps)
     - Start and end of that path
   * - bv_lane (x4, all copies)
     - 354,639
     - 50,335
     - -506
     - sequencer chain stage to ALU result
   * - bv_perm
     - 337,584
     - 44,749
     - -282
     - inside the reduction adder (``u_fred``)
   * - bv_lane_seq
     - 167,913
     - 24,381
     - -408
     - read to write reservations (``u_resv``)
   * - bv_sched
     - 128,416
     - 17,874
     - 772
     - sequencer write reservations to store queue ready
   * - bv_load
     - 82,180
     - 14,472
     - -61
     - line ring number, inside the load unit
   * - bv_dispatch
     - 68,174
     - 9,540
     - -149
     - sequencer done counters to the ROB's read clear
   * - bv_store
     - 66,783
     - 11,795
     - -339
     - permute queue ready to drain queue
   * - bv_axi
     - 18,152
     - 3,816
     - -286
     - store drain queue head to the ID counters
   * - bv_tlb
     - 17,151
     - 2,357
     - 4
     - store base address to the lookup

Synthesized alone, the lane is 92,238 cells and misses by 431 ps in the
endpoint report (``make synth_unit UNIT=bv_lane``), on the paths from the
command's operand selects through the operand collector into the ALU's
result register (64 endpoints) and the FMA multiplier's first stage
(27 endpoints). Its layout estimate meets the clock with 69 ps to spare. The
ALU alone (``make synth_unit UNIT=bv_alu``) misses by 8 ps with all its
inputs at 500 ps. Laid out from the RTL before the kill registration, the
lane met the clock with 255.8 ps to spare at the slow corner (table below),
so we left the lane's datapath as it is.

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

Every unit below ran at full size. The slack is that of the final report,
with parasitics extracted from the routed wires, and the nets are those of
the router's count. ``make pnr UNIT=<unit>`` measured each row. The TLB,
memory port, dispatch and load unit ran on this release's final RTL of those
units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Cell area / die (um2)
     - Routed nets
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - DRC
     - Equivalence
   * - bv_tlb
     - 19,651
     - 2,526 / 6,496
     - 18,793
     - 1,117.2 / 47.4
     - 1,485.1 / 27.8
     - 0
     - proved
   * - bv_axi (5 macros)
     - 24,111
     - 4,277 / 10,387
     - 23,374
     - 398.5 / 33.0
     - 1,116.9 / 21.8
     - 0
     - proved
   * - bv_dispatch
     - 75,636
     - 9,875 / 24,071
     - 74,177
     - 431.3 / 28.2
     - 1,126.4 / 15.4
     - 0
     - proved
   * - bv_load (12 macros)
     - 99,532
     - 15,558 / 37,420
     - 96,112
     - 111.4 / 32.9
     - 928.6 / 17.9
     - 0
     - proved

The sequencer (``bv_lane_seq``) and the permute unit had not been laid out
before. Both ran at full size, on the RTL of this release before the
sequencer and permute changes:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Cell area / die (um2)
     - Routed nets
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - DRC
     - Equivalence
   * - bv_lane_seq
     - 278,263
     - 33,072 / 64,515
     - 274,931
     - 391.9 / 33.6
     - 1,025.5 / 8.8
     - 0
     - undecided
   * - bv_perm
     - 399,484
     - 49,085 / 114,049
     - 393,102
     - 152.6 / 20.2
     - 906.0 / 9.5
     - 0
     - stopped, undecided

Synthesized for the layout, the sequencer is 175,771 cells and the permute
unit 336,061. The layout repairs both heavily. It adds 88,922 buffers and
6,959 inverters to the sequencer, whose core ends 53% full, and 30,859
buffers and 22,429 inverters to the permute unit.

Neither routed netlist is proved equal to its RTL. The check of the
sequencer did not decide: its wall budget of 3,000 s ran out with 1,358
compare points open and no difference found, at a peak of 7.5 GB, so
``make pnr UNIT=bv_lane_seq`` fails. We did not run it again with a larger
budget. The check of the permute unit was started after its layout and
stopped after three minutes, undecided, because the time left was far below
the sequencer's 3,000 s.

The store unit, the lane and the scheduler were laid out from the RTL before
the kill was registered in each unit and before the file splits, and were not
run again, so their figures no longer hold. On that RTL each routed with no
DRC violation and was proved equal to it:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Cell area / die (um2)
     - WC setup / hold (ps)
     - BC setup / hold (ps)
   * - bv_store (8 macros)
     - 69,088
     - 8,883 / 27,074
     - 321.0 / 29.8
     - 1,234.1 / 17.6
   * - bv_lane (4 macros)
     - 102,675
     - 12,778 / 33,877
     - 255.8 / 33.1
     - 1,014.4 / 8.9
   * - bv_sched
     - 162,556
     - 20,250 / 46,414
     - 341.0 / 26.7
     - 1,022.6 / 23.1

The lane was laid out once, as lane 0. The four copies differ only in
their ``LANE`` parameter, which offsets the element index of each word.

Netlist checks
--------------

``make netlist_reset`` simulates the netlist of ``make synth`` (1,240,994
cells) with the kit's cell models and simulation models of the two macros
(``dv/netlist``), from unknown state. It holds reset for eight cycles with
idle inputs and then checks, in each of 64 cycles, that every valid and ready
output and ``idle`` are known, that the payload of the status and done ports
is known whenever its valid is asserted, and that no valid output rises. The
run takes about 30 s, building included.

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
units that the kill sweep watches, and reports none of them. The ports, the
scalar results, status, done and flags, and the final memory image are still
checked against Spike. On the netlist of the last ``make synth`` the test
passed (340 instructions, memory image equal to Spike's) in 7 min on three
threads of a loaded machine.
