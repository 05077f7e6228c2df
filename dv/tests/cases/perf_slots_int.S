// The independence pattern with a unit-stride load at 40-cycle memory and an
// integer vadd.vv stream over four accumulators, which measures the integer
// issue slots behind a waiting load today.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    vid.v      v12
    vadd.vi    v16, v12, 3
    vadd.vi    v20, v12, 5
    vadd.vi    v24, v12, 7
    vadd.vi    v28, v12, 9
    la         a2, table
    vle64.v    v0, (a2)
    .rept 8
    vadd.vv    v16, v16, v12
    vadd.vv    v20, v20, v12
    vadd.vv    v24, v24, v12
    vadd.vv    v28, v28, v12
    .endr
    TEST_PASS

    .data
    .balign 64
table:
    random_bytes 512, 0x5107
