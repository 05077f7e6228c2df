// Ordered and unordered scatters at every data and index EEW that the SEW
// and LMUL allow, unmasked and masked, with duplicate indices. Each form
// writes its own region. The ordered form must leave the highest element's
// value, and for the unordered form only the bytes that two elements write
// may differ from Spike.
#include "bv_test.h"

.macro scatter order, eew, m
    li         t2, 2048
    add        a1, a1, t2
  .if \m
    vs\order\()xei\eew\().v v8, (a1), v16, v0.t
  .else
    vs\order\()xei\eew\().v v8, (a1), v16
  .endif
.endm

// Indices at EEW eew, then the four stores at SEW and LMUL
.macro block sew, lmul, eew
    vsetvli    t0, x0, e\eew, m8, ta, ma
    la         a0, index_\eew
    vle\eew\().v v16, (a0)
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    scatter    o, \eew, 0
    scatter    o, \eew, 1
    scatter    u, \eew, 0
    scatter    u, \eew, 1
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
    block      8, m1, 16
    block      8, mf2, 64
    block      16, m1, 8
    block      16, m2, 32
    block      32, m1, 16
    block      32, m4, 32
    block      32, m2, 64
    block      64, m1, 8
    block      64, m4, 64
    block      64, m8, 32
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x1d01
mask_bits:
    random_bytes 128, 0x1d02
    .balign 8
// Offsets are multiples of 8 below 2 KiB, with runs of duplicates
index_8:
    .byte 0, 8, 0, 16, 16, 24, 8, 248
    .set value, 1
    .rept 1016
    .byte (value % 31) * 8
    .set value, (value * 7 + 3) % 1021
    .endr
index_16:
    .half 0, 8, 0, 16, 16, 24, 8, 2040
    .set value, 1
    .rept 504
    .half (value % 97) * 8
    .set value, (value * 7 + 3) % 1021
    .endr
index_32:
    .word 0, 8, 0, 16, 16, 24, 8, 2040
    .set value, 1
    .rept 248
    .word (value % 61) * 8
    .set value, (value * 7 + 3) % 1021
    .endr
index_64:
    .dword 0, 8, 0, 16, 16, 24, 8, 2040
    .set value, 1
    .rept 120
    .dword (value % 45) * 8
    .set value, (value * 7 + 3) % 1021
    .endr
    .balign 4096
target:
    .zero 2048 * 45
