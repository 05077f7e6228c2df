// Widening, narrowing and scalar-operand consumers chained on the load just
// before them, with their other vector operands ready to be read ahead. A
// widening micro-op reads half of a source register, a narrowing one a whole
// register of a wide source, and a .vx or .vf form has one vector source
// fewer. Each runs unmasked and masked, with undisturbed policies, at e32 and
// e16 and LMUL 1/2 to 2 of the narrow operands.
#include "bv_test.h"
#include "perf_chain.inc"

.macro next_load sew, dest
    vle\sew\().v \dest, (a0)
    addi       a0, a0, 64
.endm

.macro pass sew, wide, lmul, wide_lmul, fp, scalar
    la         a0, stream
    li         t2, \scalar
    fmv.d.x    fa0, t2
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    vlm.v      v0, (a3)
    addi       a3, a3, 16

    // widening, the narrow source chained
    next_load  \sew, v8
    vwadd.vv   v16, v8, v12
    next_load  \sew, v8
    vwmacc.vv  v16, v8, v12, v0.t
    next_load  \sew, v8
    vwaddu.wv  v16, v20, v8
    next_load  \sew, v8
    vwmulsu.vv v16, v12, v8, v0.t

    // scalar operand
    next_load  \sew, v8
    vmacc.vx   v24, a4, v8
    next_load  \sew, v8
    vadd.vx    v24, v8, a4, v0.t

.if \fp
    next_load  \sew, v8
    vfwmacc.vv v16, v8, v12
    next_load  \sew, v8
    vfwadd.wv  v16, v20, v8, v0.t
    next_load  \sew, v8
    vfmacc.vf  v24, fa0, v8
    next_load  \sew, v8
    vfmul.vf   v24, v8, fa0, v0.t
.endif

    // narrowing, the wide source chained
    vsetvli    t0, x0, e\wide, \wide_lmul, tu, mu
    next_load  \wide, v20
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    vnsrl.wv   v24, v20, v12
    vsetvli    t0, x0, e\wide, \wide_lmul, tu, mu
    next_load  \wide, v20
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    vnclipu.wv v24, v20, v12, v0.t
.if \fp
    vsetvli    t0, x0, e\wide, \wide_lmul, tu, mu
    next_load  \wide, v20
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    vfncvt.f.f.w v24, v20, v0.t
.endif

    vse\sew\().v v24, (a1)
    addi       a1, a1, 256
    vsetvli    t0, x0, e\wide, \wide_lmul, tu, mu
    vse\wide\().v v16, (a1)
    addi       a1, a1, 512
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, preset
    .irp reg, 12, 16, 20, 24
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr
    la         a1, target
    la         a3, masks
    li         a4, 0x0123456789abcdef

    // the scalar is 1.25, NaN-boxed at each SEW
    pass       32, 64, m2, m4, 1, 0xffffffff3fa00000
    pass       32, 64, m1, m2, 1, 0xffffffff3fa00000
    pass       32, 64, mf2, m1, 1, 0xffffffff3fa00000
    pass       16, 32, m2, m4, 1, 0xffffffffffff3d00
    pass       16, 32, mf2, m1, 1, 0xffffffffffff3d00
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 256, 0x71de
stream:
    fraction_doubles 320, 0x9a11
masks:
    random_bytes 128, 0x3f3f
    .balign 64
target:
    .zero 3840
