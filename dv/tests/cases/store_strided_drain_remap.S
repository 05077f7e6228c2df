// A strided store at e32 and LMUL 8 with a 4,096-byte stride puts one
// element in each of 256 pages. Right after it retires, while its writes
// still drain behind a slow L2, a fence flushes the TLB and every one of its
// pages is remapped to the frame of the next page. The draining store must
// keep the frames it was translated to. A second strided store after a
// second fence goes through the new map, so each of its elements lands one
// frame further on.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, source
    vsetvli    t0, x0, e32, m8, ta, ma
    vle32.v    v8, (a1)
    la         a0, pages
    li         t1, PAGE
    vsse32.v   v8, (a0), t1
    sfence.vma

    // page i to frame i + 1, the last to the first
    li         t5, 256
    li         t6, 0
1:
    addi       t4, t6, 1
    andi       t4, t4, 255
    slli       t4, t4, 12
    add        t4, t4, a0
    srli       t4, t4, 12
    slli       t4, t4, 10
    ori        t4, t4, TEST_LEAF_FLAGS
    slli       t3, t6, 12
    add        t3, t3, a0
    pte_address t1, t3, t2
    sd         t4, 0(t1)
    addi       t6, t6, 1
    bne        t6, t5, 1b
    sfence.vma

    vadd.vi    v16, v8, 1
    addi       a2, a0, 64
    li         t1, PAGE
    vsse32.v   v16, (a2), t1
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1024, 0x5e7b
    .balign PAGE
pages:
    .zero 256 * PAGE
