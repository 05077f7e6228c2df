Interface specification
=======================

Brugge-VPU executes the RISC-V V 1.0 instructions that an out-of-order scalar
core hands it, with VLEN = 1024 and ELEN = 64. The core sends each vector
instruction once it is older than every unresolved branch, together with its
scalar operands and CSR state. The unit answers with a status report per
instruction in program order, returns scalar results as soon as they are
computed, and reports completion after the core has retired the instruction.
Memory is reached through one AXI4 master, and translation through the core's
page-table walker.

Everything here is seen at the ports of ``bv_vpu``. Unit internals are in
``microarchitecture.rst``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``PA_W``
     - 48
     - physical address width in bits
   * - ``TAG_W``
     - 8
     - width of the core's instruction tag

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz, every port sampled on its rising edge
   * - ``rst``
     - in
     - 1
     - synchronous reset, active high

Reset resets the whole unit, so it is the reset of its only clock domain.
Every control state is reset, the register file contents are not. Reset takes
effect at the first rising edge at which ``rst`` is sampled high. From that
edge on, while ``rst`` stays high and in the first cycle after it falls:

* ``s_insn_ready`` and ``s_flush_ready`` are low, so no instruction or flush
  is accepted.
* ``m_status_valid``, ``m_result_valid``, ``m_done_valid``, ``m_ptw_valid``,
  ``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low.
* ``m_axi_rready`` and ``m_axi_bready`` may be high, and anything that
  arrives is dropped.

Every transaction outstanding when reset is asserted is abandoned. The core,
the L2 and the walker must be reset together with the unit, and must not
answer a request made before the reset. After reset every architectural
vector register reads as zero, vl is zero and vtype has vill set, as in Spike.
The second cycle after ``rst`` falls is the first in which an instruction can
be accepted.

Instruction port
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_insn_valid``
     - in
     - 1
     - an instruction is offered
   * - ``s_insn_ready``
     - out
     - 1
     - the unit accepts it in this cycle
   * - ``s_insn_bits``
     - in
     - 32
     - instruction encoding
   * - ``s_insn_tag``
     - in
     - ``TAG_W``
     - core tag, returned with the status, result and done reports
   * - ``s_insn_rs1``
     - in
     - 64
     - value of x[rs1] (AVL, base address or scalar operand)
   * - ``s_insn_rs2``
     - in
     - 64
     - value of x[rs2] (vsetvl vtype, stride)
   * - ``s_insn_frs1``
     - in
     - 64
     - value of f[rs1], NaN-boxed as the core holds it
   * - ``s_insn_frm``
     - in
     - 3
     - frm CSR
   * - ``s_insn_vxrm``
     - in
     - 2
     - vxrm CSR
   * - ``s_insn_vstart``
     - in
     - 11
     - vstart CSR
   * - ``s_insn_priv``
     - in
     - 2
     - effective privilege of data accesses (0 U, 1 S, 3 M)
   * - ``s_insn_sum``
     - in
     - 1
     - mstatus.SUM
   * - ``s_insn_mxr``
     - in
     - 1
     - mstatus.MXR

The core sends vector instructions in program order, one a cycle at most, and
every field is sampled in the cycle of the transfer. Scalar operands that an
instruction does not use are ignored. The privilege, SUM and MXR apply to
every access of the instruction. Accesses in S and U mode are translated with
Sv39 through the walker port. Accesses in M mode are not translated and send
no walk: the physical address is the virtual address, which must lie below
2^``PA_W``.

Status port
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_status_valid``
     - out
     - 1
     - a status report is offered
   * - ``m_status_ready``
     - in
     - 1
     - the core takes it
   * - ``m_status_tag``
     - out
     - ``TAG_W``
     - tag of the instruction
   * - ``m_status_trap``
     - out
     - 1
     - the instruction traps
   * - ``m_status_cause``
     - out
     - 5
     - exception cause (table below), valid with ``m_status_trap``
   * - ``m_status_tval``
     - out
     - 64
     - trap value, valid with ``m_status_trap``
   * - ``m_status_vstart``
     - out
     - 11
     - vstart the core must write, valid with ``m_status_trap``
   * - ``m_status_vl_valid``
     - out
     - 1
     - a fault-only-first load trimmed vl
   * - ``m_status_vl``
     - out
     - 11
     - the new vl, valid with ``m_status_vl_valid``

Exactly one status report is sent for every accepted instruction that is not
killed first, in program order. After a fault-only-first load,
``s_insn_ready`` stays low until that load's status has been transferred, and
the next instruction runs with the vl it reports. A report means that the instruction is either
trap-free or traps as reported. Arithmetic instructions, permutes and the
vsetvl family are reported trap-free as soon as they are decoded, unless they
are illegal. A load or store is reported once every element has been
translated without fault, whether or not its data has moved, or once its
first faulting element is known. A trap-free report does not mean that the
instruction has finished.

In element mode (strided, indexed and segment accesses) a load or store is
reported at most 20 cycles after it leaves its issue queue for its unit, plus
one cycle per element or segment from vstart to vl - 1, one per further field
of each active segment, 9 per 32 bytes of indices, up to 5 for each page that
a load looks up, and the time of its walks (``top_mem_status_sweep_20`` and
``_60`` in ``make test``). Two waits are not bounded per element. A store
that, together with the element store ahead of it, has more than 1,024
elements or fields also waits for that store's writes, and a load that looks
up more than four pages can wait for its own reads.

The unit withholds reports while 24 retired instructions are not yet
released, or 24 physical registers are awaiting release, counting reported
instructions that the core may still retire. A kill therefore always leaves
the unit room for new instructions.

Result port
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_result_valid``
     - out
     - 1
     - a scalar result is sent (no backpressure)
   * - ``m_result_tag``
     - out
     - ``TAG_W``
     - tag of the instruction
   * - ``m_result_fp``
     - out
     - 1
     - destination is f[rd] (vfmv.f.s), otherwise x[rd]
   * - ``m_result_data``
     - out
     - 64
     - value to write to rd; for vfmv.f.s at SEW below 64 it is NaN-boxed
   * - ``m_result_vcfg``
     - out
     - 1
     - the result is from vsetvl, vsetvli or vsetivli
   * - ``m_result_vl``
     - out
     - 11
     - new vl, valid with ``m_result_vcfg``
   * - ``m_result_vtype``
     - out
     - 64
     - new vtype as read by csrr vtype, valid with ``m_result_vcfg``

The vsetvl family, vmv.x.s, vfmv.f.s, vcpop.m and vfirst.m send exactly one
result each, tagged, as soon as it is computed. Results are out of order with
respect to each other and to status reports, so a result may arrive before the
status of its own instruction. A result is sent before the done report of its
instruction. For the vsetvl family ``m_result_data`` equals
the new vl, also when rd is x0. An illegal instruction sends no result.

Retire and kill
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_retire_valid``
     - in
     - 1
     - retires the oldest reported, unretired instruction
   * - ``s_kill``
     - in
     - 1
     - one-cycle pulse, discards every unretired instruction

The core retires instructions in program order, one a cycle at most, and only
after their status has been transferred. A trapping instruction is retired
too, which commits the effects of its elements below the reported vstart, and
the core then kills everything younger. A retired instruction always runs to
completion.

A kill discards every instruction that has not retired, whether reported or
not. When ``s_retire_valid`` and ``s_kill`` are asserted in the same cycle the
retire takes effect first, so the retired instruction survives. No status,
result or done report of a discarded instruction is transferred after the kill
cycle. A status transferred in the kill cycle itself belongs to an
instruction that is being discarded, and the core ignores it. A result in the
kill cycle counts only when its instruction has retired. Done reports concern
retired instructions only and are not affected by a kill. ``s_insn_ready``
is high again at most 6 cycles after the kill cycle. An instruction offered in
the kill cycle is not accepted.

Done port
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_done_valid``
     - out
     - 1
     - an instruction has completed (no backpressure)
   * - ``m_done_tag``
     - out
     - ``TAG_W``
     - tag of the instruction
   * - ``m_done_fflags``
     - out
     - 5
     - accrued exception flags of its active elements (NV, DZ, OF, UF, NX at
       bits 4 to 0)
   * - ``m_done_vxsat``
     - out
     - 1
     - an active element saturated
   * - ``idle``
     - out
     - 1
     - nothing in flight, writes awaiting B included

Every retired instruction gets exactly one done report, in program order, once
all its register writes, memory reads and memory writes are finished. For a
store this is after the B response of its last write. The core ORs the flags
into fflags and vxsat. ``idle`` is high when every accepted instruction has
been killed or has sent its done report and no AXI or walker transaction is
outstanding. ``idle`` can already be high in the cycle of the last done report.

Ordering against scalar accesses
--------------------------------

The unit orders vector accesses among themselves. Ordering between scalar and
vector accesses to the same memory is the core's duty:

* The core sends a vector load or store only after every older scalar store
  has been performed at the L2.
* A scalar load or store younger than a vector store may access memory only
  after the done report of that vector store.
* A scalar store younger than a vector load may be performed only after the
  done report of that load.

Walker port
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_ptw_valid``
     - out
     - 1
     - a walk is requested
   * - ``m_ptw_ready``
     - in
     - 1
     - the walker takes it
   * - ``m_ptw_id``
     - out
     - 2
     - walk ID, unique among walks in flight
   * - ``m_ptw_vpn``
     - out
     - 27
     - Sv39 virtual page number
   * - ``m_ptw_store``
     - out
     - 1
     - the access is a store (a clear D is a page fault)
   * - ``m_ptw_priv``
     - out
     - 2
     - privilege of the access
   * - ``m_ptw_sum``
     - out
     - 1
     - SUM of the access
   * - ``m_ptw_mxr``
     - out
     - 1
     - MXR of the access
   * - ``s_ptw_valid``
     - in
     - 1
     - a walk answer (always accepted)
   * - ``s_ptw_id``
     - in
     - 2
     - ID of the walk answered
   * - ``s_ptw_ppn``
     - in
     - ``PA_W``-12
     - physical page number in 4 KiB units; for a 2 MiB page, that of its
       first 4 KiB page (bits 8 to 0 are ignored)
   * - ``s_ptw_mega``
     - in
     - 1
     - the translation covers a 2 MiB page
   * - ``s_ptw_perm``
     - in
     - 6
     - leaf PTE bits R, W, X, U, A, D at bits 0 to 5
   * - ``s_ptw_fault``
     - in
     - 2
     - 0 none, 1 page fault, 2 access fault

At most four walks are in flight, each for a distinct page, and each ID is
reused only after its answer. The walker must answer every request exactly
once, in any order. It checks the leaf permissions for the request's access
type, privilege, SUM and MXR, and answers a page fault where Spike would take
one. The walker never writes A or D. A leaf with A clear, or a store to a leaf
with D clear, is answered with a page fault, which is what Spike does for an
ISA string without Svadu. Because no walk writes the page table, a store that
is translated and then killed leaves A and D unchanged. A 1 GiB leaf is answered as
the 2 MiB page that contains the address. The unit never drops a walk: an
answer that arrives after its requester was killed is still installed in the
TLB when it carries no fault.

The TLB keeps only successful translations with their permission bits and
checks every hit against the privilege, SUM and MXR of the access. A store
that hits an entry with D clear, or any access that hits an entry with A
clear, walks again, so the walker answers it with a page fault unless
software has set the bit since the entry was filled.

Flush port
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_flush_valid``
     - in
     - 1
     - flush every TLB entry
   * - ``s_flush_ready``
     - out
     - 1
     - the flush is accepted

The core executes sfence.vma and satp writes as serializing. It first kills
every unretired vector instruction, then offers a flush, and sends no further
vector instruction until the flush has been accepted. The unit accepts the
flush only when no walk is in flight, so a walk that meets a flush is answered
and installed first and then cleared. Retired stores keep the translations
they were given before the flush.

AXI4 master
-----------

The master uses the usual AXI4 signal set with 256-bit data, 6-bit read IDs,
4-bit write IDs and ``PA_W``-bit addresses.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``arlen``
     - 0 (one 32-byte beat, address aligned to 32 bytes) or 1 (a whole
       64-byte line, address aligned to 64 bytes)
   * - ``arsize``, ``awsize``
     - 5 (32 bytes)
   * - ``arburst``, ``awburst``
     - INCR
   * - ``awlen``
     - 0 (one 32-byte beat, address aligned to 32 bytes) or 1 (a whole
       64-byte line, address aligned to 64 bytes)
   * - ``arcache``, ``awcache``
     - 4'b0011
   * - ``arprot``, ``awprot``
     - 3'b000
   * - ``arlock``, ``awlock``, ``arqos``, ``awqos``
     - 0

Rules:

* A read ID is not reused until the last beat of its burst has been
  received. The L2 may answer different IDs in any order.
* Each element of a load takes its data from exactly one read. Strided,
  indexed and segment loads use single-beat reads only. One read serves
  every consecutive element in its half line, however many there are, and a
  line is read again when elements of other lines come between.
* Writes on one write ID are performed by the L2 in issue order, and the L2
  may perform writes on different IDs in any order. ``m_axi_awvalid`` and ``m_axi_wvalid`` of a write are asserted in the same
  cycle, and ``m_axi_wvalid`` is never asserted first. The L2 may accept the
  two in either order, as AXI4 allows. The second beat of a line write
  follows its first on W, and may be offered before the AW has been taken
  or a few cycles after the first beat. No other write is offered in
  between.
* Two writes overlap when their strobes share a byte. Until its second beat
  is offered on W, a line write is placed as if that beat changed every byte
  of it, and after that by its strobes.
* A write that overlaps earlier writes still awaiting their B responses is
  issued on the write ID of those writes, behind them, so overlapping writes
  reach memory in issue order without waiting for a B response. When the
  earlier writes it overlaps are on two or more IDs, it waits for B
  responses until they are all on one ID.
* Every write of an ordered indexed store is issued on one write ID while any
  of its earlier writes awaits a B response, so its elements reach memory in
  element order. A write of the store that overlaps pending writes of other
  IDs waits until it overlaps none.
* A write that overlaps no pending write takes a write ID that has no write
  pending. At most 16 writes await their B responses. A write's ID is chosen
  in the cycle before its AW is offered, so a B response taken in that cycle
  or later does not change it.
* A unit-stride, whole-register or mask store sends the two beats of a line
  as one two-beat write when it writes bytes in both, and a single beat
  otherwise. Strided and indexed stores write single beats.
* Every channel honours backpressure, and the L2 must answer every request
  with data or a response. Access faults are reported by the walker only. An
  RRESP or BRESP of SLVERR or DECERR is reported on the bus error port and
  does not change how the access completes.
* Beats of reads whose instruction was killed are accepted and dropped. The
  read ID stays busy until the last beat of the burst has arrived.
* Store writes leave in program order. A store keeps its line range, and
  blocks younger loads of those lines, from the moment it leaves the store
  queue until the B response of its last write. The range of a strided,
  indexed or segment store is every physical line from the lowest to the
  highest line that its active elements touch.
* A strided, indexed or segment store writes one beat per run of consecutive
  active elements (inactive elements between them do not end a run), or
  fields of a segment, in one 32-byte beat, with byte strobes and
  the later element's bytes where two overlap, so a zero stride, or an index
  repeated by consecutive elements, writes the beat once.
* A store write waits while an older, translated load of the same line has a
  read that has not been sent or a beat that has not yet been taken from the
  read buffer.

Bus error port
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_error_valid``
     - out
     - 1
     - a transaction ended with an error response (a one-cycle pulse, no
       backpressure)
   * - ``m_error_write``
     - out
     - 1
     - the error came on B (1) or on R (0)
   * - ``m_error_addr``
     - out
     - ``PA_W``
     - ``araddr`` or ``awaddr`` of the failing transaction
   * - ``m_error_count``
     - out
     - 8
     - errors counted since reset or the last clear, saturating at 255
   * - ``s_error_clear``
     - in
     - 1
     - a one-cycle pulse that sets the count to zero

A bus error cannot be reported precisely, because the instruction that made
the access may already be reported trap-free or retired. The unit completes
every access as usual, with the data returned by the L2 and without a trap or
a retry, and the core treats a bus error as an imprecise error interrupt.

One AR or one AW transaction whose response carries SLVERR or DECERR (RRESP
on any beat, or BRESP) counts as one error, also when its instruction has been
killed. The error is reported with ``m_error_valid`` in the cycle after the
handshake of the last R beat or of the B response. When a read and a write
error are reported in the same cycle, the port shows the read, and both are
counted.

In the cycle after a pulse of ``m_error_valid`` the count has grown by the
one or two errors of that pulse, and it stops at 255. A clear in cycle t sets
the count in cycle t+1 to the number of errors reported in cycle t, which is
zero when there was no pulse. While ``rst`` is high the count is zero and
``m_error_valid`` is low. A transaction outstanding when reset is asserted is
abandoned and never reported.

Memory ordering
---------------

Every element access of an instruction that is not discarded is performed
exactly once. Within the unit the following hold:

* Stores reach memory only after the instruction has retired. Unit-stride,
  strided, whole-register and ordered indexed stores write their elements in
  element order. Segment stores of every form write their segments in
  element order and the fields of a segment in field order.
* Stores that overlap reach memory in program order.
* A load never reads a byte that an older store still has to write. A load
  may pass an older store when their line ranges are disjoint.
* An unordered indexed store whose elements write the same bytes leaves any
  one of their values there. The ordered form leaves the value of the highest
  element. This release writes unordered stores in element order too, so a
  test must not rely on it.
* A store does not write a line that an older load still has to read.

Traps
-----

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - tval
   * - illegal instruction
     - 2
     - the instruction bits
   * - load address misaligned
     - 4
     - virtual address of the element
   * - load access fault
     - 5
     - virtual address of the element
   * - store address misaligned
     - 6
     - virtual address of the element
   * - store access fault
     - 7
     - virtual address of the element
   * - load page fault
     - 13
     - virtual address of the element
   * - store page fault
     - 15
     - virtual address of the element

An illegal instruction reports the vstart it was sent with. A memory trap
reports the index of the faulting element as vstart, and the faulting element
is the lowest active element at or above vstart whose access faults. Elements
below it complete, and no element above it is read or written. The index
counts:

* elements of the EEW, for unit-stride, strided and indexed accesses;
* segments, for segment accesses;
* elements of the EEW across all registers, for whole-register accesses;
* bytes, for vlm.v and vsm.v.

Every element must be aligned to its EEW, otherwise the access raises an
address-misaligned trap at that element. An element that is misaligned raises
the address-misaligned trap, whatever else faults. In S and U mode an element whose
virtual address bits 63 to 38 are not all equal raises a page fault. In M mode
an element with an address bit set at or above bit ``PA_W`` raises an access
fault. A fault-only-first load that faults
at element 0 traps. One that faults at element i > 0 does not trap, reports
``m_status_vl_valid`` with vl = i, and writes elements below i.

A segment access that faults in segment i reports vstart = i with the
address of the first faulting field as tval. A segment load writes no field
of segment i. It may read the fields of segment i below the faulting field,
because all memory is idempotent main memory, but it never reads the
faulting field, a field above it or a later segment. The same holds for a
fault-only-first segment load trimmed to vl = i, which leaves every field of
segment i and above undisturbed as tail.

Spike writes the fields of segment i below the faulting one before it traps
or trims. After a trap those bytes are rewritten when the access resumes at
vstart = i, so the comparison with Spike takes either Spike's value or the
value before the instruction for them, and requires Spike's value for every
other byte. After a trim the comparison takes the value before the
instruction for them, as the specification permits either. A segment store
writes the fields of segment i below the faulting one, as Spike does, and
writes them again when it resumes at vstart = i.

Instructions
------------

The unit decodes every RVV 1.0 encoding and raises an illegal-instruction trap
for reserved encodings, vill, SEW or EEW out of range, EMUL out of range,
misaligned register groups and forbidden overlaps of source and destination
groups. vsetvli and vsetivli with rd = rs1 = x0 that would change VLMAX take
the new vtype and keep vl, limited to the new VLMAX. A nonzero vstart raises an illegal-instruction trap for every vector
instruction other than loads, stores and the vsetvl family, as Spike does and
as the RVV specification permits for arithmetic. Tail and masked-off elements
are always left undisturbed, whatever vta and vma say.

