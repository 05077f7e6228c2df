// A store followed by a load of the same line. The tests make the store's B
// slow, so a load that read the line before the B would see the old bytes.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, target
    la         a1, source
    vsetivli   t0, 16, e64, m1, ta, ma
    vle64.v    v8, (a1)
    addi       a2, a1, 128
    vle64.v    v9, (a2)

    // whole line, then the same line back
    vsetivli   t0, 8, e64, m1, ta, ma
    vse64.v    v8, (a0)
    vle64.v    v16, (a0)

    // a few bytes in the middle, read back at another element width
    li         t1, 20
    vsetvli    t0, t1, e8, m1, ta, ma
    addi       a3, a0, 70
    vse8.v     v9, (a3)
    vsetivli   t0, 16, e32, m1, ta, ma
    addi       a3, a0, 64
    vle32.v    v17, (a3)

    // the load covers only the second beat of the stored line
    vsetivli   t0, 4, e64, m1, ta, ma
    addi       a3, a0, 128
    vse64.v    v9, (a3)
    addi       a3, a0, 160
    vle64.v    v18, (a3)
    addi       a3, a0, 136
    vle64.v    v19, (a3)
    TEST_PASS

    .data
    .balign 64
target:
    random_bytes 192, 0x6262
source:
    random_bytes 256, 0x7373
