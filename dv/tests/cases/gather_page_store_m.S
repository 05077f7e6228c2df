// The gather and store of gather_page_store.inc in M mode.
#include "bv_test.h"
#include "gather_page_store.inc"

TEST_BEGIN(PRIV_M)
    gather_then_store
