// The independence target with a gather at EMUL 8 (SEW 64, LMUL 8). The data
// group takes v0 to v7 and the 16-bit indices v8 and v9, so the FMA stream
// reads v12 as both operands.
#include "bv_test.h"
#include "perf_independence.inc"

TEST_BEGIN(PRIV_M)
    fma_setup
    vsetvli    t0, x0, e16, m2, ta, ma
    la         a0, indices_16
    vle16.v    v8, (a0)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a2, table
    vluxei16.v v0, (a2), v8
    vsetvli    t0, x0, e64, m4, ta, ma
    fma_stream v12, v12
    TEST_PASS

    independence_data
