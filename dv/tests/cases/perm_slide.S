// Slides of one register at every SEW and at LMUL 1/8 to 1, unmasked and
// masked, with vl at VLMAX and three short of it. Offsets run from 0 to past
// VLMAX and past 2^63, and each slide follows the load of its source.
#include "bv_test.h"

.macro slides
    vslideup.vx     v24, v8, a2
    vslideup.vx     v25, v8, a3
    vslideup.vx     v26, v8, a5
    vslideup.vi     v27, v8, 0
    vslideup.vi     v28, v8, 3, v0.t
    vslideup.vx     v29, v8, a6, v0.t
    vslidedown.vx   v24, v8, a2
    vslidedown.vx   v25, v8, a3
    vslidedown.vx   v26, v8, a5
    vslidedown.vi   v27, v8, 31
    vslidedown.vi   v28, v8, 7, v0.t
    vslidedown.vx   v29, v8, a6, v0.t
    vslide1up.vx    v24, v8, a4
    vslide1up.vx    v25, v8, a4, v0.t
    vslide1down.vx  v26, v8, a4
    vslide1down.vx  v27, v8, a4, v0.t
.endm

.macro fp_slides
    vfslide1up.vf   v28, v8, fa0
    vfslide1up.vf   v29, v8, fa1, v0.t
    vfslide1down.vf v28, v8, fa1
    vfslide1down.vf v29, v8, fa0, v0.t
.endm

.macro block sew, lmul
    vsetvli    t0, x0, e8, m8, ta, ma
    la         a0, old_bytes
    vle8.v     v24, (a0)
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    la         a0, operand
    vle\sew\().v v8, (a0)
    slides
  .if \sew > 8
    fp_slides
  .endif
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    addi       a0, a0, 64
    vle\sew\().v v8, (a0)
    slides
  .if \sew > 8
    fp_slides
  .endif
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    la         a0, fp_values
    flw        fa0, 0(a0)
    fld        fa1, 8(a0)
    li         a2, 5
    li         a3, 2000
    li         a4, 0x5a5a5a5a5a5a5a5a
    li         a5, 0x8000000000000003
    li         a6, 0
    block      8, mf8
    block      8, mf4
    block      8, mf2
    block      8, m1
    block      16, mf4
    block      16, mf2
    block      16, m1
    block      32, mf2
    block      32, m1
    block      64, m1
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5d11
old_bytes:
    random_bytes 1024, 0x5d22
mask_bits:
    random_bytes 128, 0x5d33
    .balign 8
fp_values:
    .word 0x3fc00000, 0
    .dword 0xc00921fb54442d18
