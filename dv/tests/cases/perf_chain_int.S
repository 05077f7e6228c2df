// The chaining pattern with vadd.vv in place of vfmacc.vv, which measures
// integer chaining on a load today.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    chain_program vadd.vv
    TEST_PASS

    chain_data
