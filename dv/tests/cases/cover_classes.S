// One masked and one unmasked instruction of each class under every legal
// SEW and LMUL, then every load and store mode at each EEW.
#include "bv_test.h"

.macro class_round sew, bits, lmul, float
    vsetvli    t0, x0, \sew, \lmul, ta, mu
    vle\bits\().v v8, (a0)
    vle\bits\().v v8, (a0), v0.t
    vse\bits\().v v8, (a1)
    vse\bits\().v v8, (a1), v0.t
    vadd.vv    v16, v8, v24
    vadd.vv    v16, v8, v24, v0.t
    vmul.vv    v16, v8, v24
    vmul.vv    v16, v8, v24, v0.t
.if \float == 1
    vfadd.vv   v16, v8, v24
    vfadd.vv   v16, v8, v24, v0.t
.elseif \float == 2
    vfwcvt.f.x.v v16, v8
    vfwcvt.f.x.v v16, v8, v0.t
.endif
    vslideup.vi v16, v8, 1
    vslideup.vi v16, v8, 1, v0.t
.endm

// Index values of 8 bytes a step, at the index EEW
.macro index_table sew
    vsetvli    t0, x0, \sew, m2, ta, ma
    vid.v      v4
    vsll.vi    v4, v4, 3
.endm

.macro memory_round bits
    vle\bits\().v v8, (a0)
    vse\bits\().v v8, (a1)
    vlse\bits\().v v8, (a0), t2
    vsse\bits\().v v8, (a1), t2
    vl1re\bits\().v v8, (a0)
    vle\bits\()ff.v v8, (a0)
    vlseg2e\bits\().v v8, (a0)
    vsseg2e\bits\().v v8, (a1)
    vlsseg2e\bits\().v v8, (a0), t2
    vssseg2e\bits\().v v8, (a1), t2
    vlseg2e\bits\()ff.v v8, (a0)
.endm

.macro index_round bits
    vluxei\bits\().v v8, (a0), v4
    vloxei\bits\().v v8, (a0), v4
    vsuxei\bits\().v v8, (a1), v4
    vsoxei\bits\().v v8, (a1), v4
    vluxseg2ei\bits\().v v8, (a0), v4
    vsuxseg2ei\bits\().v v8, (a1), v4
.endm

TEST_BEGIN(PRIV_M)
    la         a0, source
    la         a1, sink
    li         t2, 16
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v24, (a0)
    la         t1, mask_bits
    vlm.v      v0, (t1)

    // CLASSES
    class_round e8, 8, mf8, 2
    class_round e8, 8, mf4, 2
    class_round e8, 8, mf2, 2
    class_round e8, 8, m1, 2
    class_round e8, 8, m2, 2
    class_round e8, 8, m4, 2
    class_round e8, 8, m8, 0
    class_round e16, 16, mf4, 1
    class_round e16, 16, mf2, 1
    class_round e16, 16, m1, 1
    class_round e16, 16, m2, 1
    class_round e16, 16, m4, 1
    class_round e16, 16, m8, 1
    class_round e32, 32, mf2, 1
    class_round e32, 32, m1, 1
    class_round e32, 32, m2, 1
    class_round e32, 32, m4, 1
    class_round e32, 32, m8, 1
    class_round e64, 64, m1, 1
    class_round e64, 64, m2, 1
    class_round e64, 64, m4, 1
    class_round e64, 64, m8, 1

    // MEMORY MODES
    vsetvli    t0, x0, e32, m1, ta, ma
    memory_round 8
    memory_round 16
    memory_round 32
    memory_round 64
    vs1r.v     v8, (a1)
    vlm.v      v8, (a0)
    vsm.v      v8, (a1)

    index_table e8
    vsetvli    t0, x0, e32, m1, ta, ma
    index_round 8
    index_table e16
    vsetvli    t0, x0, e32, m1, ta, ma
    index_round 16
    index_table e32
    vsetvli    t0, x0, e32, m1, ta, ma
    index_round 32
    index_table e64
    vsetvli    t0, x0, e32, m1, ta, ma
    index_round 64
    TEST_PASS

    .data
    .balign 64
mask_bits:
    random_bytes 128, 0x0c1a
source:
    random_bytes 1024, 0x2b6d
sink:
    .zero 1024
