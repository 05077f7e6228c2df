// Loads and a store, each on a fresh page, under a slow walker. The tests
// kill at random, so a kill often lands while a walk is in flight, and the
// killed access is sent again at once and asks for the same page.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, pages
    vsetivli   t0, 8, e64, m1, ta, ma
    vmv.v.i    v16, 1

    .rept 6
    vle64.v    v8, (a0)
    vadd.vv    v16, v16, v8
    li         t1, PAGE
    add        a0, a0, t1
    .endr

    vse64.v    v16, (a0)
    TEST_PASS

    .data
    .balign PAGE
pages:
    .set page_index, 0
    .rept 7
    random_bytes 64, 0x1000 + page_index
    .set page_index, page_index + 1
    .balign PAGE
    .endr
