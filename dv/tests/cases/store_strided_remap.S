// A strided store at LMUL 8 with one element in each of 256 pages retires
// and drains behind a slow L2. A fence right after it retires flushes the
// TLB while its writes drain, and it must not translate again. Scalar stores
// wait for its done report, so two of its pages are remapped to other frames
// after the drain, and stores after a second fence must use the new frames.
#include "bv_test.h"

.macro remap va, frame
    pte_address t1, \va, t2
    srli       t3, \frame, 12
    slli       t3, t3, 10
    ori        t3, t3, TEST_LEAF_FLAGS
    sd         t3, 0(t1)
.endm

TEST_BEGIN(PRIV_S)
    la         a1, source
    vsetvli    t0, x0, e32, m8, ta, ma
    vle32.v    v8, (a1)
    la         a0, pages
    li         t1, PAGE
    vsse32.v   v8, (a0), t1
    sfence.vma

    li         t4, 3 * PAGE
    add        a2, a0, t4
    la         a3, spare
    remap      a2, a3
    li         t4, 200 * PAGE
    add        a4, a0, t4
    li         t4, PAGE
    add        a5, a3, t4
    remap      a4, a5
    sfence.vma

    vsetivli   t0, 8, e32, m1, ta, ma
    vadd.vi    v1, v8, 1
    vse32.v    v1, (a2)
    vse32.v    v1, (a4)
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1024, 0x5e7a
    .balign PAGE
pages:
    .zero 256 * PAGE
spare:
    .zero 2 * PAGE
