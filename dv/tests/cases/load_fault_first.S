// vle32ff.v at LMUL=8 faulting at element 0 traps, the handler maps the
// page and the load resumes. A second vle32ff.v meets an unmapped page at
// element 100 and trims vl to 100 without a trap; vl is stored and the next
// vadd runs at the trimmed length. The same follows for vlseg2e16ff.v.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results

    // fault at element 0
    la         a0, ff_first
    page_unmap a0, t1, t2
    vsetvli    t0, x0, e32, m8, tu, mu
    vmv.v.i    v8, 3
    vle32ff.v  v8, (a0)
    vs8r.v     v8, (a1)
    addi       a1, a1, 1024

    // fault at element 100 trims vl
    la         a0, ff_late
    addi       t1, a0, 400
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e32, m8, tu, mu
    vmv.v.i    v16, 5
    vle32ff.v  v16, (a0)
    csrr       t4, vl
    sd         t4, 0(a1)
    vadd.vi    v16, v16, 1
    addi       a1, a1, 64
    vs8r.v     v16, (a1)
    addi       a1, a1, 1024

    // segment form, trimmed at segment 50
    la         a0, ff_seg
    addi       t1, a0, 200
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e16, m2, tu, mu
    vmv.v.i    v4, 1
    vmv.v.i    v6, 2
    vlseg2e16ff.v v4, (a0)
    csrr       t4, vl
    sd         t4, 0(a1)
    addi       a1, a1, 64
    vs4r.v     v4, (a1)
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
ff_first:
    random_bytes 1024, 0x6161
    .balign PAGE
    .zero PAGE - 400
ff_late:
    random_bytes 400, 0x6262
    .balign PAGE
    .zero PAGE
    .zero PAGE - 200
ff_seg:
    random_bytes 200, 0x6363
