// Slides, vrgather, vrgatherei16, vcompress, viota and the whole-register
// moves at every SEW over LMUL 1/2 to 8, unmasked and masked, with vl three
// short of VLMAX. Gather indices run past VLMAX, so some elements read zero.
#include "bv_test.h"

.macro op text:vararg
    \text
.endm

.macro masked_ops m, sew
  .if \m
    vslideup.vx v24, v8, a2, v0.t
    vslideup.vi v24, v8, 3, v0.t
    vslidedown.vx v24, v8, a2, v0.t
    vslidedown.vx v24, v8, a3, v0.t
    vslidedown.vi v24, v8, 7, v0.t
    vslide1up.vx v24, v8, a4, v0.t
    vslide1down.vx v24, v8, a4, v0.t
    vrgather.vv v24, v8, v16, v0.t
    vrgather.vx v24, v8, a2, v0.t
    vrgather.vi v24, v8, 9, v0.t
    viota.m    v24, v2, v0.t
    .if \sew > 8
    vfslide1up.vf v24, v8, fa0, v0.t
    vfslide1down.vf v24, v8, fa0, v0.t
    .endif
  .else
    vslideup.vx v24, v8, a2
    vslideup.vi v24, v8, 3
    vslidedown.vx v24, v8, a2
    vslidedown.vx v24, v8, a3
    vslidedown.vi v24, v8, 7
    vslide1up.vx v24, v8, a4
    vslide1down.vx v24, v8, a4
    vrgather.vv v24, v8, v16
    vrgather.vx v24, v8, a2
    vrgather.vi v24, v8, 9
    viota.m    v24, v2
    vcompress.vm v24, v8, v0
    vcompress.vm v24, v8, v2
    .if \sew > 8
    vfslide1up.vf v24, v8, fa0
    vfslide1down.vf v24, v8, fa0
    .endif
  .endif
.endm

// vrgatherei16 with its indices loaded at e16, where EMUL allows it
.macro ei16_ops sew, lmul, lmul_eighths
  .if 16 * \lmul_eighths / \sew <= 64
    vsetvli    t1, x0, e16, m8, ta, ma
    la         a0, index_16
    vle16.v    v16, (a0)
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    vrgatherei16.vv v24, v8, v16
    vrgatherei16.vv v24, v8, v16, v0.t
    vsetvli    t1, x0, e\sew, m8, ta, ma
    la         a0, index_\sew
    vle\sew\().v v16, (a0)
  .endif
.endm

.macro block sew, lmul, lmul_eighths
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    masked_ops 0, \sew
    masked_ops 1, \sew
    ei16_ops   \sew, \lmul, \lmul_eighths
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
.endm

.macro sew_blocks sew
    vsetvli    t0, x0, e\sew, m8, ta, ma
    la         a0, operand
    vle\sew\().v v8, (a0)
    la         a0, index_\sew
    vle\sew\().v v16, (a0)
  .if \sew < 64
    block      \sew, mf2, 4
  .endif
    block      \sew, m1, 8
    block      \sew, m2, 16
    block      \sew, m4, 32
    block      \sew, m8, 64
    vmv1r.v    v24, v9
    vmv2r.v    v24, v10
    vmv4r.v    v24, v12
    vmv8r.v    v24, v8
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    addi       a0, a0, 128
    vlm.v      v2, (a0)
    la         a0, operand
    flw        fa0, 4(a0)
    li         a2, 5
    li         a3, 2000
    li         a4, 0x5a5a5a5a5a5a5a5a
    sew_blocks 8
    sew_blocks 16
    sew_blocks 32
    sew_blocks 64
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x9e11
mask_bits:
    random_bytes 256, 0x9e22
    .balign 8
index_8:
    random_bytes 1024, 0x9e33
index_16:
    .set value, 7
    .rept 512
    .half value % 1100
    .set value, (value * 1103 + 17) % 65536
    .endr
index_32:
    .set value, 3
    .rept 256
    .word value % 300
    .set value, (value * 1103 + 17) % 65536
    .endr
index_64:
    .set value, 5
    .rept 128
    .dword value % 150
    .set value, (value * 1103 + 17) % 65536
    .endr
