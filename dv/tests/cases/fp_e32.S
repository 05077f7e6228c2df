// Every FP instruction at SEW 32 over LMUL 1/2 to 8, masked and unmasked,
// with tails and a rounding mode per LMUL. The operands start with zeros,
// infinities, NaNs, subnormals and the largest finite values.
#include "bv_test.h"
#include "fp_ops.inc"

TEST_BEGIN(PRIV_M)
    fp_setup   32, flw
    fp_block   32, mf2, 4, 1
    fp_block   32, m1, 0, 1
    fp_block   32, m2, 1, 1
    fp_block   32, m4, 2, 1
    fp_block   32, m8, 3, 0
    TEST_PASS

    .data
    .balign 64
operand_a:
    .word 0x00000000, 0x80000000, 0x3f800000, 0x7f800000, 0xff800000, 0x7fc00000
    .word 0x7f800001, 0x00000001, 0x007fffff, 0x00800000, 0x7f7fffff, 0xff7fffff
    .word 0x3eaaaaab, 0xc0400000, 0x4f000000, 0xcf000001
    random_bytes 1024 - 64, 0x4e32
operand_b:
    .word 0x80000000, 0x00000000, 0x7f800000, 0x7f800000, 0x3f800000, 0x3f800000
    .word 0x3f800000, 0x00000001, 0x80000001, 0x00800000, 0x7f7fffff, 0x7f7fffff
    .word 0x40000000, 0x00000000, 0x80000000, 0x3f000000
    random_bytes 1024 - 64, 0x7a32
mask_bits:
    random_bytes 128, 0x3232
