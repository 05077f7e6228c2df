// Whole-register loads and stores at every EEW and register count, one of
// them with nonzero vstart, and mask loads and stores at vl 1, 13, 1000 and
// VLMAX, the short ones over a register with old contents.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, source
    la         a1, results

    vl1re8.v   v1, (a0)
    vl2re16.v  v2, (a0)
    vl4re32.v  v4, (a0)
    vl8re64.v  v8, (a0)
    vs8r.v     v8, (a1)
    addi       a1, a1, 1024
    vs4r.v     v4, (a1)
    addi       a1, a1, 512
    vs2r.v     v2, (a1)
    addi       a1, a1, 256
    vs1r.v     v1, (a1)
    addi       a1, a1, 128

    addi       t4, a0, 256
    vl8re8.v   v16, (t4)
    vl1re64.v  v24, (t4)
    vl2re32.v  v26, (t4)
    vl4re16.v  v28, (t4)
    vs8r.v     v16, (a1)
    addi       a1, a1, 1024
    vs8r.v     v24, (a1)
    addi       a1, a1, 1024

    // whole-register load and store resumed at a nonzero vstart
    csrwi      vstart, 7
    vl2re32.v  v2, (a0)
    vs2r.v     v2, (a1)
    addi       a1, a1, 256
    csrwi      vstart, 9
    vs4r.v     v4, (a1)
    addi       a1, a1, 512

    // mask loads and stores
    vsetvli    t0, x0, e8, m8, tu, mu
    vlm.v      v3, (a0)
    vsm.v      v3, (a1)
    addi       a1, a1, 128
    .irp vl, 1, 13, 1000
    li         t3, \vl
    vsetvli    t0, t3, e8, m8, tu, mu
    vlm.v      v1, (t4)
    vs1r.v     v1, (a1)
    addi       a1, a1, 128
    vsm.v      v3, (a1)
    addi       a1, a1, 128
    .endr
    vsetivli   t0, 5, e32, m1, tu, mu
    vlm.v      v5, (t4)
    vsm.v      v5, (a1)
    addi       a1, a1, 128
    vs1r.v     v5, (a1)
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1536, 0x5c5c
    .bss
    .balign 64
results:
    .zero 0x4000
