Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan added six more cases (rows 14 to 19), and the
review of the changes made after the first synthesis added rows 20 to 24.
The review of the changes for closure (the central phase, reads ahead by a
whole micro-op, scalar results with a designed worst case, same-ID writes
and merged beats) added rows 25 to 28. Each row gives the failing case in our terms, its severity, what was changed, and the
test or run that covers it. A row whose feature is not built in this release
says so, and its rule is already in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - e32, m4: ``vmflt.vf v0`` split per source register lets two micro-ops
       write lane 0's word of v0 group 0, each merging stale bits, and the
       ready bit sets on the first write.
     - high
     - A mask-producing instruction is one MASKGEN micro-op that walks its
       sources. The packer writes each destination group once, and that write
       sets the ready bit.
     - ``lane_seq_s1`` to ``_s3`` (packer words); ``top_mask_compare_chain``
   * - 2
     - e8, m8: ``vlm.v v0`` with a late second line, then a masked
       ``vadd``. Only group 0 of v0 was checked, so later micro-ops read v0
       groups 2 and 3 too early.
     - high
     - The scheduler checks, for every step, the v0 group that holds that
       step's mask bits. Permute micro-ops wait for every source group.
     - ``sched_random_1`` to ``_3`` (per-step readiness); ``top_vlm_late_line``,
       ``top_mask_v0_late_line``; ``top_perm_slide``, ``top_perm_gather``;
       ``top_perm_groups`` (every permute right after the loads of its
       sources, LMUL 1/8 to 8)
   * - 3
     - A gather, an FMA and a store ahead of ``vmv.x.s``: the scalar result
       rode the in-order status and took over 50 cycles.
     - high
     - Scalar results leave on ``m_result`` as soon as computed. Arithmetic
       and scalar-result instructions are trap-free at dispatch.
     - ``perm_read5_4``, ``perm_read6_8`` (latency); ``top_perf_scalar_mem``
   * - 4
     - ``vfredusum`` e32, vl = 9, {1e8, 1, 1, 0, ..., -1e8}: a lane-first
       tree gives 2.0 without NX, Spike gives 0.0 with NX.
     - medium
     - Every FP sum reduction runs in element order through the permute
       unit's FP adder.
     - ``perm_fred_1`` (this case among its vectors); ``top_fp_reductions``
       (this case and random reductions against Spike)
   * - 5
     - ``vluxseg8ei64`` at e8, m1 needs 8 data registers, 8 index registers
       and v0, but a queue entry held 8 registers.
     - medium
     - A memory entry carries up to 8 data, 8 index registers and v0
       (``BV_UOP_PD``, ``BV_UOP_P2``, ``BV_UOP_PM``).
     - ``top_load_segment``, ``top_load_gather_slow_walker`` and their kill
       variants; ``dispatch_random_s1`` to ``_s3`` (register counts and
       index lists); ``top_store_segment``, ``top_store_segment_fault`` and
       ``store_segments`` for the store side.
   * - 6
     - Unordered scatter with duplicate indices: Spike writes in element
       order, the unit may not.
     - medium
     - No design change. The specification lets any of the values remain.
     - ``store_elements`` (the reference model accepts either value);
       ``top_store_indexed`` (ordered and unordered scatter, duplicate bytes
       excluded only for the unordered form)
   * - 7
     - e32, m8: ``vle32`` faulting at element 100 never wrote elements 100 to
       255, so those groups never became ready and release hung.
     - high
     - A load writes the old value into every byte it does not fill from
       memory, including every element from the faulting one upward.
     - ``load_s1`` to ``_s3`` (fault at element i); ``top_vle32_fault_m8``
       and its kill and wrong-path variants; ``top_load_fault_first`` and
       ``top_load_fault_first_kill`` (vl trimmed mid-register)
   * - 8
     - A U-mode load hit a TLB entry filled by S mode for a U = 0 page; a
       store used a stale entry after a remap and sfence.vma.
     - high
     - TLB entries keep R, W, X, U, A and D. Privilege, SUM and MXR come
       with every instruction and are checked on every hit. A store hitting
       an entry with D clear walks again. sfence.vma kills and flushes.
     - ``tlb_s1`` to ``_s3`` (permission checks, flush); ``top_priv_user``,
       ``top_priv_sum_mxr_remap``, ``top_flush_walk``
   * - 9
     - A kill during a walk dropped the walk's answer, so a re-sent access to
       the same page waited forever.
     - medium
     - Walks are never dropped; a successful answer is installed after a
       kill, and the slot stays busy until the answer.
     - ``tlb_s1`` to ``_s3``; ``top_kill_walk_page``, ``top_kill_walk_page_s46``
   * - 10
     - After reset, ``vsetivli x0,4,e32,m1; vle32.v v1`` merged elements 4 to
       31 from a never-written register, which differ from Spike's zeros.
     - medium
     - A register reads as zero until it is first allocated as a destination
       after reset (zero tags on every source).
     - ``dispatch_random_s1`` to ``_s3``; ``top_short_vl_after_reset``,
       ``top_short_vl_random_init``, ``top_reset_mid_traffic_random``
   * - 11
     - ``vluxei64`` at e32, m4 with a ``vfmacc`` stream: release waited for
       the gather to be done, so FP slots fell to 53 to 67%.
     - high
     - An old register is freed once its replacer has retired, no ROB
       entry's read set holds it, and its own writer is done.
     - ``dispatch_random_s1`` to ``_s3`` (release rule);
       ``top_perf_independence_m1``, ``_m4`` (met), ``_m8`` (known: the
       target is still missed, see the README)
   * - 12
     - A 110-cycle ``vfdiv`` with 31 retired instructions behind it: a kill
       freed nothing and the port stayed shut for about 75 cycles.
     - medium
     - Status is withheld while 24 retired entries are unreleased or 24
       registers await release.
     - ``dispatch_directed``; ``top_perf_kill`` measures kill to ready;
       ``top_kill_retired_long``
   * - 13
     - ``vle64`` at m4 took one TLB lookup per element, 64 cycles for 16
       groups.
     - medium
     - One lookup per request, shared by the elements of the request.
     - ``load_s1`` (bandwidth, one beat a cycle at every EEW)
   * - 14
     - e32, m2: ``vfadd`` micro-op A1 waits for a late load line while the
       compare reading its output has started and holds the FP class. Neither
       can move.
     - high
     - The scheduler keeps a started micro-op in its queue with its next
       step and issues, each cycle, the oldest entry whose next step is
       ready. Only the oldest MASKGEN entry of a queue may start.
     - ``sched_random_1`` to ``_3`` (directed MASKGEN case)
   * - 15
     - A younger ``vse64`` leaves the store queue before an older indexed
       store whose indices are late, and the store unit takes arrival order
       as program order.
     - high
     - Load and store entries are eligible only when oldest in their queue.
       A store still in the queue counts as a store of unknown line range
       for the load range check.
     - ``sched_random_1`` to ``_3``; ``top_store_queued_load``
   * - 16
     - ``vsse8`` at m8 with a 4 KiB stride translates 1,024 pages before its
       trap-free report, but the TLB keeps 32, so the store would translate
       again after retirement, possibly after a remap.
     - high
     - The store unit keeps the physical page of every translated request
       until the store has drained. A retired store is never translated
       again. Unit-stride stores keep up to 17 line pages in registers, and
       strided and indexed stores keep the physical address of every element
       in a 1,024-entry RAM.
     - ``store_random``, ``store_no_kill``; strided and indexed stores keep
       every element's physical address in a 1,024-entry RAM
       (``store_elements``, ``top_store_strided_remap``)
   * - 17
     - ``sd x5,0(a0)`` then ``vle64.v v8,(a0)``: no rule said who orders
       scalar and vector accesses to one address.
     - high
     - The interface makes it the core's duty: vector memory instructions
       are sent after older scalar stores are performed, and younger scalar
       accesses wait for the vector access's done report.
     - ``top_scalar_vector_order``
   * - 18
     - A long gather held back register release for every younger FMA, so
       the independence target would be missed by about ten points.
     - high
     - Release is per register: each ROB entry keeps a 64-bit read set,
       cleared when it is reads-done or killed, and an old register waits
       only for the read sets that hold it.
     - ``dispatch_random_s1`` to ``_s3`` (reference release from read
       sets); ``top_perf_independence_m1``, ``_m4`` (met), ``_m8`` (known)
   * - 19
     - 32 instructions reported trap-free before any retired, then all
       retired behind a long ``vfdiv``: the cap of 24 never applied, and a
       kill left no free entry.
     - high
     - The cap counts retired-unreleased entries and reported-unretired
       entries, and likewise the registers they replace, before each status
       report.
     - ``dispatch_directed``, ``dispatch_random_s1`` to ``_s3``
   * - 20
     - ``vfsqrt.v`` at e64, m8, then 31 vsetvl, all reported while the core
       waits on a scalar miss, then all retired: 32 entries stay unreleased
       behind the square root and a kill frees nothing. Four m8 ``vmv.v.i``
       reported behind two m8 square roots leave 32 registers awaiting.
     - high
     - The cap is counted at report time: entries reported but not released,
       and registers awaiting release plus the old registers of reported,
       unretired instructions, each at most 24 with the instruction being
       reported.
     - ``dispatch_directed`` (retirement held back, then released behind
       long-running instructions, with the cap checked at every report and
       the reserves at every kill), ``dispatch_random_s1`` to ``_s3``;
       ``top_perf_kill``; ``top_kill_retired_long`` (a kill after a retired
       batch behind an m8 ``vdiv``, a ``vfsqrt`` at m1 and at m8, and four
       m8 ``vmv.v.i`` behind two m8 ``vfsqrt``)
   * - 21
     - ``vle64.v v8; vfadd.vv v9,v8,v10``: the load's wake of v8 group 0
       comes in the cycle the ``vfadd`` entry is written. The entry took its
       bits from the scoreboard before the wake and did not yet match wakes,
       so it never became ready.
     - high
     - Every entry holds four ready bits per source slot, filled from the
       next-state scoreboard (this cycle's wakes included) and then set by
       the four wake ports. No ready state is handed to the sequencer. A
       bound checker asserts that no valid entry holds a clear bit that the
       scoreboard holds set.
     - ``sched_fill_wake`` (a wake in the entry-write cycle for every queue
       kind, source slot and group); the checker runs in every scheduler test
   * - 22
     - ``vluxei32.v`` at e32, m8 (256 random indices in one 2 MiB page,
       40-cycle memory) ahead of an independent ``vfmacc.vv`` stream. With one
       lookup per request the gather is trap-free only after about 256
       cycles, nothing behind it retires, and FP use falls to about 36%.
     - high
     - Translation runs ahead of the requests by page, four addresses a cycle
       against a per-load page table, so a gather in one 2 MiB page is
       trap-free once its indices are read. Requests take their physical
       addresses from the table.
     - ``top_load_gather_rate`` (met); ``top_load_gather_remap`` (reads of a
       retired gather continue across an sfence.vma and a remap);
       ``top_perf_independence_m1``, ``_m4`` (met), ``_m8`` (known: the
       target is still missed, see the README)
   * - 23
     - ``vmul.vv v4,v1,v1`` reads P5, ``vadd.vv v1,v2,v3`` replaces it, both
       retired. The last read of the ``vmul`` frees P5 in cycle k and a kill
       in cycle k rebuilds the free list from the state before that release,
       so P5 is lost. A retirement in the kill cycle frees its new registers
       while they are committed.
     - high
     - A retirement and a kill in one cycle are taken in that order. The
       recovery cycle restores the table, the written flags and vtype from
       the next-state committed values and rebuilds the free list from the
       next-state committed map and awaiting set.
     - ``dispatch_kill_release`` (kills placed so that releases fall in the
       kill cycle and in the recovery cycle, with retirements in the kill
       cycle); the rename proof (``dv/formal/README.rst``) with kills,
       retirements and releases free in time
   * - 24
     - LMUL 4 ``vfmacc.vv`` chained on ``vle64``: micro-op k's operands have
       bank phases 0, 1 and 2, and micro-op k+1's three operands all have
       phase 0. With fixed read offsets k+1's early reads collide with k's
       last reads, so its FMA starts 3 cycles after the load wrote the group.
     - medium
     - Operands that are not chained are read ahead into the collector in
       bank cycles nobody has reserved, and only the chained operand reads
       at W+1.
     - ``lane_seq_chain_phases`` (every phase pair of two chained micro-ops,
       none of 1,024 late); ``top_perf_chain``, ``top_perf_chain_int_limit``;
       ``top_ahead_*`` (reads ahead beside kills, ready edges and widening)
   * - 25
     - e64, m4: ``vle64 v8``; ``vfmacc.vv v16,v8,v24``; ``vse64 v16`` with
       the new v16 three banks past v8. With a central phase the FMA placed
       at W would write at W+7 into the central bank, so every group starts
       at W+3. A load write in a free lane slot at W into the bank that is
       central at W+1 makes the chained read wait, so the FMA starts at W+4.
     - high
     - A unit result that would land in the central bank waits one or two
       cycles in the lane's write register, and a central write outside the
       central phase keeps off the bank that is central one cycle later. Not
       built in this release: the reads ahead are built, but both attempts
       at the central phase beside them were withdrawn (README, known
       issues), so up to 4 cycles remain at 8 of the 16 bank offsets.
     - ``lane_seq_chain_phases``; ``top_perf_chain``;
       ``top_perf_chain_banks``, ``top_chain_banks_int``,
       ``top_chain_banks_mul`` (every bank offset of the three registers,
       known); the chaining budget in the microarchitecture notes
   * - 26
     - e32, m1, vl = 32: ``vredsum.vs v1,v2,v3`` behind an FMA stream at
       three lane reads a cycle. vs2 group 3, vs1 group 0 and the old vd
       group 0 all sit in bank 0, which the central phase reaches once in
       four cycles, so the last read comes 9 to 12 cycles after issue and
       the write waits for bank 0's next central cycle: 13 to 16 cycles.
     - high
     - Only vs2 uses the central phase. The single-word reads are placed as
       a top-priority group-op in lane-phase slots, lanes fold their own
       groups, and the result is a byte-masked element write over the old
       vd in its first central cycle. Not built in this release: the stage
       budget is in the microarchitecture notes, but the lane fold and the
       central-phase reads need the sequencer's central phase, which is not
       built.
     - ``top_scalar_traffic_banks`` (every bank placement of vs2, vs1, v0
       and vd, masked and unmasked, known); ``top_scalar_issue_heavy``
       (known)
   * - 27
     - ``vse8 v1`` to bytes 0 to 15 on ID 1, ``vse8 v2`` to bytes 16 to 31
       on ID 2, then ``vse8 v3`` to bytes 8 to 23 while both await B.
       Whichever ID it takes, the L2 may perform the other ID's write after
       it, so bytes 8 to 15 or 16 to 23 end stale.
     - high
     - A write that overlaps pending writes on exactly one ID takes that ID.
       One that overlaps pending writes on two or more IDs waits for B
       responses until one remains.
     - ``top_store_overlap_ids`` (both earlier writes held by the L2 model);
       ``top_random_order_s4``, ``_s8``; ``axi_random`` and the reference
       model's check of pending writes per ID in every top-level test
   * - 28
     - ``vsoxei64 v8,(a0),v16`` at e64, m1, vl = 3 with byte indices
       {0, 64, 0}. Merging elements 0 and 2 into one beat sends element 2
       before element 1, and elements on free IDs let the L2 perform
       element 1 first.
     - medium
     - An ordered scatter merges only runs of consecutive elements, and
       every write of an ordered scatter goes out on one ID.
     - ``top_scatter_ordered_repeat``, ``top_scatter_ordered_hold``
       (repeated and line-crossing indices, the L2 model reordering across
       IDs); ``models_tlm_same_id``
