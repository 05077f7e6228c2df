// vlseg2e32.v at e16 and LMUL 1/4 whose segment 6 straddles the end of a
// mapped page: field 0 lies in the mapped page and field 1 in an unmapped
// one. The load traps with vstart 6, the handler maps the page and the load
// resumes. Field 0 of segment 6 is element 12, below the faulting element 13.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results
    la         a0, straddle
    li         t1, 52
    add        t1, a0, t1
    page_unmap t1, t2, t3
    vsetivli   t0, 16, e16, mf4, tu, mu
    vmv.v.i    v4, 3
    vmv.v.i    v5, 4
    vlseg2e32.v v4, (a0)
    vs2r.v     v4, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a2, mtval
    page_map   a2, t1, t2
    ret

    .data
    .balign 64
results:
    .zero 0x1000
    .balign PAGE
    .zero PAGE - 52
straddle:
    random_bytes 52, 0x6666
    random_bytes 128, 0x6767
