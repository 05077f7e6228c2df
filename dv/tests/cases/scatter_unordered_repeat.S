// Unordered scatters with repeated indices. A byte that several elements
// write may hold the value of any of them, and the trace lists those bytes.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)

    la         a0, index_long
    li         t0, 64
    vsetvli    t0, t0, e32, m2, ta, ma
    vle32.v    v16, (a0)
    la         a1, target
    vsuxei32.v v8, (a1), v16

    vsetvli    t0, t0, e16, m1, ta, ma
    addi       a1, a1, 512
    vsuxei32.v v8, (a1), v16
    vsetvli    t0, t0, e8, mf2, ta, ma
    addi       a1, a1, 512
    vsuxei32.v v8, (a1), v16
    la         a0, mask_bits
    vlm.v      v0, (a0)
    vsetvli    t0, t0, e64, m4, ta, mu
    addi       a1, a1, 512
    vsuxei32.v v8, (a1), v16, v0.t
    TEST_PASS

    .data
    .balign 64
index_long:
    .word 0, 64, 0, 128, 64, 8, 72, 0
    .word 8, 8, 72, 8, 136, 16, 144, 16
    .word 192, 0, 200, 8, 192, 200, 56, 120
    .word 56, 120, 56, 184, 248, 240, 0, 64
    .word 16, 80, 16, 144, 24, 88, 24, 152
    .word 24, 24, 24, 88, 152, 216, 24, 88
    .word 32, 96, 160, 224, 40, 104, 168, 232
    .word 40, 40, 104, 104, 168, 168, 232, 40
mask_bits:
    .dword 0x5ac3e1d2b4f69788
operand:
    random_bytes 1024, 0x6b03
    .balign 4096
target:
    .zero 4096
