// Ordered scatters with repeated indices and indices that alternate between
// lines, so that merging elements of one beat across an element of another
// line, or writing them on two AXI IDs, would leave an earlier element's
// value. The first case is vsoxei64.v at e64 with byte offsets {0, 64, 0}.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)

    // {0, 64, 0} at e64
    la         a0, index_short
    vsetivli   t0, 3, e64, m1, ta, ma
    vle64.v    v16, (a0)
    la         a1, target
    vsoxei64.v v8, (a1), v16

    // 64 elements at e32 over a few lines, with runs of repeats
    la         a0, index_long
    li         t0, 64
    vsetvli    t0, t0, e32, m2, ta, ma
    vle32.v    v16, (a0)
    addi       a1, a1, 256
    vsoxei32.v v8, (a1), v16

    // the same offsets at e16, e8 and masked
    vsetvli    t0, t0, e16, m1, ta, ma
    addi       a1, a1, 512
    vsoxei32.v v8, (a1), v16
    vsetvli    t0, t0, e8, mf2, ta, ma
    addi       a1, a1, 512
    vsoxei32.v v8, (a1), v16
    la         a0, mask_bits
    vlm.v      v0, (a0)
    vsetvli    t0, t0, e32, m2, ta, mu
    addi       a1, a1, 512
    vsoxei32.v v8, (a1), v16, v0.t
    ld         t1, 0(a1)
    TEST_PASS

    .data
    .balign 64
index_short:
    .dword 0, 64, 0
    .balign 64
index_long:
    .word 0, 64, 0, 128, 64, 4, 68, 0
    .word 8, 8, 72, 8, 136, 12, 140, 12
    .word 192, 0, 196, 4, 192, 200, 60, 124
    .word 56, 120, 56, 184, 248, 244, 0, 64
    .word 16, 80, 16, 144, 20, 84, 20, 148
    .word 24, 24, 24, 88, 152, 216, 24, 88
    .word 32, 96, 160, 224, 36, 100, 164, 228
    .word 40, 40, 104, 104, 168, 168, 232, 40
mask_bits:
    .dword 0xf3b5d1e97a6c2418
operand:
    random_bytes 1024, 0x6b02
    .balign 4096
target:
    .zero 4096
