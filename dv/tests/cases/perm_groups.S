// Slides, vrgather, vrgatherei16, vcompress and viota at every SEW over LMUL 1/8 to 8, masked
// and unmasked, with a tail of three elements. Every instruction comes right after the loads of
// its own sources, so it must wait for their data. vslidedown and vslide1down also run with vd
// on vs2. Slide offsets are 0, 5, VLMAX - 1, 2000 and 2^63 + 3, gather scalars are in range,
// at VLMAX and past 2^63, and index tables reach past VLMAX.
#include "bv_test.h"

// one permute after a fresh vs2 group (and v0 when masked)
.macro one sew, m, text:vararg
  .if \m
    vlm.v      v0, (t5)
    vle\sew\().v v8, (t3)
    \text, v0.t
  .else
    vle\sew\().v v8, (t3)
    \text
  .endif
.endm

// the same after a fresh index group as well
.macro indexed sew, m, text:vararg
    vle\sew\().v v16, (t4)
    one        \sew, \m, \text
.endm

.macro ops sew, m
    one        \sew, \m, vslideup.vx v24, v8, x0
    one        \sew, \m, vslideup.vx v24, v8, a2
    one        \sew, \m, vslideup.vx v24, v8, a6
    one        \sew, \m, vslideup.vx v24, v8, a3
    one        \sew, \m, vslideup.vx v24, v8, a4
    one        \sew, \m, vslideup.vi v24, v8, 19
    one        \sew, \m, vslidedown.vx v24, v8, x0
    one        \sew, \m, vslidedown.vx v24, v8, a2
    one        \sew, \m, vslidedown.vx v24, v8, a6
    one        \sew, \m, vslidedown.vx v24, v8, a3
    one        \sew, \m, vslidedown.vx v24, v8, a4
    one        \sew, \m, vslidedown.vi v24, v8, 31
    one        \sew, \m, vslide1up.vx v24, v8, a7
    one        \sew, \m, vslide1down.vx v24, v8, a7
    one        \sew, \m, vslidedown.vx v8, v8, a2
    one        \sew, \m, vslide1down.vx v8, v8, a7
  .if \sew > 8
    one        \sew, \m, vfslide1up.vf v24, v8, fa0
    one        \sew, \m, vfslide1down.vf v24, v8, fa0
  .endif
    indexed    \sew, \m, vrgather.vv v24, v8, v16
    one        \sew, \m, vrgather.vx v24, v8, a2
    one        \sew, \m, vrgather.vx v24, v8, a6
    one        \sew, \m, vrgather.vx v24, v8, t2
    one        \sew, \m, vrgather.vx v24, v8, a4
    one        \sew, \m, vrgather.vi v24, v8, 0
    one        \sew, \m, vrgather.vi v24, v8, 31
  .if \m
    vlm.v      v0, (t5)
    vlm.v      v1, (t6)
    viota.m    v24, v1, v0.t
  .else
    vlm.v      v1, (t6)
    viota.m    v24, v1
    vlm.v      v1, (t6)
    vle\sew\().v v8, (t3)
    vcompress.vm v24, v8, v1
    vlm.v      v1, (t5)
    vle\sew\().v v8, (t3)
    vcompress.vm v24, v8, v1
  .endif
.endm

// vrgatherei16 where its index group fits in eight registers
.macro ei16 sew, m
    vle16.v    v16, (a5)
    one        \sew, \m, vrgatherei16.vv v24, v8, v16
.endm

.macro block sew, lmul, with_ei16
    vsetvli    t2, x0, e\sew, \lmul, tu, mu
    addi       t0, t2, -3
    addi       a6, t2, -1
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    ops        \sew, 0
    ops        \sew, 1
  .if \with_ei16
    ei16       \sew, 0
    ei16       \sew, 1
  .endif
.endm

TEST_BEGIN(PRIV_M)
    la         t3, operand
    la         t5, mask_bits
    la         t6, select_bits
    la         a5, index_16
    flw        fa0, 4(t3)
    li         a2, 5
    li         a3, 2000
    li         a4, 0x8000000000000003
    li         a7, 0x5a5a5a5a5a5a5a5a

    la         t4, index_8
    block      8, mf8, 1
    block      8, mf4, 1
    block      8, mf2, 1
    block      8, m1, 1
    block      8, m2, 1
    block      8, m4, 1
    block      8, m8, 0

    la         t4, index_16
    block      16, mf4, 1
    block      16, mf2, 1
    block      16, m1, 1
    block      16, m2, 1
    block      16, m4, 1
    block      16, m8, 1

    la         t4, index_32
    block      32, mf2, 1
    block      32, m1, 1
    block      32, m2, 1
    block      32, m4, 1
    block      32, m8, 1

    la         t4, index_64
    block      64, m1, 1
    block      64, m2, 1
    block      64, m4, 1
    block      64, m8, 1
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x71c3
mask_bits:
    random_bytes 128, 0x71d4
select_bits:
    random_bytes 128, 0x71e5
    .balign 8
index_8:
    random_bytes 1024, 0x71f6
index_16:
    .set value, 11
    .rept 512
    .half value % 1100
    .set value, (value * 1103 + 17) % 65536
    .endr
index_32:
    .set value, 13
    .rept 256
    .word value % 300
    .set value, (value * 1103 + 17) % 65536
    .endr
index_64:
    .set value, 17
    .rept 128
    .dword value % 150
    .set value, (value * 1103 + 17) % 65536
    .endr
