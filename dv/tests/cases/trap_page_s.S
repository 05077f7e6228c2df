// S-mode loads and stores that reach an unmapped page take a page fault at the
// first, a middle and the last element. The handler clears vstart and skips
// the instruction, so the page stays unmapped.
#include "bv_test.h"

.macro trap_round offset
    la         a0, unmapped_page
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

    la         a1, unmapped_page
    page_unmap a1, t0, t1

    // the first faulting element is 0, 4 and 7
    trap_round 0
    trap_round 32
    trap_round 56
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrw       vstart, x0
    csrr       t1, mepc
    addi       t1, t1, 4
    csrw       mepc, t1
    ret

    .data
    .balign 64
source:
    random_bytes 64, 0x4d21
    .balign PAGE
    .zero PAGE
unmapped_page:
    .zero PAGE
