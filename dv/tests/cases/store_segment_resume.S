// Segment stores whose faulting field is not the first of its segment: the
// fields below it are written, as Spike does, vstart names the segment, and
// the store resumes there once the handler has mapped the page.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, source
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a1)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)

    // unit-stride, 3 fields of e32, segment 8 has field 1 in the next page
    la         a0, fault_unit
    addi       t1, a0, 100
    page_unmap t1, t2, t3
    li         t1, 20
    vsetvli    t0, t1, e32, m1, ta, ma
    vsseg3e32.v v8, (a0)

    // strided by 40 bytes, 4 fields of e16, segment 3 faults at field 2
    la         a0, fault_strided
    addi       t1, a0, 124
    page_unmap t1, t2, t3
    li         a2, 40
    li         t1, 30
    vsetvli    t0, t1, e16, m1, ta, ma
    vssseg4e16.v v8, (a0), a2

    // ordered, 2 fields of e64 at EMUL 2 and 32-bit indices, segment 5 faults at field 1
    la         a0, index_32
    vsetivli   t0, 12, e32, m1, ta, ma
    vle32.v    v24, (a0)
    la         a0, fault_ordered
    addi       t1, a0, 128
    page_unmap t1, t2, t3
    vsetivli   t0, 12, e64, m2, ta, ma
    vsoxseg2ei32.v v8, (a0), v24

    // unordered and masked, 5 fields of e8, segment 4 faults at field 2
    la         a0, index_8
    vsetivli   t0, 16, e8, m1, ta, ma
    vle8.v     v24, (a0)
    la         a0, fault_unordered
    addi       t1, a0, 30
    page_unmap t1, t2, t3
    vsetivli   t0, 16, e8, m1, ta, mu
    vsuxseg5ei8.v v8, (a0), v24, v0.t
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a1, mtval
    page_map   a1, t1, t2
    ret

    .data
    .balign 64
source:
    random_bytes 1024, 0x5e63
mask_bits:
    .byte 0x36, 0xfb
    .balign 8
index_32:
    .set value, 0
    .rept 12
    .word value * 24
    .set value, value + 1
    .endr
index_8:
    .set value, 0
    .rept 16
    .byte value * 7
    .set value, value + 1
    .endr
    .balign PAGE
    .zero PAGE - 100
fault_unit:
    .zero 256
    .balign PAGE
    .zero PAGE - 124
fault_strided:
    .zero 1280
    .balign PAGE
    .zero PAGE - 128
fault_ordered:
    .zero 320
    .balign PAGE
    .zero PAGE - 30
fault_unordered:
    .zero 128
