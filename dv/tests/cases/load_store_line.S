// A load of a line followed by a store to it, both retired. The tests make
// the load's R beats slow, so a store written before the beat was handed
// over would break the order. The loaded registers must hold the old bytes.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, target
    la         a1, source
    vsetivli   t0, 16, e64, m1, ta, ma
    vle64.v    v8, (a1)

    // whole line
    vsetivli   t0, 8, e64, m1, ta, ma
    vle64.v    v16, (a0)
    vse64.v    v8, (a0)

    // one beat read, the other beat of the line written
    vsetivli   t0, 4, e64, m1, ta, ma
    addi       a3, a0, 64
    vle64.v    v17, (a3)
    addi       a3, a0, 96
    vse64.v    v8, (a3)

    // overlapping bytes at different widths
    li         t1, 24
    vsetvli    t0, t1, e8, m1, ta, ma
    addi       a3, a0, 136
    vle8.v     v18, (a3)
    vsetivli   t0, 8, e32, m1, ta, ma
    addi       a3, a0, 128
    vse32.v    v8, (a3)
    TEST_PASS

    .data
    .balign 64
target:
    random_bytes 192, 0x8484
source:
    random_bytes 128, 0x9595
