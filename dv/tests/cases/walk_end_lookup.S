// A load and a store to the same fresh page, with a growing number of
// instructions between them, so that over the passes the store's lookup
// meets the cycle in which the load's walk ends. It runs in S mode, because
// M-mode accesses are not translated.
#include "bv_test.h"

.macro pair gap
    vle64.v    v8, (a0)
    .rept \gap
    vadd.vi    v16, v16, 1
    .endr
    addi       a1, a0, 256
    vse64.v    v16, (a1)
    li         t1, PAGE
    add        a0, a0, t1
.endm

TEST_BEGIN(PRIV_S)
    la         a0, pages
    vsetivli   t0, 8, e64, m1, ta, ma
    vmv.v.i    v16, 3
    .irp gap, 0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12, 14, 16, 20
    pair       \gap
    .endr
    TEST_PASS

    .data
    .balign PAGE
pages:
    random_bytes 512, 0xb7b7
    .balign PAGE
    .zero 14 * PAGE
