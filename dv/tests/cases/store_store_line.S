// Two retired stores to the same line, in every overlap: the same bytes, a
// partial overlap, and disjoint beats of one line. The tests make the B of
// every write to target slow, so a younger write that overtook an older one
// would reach memory first.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, target
    la         a1, source
    li         t1, 128
    vsetvli    t0, t1, e8, m1, ta, ma
    vle8.v     v8, (a1)
    addi       a2, a1, 128
    vle8.v     v9, (a2)

    // same bytes
    vsetivli   t0, 16, e32, m1, ta, ma
    vse32.v    v8, (a0)
    vse32.v    v9, (a0)

    // partial overlap inside one beat and across beats
    li         t1, 40
    vsetvli    t0, t1, e8, m1, ta, ma
    addi       a3, a0, 8
    vse8.v     v9, (a3)
    addi       a3, a0, 20
    vse8.v     v8, (a3)

    // disjoint beats of one line
    vsetivli   t0, 4, e64, m1, ta, ma
    addi       a3, a0, 64
    vse64.v    v8, (a3)
    addi       a3, a0, 96
    vse64.v    v9, (a3)
    addi       a3, a0, 64
    vse64.v    v9, (a3)

    // read back after the stores
    li         t1, 128
    vsetvli    t0, t1, e8, m1, ta, ma
    vle8.v     v10, (a0)
    TEST_PASS

    .data
    .balign 64
target:
    .zero 128
source:
    random_bytes 256, 0x5151
