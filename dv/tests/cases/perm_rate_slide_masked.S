// 16 independent masked vslidedown.vx, then 16 masked vslideup.vi, at e16,
// m1, vl = VLMAX and mask-undisturbed, each stream behind a barrier.
#include "bv_test.h"
#include "perm_rate.inc"

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    addi       a0, a0, 128
    vle8.v     v24, (a0)
    addi       a0, a0, 128
    vle8.v     v25, (a0)
    li         a1, 3
    barrier

    vsetvli    t0, x0, e16, m1, tu, mu
    .irp vd, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
    vslidedown.vx v\vd, v24, a1, v0.t
    .endr
    barrier

    vsetvli    t0, x0, e16, m1, tu, mu
    .irp vd, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
    vslideup.vi v\vd, v25, 7, v0.t
    .endr
    TEST_PASS

    rate_data
