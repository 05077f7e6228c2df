// FP reductions with every element masked off and a NaN with a payload in
// element 0 of vs1, at each SEW, for the ordered, unordered and widening sums
// and for min and max. vfwredusum.vs at e32, m2, vl = 30 and v0 = 0 is the
// case of the permute-heavy random seed 506.
#include "bv_test.h"

.macro reductions sew, lmul, wide
    vsetivli   t0, 30, e\sew, \lmul, tu, mu
    vfredusum.vs v4, v8, v16, v0.t
    vfredosum.vs v5, v8, v16, v0.t
    vfredmin.vs v6, v8, v16, v0.t
    vfredmax.vs v7, v8, v16, v0.t
  .if \wide
    vfwredusum.vs v2, v8, v17, v0.t
    vfwredosum.vs v3, v8, v17, v0.t
  .endif
.endm

TEST_BEGIN(PRIV_M)
    la         a0, operands
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    vsetvli    t0, x0, e64, m1, ta, ma
    vmv.v.i    v0, 0

    la         a0, nan_16
    la         a1, nan_32
    la         a2, nan_64
    vsetvli    t0, x0, e16, m1, ta, ma
    vle16.v    v16, (a0)
    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v17, (a1)
    reductions 16, m2, 1

    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v16, (a1)
    vsetvli    t0, x0, e64, m1, ta, ma
    vle64.v    v17, (a2)
    reductions 32, m2, 1

    vsetvli    t0, x0, e64, m1, ta, ma
    vle64.v    v16, (a2)
    reductions 64, m2, 0

    // a signalling NaN, where Spike also raises NV
    csrwi      fflags, 0
    la         a0, signalling_32
    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v16, (a0)
    vsetivli   t0, 30, e32, m2, tu, mu
    vfredusum.vs v4, v8, v16, v0.t
    csrr       a3, fflags
    TEST_PASS

    .data
    .balign 64
nan_16:
    .half      0xfe01, 0xfe01, 0xfe01, 0xfe01
nan_32:
    .word      0xffc00001, 0xffc00001
nan_64:
    .dword     0xfff8000000000001
signalling_32:
    .word      0x7fa00000, 0x7fa00000
operands:
    random_bytes 1024, 0x4a4a
