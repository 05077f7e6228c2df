// The conversions between 8-bit integers and FP16 at SEW 8, over LMUL 1/8 to
// 4, masked and unmasked, with tails and a rounding mode per LMUL. Every
// other FP instruction tried at SEW 8 must trap as illegal, as in Spike.
#include "bv_test.h"
#include "fp_ops.inc"

.macro cvt_block lmul, rounding
    fsrmi      x0, \rounding
    vsetvli    t0, x0, e8, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e8, \lmul, tu, mu
    .irp m, 0, 1
    .irp name, vfwcvt.f.x.v, vfwcvt.f.xu.v
    funary     \name, v8, \m
    .endr
    .irp name, vfncvt.x.f.w, vfncvt.xu.f.w, vfncvt.rtz.x.f.w, vfncvt.rtz.xu.f.w
    funary     \name, v16, \m
    .endr
    .endr
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    vsetvli    t0, x0, e8, m8, ta, ma
    la         a0, integers
    vle8.v     v8, (a0)
    vsetvli    t0, x0, e16, m8, ta, ma
    la         a0, halves
    vle16.v    v16, (a0)
    flh        fa0, 0(a0)
    vmv.v.i    v24, 0

    cvt_block  mf8, 0
    cvt_block  mf4, 1
    cvt_block  mf2, 2
    cvt_block  m1, 3
    cvt_block  m2, 4
    cvt_block  m4, 0

    // illegal at SEW 8
    vsetvli    t0, x0, e8, m1, tu, mu
    funary     vfwcvt.f.f.v, v8, 0
    funary     vfwcvt.xu.f.v, v8, 0
    funary     vfncvt.f.x.w, v16, 0
    funary     vfncvt.f.f.w, v16, 0
    funary     vfcvt.f.x.v, v8, 0
    fvv        vfadd, 0
    flagged    vfmv.v.f v24, fa0
    TEST_PASS

    .data
    .balign 64
integers:
    .byte 0x00, 0xff, 0x80, 0x7f, 0x01, 0xfe, 0x40, 0xc0
    random_bytes 1024 - 8, 0x0e08
halves:
    .half 0x0000, 0x8000, 0x7c00, 0xfc00, 0x7e00, 0x7d01, 0x57f0, 0xd800
    .half 0x5800, 0xd808, 0x3800, 0xb800, 0x3e00, 0xbe00, 0x0001, 0x5bf8
    random_bytes 2048 - 32, 0x1608
mask_bits:
    random_bytes 128, 0x0808
