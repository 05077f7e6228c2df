// vmv1r.v, vmv2r.v, vmv4r.v and vmv8r.v with vill set (e64 at LMUL 1/2),
// where Spike raises illegal instruction.
#include "bv_test.h"

.macro moves
    la         a0, operand
    vl8re8.v   v8, (a0)
    vmv1r.v    v24, v9
    vmv2r.v    v26, v10
    vmv4r.v    v28, v12
    vmv8r.v    v16, v8
    vmv1r.v    v1, v15
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e8, m1, ta, ma
    moves
    vsetivli   x0, 1, e64, mf2, ta, ma
    moves
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 8192, 0x3c11
