// A store, a gather, loads, a scatter and more stores on eight pages
// behind an sfence.vma and a marker instruction (vadd.vi v28, v28, 1),
// repeated. The fence empties the TLB, so every access of a round walks
// again. The testbench kills once a round, one cycle later in each round, so
// the kills meet the lookups and walks, the index and store data reads, the
// load unit's register writes and the reads and writes of the memory port.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    vsetvli    t0, x0, e64, m2, ta, ma
    vid.v      v20
    vsll.vi    v20, v20, 7
    vmv.v.i    v16, 3
    la         a0, pages
    li         t1, PAGE
    add        a1, a0, t1
    add        a2, a1, t1
    add        a3, a2, t1
    add        a4, a3, t1
    add        a5, a4, t1
    add        a6, a5, t1
    add        a7, a6, t1
    li         t2, 128

    .rept 80
    sfence.vma
    vadd.vi    v28, v28, 1
    vse64.v    v16, (a2)
    vluxei64.v v10, (a1), v20
    vle64.v    v8, (a0)
    vsuxei64.v v10, (a4), v20
    vadd.vv    v16, v16, v8
    vle64.v    v12, (a3)
    vse64.v    v12, (a5)
    vsse64.v   v16, (a6), t2
    vle64.v    v14, (a7)
    .endr
    TEST_PASS

    .data
    .balign PAGE
pages:
    .set page_index, 0
    .rept 8
    random_bytes 4096, 0x2000 + page_index
    .set page_index, page_index + 1
    .endr
