// Segment stores: unit-stride, strided and indexed (ordered and unordered)
// with two to eight fields at several EEW, SEW and LMUL, unmasked and
// masked, with vl three short of VLMAX.
#include "bv_test.h"

.macro segments nf, eew, m
    li         t2, 1024
    add        a1, a1, t2
    li         a2, \nf * \eew / 8 + 8
  .if \m
    vsseg\nf\()e\eew\().v v8, (a1), v0.t
    li         t2, 1024
    add        a1, a1, t2
    vssseg\nf\()e\eew\().v v8, (a1), a2, v0.t
    li         t2, 2048
    add        a1, a1, t2
    vsoxseg\nf\()ei\eew\().v v8, (a1), v24, v0.t
    li         t2, 2048
    add        a1, a1, t2
    vsuxseg\nf\()ei\eew\().v v8, (a1), v24, v0.t
  .else
    vsseg\nf\()e\eew\().v v8, (a1)
    li         t2, 1024
    add        a1, a1, t2
    vssseg\nf\()e\eew\().v v8, (a1), a2
    li         t2, 2048
    add        a1, a1, t2
    vsoxseg\nf\()ei\eew\().v v8, (a1), v24
    li         t2, 2048
    add        a1, a1, t2
    vsuxseg\nf\()ei\eew\().v v8, (a1), v24
  .endif
.endm

// Fields of EEW = SEW at one LMUL, index at the same EEW in v24
.macro block sew, lmul, nf
    vsetvli    t0, x0, e\sew, m8, ta, ma
    la         a0, index_\sew
    vle\sew\().v v24, (a0)
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    segments   \nf, \sew, 0
    segments   \nf, \sew, 1
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    vle8.v     v16, (a0)
    la         a1, target
    block      8, m1, 8
    block      8, mf2, 3
    block      16, m2, 4
    block      16, m1, 5
    block      32, m1, 2
    block      32, m4, 2
    block      64, m1, 7
    block      64, m2, 3
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5e61
mask_bits:
    random_bytes 128, 0x5e62
    .balign 8
// Segment offsets, multiples of 64 so that no two segments overlap
index_8:
    .set value, 0
    .rept 1024
    .byte (value % 4) * 64
    .set value, value + 1
    .endr
index_16:
    .set value, 0
    .rept 512
    .half (value % 32) * 64
    .set value, value + 3
    .endr
index_32:
    .set value, 0
    .rept 256
    .word (value % 32) * 64
    .set value, value + 5
    .endr
index_64:
    .set value, 0
    .rept 128
    .dword (value % 32) * 64
    .set value, value + 7
    .endr
    .balign 4096
target:
    .zero 6144 * 16
