// FP reductions, ordered and unordered, plain and widening, at SEW 16, 32
// and 64 over LMUL 1/2 to 8, unmasked and masked, each with fflags cleared.
// The first case sums {1e8, 1, 1, 0, 0, 0, 0, 0, -1e8} at e32, m1, vl = 9,
// which in element order gives 0.0 with NX, as Spike does.
#include "bv_test.h"

.macro flagged text:vararg
    csrwi      fflags, 0
    \text
.endm

.macro reductions m, wide
  .if \m
    .irp name, vfredusum.vs, vfredosum.vs, vfredmin.vs, vfredmax.vs
    flagged    \name v24, v8, v16, v0.t
    .endr
    .if \wide
    flagged    vfwredusum.vs v24, v8, v16, v0.t
    flagged    vfwredosum.vs v24, v8, v16, v0.t
    .endif
  .else
    .irp name, vfredusum.vs, vfredosum.vs, vfredmin.vs, vfredmax.vs
    flagged    \name v24, v8, v16
    .endr
    .if \wide
    flagged    vfwredusum.vs v24, v8, v16
    flagged    vfwredosum.vs v24, v8, v16
    .endif
  .endif
.endm

.macro block sew, lmul, rounding, wide
    fsrmi      x0, \rounding
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    reductions 0, \wide
    reductions 1, \wide
.endm

.macro sew_blocks sew
    vsetvli    t0, x0, e\sew, m8, ta, ma
    la         a0, operand_\sew
    vle\sew\().v v8, (a0)
    vle\sew\().v v16, (a0)
.endm

TEST_BEGIN(PRIV_M)
    // the review case
    vsetivli   x0, 9, e32, m1, ta, ma
    la         a0, sum_case
    vle32.v    v8, (a0)
    vmv.v.i    v16, 0
    flagged    vfredusum.vs v24, v8, v16
    flagged    vfredosum.vs v25, v8, v16

    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    sew_blocks 16
    block      16, mf4, 0, 1
    block      16, mf2, 1, 1
    block      16, m1, 2, 1
    block      16, m4, 3, 1
    block      16, m8, 4, 0
    sew_blocks 32
    block      32, mf2, 0, 1
    block      32, m1, 1, 1
    block      32, m2, 2, 1
    block      32, m8, 3, 0
    sew_blocks 64
    block      64, m1, 4, 0
    block      64, m4, 0, 0
    block      64, m8, 1, 0
    TEST_PASS

    .data
    .balign 64
sum_case:
    .word 0x4cbebc20, 0x3f800000, 0x3f800000, 0, 0, 0, 0, 0, 0xccbebc20
    .balign 64
mask_bits:
    random_bytes 128, 0x7e01
operand_16:
    .half 0x7c00, 0x3c00, 0x7e00, 0x0001, 0x8000
    random_bytes 1024 - 10, 0x7e16
operand_32:
    .word 0x3f800000, 0x4b800000, 0xbf800000, 0x00000001, 0x7f7fffff, 0x7f7fffff
    random_bytes 1024 - 24, 0x7e32
operand_64:
    .dword 0x3ff0000000000000, 0x4340000000000000, 0xbff0000000000000, 0x7fefffffffffffff
    random_bytes 1024 - 32, 0x7e64
