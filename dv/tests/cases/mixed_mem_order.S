// Whole-register, mask and masked unit-stride accesses mixed on a small
// window, so that every load has older stores to parts of its lines and
// every store has older loads of its lines still to answer.
#include "bv_test.h"

.macro step offset
    addi       a2, a0, \offset
    vsetvli    t0, x0, e8, m1, ta, mu
    vs1r.v     v8, (a2)
    addi       a3, a2, 40
    vlm.v      v0, (a3)
    addi       a3, a2, 16
    vle8.v     v9, (a3), v0.t
    vse8.v     v10, (a3), v0.t
    vsetivli   t0, 12, e16, m1, ta, mu
    addi       a3, a2, 6
    vse16.v    v9, (a3)
    vl1re16.v  v11, (a2)
    addi       a3, a2, 96
    vsm.v      v0, (a3)
    vsetivli   t0, 8, e64, m1, ta, mu
    vle64.v    v12, (a3), v0.t
    vse64.v    v11, (a2), v0.t
    vadd.vv    v8, v8, v12
    vxor.vv    v10, v10, v11
.endm

TEST_BEGIN(PRIV_M)
    la         a0, window
    la         a1, source
    vl4re8.v   v8, (a1)
    vsetvli    t0, x0, e8, m1, ta, ma
    vmv.v.i    v12, 0

    .irp offset, 0, 32, 64, 8, 200, 136, 256, 48, 120, 0
    step       \offset
    .endr

    vs4r.v     v8, (a1)
    TEST_PASS

    .data
    .balign 64
window:
    random_bytes 512, 0x1357
source:
    random_bytes 512, 0x2468
