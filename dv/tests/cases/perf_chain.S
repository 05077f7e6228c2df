// The chaining target: vle64, vfmacc.vv, vse64 at LMUL 4, run with 20-cycle
// memory. Each FMA group must start at most 2 cycles after the load wrote
// that group.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    chain_program vfmacc.vv
    TEST_PASS

    chain_data
