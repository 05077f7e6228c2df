// The permutes of perm_after_load at LMUL 2, 4 and 8, and vrgatherei16 at
// e8 and LMUL 1, whose index group spans two registers.
#include "bv_test.h"
#include "perm_after_load.inc"

TEST_BEGIN(PRIV_M)
    scalars
    block      8, m1, 1, 0
    block      8, m2, 1, 0
    block      8, m4, 1, 0
    block      8, m8, 0, 0
    block      16, m2, 1, 1
    block      16, m4, 1, 1
    block      16, m8, 1, 1
    block      32, m2, 1, 1
    block      32, m4, 1, 1
    block      32, m8, 1, 1
    block      64, m2, 1, 1
    block      64, m4, 1, 1
    block      64, m8, 1, 1
    TEST_PASS

    tables     256, 1100, 550, 280
