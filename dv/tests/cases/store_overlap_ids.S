// Three overlapping unit-stride stores, the first two on different bytes of
// one beat and the third over half of each. The test holds the writes of the
// first two in the L2, so the third must not go out on the ID of either while
// the other awaits its B response. A second triple does the same across a
// line end. Scalar loads read the result back.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, operand
    vsetvli    t0, x0, e8, m1, ta, ma
    vle8.v     v1, (a0)
    addi       a0, a0, 128
    vle8.v     v2, (a0)
    addi       a0, a0, 128
    vle8.v     v3, (a0)

    // bytes 0 to 15, 16 to 31, then 8 to 23 of one beat
    vsetivli   t0, 16, e8, m1, ta, ma
    la         a1, target
    vse8.v     v1, (a1)
    addi       a2, a1, 16
    vse8.v     v2, (a2)
    addi       a3, a1, 8
    vse8.v     v3, (a3)
    ld         t1, 8(a1)
    ld         t2, 16(a1)

    // 32 bytes each from 144, 176 and 160, the second crossing a line end
    li         t0, 32
    vsetvli    t0, t0, e8, m1, ta, ma
    addi       a2, a1, 144
    vse8.v     v1, (a2)
    addi       a2, a1, 176
    vse8.v     v2, (a2)
    addi       a2, a1, 160
    vse8.v     v3, (a2)
    ld         t1, 168(a1)
    ld         t2, 184(a1)
    TEST_PASS

    .data
    .balign 64
target:
    .zero 256
operand:
    random_bytes 384, 0x6b01
