// Strided stores at every EEW and several SEW and LMUL, with zero, unit,
// wide, negative and line-sized strides, unmasked and masked, and vl three
// short of VLMAX. A zero stride leaves the last active element.
#include "bv_test.h"

.macro strided eew, m
    li         a2, 0
    li         a3, \eew / 8
    li         a4, 3 * \eew / 8
    li         a5, -2 * \eew / 8
    li         a6, 64
    .irp stride, a2, a3, a4, a5, a6
    addi       a1, a1, 512
  .if \m
    vsse\eew\().v v8, (a1), \stride, v0.t
  .else
    vsse\eew\().v v8, (a1), \stride
  .endif
    .endr
.endm

.macro block sew, lmul, eew
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    la         a1, target
    li         t1, 16384
    add        a1, a1, t1
    strided    \eew, 0
    strided    \eew, 1
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    la         a1, target
    block      8, m1, 8
    block      8, mf2, 16
    block      16, m4, 16
    block      16, m1, 64
    block      32, m2, 8
    block      32, m4, 32
    block      64, m1, 64
    block      64, m8, 32
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5e01
mask_bits:
    random_bytes 128, 0x5e02
    .balign 4096
target:
    .zero 32768
