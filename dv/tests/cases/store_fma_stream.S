// A store stream beside an FMA stream at three lane reads a cycle: vfmacc.vv
// at LMUL 4 over four accumulators, each followed by vse64.v at LMUL 4 of a
// register that the FMAs only read, to rising addresses. The store's data
// reads take the central phase, so its 16 beats should go out one a cycle.
// More FMAs follow the last store, so that every store drains beside them.
// Built with STORES_ALONE, the program leaves out the FMAs.
#include "bv_test.h"
#include "perf_chain.inc"

.macro fma acc
#ifndef STORES_ALONE
    vfmacc.vv  \acc, v4, v8
#endif
.endm

.macro fma_and_store acc, store
    fma        \acc
    vse64.v    \store, (a1)
    addi       a1, a1, 512
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, preset
    la         a1, target
    la         a5, barrier
    .irp reg, 0, 4, 8, 12, 16, 20, 24, 28
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr

    sd         zero, 0(a5)
    .rept 4
    fma_and_store v16, v0
    fma_and_store v20, v4
    fma_and_store v24, v8
    fma_and_store v28, v12
    .endr

    // keep the FMA stream going until the last store has drained
    .rept 4
    fma        v16
    fma        v20
    fma        v24
    fma        v28
    .endr
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 512, 0x5707
target:
    .zero 8192
barrier:
    .dword 0
