// Scalar-result instructions at LMUL 1 and every SEW, each behind a load and
// an FMA at LMUL 8 on slow memory and a slide at LMUL 8: vredsum.vs masked and
// unmasked, vredmaxu.vs, vredmin.vs, vcpop.m and vmv.x.s. A scalar store
// starts each group in an idle unit. The timed instructions read none of the
// traffic's registers.
#include "bv_test.h"

.macro traffic sew
    sd         zero, 0(a5)
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v8, (a0)
    vfmacc.vv  v16, v24, v24
    vslidedown.vi v8, v24, 3
    vsetvli    t0, x0, e\sew, m1, ta, ma
.endm

.macro timed sew, source
    traffic    \sew
    vredsum.vs v4, v1, v2
    traffic    \sew
    vredsum.vs v5, v2, v3, v0.t
    traffic    \sew
    vredmaxu.vs v6, v1, v3
    traffic    \sew
    vredmin.vs v7, v3, v2, v0.t
    traffic    \sew
    vcpop.m    a3, v2
    traffic    \sew
    vcpop.m    a3, v3, v0.t
    traffic    \sew
    vmv.x.s    a4, v\source
.endm

TEST_BEGIN(PRIV_M)
    la         a0, table
    la         a5, barrier
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v16, (a0)
    vle64.v    v24, (a0)
    la         a2, words
    vsetvli    t0, x0, e32, m1, ta, ma
    vlm.v      v0, (a2)
    addi       a2, a2, 128
    vle32.v    v1, (a2)
    addi       a2, a2, 128
    vle32.v    v2, (a2)
    addi       a2, a2, 128
    vle32.v    v3, (a2)

    .irp pair, "8, 1", "16, 2", "32, 3", "64, 1"
    timed      \pair
    .endr
    TEST_PASS

    .data
    .balign 64
table:
    random_bytes 1024, 0x5e17
words:
    random_bytes 512, 0x9b9b
barrier:
    .dword 0
