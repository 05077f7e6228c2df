// Long divides and multiplies at e64, m8 for a reset of the unit in the
// middle of a divider run. The program runs again from the start after it.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, operand
    vle64.v    v8, (a0)
    addi       a0, a0, 512
    vle64.v    v16, (a0)
    .rept 4
    vdivu.vv   v24, v8, v16
    vmul.vv    v0, v8, v24
    vrem.vx    v16, v24, a0
    vmacc.vv   v8, v16, v0
    .endr
    vse64.v    v8, (a0)
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 2048, 0xd1f0
