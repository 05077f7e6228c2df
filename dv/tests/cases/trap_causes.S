// Misaligned traps of indexed loads and stores at the first, a middle and the
// last element. The test takes these traps itself: the handler clears vstart
// and skips the instruction.
#include "bv_test.h"

.macro trap_pair index
    la         a1, \index
    vle64.v    v16, (a1)
    vluxei64.v v8, (a0), v16
    vsuxei64.v v24, (a0), v16
    vsoxei64.v v24, (a0), v16
.endm

TEST_BEGIN(PRIV_M)
    csrr       s0, mtvec
    la         t0, skip_trap
    csrw       mtvec, t0

    la         a1, source
    vsetivli   t0, 8, e64, m1, ta, mu
    vle64.v    v24, (a1)
    la         a0, buffer

    // misaligned at element 0, 3 and 7
    trap_pair  odd_first
    trap_pair  odd_middle
    trap_pair  odd_last

    // masked off at 3, so the first fault is element 5
    li         t1, 0xf7
    vmv.s.x    v0, t1
    la         a1, odd_middle
    vle64.v    v16, (a1)
    vluxei64.v v8, (a0), v16, v0.t
    vsuxei64.v v24, (a0), v16, v0.t

    csrw       mtvec, s0
    TEST_PASS

// TRAP HANDLER
    .balign 4
skip_trap:
    csrw       vstart, x0
    csrr       t6, mepc
    addi       t6, t6, 4
    csrw       mepc, t6
    mret

    .data
    .balign 64
source:
    random_bytes 64, 0x5a17
odd_first:
    .dword 4, 8, 16, 24, 32, 40, 48, 56
odd_middle:
    .dword 0, 8, 16, 28, 32, 44, 48, 56
odd_last:
    .dword 0, 8, 16, 24, 32, 40, 48, 60
    .balign 64
buffer:
    .zero 128
