// Every single-width FP instruction at SEW 64 over LMUL 1 to 8, masked and
// unmasked, with tails and a rounding mode per LMUL. The widening forms
// reach FP64 from SEW 32 in fp_e32. The operands start with zeros,
// infinities, NaNs, subnormals and the largest finite values.
#include "bv_test.h"
#include "fp_ops.inc"

TEST_BEGIN(PRIV_M)
    fp_setup   64, fld
    fp_block   64, m1, 3, 0
    fp_block   64, m2, 4, 0
    fp_block   64, m4, 0, 0
    fp_block   64, m8, 1, 0
    TEST_PASS

    .data
    .balign 64
operand_a:
    .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0x7ff0000000000000
    .dword 0xfff0000000000000, 0x7ff8000000000000, 0x7ff0000000000001, 0x0000000000000001
    .dword 0x000fffffffffffff, 0x0010000000000000, 0x7fefffffffffffff, 0xffefffffffffffff
    .dword 0x3fd5555555555555, 0xc008000000000000, 0x43e0000000000000, 0xc3e0000000000001
    random_bytes 1024 - 128, 0x4e64
operand_b:
    .dword 0x8000000000000000, 0x0000000000000000, 0x7ff0000000000000, 0x7ff0000000000000
    .dword 0x3ff0000000000000, 0x3ff0000000000000, 0x3ff0000000000000, 0x0000000000000001
    .dword 0x8000000000000001, 0x0010000000000000, 0x7fefffffffffffff, 0x7fefffffffffffff
    .dword 0x4000000000000000, 0x0000000000000000, 0x8000000000000000, 0x3fe0000000000000
    random_bytes 1024 - 128, 0x7a64
mask_bits:
    random_bytes 128, 0x6464
