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
(``syn/bv_vpu.sdc``). The core and the L2 port take 500 ps of the cycle on
their side of every port, the clock has 50 ps of uncertainty, and inputs
have a minimum delay of 50 ps and outputs one of -50 ps, as in the layout's
constraints below. Synthesis times setup alone.

The reset is timed like every other input. It is synchronous and goes
unregistered into the next-state logic of the control registers of every
unit, and through logic to ``m_axi_rready``, ``m_axi_bready``,
``m_error_valid``, ``m_error_count`` and ``s_insn_ready``, so these are
single-cycle paths. The worst of them are written to
``build/synth/reset_paths.rpt``, and ``syn/synth_summary.py`` prints the
worst slack.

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
(``SYNTH_THREADS=2``), in 4 min 54 s on a loaded machine. It gave 1,313,900
cells, 214,613 of them registers, and 188,782 um2. The endpoint report
misses the clock by 407.7 ps, from the sequencer's chain stage
(``u_chain.common_reg``) into the ALU result register of lane 2
(``u_alu.data_reg``). 6,378 of 219,303 endpoints are negative. The layout
estimate misses by 39 ps, from the sequencer's idle output to the ``idle``
port.

The worst path from ``rst`` misses by 280 ps in the endpoint report, into a
register of the sequencer's collector (``u_collect.preg_reg``), after about
2.1 ns of the sequencer's logic. Other paths miss that register by 304.6 ps.
The reset starts the worst path of 11,666 endpoints, and none of those fail.

By unit, with the unit that holds the endpoint:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst endpoint slack (ps)
     - Start and end of that path
   * - bv_lane (x4, all copies)
     - 403,350
     - 56,982
     - -408
     - sequencer's chain stage to lane 2's ALU result
   * - bv_perm
     - 337,096
     - 44,724
     - -110
     - core engine's micro-op register to the reduction enables
   * - bv_lane_seq
     - 193,691
     - 27,431
     - -334
     - its write reservations to the collector's state registers
   * - bv_sched
     - 130,258
     - 18,097
     - 471
     - sequencer write reservations to a lane queue ready bit
   * - bv_load
     - 81,207
     - 14,323
     - -87
     - inside the line engine's ring, along its line number
   * - bv_store
     - 66,463
     - 11,818
     - -231
     - element store step counter, inside the store unit
   * - bv_dispatch
     - 66,621
     - 9,243
     - -210
     - store unit's vstart to the ROB's trap value
   * - bv_axi
     - 18,053
     - 3,817
     - -313
     - store drain queue head to the memory port's ID counts
   * - bv_tlb
     - 17,159
     - 2,347
     - -65
     - store base address to the lookup

Synthesized alone (``make synth_unit UNIT=bv_lane``), the lane is 99,530
cells and misses by 152 ps in the endpoint report, from its command input
(``s_cmd``) into the ALU's result register. Its endpoints move by about
150 ps between runs. Laid out, the lane meets the clock at the slow corner
(table below).

Layout
------

``make pnr UNIT=bv_tlb`` lays out one unit and ``make pnr_units`` the units of
``PNR_UNITS``. Each run synthesizes the unit alone, keeping the inner stages
that guide the equivalence check, and hands the netlist to the stock
OpenROAD-flow-scripts flow for the ``asap7`` platform with one configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/bv_unit.sdc``).
Results are in ``build/pnr/<unit>``.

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
maximum delay of 500 ps. Inputs have a minimum delay of 50 ps and outputs one
of -50 ps, so that every output holds for the 50 ps after the edge with which
the receiving unit times its inputs. Port delays count from a virtual clock
that the layout aligns with the unit's own clock tree, because the
neighbouring units are on the same tree. Against the ideal clock the tree's
latency of about 250 ps made every input a hold miss.

The ASAP7 platform and its Liberty files give no OCV derate, no clock
uncertainty and no hold margin. Setup and hold therefore both take the whole
design's uncertainty of 50 ps, and the repair after clock tree synthesis and
again after global routing inserts the hold buffers that this asks for
(``HOLD_SLACK_MARGIN`` keeps 10 ps in hand). Most of them go on registers that
hold their own value through an enable, whose path from clock to input is
about 50 ps at the fast corner, and on the port paths. Each of the flow's two
passes stops at a fifth of the unit's cells, which left the memory port and
the sequencer failing hold. A hook after clock tree synthesis
(``syn/pnr/hold_repair.tcl``) therefore runs the repair again with room for
half the unit in buffers.

The last of these repairs works on global routes. On the permute unit the
detailed routes then cost up to 45 ps of hold at the slow corner, on 15
input paths into the shuffle engine's micro-op slots and the core engine's
result flags, which missed by up to 35 ps. A hook after the router
(``tools/pnr_routed_hold.tcl``) therefore extracts the routed wires and,
only where hold fails, buffers the failing ends with 5 ps in hand and routes
them again. A unit that meets hold after the router is left as it is.

Two limits of these constraints must be kept in mind when reading the table:

* The port budgets of one boundary (500 ps on each side) add up to more than
  the cycle, so a unit's setup slack does not sign off the paths between
  units. The whole design's synthesis times those paths end to end.
* The virtual clock has one early and one late latency for both corners,
  taken from the fast corner's tree and the slow corner's tree. A hold check
  into an output at the fast corner is therefore made against the slow
  corner's tree latency, and one from an input at the slow corner against
  the fast corner's. This is pessimistic by about the difference between the
  two trees, and it makes the port paths ask for more hold buffers than the
  assembled design would need. A timing mode for each corner would remove it.

After the final report a hook (``syn/pnr/signoff.tcl``) writes the worst setup
and hold slack at each corner, over every path group and over the port paths
alone, counts the signal nets that have no wire and runs a DRC check of the
final layout. ``syn/pnr_summary.py`` reads that file
and the router's metrics and fails on a negative slack, an unrouted net, a
DRC violation of the router or of the final check, or a missing report. The routed netlist is then proved equal to the unit's RTL
(``tools/equiv_unit.sh``), with registers free to be merged or copied, the
macros compared at their pins and tap cells left out.

Units
-----

Every unit below ran at full size under the constraints above, on this
release's RTL. The permute unit, the sequencer and the load unit ran with
the hook after the router, which changed only the permute unit, and the
other six before it was added. The slack is that of the final report, with parasitics
extracted from the routed wires, over every path group (the unit's clock and
the ports' virtual clock). The port column gives the least hold slack at the
fast corner from the inputs and into the outputs alone. The nets are those
of the router's count. ``make pnr UNIT=<unit>`` measured each row, with
synthesis on two threads, the layout on two cores and the equivalence check
on two threads (``SYNTH_THREADS=2 PNR_CORES=2 EQUIV_THREADS=2``), two units at
a time on a shared machine. The permute unit's and the sequencer's rows ran
with four threads, four cores and three threads (``SYNTH_THREADS=4
PNR_CORES=4 EQUIV_THREADS=3``), the sequencer beside the load unit. Every row has no unrouted net and no DRC
violation, from the router or from the final check.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Hold buffers
     - Cell area / die (um2)
     - Routed nets
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - BC port hold, in / out (ps)
     - Equivalence
   * - bv_lane (4 macros)
     - 124,680
     - 13,037
     - 16,075 / 36,995
     - 128,238
     - 231.7 / 28.1
     - 1,002.6 / 9.3
     - 34.7 / 37.2
     - proved, 154 s
   * - bv_lane_seq
     - 413,708
     - 188,330
     - 46,460 / 70,978
     - 410,061
     - 92.0 / 21.8
     - 727.8 / 6.9
     - 42.6 / 17.0
     - proved, 2,282 s
   * - bv_perm
     - 494,076
     - 115,215
     - 56,762 / 114,153
     - 487,757
     - 54.5 / 7.6
     - 655.6 / 10.1
     - 41.9 / 41.9
     - proved, 164 s
   * - bv_sched
     - 213,254
     - 65,675
     - 24,942 / 46,576
     - 209,143
     - 54.9 / 26.2
     - 991.7 / 5.0
     - 35.4 / 23.9
     - proved, 274 s
   * - bv_store (8 macros)
     - 108,246
     - 31,600
     - 15,022 / 30,696
     - 104,942
     - 32.7 / 22.2
     - 690.3 / 9.0
     - 35.9 / 25.2
     - proved, 89 s
   * - bv_dispatch
     - 102,046
     - 29,378
     - 12,219 / 24,014
     - 100,585
     - 359.2 / 25.8
     - 958.4 / 7.9
     - 55.1 / 18.3
     - proved, 103 s
   * - bv_load (12 macros)
     - 138,089
     - 44,696
     - 18,658 / 37,410
     - 134,909
     - 18.9 / 22.4
     - 637.2 / 7.2
     - 27.8 / 18.0
     - proved, 28 s
   * - bv_axi (5 macros)
     - 35,401
     - 13,445
     - 5,267 / 10,382
     - 34,915
     - 97.9 / 22.8
     - 739.3 / 9.0
     - 12.9 / 14.8
     - proved, 13 s
   * - bv_tlb
     - 22,602
     - 3,065
     - 2,774 / 6,496
     - 21,744
     - 631.8 / 34.2
     - 1,033.5 / 9.6
     - 40.3 / 30.0
     - proved, 10 s

The lane was laid out once, as lane 0. The four copies differ only in their
``LANE`` parameter, which offsets the element index of each word.

The scheduler was laid out before the hook after clock tree synthesis was
added, and the flow's own two passes met hold in it. Without the hook the
memory port ended with 1,303 endpoints failing hold (-113.3 ps at the slow
corner, from ``s_wr_data`` into its write data registers), and the sequencer
with 25,951 after 100,396 hold buffers (-86.0 ps at the fast corner, on
register to register paths of the lane-cross stage and into ``m_pm_rd_upper``,
and -22.7 ps at the slow one). With the hook the sequencer takes 188,330 hold
buffers and its core ends 68% full. It meets hold at the fast corner by 6.9
ps, between two stages of the chain's speculative command registers, and its
lane command output (``m_lane_cmd``) holds past the 50 ps that the lanes
assume.

The hold buffers cost setup slack where a port path is short at the fast
corner and long at the slow one. The worst setup paths at the slow corner:

* the load unit (18.9 ps), from the store unit's line input
  (``s_stchk_line``) through the address overlap check to its block output
  (``m_stchk_block``),
* the store unit (32.7 ps), from the load unit's line input
  (``s_ldchk_line``) through the address overlap check to its block output
  (``m_ldchk_block``),
* the permute unit (54.5 ps), from the mask-logic engine's read pointer to
  the read-port output (``m_rd_preg``),
* the scheduler (54.9 ps), from a lane queue's micro-op register to its
  group-op output (``m_gop``), through 11 hold buffers,
* the sequencer (92.0 ps), inside the unit from the collector's descriptor
  register to a read reservation's address register,
* the memory port (97.9 ps), from the second-beat input (``s_wr_two``) to
  its write ready output (``s_wr_ready``),
* the lane (231.7 ps), inside the FMA from the multiplier's product register
  to the magnitude register of the 64-bit path,
* the dispatch unit (359.2 ps), from the instruction bits (``s_insn_bits``)
  to the speculative vl register,
* the TLB (631.8 ps), from the reset to the flush ready output
  (``s_flush_ready``).

Every equivalence check ran inside ``make pnr`` and proved the routed
netlist equal to the unit's RTL. The permute unit's took the most memory, a
peak of 10.4 GB, and the sequencer's the longest, 2,282 s on three threads
with a peak of 8.7 GB.

Netlist checks
--------------

``make netlist_reset`` simulates the netlist of ``make synth`` (1,313,900
cells) with the kit's cell models and simulation models of the two macros
(``dv/netlist``), from unknown state. It holds reset for eight cycles with
idle inputs and then checks, in each of 64 cycles, that every valid and ready
output and ``idle`` are known, that the payload of the status and done ports
is known whenever its valid is asserted, and that no valid output rises. The
run took 7 s on two threads (``NETLIST_THREADS=2``), building included.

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
3 min 25 s on two threads of a loaded machine.
