// FP divides and square roots at e64, m8 for a reset of the unit in the
// middle of an iterative FP run.
#include "bv_test.h"

.macro fraction_doubles count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .dword 0x3ff0000000000000 + (lcg_state << 16)
    .endr
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, operand
    vle64.v    v8, (a0)
    addi       a0, a0, 512
    vle64.v    v16, (a0)
    .rept 3
    vfdiv.vv   v24, v8, v16
    vfsqrt.v   v0, v24
    vfmacc.vv  v8, v0, v16
    .endr
    vse64.v    v8, (a0)
    TEST_PASS

    .data
    .balign 64
operand:
    fraction_doubles 256, 0xfd10
