// The independence target with vluxei64 at EMUL 1 (SEW 64, LMUL 1).
#include "bv_test.h"
#include "perf_independence.inc"

TEST_BEGIN(PRIV_M)
    fma_setup
    la         a0, operands
    vle64.v    v8, (a0)
    vsetvli    t0, x0, e64, m1, ta, ma
    la         a0, indices_64
    vle64.v    v4, (a0)
    la         a2, table
    vluxei64.v v0, (a2), v4
    vsetvli    t0, x0, e64, m4, ta, ma
    fma_stream v8, v12
    TEST_PASS

    independence_data
