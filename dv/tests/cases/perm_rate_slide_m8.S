// One vslidedown.vi and one vslideup.vx at e8, m8 and vl = VLMAX.
#include "bv_test.h"
#include "perm_rate.inc"

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v16, (a0)
    li         a1, 77
    barrier

    vsetvli    t0, x0, e8, m8, ta, ma
    vslidedown.vi v8, v16, 9
    barrier

    vsetvli    t0, x0, e8, m8, ta, ma
    vslideup.vx v24, v16, a1
    TEST_PASS

    rate_data
