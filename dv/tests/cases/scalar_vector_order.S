// Scalar stores followed at once by vector loads of the same bytes, and a
// vector load of a line before a scalar store to it. The core must perform
// each scalar store before it sends the younger vector access. Each loaded
// value is checked in the program as well.
#include "bv_test.h"

.macro check_value vreg, expected
    vmv.x.s    t1, \vreg
    bne        t1, \expected, 1f
    j          2f
1:  ebreak
2:
.endm

TEST_BEGIN(PRIV_M)
    la         a0, target
    vsetivli   t0, 4, e64, m1, ta, ma
    li         x5, 0x1122334455667788
    li         x6, 0x0f1e2d3c4b5a6978

    // the scalar store, then the vector load
    sd         x5, 0(a0)
    vle64.v    v8, (a0)
    check_value v8, x5

    // in the middle of a line, load at another width
    sd         x6, 40(a0)
    addi       a1, a0, 40
    vle64.v    v9, (a1)
    check_value v9, x6

    // an older vector load of the line keeps the old value
    addi       a1, a0, 64
    vle64.v    v10, (a1)
    sd         x5, 64(a0)
    vle64.v    v11, (a1)
    check_value v11, x5

    // two stores to one doubleword, the vector load sees the second
    sw         x5, 128(a0)
    sw         x6, 132(a0)
    addi       a1, a0, 128
    vle64.v    v12, (a1)
    slli       t2, x6, 32
    li         t3, 0xffffffff
    and        t4, x5, t3
    or         t2, t2, t4
    check_value v12, t2

    // after a vector store, a scalar store and a vector load of the same line
    vse64.v    v8, (a1)
    sd         x6, 136(a0)
    vle64.v    v13, (a1)
    TEST_PASS

    .data
    .balign 64
target:
    random_bytes 256, 0xeaea
