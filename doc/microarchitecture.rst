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
       packer, central register read and write ports, wakeups, divider
       write-back, reads-done and done per micro-op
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
     - ``bv_store``, ``bv_store_decode``, ``bv_store_scan``,
       ``bv_store_lines``, ``bv_store_element``, ``bv_store_back``,
       ``bv_store_data``, ``bv_store_scatter``, ``bv_store_drain``
     - address generation, translation and status, release after
       retirement, write data, write queue and line pairing, B accounting,
       element-mode request RAM
   * - Translation
     - ``bv_tlb``
     - 32-entry TLB, four walk slots, permission checks, flush
   * - Memory port
     - ``bv_axi``
     - AXI4 master, 64 read IDs, read buffer, 16 write IDs, line writes,
       overlap hold

``bv_vpu`` holds dispatch, the scheduler, the sequencer, the lanes, the
permute unit and the memory subsystem ``bv_mem``. The memory subsystem holds
the load unit, the store unit, the TLB and the memory port with the nets
between them, and passes the ROB broadcasts, the central register ports, the
completion events, the walker and flush ports and the AXI4 master through.

Shared blocks
-------------

* ``bv_arb_oldest`` grants the one requester whose ROB index is oldest, as
  (index - head) mod 32, the lowest position among equals, and gives its
  position.
* ``bv_skid`` is a two-entry valid/ready slice that passes one item a cycle,
  holds its output steady while stalled, and is empty after reset.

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
stage (``bv_dispatch_decode``). There it takes its ROB entry and its registers and emits one micro-op
a cycle into an output stage of two registers, which drives ``uop`` to the
scheduler. The instruction port therefore depends only on the decode stage
and on the occupancy of the output stage, never on the scheduler's ready in
the same cycle. A micro-op reaches its queue one cycle after it leaves the
decode stage.

* A legal vsetvl sets the speculative vtype and vl in the cycle it is
  accepted, from the operands on the port, and keeps them for its ROB entry
  and its m_result. The next instruction can be accepted in the following
  cycle and is decoded against them (``dispatch_rate_vsetvl``, one
  instruction a cycle with a vsetvli every third instruction).
* After a fault-only-first load the port stays closed until the load's status
  has been transferred to the core. A trimmed vl from that status becomes the
  speculative vl in the same cycle, and the ROB entry keeps it as the vl to
  commit at retirement, so the core and the unit change vl together.
* A load, and a slide, gather, vcompress or viota at LMUL above 1, takes one
  register of its destination group a cycle ahead of its single micro-op and
  the last one with it. It keeps the mappings of v0 and of its index or vs2
  registers from before its first allocation, because the destination group
  may overlap them (vslidedown may overlap vs2).
* An instruction counts as dispatched when its last micro-op leaves the output
  stage. It cannot be reported, or retired, while one of its micro-ops is
  still held there.
* The output stage registers the kill broadcast and its mask and, in the next
  cycle, marks every micro-op it holds whose ROB bit is set. A marked
  micro-op is dropped from the cycle after. Until then it can still be sent,
  and the scheduler catches it by the same rule.

Synthesized alone (``make synth_unit UNIT=bv_dispatch``), dispatch with its
ROB and rename table is 65,210 cells and meets 2.5 ns with 64 ps to spare.

Broadcasts from dispatch
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``kill``, ``kill_mask[31:0]``
     - One-cycle pulse. Retired entries never have their bit set. Each unit
       applies it as described under kill recovery.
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
pulses ``sbclr`` from a register in the cycle after each allocation, which
clears the four ready bits of the new physical register before any micro-op
that reads it reaches the scheduler. An allocation in a kill cycle sends no
clear, because recovery frees the register again.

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
  The last step, which makes those copies, waits until every group of the
  old destination is ready.
  Only the oldest ``MASKGEN`` entry of a queue may start, so two packers'
  worth of state is never needed in one class.

A group-op carries, for this step, the registers and groups to read (``P1``,
``G1``, ``P2``, ``G2``, ``POLD`` at ``GD``, ``PM``), the destination and its
group, read enables, ``FIRST``, ``LAST`` and the step number. The sequencer
accepts group-ops per class with valid/ready.

Each queue keeps an age matrix set at insertion, and insertion order is
program order, so no queue compares ROB indices. The scheduler registers the
kill broadcast and its mask, and in the next cycle the queues free every
entry whose ROB bit is set. A micro-op that arrives in that cycle is checked
as it is written and written as a free entry if its bit is set. Selection and
readiness never read the kill, so a killed entry can still be sent in the
broadcast cycle and the one after it. Synthesized alone (``make synth_unit
UNIT=bv_sched``), the scheduler is 128,874 cells and meets 2.5 ns with 297 ps
to spare. The load, store and permute
queues send whole entries. A load entry is eligible only when it is the oldest
entry in its queue and every group of its index, v0 and old-destination
registers is ready. A store entry is eligible only when it is the oldest in
its queue and every group of its index, v0 and data registers is ready. A permute entry is
eligible when every group of its sources is ready. The scheduler exports the
ROB index of the oldest store still in its queue (``stq_valid``,
``stq_rob``), which the load unit treats as a store of unknown hull.

Read-ahead descriptors
~~~~~~~~~~~~~~~~~~~~~~

Each stepping queue also shows the sequencer, on ``ahead`` (valid only, one
port per lane class), the oldest ``ELEM`` micro-op of the queue that has sent
no group-op yet. The sequencer uses it to read the operands that are not
chained into the collector while the micro-op waits for its producer, or
while the micro-op ahead of it runs. The descriptor names the micro-op by ROB
index and micro-op index and gives register 0 of its vs1, vs2 and
old-destination lists, which are the registers an ``ELEM`` micro-op reads,
with their never-written tags. An operand's ready bit is set when the
micro-op reads it and all four group bits of its slot are set in the queue
entry.

.. list-table::
   :header-rows: 1

   * - Field (``BV_AHD_*``)
     - Meaning
   * - ``ROB``, ``IDX``
     - ROB index and micro-op index k
   * - ``P1``, ``Z1``, ``R1``
     - vs1 register, never-written tag, read and every group ready
   * - ``P2``, ``Z2``, ``R2``
     - vs2 register, never-written tag, read and every group ready
   * - ``POLD``, ``ZOLD``, ``ROLD``
     - old destination (accumulator), never-written tag, every group ready

The descriptor is a register loaded from registered queue state only (the
valid and killed bits, step numbers, ready bits and the age matrix), so it
adds nothing to the selection path and shows the queue as it stood a cycle
earlier. Two things follow:

* A micro-op whose step 0 is sent in cycle t is still shown in t+1. A
  descriptor is a hint. The group-ops still come on ``gop`` with every
  field, and the sequencer matches them to what it read ahead by ROB index
  and micro-op index.
* An entry hit by a kill broadcast in cycle K is freed at the end of K+1 and
  is not shown from K+2 on, the cycle from which its group-ops also stop.

An operand shown ready has been written. Its ready bits set in the cycle of
the wake, which comes ``BV_WAKE_LEAD`` (two) cycles ahead of the write, and
the descriptor register adds a cycle, so a group is shown ready in the cycle
of its write at the earliest (lane-0 time). A read placed from the descriptor
therefore lands after the write in every lane. A wake in the entry-write
cycle goes into the entry's bits with the fill, so it gives the same timing.
In the sequencer the four wake ports are driven from the write reservations
at offset ``BV_WAKE_LEAD``, and every write enters the reservations three or
more cycles ahead, as ``dv/lane_seq/bv_lane_seq_chk.sv`` asserts. That covers
the lane classes (at placement), the central load and permute writes and the
held divider results (at the grant of the central write slot, three cycles
ahead of the write), so no ready bit needs to wait longer. A write moved
after its reservation, such as a lane result held in the write register, must
move its wake with it, or both the descriptor and the chained consumer read
too early.

Three checkers cover the descriptor:

* ``dv/sched/bv_sched_ahead_chk.sv``, bound into every queue, works the
  descriptor out again from the previous cycle's state (valid, not killed,
  ``ELEM``, at step 0, the oldest such, ready bits from the entry) and
  compares every field.
* ``dv/sched/bv_sched_chk.sv`` asserts that no shown micro-op has its kill
  applied, and that the scoreboard held all four groups of every operand
  shown ready in the cycle before, that is, the wakes came two or more
  cycles earlier.
* ``dv/sched/bv_sched_ahead_write_chk.sv``, bound at the top level, fails
  when a lane writes a register after a descriptor showed it ready and
  before it is allocated again, comparing in lane-0 time. A write within 16
  cycles of a kill is counted apart, because a killed group-op can still
  write a register that has been allocated again.

The unit testbench also models the descriptor from its own queue model in
every ``dv/sched`` test. ``sched_ahead_fill`` completes an operand's register
with a wake in the entry-write cycle, for every lane class, operand and
group, and requires the operand shown ready exactly two cycles after the
entry write. ``sched_ahead_kill_1`` and ``sched_ahead_kill_2`` run mostly
``ELEM`` traffic in all three classes with a kill about every 15 or 40 cycles.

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

The queue hands the sequencer only group-ops whose groups are ready. The
only ready state that crosses to the sequencer is the descriptor's operand
bits, whose timing is set out above. A checker bound into every queue
(``dv/sched/bv_sched_ready_chk.sv``) asserts in every cycle that no valid
entry holds a clear bit for a group that the scoreboard holds set.

Central register ports
~~~~~~~~~~~~~~~~~~~~~~

The load, store and permute units read whole groups through the sequencer
(``rd``: preg, group, zero tag, valid/ready). The data returns in request
order on a valid-only response a fixed number of cycles later, and the
requester must take it. The load and store ports answer six cycles after the
grant from a register. The permute port answers five cycles after the grant,
straight from the lane words, because the permute unit registers its
reduction operands itself.

The permute port can also read a whole register (``whole`` set, group 0).
The four groups of a register sit in four different banks, so the port takes
all four banks in one cycle and answers with groups 1 to 3 on ``upper``
beside group 0. A whole read is granted only when all four banks are free in
the next cycle, and a refused whole read holds all four against new
group-ops, as a refused single read holds its one bank.

The load and permute units write through the sequencer (``wr``: preg, group,
256 data bits, 32 byte strobes, ``final``, valid/ready). The ready is the grant of a write slot. A write with ``final``
set is the last write of that group, and the sequencer then announces it to
the scoreboard. Each group of a fresh register is announced exactly once.

The permute write port has two more options:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``old``, ``old_preg``
     - The bytes outside the strobes are taken from the same group of
       ``old_preg`` instead of being left as they were. Each lane reads the
       old word one cycle before its write, so the grant also needs the old
       word's bank free for a read two cycles ahead, and a refusal holds that
       bank against new group-ops as a refused read does.
   * - ``late``
     - The data and strobes come one cycle after the grant instead of with
       it. The unit must not ask for another write in that cycle.

When two central requests want the same bank, the permute port's read is
served first, then the load port's and then the store port's. A load write
still goes before a permute write to the same bank.

Completion events
~~~~~~~~~~~~~~~~~

Each micro-op reports reads-done once (``rdone``) when its last source read
has happened in every lane, and done once (``done``, with fflags and vxsat of
its active elements) when its last write has happened in every lane. A
central write reaches lane 3 six cycles after its grant, so the load and
permute units hold their done reports for six cycles after their engines
have seen the last grant. The
sequencer has one pair of event ports per lane class, and the load, store and
permute units one pair each. Dispatch counts the micro-ops of each
instruction. The load and store units send one status report per instruction
(trap or trap-free, cause, tval, vstart and, for fault-only-first, the new vl)
once every request has been translated or the first fault is known. A store
is done when its last write has its B response.

The sequencer gathers fflags and vxsat per ROB index and class from the
aligned lane returns, which come no later than three cycles after the
micro-op's last write in lane-0 time, a cycle before its done report. A done report carries what was gathered before
its cycle and clears it. Flags that arrive in that same cycle belong to a
later micro-op of the instruction and are kept for its report, because a
clear that took them lost a vxsat in ``top_random_s5`` once the ROB's events
were delayed by a cycle. No flag of an instruction may arrive from the cycle
of its last done report on (asserted in every top-level test).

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
the memory port. The store unit sends writes of one beat (address, 32 data
bytes, strobes, tag, valid/ready). ``two`` on a beat at an even beat address
marks a line write, whose second beat is the next write taken. The store unit
gets one ``wr_done`` pulse with the tag and ``two`` for each B response.
``ordered`` marks the writes of an ordered indexed store, which keep one write
ID while any of them awaits its B response.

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
  scalar result, and the data register count for memory (fields x EMUL
  registers for segment accesses, field f in registers f x EMUL upward).
* For indexed loads, ``SEW`` gives the data EEW and the width field the index
  EEW, ``LMUL`` is the data EMUL, and ``P2`` lists the ``NIDX`` index
  registers with their tags in ``Z2``. ``RS2`` carries the stride of strided
  accesses.
* Unused list entries and their tags are zero. ``PM`` is the mapping of v0
  before the instruction renames anything.

Lane timing
-----------

The sequencer takes group-ops into a two-entry stage per class, whose ready
depends only on its occupancy, and places each one a cycle after the
handshake. A group-op placed at t reads its banks at t+1 and starts its
functional unit at t+2. The ALU writes one cycle after its start, the
multiplier three and the FMA five. Masked and lane-crossing group-ops read
their routed operands four cycles earlier and start four cycles later.
Wakeups are announced two cycles ahead of every write.

.. list-table::
   :header-rows: 1

   * - Module
     - Part of the sequencer
   * - ``bv_seq_stage``
     - the two-entry input stage of each class and the choice of its reads
       ahead
   * - ``bv_seq_collect``
     - the collector buffers, their reads ahead from the descriptors and the
       match of staged group-ops against them
   * - ``bv_seq_pattern``
     - the fixed pattern of one group-op, worked out at the handshake, per
       class
   * - ``bv_seq_pattern_hold``
     - the pattern held beside the staged group-op, its slot masks shifted by
       the reads ahead, and the fits of its start forms
   * - ``bv_seq_place``
     - the patterns of the three classes, their form tests and the slots of
       the taken forms
   * - ``bv_seq_central``
     - the bank slots of the central read and write ports and of held divider
       results
   * - ``bv_seq_resv``
     - the reservations of bank reads and writes, unit starts and routed
       operands over the horizon
   * - ``bv_seq_start``
     - the start slots of each class and the tracking of each start to its
       aligned results
   * - ``bv_seq_events``
     - the latest start of each class, completion tracking and the flags
       gathered per ROB index
   * - ``bv_seq_track``
     - reads-done and done of each micro-op, per class
   * - ``bv_seq_dividers``, ``bv_seq_div``
     - write-back of the held divider results
   * - ``bv_seq_xlane``
     - the lane-cross stage and the mask-result packer
   * - ``bv_seq_chain``
     - the skew chain that delays each lane-0 command by one cycle per lane

Placement
~~~~~~~~~

Placement is a test of fixed patterns, not a search. The pattern of a
group-op is worked out from its fields alone, in the handshake cycle, and held
in the stage beside the group-op: which banks it reads and in which cycle,
which bank its result writes and when, and its start cycle. It is held as one
bit per reservation slot (slot masks), so placement reads only registers.
Group g of register p sits in bank (p + g) mod 4, so an operand read at offset
a has the bank phase (p - a) mod 4, and that phase stays the same along a
stream of group-ops placed one a cycle. We give every operand of a group-op
its own phase by reading the later ones one or two cycles early and holding
them in the collector (``hold1`` to ``hold3``). A stream then never collides
with itself.

An operand that is not being chained (no write to its word is due in the
cycle after the handshake) can also be read one cycle earlier still, in the
cycle between the handshake and placement, into the collector. The choice is
made at the handshake:

* a group-op with a chained operand reads ahead as many of its other operands
  as keep all phases distinct, so only the chained operand reads at W+1 and a
  group still starts at W+2;
* any other group-op reads ahead only as many as it needs for distinct phases;
* a class reads ahead only while its starts are at most three cycles behind
  placement, and takes its whole set of reads ahead or none.

The pattern of every possible set of reads ahead is worked out in parallel
with the plain one, and the set chosen late in the handshake cycle only
selects among them. Reads ahead leave the later slots of a group-op a cycle or
two earlier. If the group-op then waits until the collector can no longer
hold its operands, it reads every operand after placement again, and the stage
switches to the plain pattern a cycle ahead.

A group-op is seen one cycle before placement, so these reads can be at most
one cycle ahead of the others. The collector buffers below take the operands
that are not chained much earlier.

Each class tests its pattern in 27 forms: started now or up to two cycles
later, with the lane-local reads as patterned or up to two cycles earlier,
and the unit write at its latency or one or two cycles late (the lane keeps
results two cycles). Every form is a fixed shift of the held slot masks, so
each mask is tested once against each shift of the registered reservations,
and a form takes the results of its own shifts. A form fits when none of its
read, write, lane-cross and start slots is reserved in the registered state
and none of its reads or writes falls in the same slot as the pattern of a
class ahead of it. The
integer class goes first, then multiply, then FP. The integer class takes
its first fitting form, and the later classes test against that form. The FP
class tests against every fitting form of the multiply class. The slots of
every pair of forms of two classes are compared from the staged masks at the
start of the cycle, so an earlier class's fitting forms only select those
clash bits. The masks are staged already shifted by the reads ahead. A group-op that
fits no form tries again next cycle, when every bank has rotated by one. No
class's choice feeds another class's tests beyond that one step. A group-op
killed in the stage is dropped after the tests, so it can keep a later class
off its slots for that cycle.

The reservations cover 22 cycles, the longest pattern of the FP class through
the lane-cross stage. A start more than nine cycles after placement is never
taken, because the eight start slots per class rely on it. Results through
the lane-cross stage (narrowing and mask-producing group-ops) start in the
order of placement within their class, so the mask packer sees steps in
order. Such a group-op whose start would come before the latest start of its
class takes a later form, or waits in the stage until one fits.

Reads-done and done are tracked per micro-op. The stepping queue interleaves
the group-ops of its micro-ops, and they can start out of order, so the
tracker of each class keeps the latest read and write of every micro-op
whose first group-op has been placed and whose last has not, keyed by ROB
index and micro-op index (one open entry per queue entry). A cycle after the
last group-op of a micro-op is placed, one of eight report entries records
when the micro-op's last read and its last write reach lane 3, and the
reports go out in those cycles. Because of that cycle, a last group-op is
placed only while its class has two free report entries. Each class reports
one reads-done and one done a cycle, so a report that falls in a cycle taken
by another report of its class waits one cycle for each such report. The two
reports of a micro-op go out in either order, and its report entry is freed
once both have gone out. Done does not wait for reads-done, because a
narrowing or mask-producing group-op reads the old destination word one
cycle before each write, so a reads-done that lost its cycle would hold the
done (``lane_seq_done_unordered``).

.. list-table::
   :header-rows: 1

   * - Access
     - Timing in lane 0
   * - central read
     - accepted at t, bank read at t+1, 256-bit data returned at t+6
   * - central write
     - granted at t, written at t+3, wakeup at t+1 when ``final`` is set
   * - held divider result
     - granted at t, written at t+3, wakeup at t+1
   * - narrowing and mask-producing results
     - written four cycles after the functional-unit result
   * - reads-done
     - four cycles after the micro-op's last bank read in lane 0
   * - done
     - four cycles after the micro-op's last write in lane 0 time (one cycle
       after lane 3 writes)

Placement reads only registered state. A central port keeps clear of the
banks that the group-ops in the stage might take next cycle: the read bank of
every operand (any bank for a masked or lane-crossing group-op), and the write
bank of an integer result, the only result written three cycles after
placement. A refused central request holds its bank against new group-ops from
the next cycle (reads at every offset, writes three cycles ahead), and while
the hold lasts the port ignores the stage for that bank, so neither side can
starve the other. A central read is never placed in the cycle in which its
word is written, because the bank returns the old word there.

The load port reads its index, mask and old-destination groups back to back,
each in the bank after the last, while a group-op reserves reads up to eight
cycles ahead. While the load port asks, placement therefore also keeps one
bank phase clear at every offset (bank b + o at offset o). The phase starts
with the first request, holding its bank one cycle after the read it asked
for, and advances one bank a cycle. A load read finds its bank in that phase
within three cycles, and a group-op stream that meets the phase waits until
its own free bank matches it, after which both run at full rate.

Narrowing group-ops write half of destination group s/2 on every step (lanes
2h and 2h+1), and only the odd step announces the group. The mask-result
packer derives its destination groups from the step number, and the v0 word
of a group-op follows from its element index.

The sequencer registers the ROB's kill pulse and mask at its boundary and
uses its copy only to set killed bits, ``BV_KILL_APPLY_CYCLES`` (2) cycles
after the core's kill. The bits sit in both entries of each class stage, in
the start slots, in the reservation entries of unit and held divider writes,
in the skew chain to lanes 1 to 3, in the result and flag pipelines, in the
divider write-back and in the open and report entries of completion
tracking. An entry that is written in that cycle is checked against the
registered mask as it is written, so a group-op placed in that cycle carries
its killed bit into its start slot, its writes and its tracking entry. From
the next cycle every placement, start, write enable, wakeup and report reads
only the killed bits.

A killed micro-op can therefore still be placed, start, write, wake a
register or report in the cycle of the ROB's kill and in the cycle after.
Its writes land in registers that recovery frees, and those cool for seven
cycles before reuse. Its flags are cleared with the flags of its ROB index
when the bits are set, and the result pipelines drop its starts in the same
cycle, so nothing of it reaches the index's next owner. Lanes 1 to 3 still
start a group-op that lane 0 started, because lanes have no kill input.

Collector buffers
~~~~~~~~~~~~~~~~~

Each lane holds two buffers of four 64-bit entries per lane class, so a class
can keep two operands of a micro-op whole. The sequencer keeps the state of
every entry: free, filled, used by the staged group-op, or held until two
cycles before that group-op's start. A filled entry is tagged with the ROB
index, micro-op index, operand (vs1, vs2 or old destination), register and
group.

* The descriptor of each class is registered once more in the sequencer. Its
  first ready operand among vs2 and vs1 goes to buffer 0 and the old
  destination, or else vs1, to buffer 1. An operand with its never-written tag
  set is not read.
* A buffer takes a descriptor's register whole and reads its four groups one
  at a time into whichever entry is free, in any group order. It keeps the
  groups still to read after the descriptor has moved on, so the next micro-op
  reads its operands while the current one starts its groups. The groups are
  dropped when the micro-op's last group-op is placed, when its group-op for
  that group is taken, or when it is killed.
* A buffer reads at most one group a cycle, at offset 1, in a bank that no
  reservation, central request or read ahead of the input stage holds. The FP
  class goes first. Placement in the same cycle wins the bank, and the read
  then tries again in a later cycle.
* A read placed in cycle t fills its entry from t+3. A staged group-op takes
  an operand from a filled entry whose read was placed before its handshake
  cycle, and its earliest start is three cycles after the handshake. The
  operand then reads no bank, and its select names the buffer and entry.
* An entry taken by a group-op is freed two cycles before the start, because a
  read placed then fills the entry only after the start.
* A killed micro-op's entries and groups still to read are dropped from the
  killed bits. A descriptor with a ROB index killed in the last eight cycles
  claims nothing, so a stale descriptor never fills an entry that the index's
  next owner could match.

The chained operand is read at W+1 as before. With the other operands
buffered, its group-op reads one bank and starts at W+2 whatever the bank
phases of its registers, as long as its buffer reads found free banks in time
(``lane_seq_chain_phases``, in which the loaded data arrives eight cycles after
the micro-ops, as a memory answer does).

Chaining budget
~~~~~~~~~~~~~~~

The chaining kernel is vle64.v, vfmacc.vv and vse64.v at e64 and LMUL 4, with
a memory that answers in order 20 cycles after each request. The FMA micro-op
k reads the loaded register Lk as vs1 (chained), Ak as vs2 and the old
accumulator Ck, and writes Dk. In cycle T of lane 0 we call bank
(T + k) mod 4 phase k. Phase 0 is the central phase, so the load writes and
the store reads there, and the lane classes use phases 1 to 3. Lane l runs
the same timeline l cycles later, with its central bank (T - l) mod 4.

The streams of the kernel take these slots in every lane:

* The load writes one group a cycle in the central phase. Group g of Lk sits
  in bank (Lk + g) mod 4, so once its first group is aligned the other three
  follow in the next three cycles. The first group of the next register waits
  (L(k+1) - Lk) mod 4 cycles for its bank.
* The FMA group g of micro-op k is placed in the write cycle W, reads Lk
  group g at W+1 in bank W mod 4, which is phase 3 then, and starts at W+2.
  Nothing else reads in phase 3.
* Each micro-op reads Ak and Ck ahead into the collector, Ak in phase 1 and Ck
  in phase 2, one group each per cycle. The phase k bank walks through all
  four banks in four cycles, and the collector takes the groups in any order,
  so both registers are read in four cycles whatever their banks. Micro-op 0
  reads them while it waits for memory, and micro-op k+1 in the four cycles
  in which micro-op k starts its groups.
* The FMA result is written at start+5. When that bank is central, which
  happens for every group of the micro-op when (Dk - Lk) mod 4 is 3, the lane
  holds the result one cycle in its write register and writes it in phase 3.
* The store reads Dk in the central phase once each group is written, in the
  order in which the banks come round.

The timeline below is for L0 = p32, L1 = p36, A1 = p45, C1 = p54, D0 = p35
and D1 = p39, starting at the first load write. Entries are register, group
and bank. The FMA results are held a cycle because Dk is three banks past Lk,
as in the case that the design review found.

=== ======= ======== ======== ======== ======== ======== ======== ======== ========
T   central load     chained  vs2      old vd   FMA      FMA      store    entries
    bank    write    read     ahead    ahead    start    write    read     vs2, vd
=== ======= ======== ======== ======== ======== ======== ======== ======== ========
0   0       L0.0 b0                                                        4, 4
1   1       L0.1 b1  L0.0 b0                                               4, 4
2   2       L0.2 b2  L0.1 b1  A1.2 b3  C1.2 b0  op0.0                      4, 4
3   3       L0.3 b3  L0.2 b2  A1.3 b0  C1.3 b1  op0.1                      4, 4
4   0       L1.0 b0  L0.3 b3  A1.0 b1  C1.0 b2  op0.2                      4, 4
5   1       L1.1 b1  L1.0 b0  A1.1 b2  C1.1 b3  op0.3                      4, 4
6   2       L1.2 b2  L1.1 b1  A2.2 b3  C2.2 b0  op1.0                      4, 4
7   3       L1.3 b3  L1.2 b2  A2.3 b0  C2.3 b1  op1.1                      4, 4
8   0                L1.3 b3  A2.0 b1  C2.0 b2  op1.2    D0.0 b3           4, 4
9   1                         A2.1 b2  C2.1 b3  op1.3    D0.1 b0           4, 4
10  2                                                    D0.2 b1
11  3                                                    D0.3 b2  D0.0 b3
12  0                                                    D1.0 b3  D0.1 b0
13  1                                                    D1.1 b0  D0.2 b1
14  2                                                    D1.2 b1  D0.3 b2
15  3                                                    D1.3 b2  D1.0 b3
=== ======= ======== ======== ======== ======== ======== ======== ======== ========

A group read ahead in cycle T fills its entry from T+1, and a start in cycle T
frees its entry from T+1, so the read ahead of micro-op k+1 refills exactly the
entries that micro-op k frees. Each of the two buffers of the FP class holds
four groups while the stream runs and never more. From cycle 2 every lane makes
three lane reads a cycle (phases 1, 2 and 3) and one central read, and one
lane write and one central write.

The two-cycle bound holds for every bank offset of the three registers:

* Lk. The load writes in the central phase, so the chained read at W+1 is in
  phase 3 whatever the bank of Lk. An offset between Lk and L(k+1) only delays
  the load writes, never the start after a write.
* Ak and Ck. Reads ahead take whole registers in any group order, one phase
  each, so their offsets change only the order in which groups arrive. All
  eight groups are in the collector by the end of micro-op k's last start,
  which is no later than the cycle of micro-op k+1's first chained read.
* Dk. The result is written at start+5 or held one cycle. The hold is the same
  for every group of the micro-op, so the write register holds one result at
  most, and placement never waits for a write slot.
* The FMA takes one group a cycle, and the load writes one group a cycle at
  most, so the previous group has started before W+2.

The sequencer reads ahead by a whole micro-op (see Collector buffers) but does
not keep the central phase. Central ports and lane classes share every bank,
and the chained group-op starts at W+2 in ``top_perf_chain``. Where the
result's bank is one to three banks past the loaded register, some groups
still start at W+3 or W+4 (``top_perf_chain_banks``). The cause of those
starts is not traced.

We tried the central phase on top of the collector buffers, with the central
writes kept off the bank that is central in the next cycle and without the
load port's clear phase. It made every figure worse, and it is not built:

.. list-table::
   :header-rows: 1

   * - Test
     - Collector buffers
     - With the central phase
   * - ``top_perf_chain``, worst start after the write
     - 2
     - 9
   * - ``top_perf_chain_banks``, worst start after the write
     - 4
     - 8
   * - ``top_perf_chain_int_limit``, worst start after the write
     - 2
     - 3
   * - ``top_store_fma_stream``, worst beats a cycle
     - 0.70
     - 0.47
   * - ``top_perf_independence_m4``, issue slots
     - 90 %
     - 77 %
   * - ``lane_seq_chain_phases``, late of 1,024
     - 0
     - 118
   * - ``lane_seq_rate``, reads a cycle (FP and integer mix)
     - 3.13
     - 2.45

With three banks a cycle left, the lane classes place a three-operand stream
beside the central ports only when every phase lines up, and the placement
forms do not find those slots often enough.

Dividers
~~~~~~~~

The integer divider sits in ``bv_muldiv`` and is started through the
multiply class, and the FP divide and square root sits in ``bv_fpu`` and is
started through the FP class. The sequencer decodes a divide from the
instruction: OPMVV or OPMVX with funct6 100000 to 100011 (vdivu, vdiv, vremu,
vrem), OPFVV or OPFVF with funct6 100000 (vfdiv), OPFVF with 100001 (vfrdiv),
and OPFVV with funct6 010011 and vs1 00000 (vfsqrt). A divide takes one group
(the 64-bit word of each lane) per run, and its run length is fixed per SEW
or format:

.. list-table::
   :header-rows: 1

   * - Unit
     - Run length in cycles (``bv_defs.vh``)
   * - integer divide, SEW 8, 16, 32, 64
     - ``BV_DIV_RUN_E8`` 6, ``BV_DIV_RUN_E16`` 10, ``BV_DIV_RUN_E32`` 18,
       ``BV_DIV_RUN_E64`` 34
   * - FP divide and square root, FP16, FP32, FP64
     - ``BV_FDIV_RUN_H`` 11, ``BV_FDIV_RUN_S`` 18, ``BV_FDIV_RUN_D`` 32

The unit merges the old destination and the active elements itself and holds
the result, and the FPU also the flags of the active elements, until the next
divide start in that lane. The write-back follows these rules:

* a divide group-op is placed only while its divider is free, with no write
  of its own in the pattern;
* from the cycle in which lane 0 will hold the result three cycles later, the
  divider asks for a write slot three cycles ahead (source ``BV_WSRC_DIV`` or
  ``BV_WSRC_FDIV``) under the bank rules of every other write, after the
  central writes, and keeps asking until it gets one;
* the divider counts as busy until two cycles after that grant, so the next
  divide starts after the held write in every lane;
* the FP flags are taken from the lane returns in the cycle each lane writes
  the held result, and added to the micro-op's fflags;
* done of a divide micro-op comes four cycles after the held write of its last
  group in lane 0;
* a kill abandons the run: the divider is free at once, the held write is
  dropped, and a divide start still waiting in the start slots is dropped.

The multiplier and the FMA keep taking group-ops while a divider runs.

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
therefore kept.

Every unit that holds ROB indices applies the kill from its own registered
copy of the broadcast, so no path runs from the ROB's mask through another
unit's logic. With the kill on ``s_kill`` in cycle K:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - K
     - The ROB takes the kill, the decode stage of dispatch drops its
       instruction, and the scalar result port drops results of the killed
       instructions.
   * - K+1
     - The ROB broadcasts ``kill`` and ``kill_mask``, and rename recovers.
   * - K+2
     - Each unit's copy is valid. It marks every entry, stage, request and
       response whose ROB bit is set, including one that a transfer brings in
       during this cycle.
   * - K+3
     - Every valid, ready, squash and write-enable decision reads the marks
       (``BV_KILL_APPLY_CYCLES`` = 2 after the broadcast). The instruction
       port opens again.

In K+1 and K+2 a unit can still send, issue or write for a killed micro-op,
and its receiver catches the transfer by the rule for K+2. The port opens
only in K+3, so no new instruction meets a mark on its reused ROB index, and
a new instruction takes a ROB entry in K+4 at the earliest. The instruction
port is ready again three cycles after the kill (``top_perf_kill``).

The sequencer does not drop a load or permute write that was granted before
the kill was applied. A load or permute unit can be granted a write up to
K+2, and a central write reaches lane 3 six cycles after its grant, so the
last such write lands in K+8. A register that recovery returns to the free
list in K+1 is not picked for seven cycles and is allocated in K+10 at the
earliest, so no write of its killed owner lands after its next allocation.
The register-write counter of the top-level testbench checks this. Registers
released in normal operation are picked at once, because their writer
reports done only after its last write in every lane.

Integer ALU
-----------

Each lane holds one ``bv_alu``, which takes one lane word a cycle from the
integer start field and registers its result at the end of the same cycle.
It carries the integer, fixed-point add and shift, compare, carry, merge,
extension and vid instructions. Every operand enters in the start cycle, so
the decode of the instruction and the vs1 operand select of the collector
are as early as any of its inputs.

The datapath has three independent parts, and the result is an AND-OR of
their outputs under one-hot selects decoded from funct3 and funct6:

* One 73-bit adder covers every element width. A spacer bit below each byte
  passes the carry inside an element and injects the element carry-in at its
  first byte. Add, subtract, reverse subtract, the carry forms, compares,
  min and max, the saturating forms, widening add and subtract, and the
  averages use it. Flags are formed at the top byte of each element.
* Each element width has its own right shifter and rounding incrementer
  (the vxrm increment is added to the shifted element there), and its own
  left shifter. The narrowing clips are found beside the incrementer from
  the shifted value and the increment.
* The logic operations, the merge, vmv<nr>r, the extensions and vid are
  formed from the operands directly.

The element width (SEW, or twice SEW for widening and narrowing) is decoded
straight from the instruction and ``s_sew`` into one-hot form, and the byte
starts, the mask bytes and the per-element flags are each one AND-OR level
behind it. Unpacking only ever goes from SEW to twice SEW, so it depends on
``s_sew`` alone. Shift amounts are taken from the operand directly, at the
narrow element stride for a narrowing shift.

The mask bits of a right shift are taken from the unused adder result. No
instruction that writes a mask reads them.

Multiply-divide unit
--------------------

Each lane holds one ``bv_muldiv``. It takes one lane word a cycle from the
lane's multiply-divide start field, decodes funct3 and funct6 itself, and
passes the word either to the pipelined multiplier (``bv_mul``) or to the
iterative divider (``bv_div``). The multiplier keeps taking a word every cycle
while a divide runs. ``s_ready`` is always high.

The operands follow the integer ALU's conventions:

* ``s_sew`` is the vtype SEW. The widening forms get their SEW-wide sources
  in the low 32 bits of ``s_vs1`` and ``s_vs2`` and the 2 x SEW accumulator
  in ``s_vd``.
* A .vx form uses the low SEW bits of ``s_scalar`` in every element.
* ``s_active`` already holds the mask, so ``s_mask`` is not used.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Multiplicand
     - Booth-coded multiplier
     - Addend
   * - vmul, vmulh, vmulhu, vmulhsu, vsmul, vwmul, vwmulu, vwmulsu
     - vs2
     - vs1 or rs1
     - none
   * - vmacc, vnmsac
     - vs2
     - vs1 or rs1
     - vd
   * - vmadd, vnmsub
     - vd
     - vs1 or rs1
     - vs2
   * - vwmaccu, vwmacc, vwmaccsu, vwmaccus
     - vs2
     - vs1 or rs1
     - vd (2 x SEW)

Multiplier
~~~~~~~~~~

One radix-4 Booth array serves every SEW. The product of element k at SEW w
is formed in bits 2kw to 2kw+2w-1 of a 128-bit field word, so one 64 x 64,
two 32 x 32, four 16 x 16 or eight 8 x 8 products come out of the same 32
rows. Row i holds the multiple of the element of x that owns multiplier bits
2i-1 to 2i+1, placed at bit 2i + kw and w+2 bits wide. At an element start
bit 2i-1 reads as zero. The row's sign bit is inverted, and one constant row
per SEW adds the sign extension of every row. Four more rows hold the
negation bits of negative digits, the correction x * 2^w of an unsigned
multiplier whose top bit is set, the addend and that constant. Every carry
into the first bit of a field is dropped, in the counter tree and in the
final add, so each field stays modulo 2^2w.

The negated multiply-adds invert every digit's sign. Their low half does not
depend on signedness, so they and vmul are coded as signed and need no
unsigned correction.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1 (start cycle)
     - operand select, Booth digits, 36 rows, three levels of 3:2 counters
       to 11 rows
   * - 2
     - five counter levels to two rows, low 64 bits of the final add, zero
       test of the bits vsmul shifts out
   * - 3
     - high 64 bits of the final add, result selection, vsmul rounding and
       saturation

``m_valid`` rises exactly ``BV_LAT_MUL`` (3) cycles after each multiply word,
and ``m_data`` and ``m_vxsat`` are valid in that cycle only. A divide word
gives no ``m_valid``. ``m_data`` is the raw result, and the lane merges the
inactive elements.

.. list-table::
   :header-rows: 1

   * - Result
     - Bits of field k taken into element k
   * - vmul and the multiply-adds
     - 0 to w-1
   * - vmulh, vmulhu, vmulhsu
     - w to 2w-1
   * - widening forms
     - 0 to 2w-1, for the 32/w elements of the low half
   * - vsmul
     - w-1 to 2w-2, after rounding

For vsmul the constant row also adds 2^(w-2) under rnu and rne, so the kept
bits are rounded up at a half. Under rne a tie clears the kept LSB, and a tie
shows as all-zero bits below it. Under rod the LSB is set when any bit below
it is one. rdn truncates. Only (-2^(w-1)) x (-2^(w-1)) overflows, and it
gives 2^(w-1)-1. ``m_vxsat`` is set when that happens in an active element.

Divider
~~~~~~~

The divider works on magnitudes with restoring radix-4 steps. Each step
shifts two dividend bits into the partial remainder r and compares 4r + d
with ``|b|``, ``2|b|`` and ``3|b|`` in three subtractors, all elements of the
word at once. The subtractors use a slot layout of 11 bits per byte: a bit that
injects or passes the carry, the data byte, and two bits above it. At the top
byte of an element these hold its bits w and w+1. Inside an element they pass
the carry.

The operands arrive late in the start cycle, so that cycle only registers
them with ``s_vd``, the SEW and the active elements. The setup cycle after it
forms ``|a|``, ``|b|``, ``2|b|`` and ``3|b|``, the signs and the zero
divisors. The multiple ``3|b|`` is u + 2u + 3s (u = b xor its sign s), formed
by one carry-save level and one add. The setup cycle also takes the first
step. Its shifted remainder is the top dividend pair, which is below 4, so
the digit follows from ``|b|`` alone when ``|b|`` is below 4 and is 0
otherwise. The other w/2 - 1 steps follow, and a final cycle negates the
quotient or remainder where needed and merges the inactive elements from the
captured ``s_vd``. The rules of the specification then hold without special
cases:

* Division by zero gives all ones as quotient (every step takes digit 3) and
  the dividend as remainder. The quotient is not negated in that case.
* The most negative value divided by -1 gives quotient 2^(w-1), which is the
  dividend modulo 2^w, and remainder 0.

.. list-table::
   :header-rows: 1

   * - SEW
     - Run (``BV_DIV_RUN_E*``)
     - Elements per run and lane
   * - 8
     - 6
     - 8
   * - 16
     - 10
     - 4
   * - 32
     - 18
     - 2
   * - 64
     - 34
     - 1

A run started at t holds its merged result on ``m_div_data`` from t + run
(w/2 + 2 cycles) until the next run's result replaces it. A start in any
cycle up to t + run - 1, the last one included, abandons the run, and the
result of the run before stays on ``m_div_data``. Divides can therefore
follow each other every run cycles in a lane without losing a result, which
gives the four lanes one 256-bit group every run cycles. The ``muldiv`` tests
check the run lengths, the held results and abandoned runs, and
``muldiv_kills_s6`` cuts a run at every cycle of its run at each SEW.

Floating-point unit
-------------------

Each lane holds one ``bv_fpu``. It hands the same inputs to three pipelines
(``bv_fpu_fma``, ``bv_fpu_misc``, ``bv_fpu_cvt``) and to the iterative divider
(``bv_fpu_div``). A pipeline answers only for its own instructions and drives
zero data, bits and flags for every other one, so ``bv_fpu`` ORs the three
outputs. Every pipelined result leaves exactly ``BV_LAT_FMA`` (5) cycles after
its start, and a new group can start every cycle, also while the divider runs.

Operands follow the integer ALU's conventions:

* ``s_sew`` is the vtype SEW. One lane word holds one FP64, two FP32 or four
  FP16 elements, element j in bits ``[j*SEW +: SEW]``.
* A widening conversion reads its SEW-wide sources from the low 32 bits of
  ``s_vs2``. A narrowing conversion reads 2 x SEW elements and returns its
  SEW-wide results in ``m_data[31:0]``, with zeros above.
* Bit j of ``s_active`` and of ``s_mask`` belongs to element j (the wider
  element for widening and narrowing forms). Flags are the OR over active
  elements only. Inactive elements of a pipelined result carry no meaning,
  because the lane merges the old destination itself.
* The .vf scalar is an f register image. An FP16 or FP32 value whose upper
  bits are not all ones reads as the canonical NaN (``bv_fpu_scalar``).

Fused multiply-add
~~~~~~~~~~~~~~~~~~

``bv_fpu_fma`` computes every element as a x b + c with a single rounding. It
takes one group-op a cycle, which is one FP64, two FP32 or four FP16
operations per lane. Below, X is the vs2 element, Y the vs1 element or the
scalar, and D the old destination. A negated form flips the sign of the
product or of the addend before the add, as Spike does, which decides the sign
of an exact zero.

.. list-table::
   :header-rows: 1

   * - Instructions
     - a
     - b
     - c
   * - vfadd, vfsub
     - X
     - 1.0
     - Y, negated for vfsub
   * - vfrsub
     - X, negated
     - 1.0
     - Y
   * - vfmul, vfwmul
     - X
     - Y
     - none
   * - vfmacc, vfnmacc, vfmsac, vfnmsac and the vfw forms
     - Y
     - X
     - D
   * - vfmadd, vfnmadd, vfmsub, vfnmsub
     - Y
     - D
     - X
   * - vfwadd, vfwsub
     - X
     - 1.0
     - Y, negated for vfwsub
   * - vfwadd.w, vfwsub.w
     - Y, negated for vfwsub.w
     - 1.0
     - X

An add therefore reaches the adder with its first operand exact, so values
and flags equal those of a plain add. A multiply has no addend, and an exact
zero product keeps its own sign. The scalar of a .vf form is checked for
NaN boxing at the source SEW and replaced by the canonical NaN when the upper
bits are not all ones.

The unit holds one significand multiplier and seven element paths (one FP64,
two FP32 and four FP16), each a copy of ``bv_fpu_fma_path`` for its format. A
widening instruction runs on the path of its result format. Its narrow
sources arrive in the low half of the word, as for the integer unit, and are
converted exactly on entry. The multiplier is a 53 x 53 AND array whose
partial products are masked to the diagonal blocks of the format: one 53-bit
field, two 24-bit fields at bits 0 and 24, or four 11-bit fields at bits 0,
11, 22 and 33. The products then land in separate fields of the 106-bit sum,
at bits 0 and 48 or 0, 22, 44 and 66. A carry-save pair can carry across a
field edge, so the fields are split only after the carry-propagate add.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1 multiply
     - operand roles, unpacking, partial products and the tree down to four
       rows; window exponent, alignment distance and special cases
   * - 2 align
     - last two tree levels and the 106-bit add; addend shifted into the
       window; normalization limits
   * - 3 add
     - sum, or both differences with the positive one kept
   * - 4 normalize
     - leading-zero count and left shift, or the right shift of a result
       below the normal range
   * - 5 round
     - both roundings built and one selected, overflow, tininess, flags,
       special results, format select and the output register

For precision p the window is 3p + 5 bits wide. The product sits at bits 3 to
2p + 2, and the addend starts at the top and moves right by
ea + eb - ec + p + 3. Bits that leave the window are ORed into its last bit.
When that distance is not positive, or the product is zero, the addend stays
at the top and the product lies at least two bits below its last bit, where
it only counts as sticky. The three bits below the product keep the guard
and sticky positions apart when one multiplicand is subnormal. A narrow
multiplicand keeps its leading zeros, but a narrow addend (vs1 of vfwadd and
vfwsub) is normalized in stage 1, because the alignment treats its exponent as
that of its leading one.

Normalization ORs a marker bit into the sum where the exponent would reach
the minimum, so the leading-zero count stops there and a subnormal result
needs no second shift. When even the top of the window lies below the
minimum exponent (a product of two small normal numbers with no addend), the
sum is shifted right instead and the lost bits join the sticky bit.

Flags follow softfloat for a fused operation:

* NV for any signaling NaN operand, for infinity times zero (also when c is
  a quiet NaN) and for a sum of infinities of opposite sign. A NaN result is
  always the canonical NaN.
* OF and NX when the rounded exponent exceeds the format. The result is then
  infinity or the largest finite number, by rounding mode and sign.
* UF when the result is tiny and inexact. Tininess is judged after rounding,
  so a value that would round up to the smallest normal number with an
  unbounded exponent is not tiny.
* DZ is never raised.

Compares, min and max, sign injection and moves
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bv_fpu_misc`` registers its operands, computes in one cycle with one copy
of the element logic per element width, and delays the result by three
registers. It handles:

.. list-table::
   :header-rows: 1

   * - Instructions
     - Result
     - Invalid flag
   * - vmfeq, vmfne
     - ``m_bits``, bit j for element j; vmfne is true for unordered operands
     - signaling NaN operand
   * - vmflt, vmfle, vmfgt, vmfge
     - ``m_bits``; false for unordered operands
     - any NaN operand
   * - vfmin, vfmax
     - minimumNumber and maximumNumber, -0 below +0, the canonical NaN when
       both operands are NaN
     - signaling NaN operand
   * - vfsgnj, vfsgnjn, vfsgnjx
     - vs2 with the sign from vs1 or f, its inverse, or the XOR of both
     - none
   * - vfclass
     - the 10-bit class mask, zero-extended to SEW
     - none
   * - vfmerge.vfm, vfmv.v.f
     - f where the ``s_mask`` bit is set (every element for vfmv.v.f),
       vs2 elsewhere
     - none

Conversions and estimates
~~~~~~~~~~~~~~~~~~~~~~~~~

``bv_fpu_cvt`` converts up to four elements a cycle in four element slots
(``bv_fpu_cvt_slot``). Slot 0 is 64 bits wide, slot 1 is 32 and slots 2 and 3
are 16, on both the source and the destination side, which covers every legal
vfcvt, vfwcvt and vfncvt form. The word holds 64 / max(source, destination)
elements. SEW 8 is legal only for the Zvfh integer forms (vfwcvt.f.x[u].v from
8-bit integers and vfncvt.x[u].f.w to 8-bit integers).

A slot runs four steps after the input register:

#. Unpack. An FP source becomes a sign, an unbiased exponent and a
   left-aligned significand. An integer source becomes a sign and its
   magnitude, left-aligned, with the exponent of its top bit.
#. Normalize. A leading-zero count shifts the significand up to a leading
   one, which also normalizes subnormal sources.
#. Align. An FP result that is tiny shifts right to the subnormal position.
   An integer result shifts right to the binary point. The bits shifted out
   become the round and sticky bits.
#. Round and pack, into the output register.

Rounding uses frm, or round towards zero for the rtz forms. vfncvt.rod.f.f.w
truncates and sets the lowest result bit when the result is inexact. Tininess
is detected after rounding. Integer results that are out of range saturate
and raise NV alone: NaN and positive overflow give the largest value of the
destination type, negative overflow its smallest (0 when unsigned). The
range check compares the truncated magnitude and its increment against the
limit in parallel with the rounding. The truncated and the incremented
values are formed from the data alone and the rounding decision picks one,
and a negation keeps every bit up to the lowest one and inverts the bits
above it, so neither waits for a late control signal.

vfrec7.v and vfrsqrt7.v share the unpack and normalize steps, so subnormal
inputs are normalized before the table lookup. The 128-entry tables of the
RVV 1.0 specification are in ``rtl/bv_fpu_est_table.v``, written by
``dv/scripts/gen_fp_estimate.py`` (each entry is the estimate at the middle of
its interval, rounded to nearest). The special inputs follow the
specification: a zero gives an infinity with DZ, an infinity gives a zero,
negative inputs to vfrsqrt7 give the canonical NaN with NV, and a vfrec7 input
so small that the estimate overflows gives the largest finite value or an
infinity by the rounding mode, with OF and NX.

Divide and square root
~~~~~~~~~~~~~~~~~~~~~~

``bv_fpu_div`` runs vfdiv (vs2 / vs1 or vs2 / f), vfrdiv (f / vs2) and vfsqrt
on every element of the word at once, in four element slots
(``bv_fpu_div_slot``) sized like the conversion slots. Each slot is a radix-2
SRT divider with a carry-save residual that retires two digits a cycle. A
digit is chosen from the top five bits of the two residual halves, so a cycle
holds two short additions and two carry-save steps and no carry chain across
the residual. The quotient and root are kept in the on-the-fly form (Q and
Q minus one unit), so no addition is needed at the end either.

* Division keeps the quotient in [1/2, 1): the dividend significand is
  halved once more when it is not below the divisor's.
* The square root starts from the root 1 and runs on half the residual. The
  residual bound then equals the division's with the partial root in place of
  the divisor, so both use the same digit selection.
* After the last digit, the sign of the residual picks Q or Q minus one unit,
  and the result is exact when the residual (or, when negative, the residual
  plus the last divisor multiple) is zero. That zero test compares
  ``A ^ B`` with ``(A | B) << 1`` instead of adding.

The run has a fixed length per format, counted from the start cycle to the
cycle in which ``m_div_data`` first holds the result:

.. list-table::
   :header-rows: 1

   * - Format
     - Digits
     - Digit cycles
     - Run (``BV_FDIV_RUN_*``)
   * - FP16
     - 12
     - 6
     - 11
   * - FP32
     - 26
     - 13
     - 18
   * - FP64
     - 54
     - 27
     - 32

The five cycles outside the digit cycles are the input register, unpack and
normalize, the initial residual, the final residual with the shift of tiny
results, and the rounding. ``m_div_data`` holds the result merged with the old
destination (inactive elements from ``s_vd``), and ``m_div_fflags`` the flags
of active elements. Both are held until the result of the next run replaces
them. A start while a run is going abandons that run, also in its last
cycle, which is how the lane drops a killed divide (``fpu_div_kills_s6``).

Permute unit
------------

The core and FP reduction engines take one micro-op at a time. The shuffle
and mask-logic engines hold up to four micro-ops each, and the slide engine
takes a new slide while it still finishes earlier ones, but a micro-op for
another engine waits until no engine is busy. The unit reads its sources
through the central read port and writes the groups of the destination
merged with the old value. Five engines sit behind the two central ports,
and only the busy one drives them:

.. list-table::
   :header-rows: 1

   * - Engine
     - Module
     - Instructions
   * - Core
     - ``bv_perm_core``, ``bv_perm_core_bits``, ``bv_perm_reduce``
     - scalar moves, vcpop, vfirst, vmsbf/sif/sof, integer reductions
       (vwredsum and vwredsumu included)
   * - Slide
     - ``bv_perm_slide``, ``bv_perm_slide_plan``, ``bv_perm_slide_read``,
       ``bv_perm_slide_merge``
     - vslideup, vslidedown, vslide1up, vslide1down, vfslide1up,
       vfslide1down
   * - Shuffle
     - ``bv_perm_shuffle``, ``bv_perm_shuffle_decode``, ``bv_perm_shuffle_read``,
       ``bv_perm_shuffle_path``, ``bv_perm_route``
     - vrgather, vrgatherei16, vcompress, viota
   * - FP reduction
     - ``bv_perm_fred``
     - vfredusum, vfredosum, vfwredusum, vfwredosum, vfredmin, vfredmax
   * - Mask logic
     - ``bv_perm_mask``
     - vmand, vmnand, vmandn, vmxor, vmor, vmnor, vmorn, vmxnor (all .mm)

The sequencer takes its central readies from the register and group of the
request. While no request is valid, the unit drives those fields and the
``zero``, ``whole`` and ``old`` flags as zeros. An idle engine's fields come
from slots that may not have been written since reset, and would otherwise
leave a ready unknown.

Integer reductions fold in the core engine (``bv_perm_reduce``) instead of
in the lanes, which keeps the lane slots free. The engine reads v0 (when
masked), the first vs2 register whole, then vs1 and the other vs2 registers
(whole). v0 is read whole only at LMUL 4 and 8, because below that its mask
bits all lie in group 0. The tree takes one vs2 register a cycle in four
registered stages:

#. leaves and one level of two-input nodes, straight from the read port;
#. one level of four-input nodes, or of two-input nodes at SEW 64;
#. down to two values, extended to 64 bits;
#. one three-input node over the two values and the accumulator. The
   accumulator starts at vs1's element 0.

No 64-bit node has four inputs. The SEW 32 tree works on 40 bits up to the
third stage, because its values are extended 32-bit elements or sums of at
most 32 of them (vwredsum included), so bits 38 to 62 of a 64-bit value or
key are all equal.

Each stage holds one tree per SEW and keeps the one for the micro-op's SEW,
in one register for SEW 8 and 16 and another for SEW 32 and 64, so that each
register output drives half the nodes.
The trees and the accumulator work on keys, on which every min and max is an
unsigned minimum: the top bit is inverted for vredmin and vredmax and every
bit for vredmax and vredmaxu. A four-input node adds in carry-save form and
takes its minimum from six compares made side by side, and a three-input node
from three. Sums and compares use
a written-out prefix carry network, because synthesis built the plain
operators as ripple chains. The element enables of a register (body and v0
bits) are prepared in the cycle before it arrives, and the reduction function
is decoded into registers long before, so neither sits on the tree path. The
first register waits in the fourth stage until vs1 has arrived, which happens
only when the read of vs1 was delayed.

The old destination never crosses the port. A reduction, vmv.s.x and
vfmv.s.f write groups 1 to 3 as copies of the old destination (``old`` set,
no strobes) once their source reads are out, so that the copies do not take
the banks of those reads. Group 0 goes last, with the strobes of element 0
over the old group. A reduction asks for that slot with ``late`` in the cycle
before its result is ready (the fourth stage's last fold). An old destination
that reads as zero is written with zeros and full strobes instead. The lanes
read the old register two to five cycles after each grant, and the register
can be released and allocated again as soon as the reads-done report has gone
out and the instruction has retired. Reads-done therefore waits until six
cycles after the grant of the last write over the old register
(``perm_old_rdone``). Done does not wait for it, because the ROB takes the
two events in either order, but the micro-op holds the engine until both
have gone out.

The slide engine streams. A slide by a fixed offset of d bytes (the offset
in elements times the element size) builds destination group j from at most
two consecutive source groups in the group's linear byte order: groups j + b
and j + b + 1, where b is d / 32 rounded down for vslidedown and -d / 32
rounded down for vslideup. A byte shift by the offset modulo 32 takes the 32
bytes of the destination group from the pair, so there is no byte crossbar.
The engine reads the source groups in order, one a cycle, and the combine
stage takes the two at the head of its source queue. Each micro-op passes
through three stages:

#. decode, one cycle: the body in bytes (from vstart, or the offset of
   vslideup when that is larger, up to vl), the source groups to read, the
   destination groups that need the old value and the v0 read are worked out
   and registered;
#. read: v0 first, then the old destination registers and the source groups,
   merged in the order of the first destination group each serves, one read a
   cycle;
#. combine and write: the shift of the source pair into a register, then the
   merge with the old group, the inserted scalar and zeros into a 4-entry
   write queue, which drives the write port.

A group needs the old value when any of its bytes is prestart, tail, below
the offset of vslideup or masked off, so every group of a masked slide needs
it. Groups that hold no body byte read no source. A register with two or
more such groups is read whole in one cycle, and a register with one reads
that group. The old registers land in three 1024-bit slots and v0 in three
more, read whole when the body's mask bits span two v0 groups. An offset at
or past VLMAX, past 2^63 included, writes no body for vslideup and zeros
without a source read for vslidedown. Source bytes at or past VLMAX read as
zero. vslide1up and vslide1down insert the scalar at element 0 and vl - 1,
NaN-boxed as for vfmv.s.f in the FP forms. A slide that would read nothing
(a far vslidedown over the whole group) reads old group 0, so that its
reads-done follows a response.

A read leaves only when its slot or queue entry is free, counting the
responses in flight, because the port's responses must be taken. For one
group a cycle the source queue needs the read latency plus three entries, so
its 10 entries cover a latency up to 7. Each micro-op holds one of four
contexts from its first read until its last write leaves the queue. The
next micro-op waits in the decode stage and starts reading in the cycle
after the previous one's last read, so consecutive slides overlap. Reads-done
follows the last response by a cycle and done the last write grant by a
cycle, both in micro-op order. A kill marks the micro-op's context: its
reads stop, its responses and queued writes are dropped, and the combine
stage frees its queue entries and slots once no response of it is in flight.

With free ports the engine writes one group a cycle (SEW 8, vl = VLMAX,
unmasked):

.. list-table::
   :header-rows: 1

   * - Case
     - ``perm_slide_1`` (read latency 3)
     - ``top_perm_slide_rate``
   * - vslidedown.vi, LMUL 8: acceptance to last write
     - 40
     - 42
   * - vslideup.vx, LMUL 8: acceptance to last write
     - 40
     - 41
   * - both, LMUL 8: first write to last
     - 31
     - 31
   * - 16 vslidedown.vi, LMUL 1: groups a cycle
     - 1.000
     - 1.000
   * - the same, masked
     - 0.681
     - 0.681

A masked slide at LMUL 1 reads v0, the whole old register and four source
groups for four group writes, so the read port holds the masked stream to
about two thirds of a group a cycle. ``perm_slide_read6_3`` reaches 43
cycles to the last write at LMUL 8 with a read latency of six.
``top_perm_slide_rate`` times from the permute queue's issue, with the read
latency of five.

The shuffle engine routes one destination group a cycle. Dispatch renames
every register of the destination group for one permute micro-op, one
allocation a cycle as for a load, and the scheduler issues the micro-op only
when every group of vs2, the vs1 or index group, the old destination group
and v0 is ready.

The micro-op port arrives late in the cycle, so the engine keeps the
handshake off its wide registers. A free slot, an idle read front and an idle
step view load the port in every cycle, whether the micro-op is taken or
not, and the front's read counters restart whenever the front is free. None
of them is read before its micro-op is live. Synthesized alone (``make
synth_unit UNIT=bv_perm``), the worst path from the micro-op port into the
engine has 1,228 ps of slack, against 1,017 ps with the handshake on those
enables.

The engine works in passes over the source registers. In the pass over
source register s it routes every destination group in turn, and each group
is written with byte strobes:

* the first pass writes every byte of every group: the source byte when its
  index falls in s, zero for an index at or past VLMAX, and the old value for inactive, tail and
  prestart bytes and for bytes whose source lies in a later register,
* a later pass writes only the bytes whose source lies in s, and skips a
  group that has none,
* a group's write carries ``final`` in the last pass, or earlier once none of
  its active bytes waits for a later register, so the group is announced
  exactly once.

vrgather.vv and vrgatherei16 pass over every source register, so each
source register is read once per micro-op. vrgather.vx and vrgather.vi pass
over the one register that holds the indexed element, and viota.m makes one
pass over its mask source.

Every read is a whole-register read (four groups in one cycle). The reads
land in rings of four registers each for source, old and index registers,
and each slot has its own v0 buffer. A ring register is taken when its read is sent and
freed by the last group step that needs it. The index registers of a
destination register are read again in every pass, because holding all of
them would take 8,192 bits. The old register is read in the first pass only.

A group step goes through three registered stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Prepare
     - element enables of the group (vstart, vl, v0), the source element of
       each element (from its index) and whether it lies past VLMAX, old
       bytes
   * - Route
     - per destination byte: source byte address, or viota count, zero or
       old value; byte strobes; viota counts as a prefix sum over the group
   * - Crossbar
     - 128-to-1 byte crossbar over the source register into the write buffer

A step starts only while the four-entry write buffer has room for every step
in flight, so the stages never stall. The engine holds up to four
micro-ops. The reads of the next micro-op start as soon as the reads of the
previous one are sent, and its steps follow the previous one's last step, so
independent gathers at LMUL 1 write one group a cycle. Reads-done and done
events go out in acceptance order. Because micro-ops issue out of program
order, a kill can take one slot and spare a younger one. The killed slot hands
back its ring registers when the steps reach it, its writes in flight are
dropped, and it leaves without events.

vcompress keeps one pass per source register. It reads the selection, then
for each destination register the old register and the source registers one
at a time, picks one selected element a cycle and moves it in the next
cycle, and copies the packed register out through the group stages. It runs
alone in the engine.

With free ports and a read latency of three cycles, ``perm_random_1`` prints
the cycles from acceptance to the last write at full vl. At SEW 8 the random
indices of vrgather.vv reach only the first two source registers, so the
later passes write nothing, and the SEW 64 figures show the full schedule of
one group a cycle per pass:

.. list-table::
   :header-rows: 1

   * - Instruction
     - LMUL 1
     - LMUL 2
     - LMUL 4
     - LMUL 8
   * - vrgather.vv, SEW 8
     - 14
     - 26
     - 42
     - 74
   * - vrgather.vv, SEW 64
     - 14
     - 25
     - 73
     - 266
   * - vrgatherei16.vv, SEW 8
     - 14
     - 26
     - 74
     - (index EMUL 16)
   * - vrgatherei16.vv, SEW 64
     - 14
     - 26
     - 74
     - 264
   * - vrgather.vx, SEW 8 and 64
     - 13
     - 17
     - 25
     - 41
   * - viota.m, SEW 8 and 64
     - 13
     - 17
     - 25
     - 41
   * - vcompress.vm, SEW 8 (random selection)
     - 86
     - 168
     - 338
     - 657
   * - vcompress.vm, SEW 64 (random selection)
     - 26
     - 51
     - 102
     - 197

The same test offers 16 independent vrgather.vv micro-ops at LMUL 1 back to
back, with the same read latency, and counts 0.86 groups written a cycle
from the first acceptance to the last write when they are unmasked and 0.85
when they are masked. Both figures include the ramp of the first micro-op.
A vrgather.vv at LMUL 8 reads
each of its 8 source registers once. Synthesized alone
(``make synth_unit UNIT=bv_perm_shuffle``), the engine is 111,365 cells and
meets 2.5 ns with 99 ps to spare.

The FP reduction engine adds in element order, which the specification
allows for the unordered forms and which Spike uses, so the result and the
flags match Spike's. It reads vs1, then one vs2 group at a time (with its v0
group when masked), and adds one active element per adder latency. The
adders are three instances of the FMA element path (FP16, FP32 and FP64) fed
with a multiplier of one, so each sum is rounded once per ``frm``, subnormals
included. The widening forms pass the element as the path's narrow operand.
Its product port is fed from the significand shifted up, registered twice,
in place of a multiplier. A sum takes six cycles per active element and one
per inactive element, and vfredmin and vfredmax take two per active element.
The flags of every step are ORed onto ``m_done_fflags``. An unordered sum
with no active element returns vs1's element 0, except that a NaN there
becomes the canonical NaN, with NV when it signals, as Spike does
(``top_fp_reduction_none_active``). The engine's
adders set ``PREFIX_ADD`` on the FMA element path, which then builds its
stage 3 sums from a written-out carry network. Synthesis had built the
plain operators as a ripple chain for the shifted significand. The lanes
keep the operators, because with the network the synthesized lane had more
failing paths.

The mask-logic engine holds up to four micro-ops, each in a slot with a
1024-bit register, and takes a new one whenever a slot is free. It reads
only what a micro-op needs, in the order vs2, vs1, old destination:

* vs2 and vs1 for the groups that hold a body bit (at or above vstart and
  below vl),
* the old destination for the groups that hold a tail or prestart bit.

A source needed in one group is read as that group, and one needed in two
or more is read whole in one cycle. Each response is merged into its slot
as it arrives: vs2 is stored, vs1 is combined with it by the instruction's
function, and the old value replaces every bit outside the body, as Spike
does. A slot writes its four groups in order, one a cycle, once its last
response is in, and is then free. Slots are used in order, and reads leave
from one slot while another writes, so the reads of later micro-ops overlap
the writes of earlier ones. Four slots cover a read latency of six with
three reads a micro-op. A read is issued only while its tag FIFO has room,
and the slot it fills is held from acceptance. Reads-done goes out with the
last response and done one cycle after the last write grant, both in
acceptance order. A kill stops the reads and writes of the slots it hits,
and each of them is freed when its responses are back.

With free ports, a stream of 16 independent vmand.mm writes one group a
cycle. The figures run from the first acceptance to the last write:

.. list-table::
   :header-rows: 1

   * - Stream of 16 vmand.mm
     - Read latency 3 (``perm_mask_stream_1``)
     - Read latency 5 (``perm_mask_read5_3``)
     - Read latency 6 (``perm_mask_read6_2``)
   * - vl 1024 (e8, m8)
     - 4.38 cycles per instruction
     - 4.50
     - 4.56
   * - vl 32 (e32, m1)
     - 4.44
     - 4.56
     - 4.62

In the whole unit, ``top_perf_mask_logic`` runs the same two streams and
measures 0.97 and 0.98 groups written a cycle from the first write to the
last (4.12 and 4.06 cycles per instruction). Synthesized alone, the engine
is 36,717 cells with 690 ps of slack at 2.5 ns (``make synth_unit
UNIT=bv_perm_mask``), and the FP reduction engine has 116 ps (``make
synth_unit UNIT=bv_perm_fred``).

Every engine sees its last write grant at least one cycle before its done
event, and the unit holds the event for six more cycles, so that the report
follows the write in every lane (``top_perm_done_after_writes``).

The unit registers the ROB's ``kill`` and ``kill_mask`` at its boundary and
uses its copy only to set killed bits: of the micro-op in the core and FP
reduction engines, of every shuffle and mask-logic slot, of the slide
engine's decode stage and contexts, of the mask-logic and slide engines'
registered done and reads-done events, and of every stage of the done
delay. A micro-op taken from the permute queue in the cycle the copy is
valid is checked against it as its slot is written. Every read, write,
result, reads-done and done decision reads the killed bits, which take
effect ``BV_KILL_APPLY_CYCLES`` (2) cycles after the ROB's kill, so no path
runs from the kill mask into the unit's ready or valid logic.

Until its bit is set, a killed micro-op can still read, write and report.
The ROB ignores reports for entries it has killed, a result for a killed
entry is dropped by the dispatch stage's lookup, and the registers it writes
were freed by recovery and cool before they are picked again. A micro-op
killed on its way in is taken all the same and drains like any other killed
one, because the core engine sends its first read in the cycle it takes the
micro-op. ``tb_perm`` accepts events of a killed micro-op in the kill cycle
and the one after and fails any later one, offers killed micro-ops in the
cycle after their kill (``COVER killed micro-ops taken in the cycle after
their kill``), and the top kill tests (``top_perf_kill``,
``top_perm_*_kill``, ``top_random_kill_reset_s9``) pass with it.

Limits of this release:

* A later pass routes every destination group even when none of its bytes
  comes from that pass's register. vcompress moves one element a cycle and
  runs alone.
* Timing is not met for the unit synthesized alone (``make synth_unit
  UNIT=bv_perm``). The kill mask no longer reaches any ready or valid path,
  and the paths that failed in one run were rebuilt in the RTL: the
  reduction enables of the next register (-97 ps from the micro-op port),
  the core engine's body bits (-82 ps), the set masks of vmsbf, vmsif and
  vmsof (-35 ps), the FP min and max compare (-161 ps) and the FP reduction
  adder's rounding increment into the accumulator (-162 ps), which synthesis
  had built as a ripple chain and which is now a log-depth incrementer. Each
  run then fails elsewhere, because the endpoints move by about 100 ps
  between runs. The last run, on this release's RTL, is 336,540 cells and
  misses by 67 ps, inside the reduction tree from its first fold register to
  its second. A run with one more change, in the slide
  engine's decode stage and since withdrawn, missed by 56 ps, from the read port through the first-set search into the core
  engine's first-index register, and from the FP reduction adder's third
  stage through the leading-zero count into its fourth-stage exponent (-49
  ps).

Scalar-result budget
~~~~~~~~~~~~~~~~~~~~

vmv.x.s, vfmv.f.s, vcpop.m, vfirst.m and integer reductions at LMUL 1 or
less (masked or not, at every SEW, vwredsum and vwredsumu included) are
scalar-result micro-ops. Each must reach the core on ``m_result``, or write
element 0 of vd group 0 and set its ready bit, within 12 cycles of leaving
the permute queue, whatever else is in flight. The tables give the path we
are building toward. Cycle 0 is the handshake that takes the micro-op out of
the permute queue, and every cycle is counted in lane 0's time. The vs2
reads use the central phase in every lane at once, so lane 3 reads in the
same cycles as lane 0 and the fold waits for no lane skew.

Integer reduction (vredsum and the other integer reductions), the longest
of the three:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Worst
     - Built in
   * - The core engine takes the micro-op, even while another engine holds
       micro-ops, and offers its read group-op in the same cycle
     - 0
     - 0
     - permute unit
   * - The sequencer accepts the scalar-result group-op ahead of every other
       central reader and writer, and places its single-word reads
     - 0
     - 0
     - sequencer
   * - vs2 reads, one group per lane a cycle in the central phase: lane l
       reads bank (c - l) mod 4 in cycle c, so every lane has read all four
       groups after four cycles, in its own group order
     - 1 to 4
     - 4
     - sequencer, lanes
   * - v0 word read (lanes 0 and 1 of v0 group 0, which hold every mask bit
       at LMUL 1), in a lane-phase slot of cycle 1, or of cycle 2 in a lane
       whose central bank in cycle 1 is v0's bank
     - 1 to 2
     - 2
     - sequencer, lanes
   * - vs1 element 0 read (lane 0, group 0), in a lane-phase slot not taken
       by the v0 read
     - 1 to 4
     - 4
     - sequencer, lanes
   * - Mask bits of each lane's elements reach its fold, one cycle after the
       v0 read
     - 2 to 3
     - 3
     - lanes
   * - Lane fold: in the cycle after each vs2 read, the lane reduces the
       word's enabled elements (body and mask) to one element and combines it
       with its accumulator. A word that waits for its mask bits is folded
       with the next one, two words in a cycle at most
     - 2 to 5
     - 5
     - lanes
   * - Combine: the four lane accumulators and vs1 element 0 meet in one
       five-input node in the permute unit, straight from the lane registers,
       into the result register
     - 6
     - 6
     - permute unit
   * - The result reaches lane 0's write register
     - 7
     - 7
     - permute unit, sequencer
   * - Wait for the central cycle of the bank of vd group 0 in lane 0, a slot
       reserved for this write when the reads started
     - 8 to 11
     - 0 to 3 cycles
     - sequencer
   * - Element write of vd element 0 with the bank's byte mask, over vd
       group 0 that already holds a copy of the old group; the ready bit of
       group 0 is set with it
     - 8 to 11
     - 11
     - lanes

The worst case is 11 cycles, at every SEW, masked and unmasked, which leaves
one cycle of margin. The copies of old vd groups 1 to 3, and of group 0
before the element write, use central or free slots after cycle 4, and each
sets its own ready bit. They are not on this path.

vcpop.m and vfirst.m read and fold like a reduction, with a population count
or a first-set search over each enabled word in place of the element
function. The combine adds the four counts, or takes the lowest index found,
and the result register drives ``m_result`` in cycle 7. vmv.x.s and
vfmv.f.s read one word (lane 0 of vs2 group 0) in cycle 1, in the central
slot when its bank is central then and in a lane-phase slot otherwise. The
word reaches the unit in cycle 2, is extended or NaN-boxed into the result
register, and drives ``m_result`` in cycle 3.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Worst, cycles from leaving the permute queue
     - Ends at
   * - Integer reduction, LMUL 1 or less
     - 11
     - lane 0 write of vd element 0
   * - vcpop.m, vfirst.m
     - 7
     - ``m_result``
   * - vmv.x.s, vfmv.f.s
     - 3
     - ``m_result``

The budget needs the following from the sequencer, the lanes and the
scheduler. The permute unit offers the rest.

* Priority. A read or write group-op marked as scalar-result is accepted in
  the cycle it is offered, ahead of the load, store and other permute
  requests, and is never refused.
* Central phase for vs2. Lane l reads bank (c - l) mod 4 of vs2 in cycles 1
  to 4, which is the bank the central phase gives it in lane-0 time, so all
  four lanes read in the same cycles. The word of each lane goes to the
  lane's own fold, not through the lane-cross stage.
* Single-word reads. The v0 and vs1 words are placed at cycle 0 as one
  group-op of the highest priority in lane-phase slots. Lane-class reads
  are reserved up to three cycles ahead of their placement (a form started
  two cycles late), so slots in cycles 1 to 3 can be held already when the
  micro-op leaves the queue. The scheduler must pass the permute queue's
  candidate to the sequencer one cycle early, and placement must then leave
  the v0 and vs1 banks free of new lane-class reads, for the slots to be
  free. Until this is built, the v0 word can wait until cycle 4, and a
  masked reduction then misses the budget.
* Mask bits. The two v0 words are sent to every lane in the cycle after
  their read, and each lane takes the bits of its own elements (8 bits per
  word at SEW 8, 1 at SEW 64).
* Lane fold. Each lane keeps one 64-bit accumulator, takes the function,
  SEW, widening, vl and vstart with the group-op, and delivers its partial in
  cycle 6 beside a valid bit. Partials are keys for min and max (top bit
  inverted for signed compares, every bit for a maximum), so the combine
  needs no function decode.
* Element write. The write of vd element 0 is placed in the first central
  cycle of vd group 0's bank in lane 0 from cycle 8, with the data one cycle
  before in the lane's write register, and no other writer can take that
  slot. The old group's copy is written before it.

Where the unit stands. The first stage of the table is not built. Letting
the core engine take a scalar-result micro-op beside the other engines, with
its reads and writes first among the unit's, was tried twice and withdrawn.
The first time ``top_random_s4`` failed with the write FIFO count unknown.
We traced it to a kill that dropped the core engine's write valid in a cycle
in which its write bypass still took the port's ready. With no request valid,
the port showed the mask-logic engine's register field from a slot never
written since reset, so the sequencer's ready was unknown. The core engine
has acted on the ready only with its valid since the kill was registered,
and the unit now clears its request fields while no request is valid. The
second time, on the registered kill, that program passed, but the slide
engine then wrote 32 groups of an LMUL 8 slide in 33 to 35 cycles instead of
32 (``top_perm_slide_rate``). Bisection put the drop on that change, and its
cause inside the unit was not traced. The lanes do not fold yet,
and the central port reads whole registers with a latency of five cycles, so
the unit still folds in its own four-stage tree. At LMUL 1 unmasked in an idle
unit, the vs2 read is granted in the issue cycle and its words arrive 5 cycles
later. The fourth stage's last fold comes 3 cycles after that, the late write
is granted in that cycle, and it reaches lane 0 3 cycles after the grant. The
last lane 0 word of vd then changes 12 cycles after the micro-op leaves the
permute queue (``top_scalar_issue_alone``), and element 0 is written 11 cycles
after it (``top_perf_scalar_issue``). With a gather on slow memory, two
vfmacc.vv at e64 m8 and a store in flight, it takes 18 cycles
(``top_scalar_issue_busy``). There the whole read of vs2 waits 3 cycles until
group-op reads already placed have left all four banks, and the write of group
0 then waits up to 3 cycles for a free read of the old group two cycles ahead.
Behind a gather, FMAs, a store stream and a slide, at e32, masked and
unmasked, vcpop.m takes up to 13 cycles, vmv.x.s 8 and vredsum.vs 19
(``top_scalar_issue_heavy``).

Memory units
------------

The TLB compares a lookup in its acceptance cycle and answers from a register
one cycle later. A walker answer is registered once before it is installed,
so ``walk_done`` comes two cycles after the answer, together with the entry.
An install drops any entry that overlaps the new page. The page of every walk
slot is compared with every entry in every cycle, and the answer registers the
compares of its slot, so the install starts from registered match bits. An
entry written by the install of the cycle before takes the compare with that
install's page instead, also registered with the answer. Replacement takes an
invalid entry first, then a round-robin pointer. A walk that ends in a fault
is told only to a port whose request attributes match those of the walk, and
a slot that holds a fault can be reused when no slot is free.

An M-mode lookup is answered as an identity hit and never walks or installs.
Lookups carry the page number up to bit ``PA_W`` - 1 of the address, and the
bits above the Sv39 page number are used only for that identity answer.

Every lookup in flight belongs to an unretired instruction, because a load
or store reports its status only once it is translated, so the TLB takes the
kill without its mask. It registers the broadcast, and in the next cycle it
forgets every waiter and every kept fault and marks the lookups taken in that
cycle, which then neither join nor start a walk. A walk in flight is never
dropped, and its answer is still installed. Synthesized alone (``make
synth_unit UNIT=bv_tlb``), the TLB is 17,091 cells and meets 2.5 ns with
789 ps to spare.

Load unit
~~~~~~~~~

The load unit has two engines behind one set of ports. The line engine
(``bv_load_line``, with its translation ring in ``bv_load_ring`` and its
write side in ``bv_load_fill``) takes unit-stride, fault-only-first,
whole-register and mask loads. The gather engine (``bv_load_gather`` with
``bv_load_gather_reads``, ``bv_load_pass``, ``bv_load_request``,
``bv_load_records`` and ``bv_load_steer``) takes strided, indexed and segment
loads. A load waits at
the port until the other engine is idle, so the two never hold loads at the
same time and every port has one driver.

Each engine holds two loads, one issuing and one finishing its writes. It
takes the next load once the previous one has sent every read and reported
its status, and it answers the store check for both.

The line engine runs each load through setup, v0 reads and the run. Lines are
looked up in order with a window of four, so walks for later pages run ahead,
and reads leave only from the oldest translated line. Each destination group
is written once with full strobes, merging memory bytes with the old value
kept in a 64 x 256 buffer. Beats of the issuing load are taken into a
6-entry queue, tagged with its generation, as soon as the writing load has
all of its own, and the write side takes the next load in the cycle the last
one is done, so a stream of unit-stride loads keeps one beat a cycle. A
load's line range grows as each line is translated and blocks younger stores
until its last beat has been taken. A fault-only-first load that faults past element 0 reports the trimmed vl
instead of a trap and fills the elements from the fault upward with old
values. When the issuing load is killed alone, its reads stay queued behind
the writing load's and are dropped as they reach the head. The engine takes
no new load until the writing load is done and the queues are empty, because
after four such kills the 2-bit generation would come round to that of the
dead reads (``load_line_resent``).

The old value of a group is read only when some of its bytes do not come
from memory, and a full group is passed over once the load is translated,
one group a cycle. Reads-done goes out once no group is left to read or
pass over and no register read is in flight, or at the latest once every
group is written, because each old value read by then has been taken by its
write. Done follows the last group write and the reads-done. Without the
second rule, done would wait for the next load's v0 reads, which share the
answer tags, and for the pass over full groups after a late translation
(``bv_load_line_done_chk``).

The unit registers the ROB's kill pulse and mask at its boundary. In the next
cycle, the apply cycle, the registered copy does only two things:

* it sets the killed bit of each load an engine holds (``bv_load_kill``), the
  issuing one and the writing one, and of a load that is taken or handed to
  the write side in that cycle, checked by its ROB index as it moves;
* it clears the killed reports in the six stages of the done delay as they
  move on.

From the cycle after the apply cycle, ``BV_KILL_APPLY_CYCLES`` (2) cycles
after the ROB's kill, the killed bits squash the engine. A
killed issuing load stops its lookups, reads, register reads and reports, and
its ring, pass, request stages and queued requests are cleared. A killed
writing load stops its group writes and reports, and its beat tracking and
records are cleared. Until then a killed load can still look up pages, read
registers, write its own destination groups and send status, reads-done or
done. Dispatch ignores reports for ROB entries it has killed, and the
destination registers cool in the free list before they are reused (see Kill
recovery).

No read leaves in the apply cycle. A memory port that marks the reads of
killed loads by the kill it takes from the ROB, a cycle earlier than the unit,
therefore never misses one, and the beats of every killed read are dropped
there. Reads of the kill cycle carry the killed load's ROB index and are
marked by the port on acceptance.

Gather engine
~~~~~~~~~~~~~

The gather engine works on units, where a unit is an element, or a whole
segment for segment accesses. It runs in four parts:

* Setup multiplies the first strided address (base + first unit x stride)
  out one bit every two cycles, 24 cycles for a nonzero vstart, and reads v0
  when the load is masked. A unit-stride segment load is a strided one whose
  stride is the segment size. Every address add in the engine is split into
  32-bit halves over two stages, because a 64-bit add does not fit a cycle.
* The translation pass (``bv_load_pass``) checks four units a cycle against a
  4-entry page table of the load (virtual page, physical page, page size). A
  unit is checked at its first byte and, when it runs into the next page, at
  that page as well. A new page goes to the TLB, one lookup at a time, and is
  installed in an entry that the request stages have passed. An answer to an
  M-mode lookup is installed as a 2 MiB page, because M mode does not
  translate, so a random gather in M mode needs one lookup per 2 MiB. Table
  entries are tagged with address bits ``PA_W`` - 1 to 12, which are sign
  bits above bit 38 in S and U mode. The first misaligned, non-canonical (in
  M mode, at or above 2^``PA_W``) or faulting unit ends the pass, and the
  status goes out when the pass ends.
* The pass also keeps the load's hull. Every unit that passes the check gives
  the physical lines of its first and last byte in the next cycle. The four
  units of a quad are merged in pairs a cycle later and into the hull a cycle
  after that, and the pass is held open until they are in. A unit that crosses a page sets the hull to
  every line, because its two pages need not be adjacent. A gather inside one
  2 MiB page therefore blocks only stores to the lines it reads between. Index registers are read one group at a time
  into a 4-group queue for the pass and are copied into a 32-group index
  buffer for the request stages. Old destination groups are read in the
  cycles the index reads leave free.
* The request stages (``bv_load_request``, which also holds the setup
  multiplier) take one field a cycle in unit order, only below the
  pass and below a fault: unit generator, field address, page-table lookup
  and coalescing. A single-beat read is queued with the first element of a
  half line, and consecutive elements in the same half line join it without
  limit. Each element leaves a 22-bit record (generation, first of its read,
  line offset, destination group and byte, field) in a 64-entry queue.
* The write side (``bv_load_steer``) takes the returned beats in request
  order as the records consume them, steers each element into an assembly
  group per field, and writes a group once the records have moved past it,
  merged with the old value from its half of a 64 x 256 buffer. The first
  element of the next group is taken in the cycle the last one is flushed.

Records, read tracking and old values carry the load's generation or buffer
half, so the write side finishes one load while the front translates and
requests the next. The register reads (v0, index and old groups, with one
answer tag per read) are kept in ``bv_load_gather_reads``, and the read
tracks and record ownership in ``bv_load_records``. Records of a load killed on the front alone are dropped
when they reach the head, and the memory port drops their beats. The front
takes no new load until they have drained, because the write side would
take them, queued ahead of the new load's records, for the end of its stream
and write old values alone, and a few kills in a row would bring the 2-bit
generation round to theirs. A load killed on the front before it queued a
record leaves nothing to drain, so the front steps its generation past the
write side's while the write side is active, and three such kills in a row
cannot give a new load the generation of the load still writing. The load's
hull blocks younger stores that write into it until the write side has taken
every beat of the load.

Dispatch sends indexed loads with the index group on the P2 list (index
EMUL = index EEW / SEW x LMUL), and segment loads with fields x EMUL data
registers, each renamed. Decode applies the range, alignment and overlap
rules of the RVV specification to both groups. Indexed and segment stores are
decoded the same way, with their fields x EMUL data registers as sources on
the P3 list. Their data and index groups may overlap, because both are read.

The gather engine sustains 0.762 elements a cycle over one vluxei64.v at e64
and m8 (128 random indices into a 256 KiB table under one 2 MiB page, 40-cycle
memory) and 0.813 over a run of four, in ``top_load_gather_rate``.

Store unit
~~~~~~~~~~

The store unit sends writes in program order after retirement. Its front
(``bv_store``) takes, translates and reports one store at a time. It registers each micro-op as it
is taken and decodes it in the next cycle (``bv_store_decode``), because the micro-op arrives late
from the scheduler's select. After a fault or for a misaligned store, the fault scan
(``bv_store_scan``) looks for the first active element of the faulting line, 64 mask bits a cycle,
and its result is registered before it is acted on. Unit-stride, whole-register and mask stores are
translated by line (``bv_store_lines``), and the physical page of each of
their up to 17 lines is kept in registers. Strided, indexed and segment stores run in element mode,
in the cursor of ``bv_store_element``:

* The cursor holds the virtual address of one element in a register and
  looks up every active element, one a cycle. The next address is the
  current one plus the stride, or the base plus the next index. Indices are
  read one group at a time. A read offered to the register file is offered
  again unchanged until taken, so it waits for a lookup answer that could
  end the pass, and a return of the cursor waits for it.
* After a miss the cursor probes ahead. It goes on looking up later
  elements, so that the TLB starts walks for their pages, until four
  distinct pages have missed, and drops every answer of the probe. Once a
  walk has ended it returns to the element that missed first. Up to four
  walks are then in flight for one store, and pages whose walks have ended
  hit at once when the cursor comes back. A probe never traps, and a
  misaligned or non-canonical element stops it.
* In a probe, an element on a page that has already missed in that probe
  steps on without a lookup. The TLB tells a walk's fault only once to the
  port that waits for it, so a probe lookup made after the walk had faulted
  would take the fault and drop it. The page would then be walked again at
  every return, and a store with many elements on a faulting page never
  finished translating.
* An indexed store takes its data EEW from the micro-op's SEW, its index
  EEW from the width field and its index registers from the P2 list.
* A strided store resumed at a nonzero vstart first forms base + vstart x
  stride by shift and add over the eleven bits of vstart.
* A segment store walks its fields in turn, so a segment costs one lookup
  per field. The field address steps by the EEW, and the last field steps to
  the next segment by the stride less the fields below it, or to the base
  plus the next index. A masked-off segment is skipped in one cycle. A
  unit-stride segment store runs as a strided one whose stride is the
  segment size. Elements are numbered as pairs (segment x fields + field).
* A fault at field f of segment i reports vstart = i and keeps fields 0 to
  f-1 of segment i, as Spike does, so the write pass ends at that pair.
* A misaligned or non-canonical active element traps without a lookup, once
  the answer for the element before it is known.
* Every translated element writes its physical address into a 1,024 x 64
  request RAM (``bv_ram_1r1w``), so the write side never translates again
  and a fence after retirement cannot change where the store writes. A
  segment store has at most 1,024 pairs because fields x EMUL is at most 8.
  The RAM is a ring. Pair p of a store sits at its ring base plus p, and
  the base of the next element store follows the last pair of this one,
  so the cursor translates while the older store's write side still reads
  its entries. A lookup waits while its entry could reach one that the
  older store has not read. The test is registered, so it is made for a
  pair up to eight above the cursor's.
* The write side (``bv_store_scatter``, in the data phase) reads the data groups into a ring
  of eight 256-bit slots, group g of every field in turn (field f sits
  f x EMUL registers above the first, a fractional EMUL counting as one).
  It frees a group's slots together once its last segment is written, reads
  the request RAM for one pair a cycle and merges consecutive written
  elements that fall in one beat into a single write with byte strobes, a
  later element's bytes replacing an earlier one's. A zero stride or a run
  of repeated indices therefore writes its beat once. Only such runs merge,
  so the beats of an ordered scatter still leave in element order, and
  every write of an ordered scatter carries ``ordered`` to the memory port,
  which keeps the store on one ID. A store of eight fields reads no group
  ahead.

The line range of an element-mode store is the span from its lowest to its
highest translated physical line, so its load check is two compares.

A retired store moves from the front to the data phase (``bv_store_back``)
with a copy of its page numbers, mask, registers and byte span, and the front
takes the next store while the data phase reads and writes. An element store
also copies its pair range, field count and registers per field, and the
write side works only from these copies, because the cursor is loaded again
as soon as the next store enters. ``bv_store_back`` also counts the register
reads in flight and lends the read port to the front's mask and index reads,
and it forms the hull of the front's store, which the load check and the
drain use. The unit-stride reads and
beats are formed in ``bv_store_data``. Each data read queues the byte
enables and beat address of the memory beat its answer completes, and the
page of the beat after it, so the next store starts its reads in the cycle
after the last read of the one before. Behind a store with a tail beat (a
base not aligned to 32 bytes) a unit-stride store starts one cycle later.
The register file answers six cycles after the grant, so that gap leaves
the tail beat a cycle with no answer. An element store starts its reads
behind any older store and writes its first element once every older
answer is in, so its beats never meet the older store's. Empty stores wait
until all answers are in. The credit for the write queue counts the beats
owed by reads in flight and the tails still to come, so it never grows
while a read waits to be taken. The write queue
(``bv_store_drain``) holds 16 beats and is read at its head and at the entry
behind it. Because a read is issued only while the queue's beats, the reads
in flight, the tails owed and two more fit in the queue, a stream of one
beat a cycle needs about ten entries behind the register file's six-cycle
answer; with eight entries it wrote 0.75 beats a cycle
(``store_bandwidth_rf6``). It sends the two halves of a
line of one store as a two-beat write, and a beat marked as the first half
waits while its store may still send the second.

An M-mode store is not translated by the TLB's tables. Its lines and
elements carry the full physical page number to the TLB, which answers with
the identity, and a line or element at or above 2^PA_W takes a store access
fault without a lookup, as in the load unit. Outside M mode the Sv39 range
check gives a store page fault.

Only the front holds an unretired store, so only the front is killed. The
unit registers the ROB's kill pulse and mask (its copy is valid
``BV_KILL_APPLY_CYCLES`` after the ROB's kill, two cycles) and uses that copy
only to set the front's killed bit, when the front holds an unretired store
in the kill mask, or to set it as a micro-op is taken in that cycle, when the
micro-op's ROB index is in the mask. From the next cycle the killed bit
stops the front's lookups, mask and index reads, status report, load-check
block and TLB answers, and returns the front to idle. Before that the front
may still send a lookup, a register read or a status report for the killed
store. Answers to its lookups are ignored, and answers to its register
reads are counted, so the next store waits for them as before. A store in the data phase or the write queue
has retired and is never killed.

Memory port
~~~~~~~~~~~

The memory port gives each read a free ID, which is also its read-buffer
slot. Beats leave in request order. The port registers the kill broadcast and
its mask, and in the next cycle marks every busy read ID whose ROB bit is
set, and the ID taken in that cycle if its request's bit is set. Delivery,
the head of the delivery order and the read-buffer writes read the marks, so
a beat of a killed read can still be handed to the load unit until the kill
is applied, and beats that arrive later are dropped. A killed read keeps its
ID until its last beat has arrived and the delivery order has passed it.
Synthesized alone (``make synth_unit UNIT=bv_axi``), the memory port is
17,895 cells and meets 2.5 ns with 103 ps to spare.

Writes are held in 16 slots, one per write awaiting its B response. A slot
keeps the write ID, the beat address, the byte mask, the tag, ``two`` and the
write's place
among the pending writes of its ID, so a B response retires the slot at place
0 of its ID and moves the others up. A line write takes one slot for its two
beats. The ID of a new write is chosen as follows:

* A write marked ``ordered`` takes the ID of the last write accepted when
  that write was ordered and had the same tag, while the ID has writes
  pending, and waits while it
  overlaps a pending write of another ID.
* Any other write that overlaps pending writes takes their ID when they are
  all on one, and waits while they are on two or more. Overlap is tested by
  bytes of the line: each slot keeps a 64-bit byte mask, and a line write's
  second half counts as full until its second beat sets the real strobes.
* A write that overlaps nothing takes the lowest ID with no write pending.
  There are as many IDs as slots, so one is free whenever a slot is.

The overlap test counts a write whose B response arrives in the same cycle, so
a write may join an ID that is about to drain. An R beat or B response with
RRESP or BRESP of SLVERR or DECERR marks its transaction. The read side keeps
the error per read ID until the last beat and looks the AR address up in a
64 x 64 table by RID, whose one-cycle read latency lines up with the pulse.
The write side takes the address from the retiring slot. A read and a write
error in the same cycle share one pulse, which shows the read, and the count
adds two.
