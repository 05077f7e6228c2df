Test plan
=========

The unit is verified at two levels. Unit testbenches drive the hardest blocks
alone (dispatch, scheduler, lane sequencer, ALU, multiply-divide, FPU,
permute, load, store, TLB and memory port), each against its own reference
model. The top-level testbench (``dv/top``) runs programs built with the RISC-V
toolchain through the whole unit, replays Spike's commit log as the core
model, and compares every vector register write, vstart, vxsat, fflags and the
final memory image with Spike. An L2 model answers out of order with random
latency and backpressure, a walker model injects page and access faults, and a
transaction-level model checks the memory effects and their order. Kills at
random points, wrong-path instructions, resets in mid-traffic and random start
states are options of the same testbench.

Every test named below is a line of ``dv/*/tests.txt`` and runs in
``make test``. Known issues are the tests with status ``known``.

Invariants
----------

The three invariants of the requirements are checked in every top-level test
by bound checkers, and the first two also by proofs:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - Each physical register is free, mapped or awaiting release, exactly
       once.
     - ``bv_preg_chk`` (every dispatch and top-level test), the rename proofs
       of ``make formal``
   * - Every element access is issued, answered and written exactly once.
     - the transaction-level model (``bv_tlm``), the memory-port checker and
       proofs (``bv_axi_formal_chk``), and ``bv_write_count_chk``, which counts
       the bank writes of every byte of every physical register from its
       allocation to its release and fails a register that is released with a
       byte written zero times, or that has a byte written twice (the
       permute port's own rewrites before its final write are counted apart,
       see below)
   * - On a fault at element i, elements below i are complete, none above are
       visible, and vstart equals i.
     - the Spike comparison of every trapping test (table below) and
       ``cg_trap``

The write counter closes a gap of the Spike comparison. A write that is
skipped into a register whose old contents already equal Spike's value passes
the comparison, but leaves a byte never written, which the counter reports at
the release. A killed register is not counted, because its writer is gone.

Cover points
------------

The cover points are covergroups in ``dv/top/bv_cover.sv``, bound into
``bv_vpu`` in every top-level test. They are sampled at the ports, apart from
the vtype and decoded class at acceptance, the ROB entry flags and three
signals of the gather pass, which the bind names.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled
     - Bins
   * - ``cg_class``
     - every accepted instruction that is legal and not a vsetvl
     - class (load, store, integer, multiply-divide, FP, permute) x SEW x
       LMUL (mf8 to m8) x masking
   * - ``cg_memory``
     - every accepted load or store
     - direction x mode (unit-stride, strided, indexed unordered and
       ordered, whole register, mask, fault-only-first, and the segment forms
       of unit-stride, strided, indexed and fault-only-first) x EEW
   * - ``cg_trap``
     - every status report with a trap
     - cause x position of the faulting element (the vstart the instruction
       was sent with, its last element, or between)
   * - ``cg_kill``
     - every kill
     - ROB occupancy (empty, one, some, full), and an entry in each state:
       not fully dispatched, dispatched without status, reported and not
       retired, retired and not yet released
   * - ``cg_reset``
     - every reset after the first
     - the load unit, store unit, permute unit, sequencer, TLB walks and
       memory port each busy
   * - ``cg_corner``
     - the status of the instruction concerned, a kill, or a gather
       micro-op
     - the five corner cases of the requirements (table below)
   * - ``cg_kill_transfer_first``, ``cg_kill_transfer_second``
     - every transfer between two units in the first and the second cycle
       of its window around a kill (``kill_transfer_window`` in
       ``bv_probe``)
     - each of the 35 transfers of the probe's list in the first cycle, and
       the 22 whose window has two cycles in the second

``make coverage`` builds the top-level testbench with Verilator's line,
branch and user coverage, runs the gate top-level tests named by
``COVERAGE_TESTS`` in the Makefile, merges the results and fails below 90%
of the lines or of the branches of ``rtl/``. It also fails when a bin is not
hit and has no exclusion, when an exclusion matches nothing, when a run fails
(its data is then left out), and when ``COVERAGE_TESTS`` names a test that is
not a gate test that the coverage build can run. Tests that start from a random
state cannot be in the set, because the random start is an option of the
simulator. A bin that cannot be reached is excluded in
``dv/top/coverage_exclusions.txt`` with its reason. No test forces one.

Line and branch points are counted in ``rtl/`` only. The testbench and the
checkers are built with coverage off, and their cover groups are kept.

A branch is an outcome of an if, else, case item or conditional operator, in
each module variant (each set of parameter values). Verilator's lcov export
also lists a line that has points in several module variants once a variant,
as a branch of type ``block``. We count these as copies of the line, not as
branches, because a line that runs in one variant is already a covered line.
The summary prints them apart. The body of a constant function that is
called only in localparams or generate conditions never runs, so it is
excluded by the function's name.

The build optimizes the evaluation code and the testbench classes at -O1 and
leaves the coverage tables and the initial settling, which run once, at -O0.
At -O0 throughout the tests spent most of their time in arithmetic helpers
that were not inlined.

The set is chosen from the runs of a call with every candidate test.
``python3 dv/scripts/coverage_report.py rank build/coverage/run . dv/top/coverage_exclusions.txt``
orders them by new lines, branches and bins per processor second, a bin
counting as much as 100 lines. Over the former set of 65 tests the first 14
of that order hit every bin (273 processor seconds, 98.6% of the lines and
92.7% of the branches). ``COVERAGE_TESTS`` takes the first 23, to keep a
margin for new RTL, and the eight directed kill-transfer and corner-case
tests that the order left out, so that those bins do not rest on the random
programs alone.

Eleven further tests follow them, because they reach lines and branches that
the others leave. ``top_decode_convert_edges`` was written for this. Its
program runs reserved funct6 encodings of the integer, mask-integer and FP
formats, the extensions by eight at SEW 64, unsigned integers converted to
FP16 past its largest value, and FP reductions at every SEW rounded down and
up, with an infinity. Spike gives every expected value.

An unreachable line or branch is excluded by place. A ``line`` exclusion
drops every point of a line or span, a ``branch`` exclusion one outcome, in
every module variant or in those listed after ``@``, and a ``parameter``
exclusion drops the outcomes no run took on lines whose decisions test only
module parameters. Each names a word of its first line, so an edit that moves
the line stops the call. The call also fails when an excluded line or branch
is hit. ``make coverage`` lists the points that stay uncovered, with file,
line, outcome and variant, in ``build/coverage/uncovered.txt``. The variant
numbers are the order of the module's variants in Verilator's export.

Uncovered lines and branches
----------------------------

We reviewed every line and branch of ``rtl/`` that ``make coverage`` left
uncovered with the former set of 31 tests (41 lines and 235 branches). To
find which other tests reach them, the coverage script also ran the other
169 gate tests that the coverage build can run, in two calls of
``dv/scripts/coverage.sh``. The points fall into four groups.

.. list-table::
   :header-rows: 1

   * - Points
     - Decision
   * - ``bv_axi.v`` 665 to 671 (error count), ``bv_div.v`` 389 and 390,
       ``bv_load_line.v`` 187, ``bv_load_pass.v`` 555, ``bv_perm_fred.v`` 528
       and 567, ``bv_perm_mask.v`` 73, ``bv_seq_xlane.v`` 139, ``bv_store.v``
       596, ``bv_store_element.v`` 258 and two outcomes of 259,
       ``bv_store_lines.v`` 94,
       ``bv_tlb.v`` 322 and 328, ``bv_vcfg.v`` 63
     - Covered by the gate tests added to ``COVERAGE_TESTS``
       (``top_error_store_indexed``, ``top_div_length``,
       ``top_random_all_s2``, ``top_load_strided_slow``,
       ``top_fp_reduction_none_active``, ``top_perf_perm_rate_mask``,
       ``top_short_vl_after_reset``, ``top_trap_store_far``,
       ``top_gather_page_store``, ``top_kill_retired_long``)
   * - ``bv_decode_class.v`` 244, 373 and 474 (reserved funct6),
       ``bv_seq_pattern.v`` 185 (vzext.vf8 and vsext.vf8),
       ``bv_fpu_cvt_slot.v`` 466 to 468 (FP16 overflow),
       ``bv_fpu_fma_path.v`` 394, 395, 444, 445 and 455 to 457 in the
       reduction adders (rounding down and up, infinite sums)
     - Covered by the new ``top_decode_convert_edges``
   * - ``bv_sched_queue.v``, ``bv_seq_div.v``, ``bv_seq_pattern.v``,
       ``bv_fpu_cvt_slot.v``, ``bv_fpu_fma_path.v``, ``bv_ram_1r1w.v``,
       ``bv_store.v`` 613, ``bv_fpu_est_table.v`` 269, ``bv_perm_reduce.v``
       45 and 48
     - Excluded as unreachable, each with its reason in
       ``dv/top/coverage_exclusions.txt``: outcomes fixed by a parameter,
       inputs that an instance ties, shapes that decode never gives the
       multiply class, a divide start whose one-hot delay keeps its first
       request above zero, and three defaults that no value reaches
   * - ``bv_div.v`` 388 (``top_reset_muldiv``), ``bv_fpu_div_slot.v`` 199
       and 200 (``top_fp_e64``), ``bv_mul.v`` 245 (``top_random_future_s5``)
       and 246 (``top_random_kill_reset_s10``), ``bv_perm_core.v`` 480
       (``top_random_s3``), ``bv_perm_fred.v`` 104
       (``top_random_kill_reset_s9``), ``bv_perm_shuffle.v`` 576 to 579
       (``top_random_perm_s2``), ``bv_perm_shuffle.v`` 626 and
       ``bv_store.v`` 532 (``top_random_future_s2``), ``bv_perm_slide.v``
       502 (``top_random_perm_s506``), ``bv_store_scan.v`` 100 to 104
       (``top_random_all_s7``)
     - Reached by the gate test named, which is not added because it
       runs 25 to 87 seconds for one to four points. These 17 points stay
       uncovered in the figures.

The remaining 52 points are reached by none of the 201 gate tests and were
not decided. They stay uncovered and unreviewed:

* ``bv_dispatch_uop.v`` 124: a load or group permute whose micro-op list is
  built with no register left to allocate
* ``bv_fifo.v`` 47 and 50 in the permute unit's old-value FIFO, whose
  pointers wrap after eight pushes, where no test pushes more than five
* ``bv_fpu_div_slot.v`` 400 (variant 5), and ``bv_fpu_fma_path.v`` 245
  (a right shift past the window) in the FP16 lane paths and the
  reduction adders
* load faults: ``bv_load_line.v`` 396, ``bv_load_pass.v`` 540, 541, 564 and
  578, ``bv_load_ring.v`` 236 and 237, among them the misaligned cause
* ``bv_load_steer.v`` 97, 98, 191, 192, 232 and 233 (a gather element
  assembled from two beats)
* ``bv_mul.v`` 481 (saturation in the second stage)
* permute unit: ``bv_perm_core.v`` 189, 191, 215, 282 and 283,
  ``bv_perm_fred.v`` 483 (a reduction at vl = 0), ``bv_perm_shuffle.v`` 345
  and 346, ``bv_perm_shuffle_path.v`` 414, and ``bv_perm_slide_plan.v`` 68,
  which needs a vstart above the slide offset, so only a program that writes
  vstart can reach it
* ``bv_rob.v`` 300 to 302: an illegal or micro-op-less instruction that
  finishes after the cycle of its ROB allocation
* ``bv_seq_pattern_hold.v`` 113 (a routed operand field)
* store unit: ``bv_store_decode.v`` 95 to 100 (a vstart past vl, again only
  by a vstart write), ``bv_store_element.v`` 259 (variant 1),
  ``bv_store_lines.v`` 57, 58 and 69 (non-canonical line addresses)
* ``bv_tlb.v`` 274 and 275 (a permission fault on a TLB hit)
* ``bv_vcfg.v`` 84 and 85 (a recovery in the cycle of a vsetvl commit)

Features
--------

.. list-table::
   :header-rows: 1

   * - Feature
     - Tests
     - Cover points
   * - Instruction port: status, results, retire, done, kill, wrong-path
       instructions
     - ``top_int_e32_kill``, ``top_perf_kill``, ``top_kill_retired_long``,
       ``top_*_wrong_path``, ``top_done_after_writes``,
       ``top_scalar_vector_order``, ``top_kill_perm_reuse``
     - ``cg_kill``
   * - vsetvl family, vtype and vl tracking, vill
     - ``top_vsetvl_edges``, ``top_vsetvl_edges_kill``,
       ``top_perm_whole_move_vill``, ``top_short_vl_after_reset``
     - ``cg_class``
   * - Reserved encodings: fixed vm bits and widening and narrowing EEW out of
       range, against Spike's verdicts
     - ``dispatch_decode_spike``, ``top_decode_reserved_holes``,
       ``top_decode_convert_edges``
     - ``cg_class``
   * - LMUL splitting, fractional and grouped LMUL, SEW 8 to 64, masking
     - ``top_int_e8`` to ``top_int_e64``, ``top_random_all_*``,
       ``top_cover_classes``, ``dispatch_*``
     - ``cg_class``
   * - Rename, free list, ROB, kill recovery
     - ``dispatch_*``, ``top_perf_kill``, ``top_kill_fifo_checkers``
     - ``cg_kill``, write counter, ``make formal``
   * - A kill in every cycle of the transfers between the units (dispatch
       to each queue, each queue to the sequencer or its unit, the lane
       buses, register reads and writes of the load, store and permute
       units, lookups and walks, the memory port and AXI)
     - ``top_kill_transfer_lanes``, ``top_kill_transfer_perm``,
       ``top_kill_transfer_memory``, ``top_kill_sweep``
     - ``cg_kill_transfer_first``, ``cg_kill_transfer_second``
   * - Issue queues, oldest-ready selection, per-group wakeup and chaining
     - ``sched_*``, ``top_perf_chain``, ``top_perf_chain_int``,
       ``top_mask_compare_chain``, ``top_mask_v0_chain``
     - ``cg_class``
   * - Reads ahead by a whole micro-op: micro-ops of one class that
       interleave in their queue, a ready instruction passing a chained one,
       a source written by an ALU, multiply, FMA, load, permute or divide
       instruction 0 to 6 instructions before its reader, kills while reads
       ahead are held, a reset in a chained stream, and widening,
       narrowing and scalar-operand consumers
     - ``top_ahead_interleave``, ``top_ahead_interleave_random``,
       ``top_ahead_interleave_kill``, ``top_ahead_ready_edge``,
       ``top_ahead_ready_edge_random``, ``top_ahead_widen``,
       ``top_ahead_widen_random``, ``top_ahead_kill_sweep``,
       ``top_ahead_kill_random``, ``top_chain_reset_mid_stream``,
       ``top_chain_reset_interleave``
     - ``cg_class``, ``cg_kill``, ``cg_reset``
   * - Chaining with masks and tails: v0 written just before a masked
       consumer, vl off a group boundary, fractional LMUL, SEW 8 to 64, the
       accumulator chained instead of vs1
     - ``top_chain_masked_tail``, ``top_chain_masked_tail_random``
     - ``cg_class``
   * - Central phase: store data reads beside an FMA stream at three lane
       reads a cycle
     - ``top_chain_store_fma``, ``top_store_fma_stream``
     - none
   * - Lane sequencer, staggered issue, lane crossing
     - ``lane_seq_*``, ``top_perf_slots_int``
     - ``cg_class``
   * - Integer and fixed-point ALU, vxrm, saturation
     - ``alu_*``, ``top_int_e*``
     - ``cg_class``
   * - Multiply and divide
     - ``muldiv_*``, ``top_muldiv_ops``, ``top_muldiv_ops_kill``,
       ``top_div_length``
     - ``cg_class``
   * - FP16, FP32, FP64: FMA, conversions, compares, estimates, divide and
       square root, flags
     - ``fpu_*``, ``top_fp_e16``, ``top_fp_e32``, ``top_fp_e64`` and their
       ``_nodiv`` forms, ``top_fp_cvt_e8``
     - ``cg_class``
   * - Permute and mask: slides, vrgather, vcompress, reductions, ordered FP
       reductions, viota, vcpop, vfirst, mask logic
     - ``perm_*``, ``top_perm_*``, ``top_fp_reductions``,
       ``top_random_perm_*``
     - ``cg_class``
   * - Loads: unit-stride, strided, segment, indexed, fault-only-first,
       whole register, mask, coalescing
     - ``load_*``, ``top_cover_classes``, ``top_mem_unit_stride``, ``top_load_strided``,
       ``top_load_segment``, ``top_load_gather_*``,
       ``top_load_fault_first``, ``top_mem_whole_mask``
     - ``cg_memory``
   * - Stores: data buffer, ordered and unordered scatter, load-store
       ordering
     - ``store_*``, ``top_store_*``, ``top_overlap_store_load``,
       ``top_mixed_mem_order``, ``top_scatter_ordered_wrap``, ``axi_tag_reuse``
     - ``cg_memory``
   * - Time from a load or store reaching its unit to its status report
     - ``top_mem_status_sweep_20``, ``_60``, ``top_mem_status_behind_20``,
       ``_60``, ``_200``
     - none
   * - Translation, faults per element, privilege, SUM, MXR
     - ``tlb_*``, ``top_page_cross``, ``top_vle32_fault_m8``,
       ``top_store_fault_mid_group``, ``top_priv_user``,
       ``top_priv_sum_mxr_remap``, ``top_walk_end_lookup_*``
     - ``cg_trap``
   * - Misaligned elements, and access faults from an M-mode address above
       the physical width or a page mapped outside memory, at the first, a
       middle and the last element
     - ``top_trap_causes``, ``top_trap_load_far``, ``top_trap_access_s``,
       ``top_trap_store_far``
     - ``cg_trap``
   * - Page faults at the first, a middle and the last element, skipped
       without a remap
     - ``top_trap_page_s``
     - ``cg_trap``
   * - Memory port: read IDs, reordering, write responses, kills of reads
     - ``axi_*``, ``top_kill_late_beat``, ``top_store_load_line_slow_b``
     - ``make formal``
   * - Reset alone, in mid-traffic and from a random start state
     - ``top_reset_*`` (``top_reset_permute`` and ``top_reset_walk`` with the
       permute unit and a walk busy), ``top_short_vl_random_init``,
       ``fpu_random_state``
     - ``cg_reset``
   * - Random programs with kills, wrong-path instructions and L2 latency
     - ``top_random_*``
     - every group
   * - Targets: chaining, independence, gather rate, scalar results
     - ``top_perf_chain``, ``top_perf_chain_banks``, ``top_chain_banks_int``,
       ``top_chain_banks_mul``, ``top_perf_independence_m*``,
       ``top_load_gather_rate``, ``top_perf_scalar*``
     - none
   * - Done of a reduction, scalar move or mask-set instruction over a
       written destination no later than over one that reads as zero
     - ``top_old_dest_done``
     - none
   * - Cycles from the acceptance of a vredsum.vs or vmv.s.x over a written
       destination to the result of a vmv.x.s of that register sent right
       behind it (no limit)
     - ``top_perf_reduce_move``
     - none

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Tests
     - Cover point (``cg_corner``)
   * - A fault-only-first load that faults at element 0, and one that faults
       later and trims vl
     - ``top_load_fault_first``, ``top_load_fault_first_kill``,
       ``top_load_segment_ff_straddle``
     - ``cp_fault_first_at_zero``, ``cp_fault_first_trim``
   * - An eight-field segment load straddling a page, faulting in the middle
       field
     - ``top_load_segment_trap_field``
     - ``cp_segment_straddle_middle``: the trapping segment crosses a 4 KiB
       boundary and tval falls in field 1 to 6
   * - Gather indices aliasing one line and crossing a page
     - ``top_load_gather_remap``, ``top_load_gather_slow_walker``
     - ``cp_gather_alias_cross``: an indexed micro-op joins an element to an
       open line request and looks up two pages
   * - A kill during a half-translated scatter
     - ``top_scatter_kill_quarter``, ``top_scatter_kill_half``,
       ``top_scatter_kill_3quarters``
     - ``cp_scatter_half_translated``: a kill while an indexed store has no
       status yet and at least one walk has been answered since it was
       accepted
   * - Resuming with nonzero vstart at LMUL=8
     - ``top_vle32_fault_m8``
     - ``cp_vstart_lmul8``

Results
-------

We measured ``make coverage`` on a shared 8-core machine with a load average
of 30 to 50, with three build jobs and three runs at a time
(``COVERAGE_BUILD_JOBS=3 COVERAGE_JOBS=3``). Wall times on that machine say
little, so the costs are given in processor seconds. One call ran the former
set of 65 tests from a clean build. A second call ran the present set of 31
tests on a build of the same sources and settings with coverage in ``rtl/``
only, which it found up to date and kept.

.. list-table::
   :header-rows: 1

   * - Figure
     - 65 tests
     - 31 tests (``COVERAGE_TESTS``)
   * - Lines of ``rtl/``
     - 99.5% (7,735 of 7,770)
     - 99.5% (7,732 of 7,770)
   * - Branches of ``rtl/`` (if, else, case and conditional outcomes)
     - 96.4% (5,403 of 5,606)
     - 95.8% (5,371 of 5,606)
   * - Line copies of module variants (``block``)
     - 3,294 of 3,876, so 91.7% if they are counted as branches
     - 3,294 of 3,876, so 91.4% if they are counted as branches
   * - Cover points
     - 475 of 475 hit, 93 excluded
     - 475 of 475 hit, 93 excluded
   * - Excluded line and branch points
     - 211, in seven constant functions
     - 211
   * - Runs, processor seconds
     - 4,265
     - 934

The costs of the two calls:

.. list-table::
   :header-rows: 1

   * - Step
     - Measured
   * - Verilator front end
     - 348 CPU seconds on three threads
   * - C++, evaluation code at -O1 and the rest at -O0
     - 2,057 CPU seconds, 434 MB of C++ (1,953 CPU seconds and 432 MB with
       coverage in ``rtl/`` only)
   * - The whole call with 65 tests, including the test programs
     - 6,735 CPU seconds, 2 h 16 min on the loaded machine
   * - The call with 31 tests on the kept build
     - 938 CPU seconds, 8 min 22 s

After the review we measured ``make coverage`` again on the present
sources, with the same jobs, on the coverage build that the first call made
from a clean folder (1,183 s wall on the loaded machine). Before the review
the 31 tests left 41 lines and 235 branches uncovered. The figures of the
review's set:

.. list-table::
   :header-rows: 1

   * - Figure
     - 31 tests, former exclusions
     - 42 tests (``COVERAGE_TESTS``)
   * - Lines of ``rtl/``
     - 99.5% (7,981 of 8,022)
     - 99.7% (7,995 of 8,017)
   * - Branches of ``rtl/``
     - 95.9% (5,489 of 5,724)
     - 99.2% (5,533 of 5,580)
   * - Excluded line and branch points
     - 211
     - 360
   * - Line and branch points not hit
     - 276
     - 69
   * - Cover points
     - 475 of 475 hit, 93 excluded
     - 475 of 475 hit, 93 excluded

The eleven added tests cost 74 of the 455 processor seconds of the runs.
Two calls one after the other on a lighter load (a load average of 5 to 10)
took 141 s of wall time for the runs of the 31 tests and 187 s for the 42,
so the additions lengthen the coverage step in CI by about 45 s. Most of
that is ``top_error_store_indexed`` and ``top_random_all_s2`` (19 and 18
processor seconds). The build, which CI makes from a clean folder, is
unchanged. The tests that are not added (the last row of the review's table)
would cost another 25 to 87 seconds each.

The write counter found that a write of a killed group-op could reach a bank
four or five cycles after the kill, into a register that dispatch had already
allocated again (a permute write in lane 2 in ``top_perf_kill``). Registers
freed by kill recovery now cool for seven cycles before reuse, so such a
write fails the test like any other second write, and its message gives the
cycles since the kill.

The permute port may write a group more than once before the write marked
final, and the random permute programs do (418 bytes in
``top_random_perm_s1``). A byte written again by that port is counted and
reported, not failed, as long as every earlier write of the byte came from
the permute port. The counter also watches the port itself and fails a write
to a group after the group's final write. Every other second write fails the
test, and so does a byte never written. Each run prints its cycles in the
counter's closing line.
