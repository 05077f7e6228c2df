// The chaining kernel over the register assignments of perf_chain_banks with
// vadd.vv as the consumer, for the integer class.
#include "bv_test.h"
#include "perf_chain.inc"
#include "chain_banks.inc"

TEST_BEGIN(PRIV_M)
    chain_banks_program vadd.vv
    TEST_PASS

    chain_banks_data
