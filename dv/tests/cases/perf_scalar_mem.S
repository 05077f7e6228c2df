// Scalar-result latency with a store and a load in flight ahead of each
// vcpop.m, vmv.x.s and vredsum at LMUL=1. The load fills a register that the
// measured instruction does not read.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e32, m1, ta, ma
    la         a0, source
    la         a1, results
    vle32.v    v1, (a0)
    vle32.v    v3, (a0)
    vlm.v      v0, (a0)

    // not a memory access, so the serial core waits here for the loads
    vsetvli    t0, x0, e32, m1, ta, ma
    .rept 4
    vse32.v    v1, (a1)
    vle32.v    v8, (a0)
    vcpop.m    a2, v0
    vse32.v    v3, (a1)
    vle32.v    v9, (a0)
    vmv.x.s    a3, v1
    vse32.v    v1, (a1)
    vle32.v    v10, (a0)
    vredsum.vs v2, v1, v3
    addi       a1, a1, 128
    .endr
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 256, 0xcdcd
    .bss
    .balign 64
results:
    .zero 1024
