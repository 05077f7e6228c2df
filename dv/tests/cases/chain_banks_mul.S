// The chaining kernel over the register assignments of perf_chain_banks with
// vmacc.vv as the consumer, for the multiply class with an accumulator.
#include "bv_test.h"
#include "perf_chain.inc"
#include "chain_banks.inc"

TEST_BEGIN(PRIV_M)
    chain_banks_program vmacc.vv
    TEST_PASS

    chain_banks_data
