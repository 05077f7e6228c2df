// S-mode loads and stores whose page maps outside memory take an access fault
// at the first, a middle and the last element. A handler of the test's own
// takes causes 5 and 7, clears vstart and skips the instruction, and passes
// every other trap to the runtime's handler.
#include "bv_test.h"

// Physical page 0x2_0000_0000 holds no memory.
#define OUTSIDE_PPN 0x200000

.macro trap_round base, offset
    la         a0, \base
    addi       a0, a0, -\offset
    vle64.v    v8, (a0)
    vse64.v    v24, (a0)
    vlse64.v   v8, (a0), t2
    vsse64.v   v24, (a0), t2
.endm

TEST_BEGIN(PRIV_S)
    la         a1, source
    vsetivli   t0, 8, e64, m1, ta, mu
    vle64.v    v24, (a1)
    li         t2, 8

    la         a1, outside_page
    pte_address t0, a1, t1
    li         t1, (OUTSIDE_PPN << 10) | TEST_LEAF_FLAGS
    sd         t1, 0(t0)
    sfence.vma

    // the first faulting element is 0, 4 and 7
    trap_round outside_page, 0
    trap_round outside_page, 32
    trap_round outside_page, 56
    TEST_PASS

// TRAPS
    .globl test_setup
test_setup:
    csrr       t0, mtvec
    la         t1, runtime_vector
    sd         t0, 0(t1)
    la         t0, access_trap
    csrw       mtvec, t0
    ret

    .balign 4
access_trap:
    csrr       t6, mcause
    addi       t6, t6, -5
    beqz       t6, 1f
    addi       t6, t6, -2
    beqz       t6, 1f
    la         t6, runtime_vector
    ld         t6, 0(t6)
    jr         t6
1:
    csrw       vstart, x0
    csrr       t6, mepc
    addi       t6, t6, 4
    csrw       mepc, t6
    mret

    .data
    .balign 8
runtime_vector:
    .dword 0
source:
    random_bytes 64, 0x1e95
    .balign PAGE
    .zero PAGE
outside_page:
    .zero PAGE
