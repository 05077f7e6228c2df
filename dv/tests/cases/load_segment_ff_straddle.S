// vlseg3e8ff.v whose segment 21 straddles the end of a mapped page into an
// unmapped one. The load trims vl to 21 without a trap and must leave every
// field of segment 21 undisturbed. Spike writes field 0 of segment 21
// (element 21 of v8), which the spec permits, so the trace takes the old
// value there, and only the body is stored to memory.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results
    la         a0, ff_straddle
    li         t1, 64
    add        t1, a0, t1
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e8, m1, tu, mu
    vmv.v.i    v8, 7
    vmv.v.i    v9, 8
    vmv.v.i    v10, 9
    vlseg3e8ff.v v8, (a0)
    csrr       t4, vl
    sd         t4, 0(a1)
    addi       a1, a1, 64
    vsseg3e8.v v8, (a1)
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
    .zero PAGE - 64
ff_straddle:
    random_bytes 64, 0x6464
    random_bytes 64, 0x6565
