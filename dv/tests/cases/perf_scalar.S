// Scalar-result latency with nothing else in flight: vcpop.m, vmv.x.s and an
// integer vredsum at LMUL=1, each measured several times.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e32, m1, ta, ma
    la         a0, source
    vle32.v    v1, (a0)
    vle32.v    v3, (a0)
    vlm.v      v0, (a0)

    // not a memory access, so the serial core waits here for the loads
    vsetvli    t0, x0, e32, m1, ta, ma
    .rept 4
    vcpop.m    a1, v0
    vmv.x.s    a2, v1
    vredsum.vs v2, v1, v3
    .endr
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 256, 0xabab
