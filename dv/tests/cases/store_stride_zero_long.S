// vsse8.v with a zero stride at e8 and LMUL 4, vl = 369, so that every
// element writes the last byte of a page, followed by a unit-stride store.
// The elements merge into one beat write, which must hold the last element.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, operand
    vsetvli    t0, x0, e8, m4, ta, ma
    vle8.v     v0, (a0)
    vle8.v     v8, (a0)
    li         t5, 369
    vsetvli    t5, t5, e8, m4, ta, ma
    la         a0, target
    li         t1, 4095
    add        a0, a0, t1
    li         a1, 0
    vsse8.v    v0, (a0), a1
    la         a0, target
    li         t1, 2072
    add        a0, a0, t1
    vse16.v    v8, (a0)
    lh         t4, 6(a0)
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 512, 0x7a01
    .balign PAGE
target:
    .zero 2 * PAGE
