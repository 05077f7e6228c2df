// vrgather.vv, .vx, .vi and vrgatherei16.vv on groups of one register at
// every SEW and at LMUL 1/8 to 1, unmasked and masked, with vl at VLMAX and
// three short of it. Indices run past VLMAX, so some elements read zero.
#include "bv_test.h"

.macro gathers
    vrgather.vv     v24, v8, v16
    vrgather.vv     v25, v8, v16, v0.t
    vrgather.vx     v26, v8, a2
    vrgather.vx     v27, v8, a3, v0.t
    vrgather.vx     v28, v8, a5
    vrgather.vi     v29, v8, 9
    vrgather.vi     v30, v8, 31, v0.t
.endm

.macro ei16_gathers
    vrgatherei16.vv v24, v8, v18
    vrgatherei16.vv v25, v8, v18, v0.t
.endm

.macro block sew, lmul, ei16
    vsetvli    t0, x0, e8, m8, ta, ma
    la         a0, old_bytes
    vle8.v     v24, (a0)
    vsetvli    t0, x0, e16, m1, ta, ma
    la         a0, index_16
    vle16.v    v18, (a0)
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    la         a0, index_\sew
    vle\sew\().v v16, (a0)
    la         a0, operand
    vle\sew\().v v8, (a0)
    gathers
  .if \ei16
    ei16_gathers
  .endif
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    addi       a0, a0, 64
    vle\sew\().v v8, (a0)
    gathers
  .if \ei16
    ei16_gathers
  .endif
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    li         a2, 5
    li         a3, 2000
    li         a5, 0x8000000000000003
    block      8, mf8, 1
    block      8, mf4, 1
    block      8, mf2, 1
    block      8, m1, 0
    block      16, mf4, 1
    block      16, mf2, 1
    block      16, m1, 1
    block      32, mf2, 1
    block      32, m1, 1
    block      64, m1, 1
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x6a11
old_bytes:
    random_bytes 1024, 0x6a22
mask_bits:
    random_bytes 128, 0x6a33
    .balign 8
index_8:
    .set value, 7
    .rept 128
    .byte value % 140
    .set value, (value * 1103 + 17) % 65536
    .endr
index_16:
    .set value, 3
    .rept 64
    .half value % 140
    .set value, (value * 1103 + 17) % 65536
    .endr
index_32:
    .set value, 11
    .rept 32
    .word value % 40
    .set value, (value * 1103 + 17) % 65536
    .endr
index_64:
    .set value, 5
    .rept 16
    .dword value % 20
    .set value, (value * 1103 + 17) % 65536
    .endr
