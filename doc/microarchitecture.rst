Microarchitecture
=================

Brugge-VPU renames every vector instruction onto 64 physical registers, queues
it by functional-unit class and issues it out of order, one 256-bit element
group at a time. Lanes 0 to 3 see an issued group one cycle apart. All timing
below is in lane-0 time unless a lane is named.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Dispatch and rename
     - ``bv_dispatch``
     - decode and legality, vsetvl family, speculative and committed vtype
       and vl, LMUL splitting, 32-entry ROB, rename table, committed map,
       free list, written flags, status, result and done reports, kill
       recovery
   * - Scheduler
     - ``bv_sched``
     - six 8-entry issue queues, the 64 x 4 group scoreboard, oldest-ready
       selection, group stepping of started micro-ops
   * - Lane sequencer
     - ``bv_lane_seq``
     - bank read and write slots, skew chain, lane-cross stage, mask-result
       packer, central register read and write ports, wakeups
   * - Lane (x4)
     - ``bv_lane``
     - four 64 x 64 register-file banks, operand collector, ``bv_alu``,
       ``bv_muldiv``, ``bv_fpu``, masked writeback
   * - Permute and mask
     - ``bv_perm``
     - scalar moves, mask logic, vcpop, vfirst, vmsbf/sif/sof, reductions
   * - Load unit
     - ``bv_load``
     - address generation, translation requests, reads, byte steering,
       old-destination merges, load-store checks
   * - Store unit
     - ``bv_store``
     - address generation, translation and status, release after
       retirement, write data, B accounting
   * - Translation
     - ``bv_tlb``
     - 32-entry TLB, four walk slots, permission checks, flush
   * - Memory port
     - ``bv_axi``
     - AXI4 master, 64 read IDs, read buffer, 16 write IDs, overlap hold

Data layout
-----------

A vector register is 1024 bits held as four 256-bit groups. Group g holds
register bytes 32g to 32g+31, and lane l holds bytes 8l to 8l+7 of every
group, so the register's byte image equals its memory image at every SEW.
Each lane keeps 64 registers x 4 groups x 64 bits in four banks. Group g of
physical register p sits in bank (p + g) mod 4 at word address p.

Unit interfaces
---------------

Every unit boundary is a valid/ready or valid-only bus of named ports. The
field layouts are in ``rtl/bv_defs.vh`` (``BV_UOP_*`` and ``BV_GOP_*``).

Dispatch pipeline
~~~~~~~~~~~~~~~~~

An instruction is decoded in the cycle it is accepted on ``s_insn``, against
the speculative vtype and vl, and held with its decoded fields in the decode
stage. There it takes its ROB entry and its registers and emits one micro-op
a cycle into an output stage of two registers, which drives ``uop`` to the
scheduler. The instruction port therefore depends only on the decode stage
and on the occupancy of the output stage, never on the scheduler's ready in
the same cycle. A micro-op reaches its queue one cycle after it leaves the
decode stage.

* After a legal vsetvl the port stays closed for one cycle, so that the next
  instruction is decoded against the new vtype.
* An instruction counts as dispatched when its last micro-op leaves the output
  stage. It cannot be reported, or retired, while one of its micro-ops is
  still held there.
* A micro-op held in the output stage is dropped in the cycle of the kill
  broadcast when its ROB bit is set, as the queues drop it at their input.

Broadcasts from dispatch
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``kill``, ``kill_mask[31:0]``
     - One-cycle pulse. Every queue entry, group-op, request and response
       whose ROB index has its bit set in ``kill_mask`` is dropped in that
       cycle. Retired entries never have their bit set.
   * - ``retire_valid``, ``retire_rob``
     - The core retired this ROB entry (one a cycle at most).
   * - ``rob_head``
     - Index of the oldest unreleased ROB entry. The age of an entry is
       ``(rob - rob_head) mod 32``; smaller is older.

Micro-ops
~~~~~~~~~

Dispatch sends one micro-op a cycle to the scheduler (``uop``, valid/ready).
It carries the raw instruction, the ROB index, the class, the operand shape,
SEW, EEW, LMUL, vl, vstart, the micro-op index k, the scalar operand (rs1,
frs1 or the sign- or zero-extended immediate), rs2, frm, vxrm, privilege,
SUM and MXR, and five lists of up to eight physical registers with their
never-written tags:

.. list-table::
   :header-rows: 1

   * - Shape
     - PD / POLD
     - P1
     - P2
     - P3
   * - ``ELEM`` (one per destination register k)
     - register k of vd
     - register k of vs1
     - register k of vs2
     - unused
   * - ``WIDEN`` (vwadd.vv and kin, destination register k)
     - register k of vd
     - register k/2 of vs1
     - register k/2 of vs2
     - unused
   * - ``WIDEN_W`` (vwadd.wv and kin)
     - register k of vd
     - register k/2 of vs1
     - register k of vs2
     - unused
   * - ``NARROW`` (destination register k)
     - register k of vd
     - register k of vs1
     - registers 2k and 2k+1 of vs2
     - unused
   * - ``EXT`` (vzext, vsext, destination register k, factor f)
     - register k of vd
     - unused
     - register k/f of vs2
     - unused
   * - ``MASKGEN`` (compares, vmadc, vmsbc; one micro-op)
     - the mask register
     - every register of vs1
     - every register of vs2
     - unused
   * - ``WHOLE`` (permute class; one micro-op)
     - every register of vd
     - every register of vs1
     - every register of vs2
     - unused
   * - ``MEM`` (loads and stores; one entry)
     - data registers (loads)
     - unused
     - index registers
     - data registers (stores)

``NREG`` counts the registers in the destination or data list and ``NIDX``
those in the index list. PM is v0, and its tag ZM. A tag bit set means the
register has never been written since reset and reads as zero. Dispatch also
pulses ``sbclr`` with each newly allocated physical register, which clears its
four ready bits before any micro-op that reads it reaches the scheduler.

Group stepping and readiness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The integer, multiply-divide and FP queues step each micro-op through its
groups. An entry keeps its next step number, and every cycle each queue sends
to the sequencer the oldest entry whose next step has every source group
ready, so a micro-op waiting for one group never blocks another. The steps of
each shape are:

* ``ELEM``, ``WIDEN``, ``WIDEN_W``, ``EXT``: steps 0 to 3, step g writes
  destination group g. Step g reads vs1, vs2 and the old destination at the
  group that feeds destination group g (for ``WIDEN``, group 2(k mod 2) + g/2
  of the narrower source), and the v0 word holding the mask bits of its
  elements. Fractional LMUL still takes four steps, so every group of the
  fresh destination is written.
* ``NARROW``: steps 0 to 7, step s reads group s mod 4 of vs2 register s/4 of
  the pair, reads vs1 (always the first register of its list) at group s/2,
  and writes destination group s/2 on odd steps.
* ``MASKGEN``: steps 0 to 4n-1 for n source registers, step s reads group
  s mod 4 of source register s/4. The packer writes destination groups as
  they complete and copies the old value into every group no step touches.
  Only the oldest ``MASKGEN`` entry of a queue may start, so two packers'
  worth of state is never needed in one class.

A group-op carries, for this step, the registers and groups to read (``P1``,
``G1``, ``P2``, ``G2``, ``POLD`` at ``GD``, ``PM``), the destination and its
group, read enables, ``FIRST``, ``LAST`` and the step number. The sequencer
accepts group-ops per class with valid/ready.

Each queue keeps an age matrix set at insertion, and insertion order is
program order, so no queue compares ROB indices. The load, store and permute
queues send whole entries. A load entry is eligible only when it is the oldest
entry in its queue and every group of its index, v0 and old-destination
registers is ready. A store entry is eligible only when it is the oldest in
its queue and every group of its index, v0 and data registers is ready. A permute entry is
eligible when every group of its sources is ready. The scheduler exports the
ROB index of the oldest store still in its queue (``stq_valid``,
``stq_rob``), which the load unit treats as a store of unknown hull.

Scoreboard and wakeups
~~~~~~~~~~~~~~~~~~~~~~

The scoreboard has one ready bit per physical register and group. The
sequencer announces every group write on ``wake`` (one port per bank, so four
a cycle at most) two cycles before the write (``BV_WAKE_LEAD``). A consumer
selected in the cycle after the announcement is issued by the sequencer one
cycle later, reads the bank in the cycle after the write and starts its
functional unit two cycles after the write.

No queue entry reads the scoreboard after it is written. Each entry holds
four ready bits for every source register it can name, in 33 slots: the P1,
P2, old-destination and P3 lists and v0. A queue keeps only the slots its
kind reads (the stepping queues P1, P2, the first old destination and v0,
the load queue P2, the old destinations and v0, the store queue P2, P3 and
v0, the permute queue P1, P2, the old destinations and v0).

* When an entry is written, each slot takes its four bits from the
  next-state scoreboard: the current bits with this cycle's four wakes set
  and this cycle's ``sbclr`` applied. A wake in the entry-write cycle is
  therefore never lost.
* Afterwards each wake port compares its 6-bit register and 2-bit group with
  every slot and sets the matching bit. Bits are never cleared, because a
  register is not allocated again while an entry that reads it is held.
* A stepping entry is ready when the bits of the groups its next step reads
  are set. A whole entry is ready when every group of every slot it needs is
  set.

The queue hands the sequencer only group-ops whose groups are ready, so no
ready state crosses to the sequencer. A checker bound into every queue
(``dv/sched/bv_sched_ready_chk.sv``) asserts in every cycle that no valid
entry holds a clear bit for a group that the scoreboard holds set.

Central register ports
~~~~~~~~~~~~~~~~~~~~~~

The load, store and permute units read whole groups through the sequencer
(``rd``: preg, group, zero tag, valid/ready). The data returns in request
order on a valid-only response a fixed number of cycles later, and the
requester must take it. The load and permute units write through the
sequencer (``wr``: preg, group, 256 data bits, 32 byte strobes, ``final``,
valid/ready). The ready is the grant of a write slot. A write with ``final``
set is the last write of that group, and the sequencer then announces it to
the scoreboard. Each group of a fresh register is announced exactly once.

Completion events
~~~~~~~~~~~~~~~~~

Each micro-op reports reads-done once (``rdone``) when its last source read
has happened in every lane, and done once (``done``, with fflags and vxsat of
its active elements) when its last write has happened in every lane. The
sequencer has one pair of event ports per lane class, and the load, store and
permute units one pair each. Dispatch counts the micro-ops of each
instruction. The load and store units send one status report per instruction
(trap or trap-free, cause, tval, vstart and, for fault-only-first, the new vl)
once every request has been translated or the first fault is known. A store
is done when its last write has its B response. The ROB registers every
completion and status event once as it arrives, so an event counts in the
cycle after it is sent.

Translation requests
~~~~~~~~~~~~~~~~~~~~

The load and store units each have a lookup port on the TLB (VPN, privilege,
SUM, MXR, valid/ready). The answer comes one cycle after acceptance:
``HIT`` with PPN and page size, ``FAULT`` with the access-fault flag (page
fault otherwise), or ``MISS``. A miss has started a walk or joined one for the
same page. The requester retries after the next ``walk_done`` pulse. A walk
that ends in a fault is answered ``FAULT`` to the next lookup of that page
from the same port, after which it is forgotten. Walks are never dropped.

Memory port requests
~~~~~~~~~~~~~~~~~~~~

The load unit sends reads of one 32-byte beat or of a whole 64-byte line
(``rd``: address, ``two``, ROB index, valid/ready) and takes the returned
beats in request order (valid/ready). Beats of killed requests are dropped by
the memory port. The store unit sends single-beat writes (address, 32 data
bytes, strobes, tag, valid/ready) and gets one ``wr_done`` pulse with the tag
for each B response. The memory port holds a write while an earlier write to
the same line waits for its B response.

Load-store ordering
~~~~~~~~~~~~~~~~~~~

Before a read of line L for load r leaves, the load unit asks the store unit
(``ldchk_line``, ``ldchk_rob``), which answers ``ldchk_block`` in the same
cycle when an older store has an unknown hull or a hull that contains L. Before
a write of line L for store s leaves, the store unit asks the load unit
(``stchk``), which answers ``stchk_block`` when an older load whose hull
contains L still has a read of it to send or a beat of it to hand over. A
load's hull grows as its lines are translated.

Micro-op fields
~~~~~~~~~~~~~~~

Dispatch fills the micro-op fields as follows:

* ``EEW`` is the destination element width: the data EEW for memory
  instructions and 2 x SEW for widening ones.
* ``LMUL`` is the vtype LMUL for arithmetic and the data EMUL for memory
  (nf + 1 for whole-register accesses, 1 for mask accesses).
* ``VL`` is the speculative vl, also for memory instructions. The load and
  store units derive the effective length of mask and whole-register accesses
  themselves. For vmv<nr>r it carries NREG x VLEN / SEW.
* ``NREG`` is 1 for an arithmetic micro-op that writes a register, 0 for a
  scalar result, and the data register count for memory.
* Unused list entries and their tags are zero. ``PM`` is the mapping of v0
  before the instruction renames anything.

Lane timing
-----------

The sequencer takes group-ops into a two-entry stage per class, whose ready
depends only on its occupancy, and places each one a cycle after the
handshake. A group-op issued (placed) at t reads its bank at t+1 and starts
its functional unit at t+2, or up to three cycles later when the sequencer staggers a stream to
avoid a bank conflict. The operand collector holds early operands for that
time. The ALU writes one cycle after its start, the multiplier three and the
FMA five, each up to two cycles later when the write port of the bank is
taken. Masked and lane-crossing group-ops pass through the lane-cross stage
and take four more cycles. Wakeups are announced two cycles ahead of every
write.

.. list-table::
   :header-rows: 1

   * - Access
     - Timing in lane 0
   * - central read
     - accepted at t, bank read at t+1, 256-bit data returned at t+6
   * - central write
     - granted at t, written at t+3, wakeup at t+1 when ``final`` is set
   * - narrowing and mask-producing results
     - written four cycles after the functional-unit result

A central read is never placed in the cycle in which its word is written,
because the bank returns the old word there. A refused central read keeps new
group-op reads off its bank until it is taken, so a steady stream cannot
starve it. No group-op starts more than nine cycles after placement, and the
eight start slots per class rely on that.

Narrowing group-ops write half of destination group s/2 on every step (lanes
2h and 2h+1), and only the odd step announces the group. The mask-result
packer derives its destination groups from the step number, and the v0 word
of a group-op follows from its element index. A kill drops every write of a
killed group-op that has not yet reached a bank. A killed group-op still
starts its functional unit, because lanes have no kill input.

Register life
-------------

After reset architectural register i maps to physical register i, and
physical registers 32 to 63 are free. Position j of an entry's register list
names the physical register allocated for vd + j together with the mapping it
replaced. Retirement is in program order for every architectural register, so
the replaced register is always the committed one. Each allocation takes one
free register a cycle.

Release is decided per register. Every ROB entry keeps a 64-bit read set, the
physical registers its micro-ops read: the P1, P2 and P3 lists up to their
counts, the old destinations and v0 when the instruction is masked. Dispatch
records the registers of a micro-op in the cycle after it leaves the decode
stage, which is before the instruction can be reported, so before it can
retire. A set is cleared in the cycle after its entry becomes reads-done, is
killed or is released, and at once when the entry is taken again. An old
register is released once

* the instruction that replaced it has retired (the register is awaiting
  release),
* no read set holds it, and
* its own writer is done, so its four groups are written.

Only the replacer and older instructions can read an old register, so a long
gather holds the registers it reads and its own destinations, and never those
of independent instructions ahead of it or behind it. Two things keep release
later than the rule alone: the clear of a read set is registered, and the
writer counts as done only once the whole writing instruction is done.

Status reports are withheld while the entries reported but not released would
exceed 24, or the registers awaiting release plus the old registers of the
reported but unretired instructions would exceed 24, both counted with the
instruction about to be reported.

Kill recovery
~~~~~~~~~~~~~

A retirement and a kill in the same cycle are taken in that order: the
retiring entry is not in the kill mask, and its mappings enter the committed
map at the end of the kill cycle. Recovery takes the cycle after the kill. In
that cycle the rename table, its written flags and the speculative vtype and
vl are loaded from the next-state committed values, and the free list is
rebuilt as the complement of the next-state committed map and awaiting set.
A release or retirement in the kill cycle or in the recovery cycle is
therefore kept. The instruction port is ready again two cycles after the kill
(``top_perf_kill``).

Permute unit
------------

The permute unit takes one micro-op at a time. It reads its sources through
the central read port, computes, and writes every group of the destination
once, merged with the old value. Reductions fold in the permute unit from
groups read through that port, one tree per SEW, instead of folding in the
lanes. This keeps the lane slots free and meets the latency target for
unmasked reductions at LMUL = 1.

Memory units
------------

The TLB compares a lookup in its acceptance cycle and answers from a register
one cycle later. A walker answer is registered once before it is installed,
so ``walk_done`` comes two cycles after the answer, together with the entry.
An install drops any entry that overlaps the new page. Replacement takes an
invalid entry first, then a round-robin pointer. A walk that ends in a fault
is told only to a port whose request attributes match those of the walk, and
a slot that holds a fault can be reused when no slot is free.

An M-mode lookup is answered as an identity hit and never walks or installs.

The load unit holds two loads, one issuing and one finishing its writes. It
takes the next load once the previous one has sent every read and reported its
status, and it answers the store check for both. A load's line range grows as
each line is translated and blocks younger stores until its last beat has been
taken.
Each load runs through setup, v0 reads and the run. Lines are looked up in
order with a window of four, so walks for later pages
run ahead, and reads leave only from the oldest translated line. Each
destination group is written once with full strobes, merging memory bytes
with the old value kept in a 64 x 256 buffer. The store unit translates one
store at a time, keeps the physical page of every request, and sends writes
in program order after retirement.

The memory port gives each read a free ID, which is also its read-buffer
slot. A write waits only while an earlier write to the same 32-byte beat
awaits its B response. Beats leave in request order. A killed read keeps its ID until its last
beat has arrived and the delivery order has passed it.
