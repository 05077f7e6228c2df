// Every FP instruction at SEW 16 over LMUL 1/4 to 8, masked and unmasked,
// with tails and a rounding mode per LMUL. The operands start with zeros,
// infinities, NaNs, subnormals and the largest finite values.
#include "bv_test.h"
#include "fp_ops.inc"

TEST_BEGIN(PRIV_M)
    fp_setup   16, flh
    fp_block   16, mf4, 0, 1
    fp_block   16, mf2, 1, 1
    fp_block   16, m1, 2, 1
    fp_block   16, m2, 3, 1
    fp_block   16, m4, 4, 1
    fp_block   16, m8, 0, 0
    TEST_PASS

    .data
    .balign 64
operand_a:
    .half 0x0000, 0x8000, 0x3c00, 0x7c00, 0xfc00, 0x7e00, 0x7d01, 0x0001
    .half 0x03ff, 0x0400, 0x7bff, 0xfbff, 0x3555, 0xc200, 0x5a00, 0x1000
    random_bytes 1024 - 32, 0x4e16
operand_b:
    .half 0x8000, 0x0000, 0x7c00, 0x7c00, 0x3c00, 0x3c00, 0x3c00, 0x0001
    .half 0x8001, 0x0400, 0x7bff, 0x7bff, 0x4000, 0x0000, 0x8000, 0x0c00
    random_bytes 1024 - 32, 0x7a16
mask_bits:
    random_bytes 128, 0x1616
