// Stores whose first faulting element lies inside a register group: the
// unit must write every element below it, none above, and resume at the
// reported vstart once the handler has mapped the page.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, source
    vsetvli    t0, x0, e32, m8, ta, ma
    vle32.v    v8, (a1)

    // e32 at LMUL=8, fault at element 25, byte 100 of the register
    la         a0, fault_e32
    addi       t1, a0, 100
    page_unmap t1, t2, t3
    vse32.v    v8, (a0)

    // e8, misaligned start, fault in the middle of a beat
    la         a0, fault_e8
    addi       t1, a0, 45
    page_unmap t1, t2, t3
    li         t1, 100
    vsetvli    t0, t1, e8, m1, ta, ma
    vse8.v     v8, (a0)

    // masked e64, the first faulting element is masked off
    la         a0, mask_bits
    vlm.v      v0, (a0)
    la         a0, fault_e64
    addi       t1, a0, 24
    page_unmap t1, t2, t3
    vsetivli   t0, 16, e64, m1, ta, mu
    vse64.v    v9, (a0), v0.t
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
    random_bytes 512, 0x7171
mask_bits:
    .byte 0x36, 0xfb
    .balign PAGE
    .zero PAGE - 100
fault_e32:
    .zero 512
    .balign PAGE
    .zero PAGE - 45
fault_e8:
    .zero 128
    .balign PAGE
    .zero PAGE - 24
fault_e64:
    .zero 256
