// M-mode indexed stores to an address above the 48-bit physical space take an
// access fault at the first, a middle and the last element. The test takes
// these traps itself: the handler clears vstart and skips the instruction.
#include "bv_test.h"

#define FAR (1 << 50)

.macro trap_store index
    la         a1, \index
    vle64.v    v16, (a1)
    vsuxei64.v v24, (a0), v16
    vsoxei64.v v24, (a0), v16
    vle64.v    v8, (a0)
.endm

TEST_BEGIN(PRIV_M)
    csrr       s0, mtvec
    la         t0, skip_trap
    csrw       mtvec, t0

    la         a1, source
    vsetivli   t0, 8, e64, m1, ta, mu
    vle64.v    v24, (a1)
    la         a0, buffer

    trap_store far_first
    trap_store far_middle
    trap_store far_last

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
    random_bytes 64, 0x3c51
far_first:
    .dword FAR, 8, 16, 24, 32, 40, 48, 56
far_middle:
    .dword 0, 8, 16, 24, FAR, 40, 48, 56
far_last:
    .dword 0, 8, 16, 24, 32, 40, 48, FAR
    .balign 64
buffer:
    .zero 128
