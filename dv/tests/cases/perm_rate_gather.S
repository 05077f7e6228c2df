// 16 independent vrgather.vv at e8 and then at e64, m1 and vl = VLMAX. For
// information, one vrgather.vv at e8, m8, and vrgatherei16.vv at e8, m4 and
// e16, m8 (at e8, m8 its index group would need 16 registers).
#include "bv_test.h"
#include "perm_rate.inc"

.macro gathers
    .irp vd, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
    vrgather.vv v\vd, v24, v25
    .endr
.endm

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e8, m1, ta, ma
    vle8.v     v24, (a0)
    la         a2, indices
    vle8.v     v25, (a2)
    barrier

    vsetvli    t0, x0, e8, m1, ta, ma
    gathers
    barrier

    vsetvli    t0, x0, e64, m1, ta, ma
    vzext.vf8  v26, v25
    vmv1r.v    v25, v26
    barrier
    vsetvli    t0, x0, e64, m1, ta, ma
    gathers
    barrier

    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v16, (a0)
    vle8.v     v24, (a2)
    barrier
    vsetvli    t0, x0, e8, m8, ta, ma
    vrgather.vv v8, v16, v24
    barrier

    vsetvli    t0, x0, e16, m8, ta, ma
    vle16.v    v24, (a2)
    vsetvli    t0, x0, e8, m4, ta, ma
    vle8.v     v16, (a0)
    barrier
    vsetvli    t0, x0, e8, m4, ta, ma
    vrgatherei16.vv v8, v16, v24
    barrier

    vsetvli    t0, x0, e16, m8, ta, ma
    vle16.v    v16, (a0)
    barrier
    vsetvli    t0, x0, e16, m8, ta, ma
    vrgatherei16.vv v8, v16, v24
    TEST_PASS

    rate_data
