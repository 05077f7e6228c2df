// Slides, vrgather, vrgatherei16, vcompress and viota at every SEW and at
// LMUL 1/8 to 1, masked and unmasked, with tails, each reading what the
// loads just before it write.
#include "bv_test.h"
#include "perm_after_load.inc"

TEST_BEGIN(PRIV_M)
    scalars
    block      8, mf8, 1, 0
    block      8, mf4, 1, 0
    block      8, mf2, 1, 0
    block      8, m1, 0, 0
    block      16, mf4, 1, 1
    block      16, mf2, 1, 1
    block      16, m1, 1, 1
    block      32, mf2, 1, 1
    block      32, m1, 1, 1
    block      64, m1, 1, 1
    TEST_PASS

    tables     140, 140, 40, 20
