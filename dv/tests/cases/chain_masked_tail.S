// Consumers chained on the load just before them, masked and unmasked, with
// tails: vl is VLMAX or not a multiple of the elements of a group, LMUL is
// fractional or grouped, and SEW runs from 8 to 64 (FP from 16). The integer,
// multiply and FP classes each chain on vs1 or on the accumulator, and the
// masked forms take v0 from a vlm.v or a compare written just before the load
// or between the load and the consumer. Every policy is undisturbed, so every
// consumer also merges its old destination.
#include "bv_test.h"
#include "perf_chain.inc"

.macro next_load sew, dest
    vle\sew\().v \dest, (a0)
    addi       a0, a0, 64
.endm

.macro next_mask
    vlm.v      v0, (a3)
    addi       a3, a3, 8
.endm

.macro pass sew, lmul, avl, fp
    la         a0, stream
    la         a3, masks
    li         t1, \avl
    vsetvli    t0, t1, e\sew, \lmul, tu, mu

    // integer and multiply classes
    next_load  \sew, v8
    vadd.vv    v16, v8, v20
    next_mask
    next_load  \sew, v8
    vadd.vv    v16, v8, v20, v0.t
    next_load  \sew, v8
    vmul.vv    v16, v8, v20, v0.t
    next_load  \sew, v8
    vmacc.vv   v16, v8, v20
    next_load  \sew, v16
    vmacc.vv   v16, v20, v24
    next_mask
    next_load  \sew, v16
    vmacc.vv   v16, v24, v20, v0.t
    vmsltu.vv  v0, v20, v24
    next_load  \sew, v8
    vmacc.vv   v16, v8, v24, v0.t

.if \fp
    // FP class, v0 from a vlm.v, from a compare before the load and from one
    // between the load and the FMA
    next_load  \sew, v8
    vfmacc.vv  v16, v8, v20
    next_mask
    next_load  \sew, v8
    vfmacc.vv  v16, v8, v20, v0.t
    vmflt.vv   v0, v20, v24
    next_load  \sew, v8
    vfmacc.vv  v16, v8, v24, v0.t
    next_load  \sew, v8
    vmfle.vv   v0, v24, v20
    vfmacc.vv  v16, v8, v20, v0.t
    next_load  \sew, v16
    vfmacc.vv  v16, v20, v24
    next_load  \sew, v16
    vfmacc.vv  v16, v24, v20, v0.t
.endif

    vse\sew\().v v16, (a1)
    addi       a1, a1, 512
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, preset
    .irp reg, 16, 20, 24
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr
    la         a1, target

    pass       64, m4, 2048, 1
    pass       64, m4, 37, 1
    pass       64, m2, 19, 1
    pass       64, m1, 2048, 1
    pass       32, m4, 2048, 1
    pass       32, m2, 29, 1
    pass       32, mf2, 11, 1
    pass       16, m4, 250, 1
    pass       16, m1, 45, 1
    pass       16, mf4, 7, 1
    pass       8, m4, 301, 0
    pass       8, m2, 2048, 0
    pass       8, m1, 100, 0
    pass       8, mf8, 13, 0
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 192, 0x3a5c
stream:
    fraction_doubles 256, 0x7a11
masks:
    random_bytes 192, 0x3a55
    .balign 64
target:
    .zero 7168
