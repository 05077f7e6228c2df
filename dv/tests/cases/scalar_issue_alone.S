// vcpop.m, vmv.x.s and vredsum.vs at LMUL 1, each sent to an idle unit and
// timed from its permute-queue issue. Every vredsum reads another pair of
// sources, so each result differs from the one before.
#include "bv_test.h"

.macro timed first, second
    vcpop.m    a1, v\second
    vmv.x.s    a2, v\first
    vredsum.vs v2, v\first, v\second
.endm

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e32, m8, ta, ma
    vle32.v    v8, (a0)
    vsetvli    t0, x0, e32, m1, ta, ma
    vlm.v      v0, (a0)

    // not a memory access, so the serial core waits here for the loads
    vsetvli    t0, x0, e32, m1, ta, ma
    .irp pair, "8, 15", "9, 14", "10, 13", "11, 12"
    timed      \pair
    .endr

    vsetvli    t0, x0, e64, m1, ta, ma
    vcpop.m    a1, v0
    vmv.x.s    a2, v12
    vredsum.vs v3, v12, v13
    vsetvli    t0, x0, e8, m1, ta, ma
    vcpop.m    a1, v0
    vmv.x.s    a2, v13
    vredsum.vs v4, v13, v14
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1024, 0x5ca1
