// Every kind of permute operation that writes part of its destination and
// keeps the rest (integer, widening and FP reductions, vmv.s.x, vfmv.s.f,
// vmsbf.m, vmsif.m and vmsof.m) at LMUL 1, the reductions and scalar moves at
// two or more SEWs. The first round writes registers that read as zero and
// the two rounds after it write the same registers again.
#include "bv_test.h"

.macro fp_sums plain, ordered, wide, wide_ordered
    vfredusum.vs \plain, v1, v2
    vfredosum.vs \ordered, v1, v2
    vfwredusum.vs \wide, v1, v2
    vfwredosum.vs \wide_ordered, v1, v2
.endm

.macro round
    vsetvli    t0, x0, e8, m1, ta, ma
    vredsum.vs v3, v1, v2
    vredmaxu.vs v4, v1, v2
    vwredsum.vs v5, v1, v2
    vwredsumu.vs v6, v1, v2
    vmv.s.x    v7, a1
    vmsbf.m    v30, v1
    vmsif.m    v31, v1, v0.t

    vsetvli    t0, x0, e16, m1, ta, ma
    fp_sums    v8, v9, v10, v11
    vfmv.s.f   v12, fa0

    vsetvli    t0, x0, e32, m1, ta, ma
    vredsum.vs v13, v1, v2
    vredand.vs v14, v1, v2
    vwredsum.vs v15, v1, v2
    vmv.s.x    v16, a1
    fp_sums    v17, v18, v19, v20
    vfredmax.vs v21, v1, v2
    vfmv.s.f   v22, fa1

    vsetvli    t0, x0, e64, m1, ta, ma
    vredsum.vs v23, v1, v2
    vmv.s.x    v25, a1
    vfredusum.vs v26, v1, v2
    vfredosum.vs v27, v1, v2
    vfredmin.vs v28, v1, v2
    vfmv.s.f   v29, fa2
    vmsof.m    v24, v2, v0.t
.endm

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e8, m1, ta, ma
    vle8.v     v1, (a0)
    addi       a0, a0, 128
    vle8.v     v2, (a0)
    addi       a0, a0, 128
    vlm.v      v0, (a0)

    li         a1, 0x5a1c3e7f90b2d461
    li         t1, 0x3c55
    fmv.h.x    fa0, t1
    li         t1, 0xc0490fdb
    fmv.w.x    fa1, t1
    li         t1, 0x3ff8000000000000
    fmv.d.x    fa2, t1

    round
    round
    round
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 384, 0x0d0e
