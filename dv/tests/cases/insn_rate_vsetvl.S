// Bursts of LMUL 1 arithmetic with the vsetvl family mixed in, each sent
// into an idle unit behind a scalar store. The instruction port must take one
// instruction a cycle. The first burst has no vsetvl and is the control.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, words
    la         a5, barrier
    li         a1, 16
    li         a2, 0x10               // e32, m1
    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v1, (a0)
    addi       a0, a0, 128
    vle32.v    v2, (a0)
    addi       a0, a0, 128
    vle32.v    v3, (a0)
    fmv.w.x    fa0, a1

    // control: no vsetvl
    sd         zero, 0(a5)
    vadd.vv    v4, v1, v2
    vmul.vv    v5, v2, v3
    vfadd.vv   v6, v1, v3
    vxor.vv    v7, v3, v1
    vmacc.vv   v8, v1, v2
    vfmul.vv   v9, v2, v1
    vsub.vv    v10, v3, v2
    vmulh.vv   v11, v1, v3
    vfsub.vv   v12, v3, v1
    vor.vv     v13, v2, v1
    vmv.x.s    a3, v2
    vand.vv    v14, v1, v3
    vfmin.vv   v15, v1, v2

    // a vsetvl form ahead of every other instruction
    sd         zero, 0(a5)
    vsetvli    t0, a1, e32, m1, ta, ma
    vadd.vv    v4, v1, v2
    vsetvli    t0, x0, e16, m1, tu, mu
    vmul.vv    v5, v2, v3
    vsetivli   t0, 8, e64, m1, ta, mu
    vfadd.vv   v6, v1, v3
    vsetvl     t0, a1, a2
    vxor.vv    v7, v3, v1
    vsetvli    x0, x0, e32, m1, ta, ma
    vmacc.vv   v8, v1, v2
    vsetivli   t0, 31, e8, m1, tu, ma
    vsub.vv    v10, v3, v2
    vsetvli    t0, x0, e32, m1, ta, ma
    vfmul.vv   v9, v2, v1
    vsetvli    t0, a1, e16, m1, ta, ma
    vmv.x.s    a3, v2

    // vsetvl forms back to back between instructions
    sd         zero, 0(a5)
    vsetvli    t0, a1, e8, m1, ta, ma
    vsetvli    t0, x0, e32, m1, ta, ma
    vadd.vv    v16, v1, v2
    vfadd.vf   v17, v2, fa0
    vsetivli   t0, 4, e64, m1, ta, ma
    vsetvl     t0, a1, a2
    vmul.vv    v18, v3, v1
    vor.vv     v19, v1, v3
    vsetvli    t0, x0, e16, m1, ta, ma
    vsetivli   t0, 16, e32, m1, ta, ma
    vfmax.vv   v20, v1, v2
    vmulhu.vv  v21, v2, v3
    vsetvli    t0, x0, e32, m1, tu, mu
    vand.vv    v22, v3, v2
    TEST_PASS

    .data
    .balign 64
words:
    random_bytes 384, 0x71e5
barrier:
    .dword 0
