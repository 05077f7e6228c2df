// Masked vcpop.m and vredsum.vs at e32 and LMUL 1, with vmv.x.s, each sent
// to an idle unit and timed from its permute-queue issue.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v1, (a0)
    addi       a0, a0, 128
    vle32.v    v2, (a0)
    addi       a0, a0, 128
    vle32.v    v3, (a0)
    addi       a0, a0, 128
    vlm.v      v0, (a0)

    // not a memory access, so the serial core waits here for the loads
    vsetvli    t0, x0, e32, m1, ta, ma
    .irp source, 1, 2, 3
    vcpop.m    a1, v\source, v0.t
    .endr
    vmv.x.s    a2, v1
    vredsum.vs v4, v1, v2, v0.t
    vredsum.vs v5, v2, v3, v0.t
    vredsum.vs v6, v3, v1, v0.t
    vredsum.vs v7, v1, v3, v0.t
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 512, 0x0dd5
