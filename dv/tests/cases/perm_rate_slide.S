// 16 independent vslidedown.vi, then 16 independent vslideup.vx, at e8, m1
// and vl = VLMAX, each stream started behind a barrier.
#include "bv_test.h"
#include "perm_rate.inc"

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e8, m1, ta, ma
    vle8.v     v24, (a0)
    addi       a0, a0, 128
    vle8.v     v25, (a0)
    li         a1, 5
    barrier

    vsetvli    t0, x0, e8, m1, ta, ma
    .irp vd, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
    vslidedown.vi v\vd, v24, \vd
    .endr
    barrier

    vsetvli    t0, x0, e8, m1, ta, ma
    .irp vd, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
    vslideup.vx v\vd, v25, a1
    .endr
    TEST_PASS

    rate_data
