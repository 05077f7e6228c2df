// vmv1r.v, vmv2r.v, vmv4r.v and vmv8r.v under several vtypes, including a
// short vl, each right behind the load of its source. They copy whole
// registers whatever vl holds.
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
    vsetivli   x0, 3, e32, m2, tu, mu
    moves
    vsetvli    t0, x0, e16, m8, tu, mu
    moves
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 8192, 0x3c11
