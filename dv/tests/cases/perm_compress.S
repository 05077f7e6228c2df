// vcompress.vm and viota.m on groups of one register at every SEW and at
// LMUL 1/8 to 1, viota unmasked and masked, with vl at VLMAX and three short
// of it. The selector and count masks follow the compares that make them.
#include "bv_test.h"

.macro ops
    vcompress.vm v24, v8, v2
    vcompress.vm v25, v8, v0
    viota.m      v26, v2
    viota.m      v27, v2, v0.t
    vmsltu.vx    v3, v8, a2
    vcompress.vm v28, v8, v3
    viota.m      v29, v3, v0.t
.endm

.macro block sew, lmul
    vsetvli    t0, x0, e8, m8, ta, ma
    la         a0, old_bytes
    vle8.v     v24, (a0)
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    la         a0, operand
    vle\sew\().v v8, (a0)
    ops
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    addi       a0, a0, 64
    vle\sew\().v v8, (a0)
    ops
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    addi       a0, a0, 128
    vlm.v      v2, (a0)
    li         a2, 0x70
    block      8, mf8
    block      8, mf4
    block      8, mf2
    block      8, m1
    li         a2, 0x7000
    block      16, mf4
    block      16, mf2
    block      16, m1
    li         a2, 0x70000000
    block      32, mf2
    block      32, m1
    li         a2, 0x7000000000000000
    block      64, m1
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x7b11
old_bytes:
    random_bytes 1024, 0x7b22
mask_bits:
    random_bytes 256, 0x7b33
