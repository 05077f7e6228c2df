// Vector stores followed at once by scalar loads of the bytes they write, at
// every access width. The core model performs each scalar load as soon as
// the done report of every older vector store has arrived, and compares the
// value with Spike's. A scalar store after a vector load of its line closes.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, source
    la         a1, target

    // unit-stride store, then loads of its first and last element
    vsetivli   t0, 8, e64, m1, ta, ma
    vle64.v    v8, (a0)
    vse64.v    v8, (a1)
    ld         t1, 0(a1)
    ld         t2, 56(a1)
    lw         t3, 28(a1)

    // masked bytes, then loads of set and clear mask positions
    la         a2, mask_bits
    vlm.v      v0, (a2)
    vsetivli   t0, 31, e8, m1, ta, mu
    vadd.vi    v9, v8, 5
    vse8.v     v9, (a1), v0.t
    lbu        t1, 0(a1)
    lbu        t2, 1(a1)
    lhu        t3, 30(a1)

    // two stores to one line, the load must see the second
    vsetivli   t0, 4, e32, m1, ta, ma
    vadd.vi    v10, v8, 9
    vse32.v    v10, (a1)
    vadd.vi    v11, v8, -3
    vse32.v    v11, (a1)
    lwu        t1, 4(a1)
    lh         t2, 12(a1)

    // whole registers, the load is in the second register
    vs2r.v     v8, (a1)
    ld         t1, 128(a1)
    ld         t2, 248(a1)

    // a long store at LMUL 8, then its last doubleword
    vsetvli    t0, x0, e32, m8, ta, ma
    vid.v      v16
    addi       a3, a1, 256
    vse32.v    v16, (a3)
    ld         t1, 1016(a3)
    lb         t2, 600(a3)

    // mask store, then a byte of it
    vsetvli    t0, x0, e8, m1, ta, ma
    vsm.v      v0, (a1)
    lb         t1, 3(a1)

    // vector load, then a scalar store to its line and a reload
    vsetivli   t0, 8, e64, m1, ta, ma
    vle64.v    v12, (a1)
    li         t1, 0x0123456789abcdef
    sd         t1, 8(a1)
    vle64.v    v13, (a1)
    ld         t2, 8(a1)
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 64, 0x5151
mask_bits:
    .byte 0x5a, 0xc3, 0x0f, 0x81
    .balign 64
target:
    .zero 2048
