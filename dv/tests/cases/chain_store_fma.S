// An FMA stream at three lane reads a cycle (vfmacc.vv at LMUL 4 over four
// accumulators) with a vse64.v of each result right behind the FMA that
// writes it, to rising addresses. The store data reads chain on the FMA
// results and can use only the central phase while the FMA reads in the three
// other banks. More FMAs follow the last store, so that every store drains
// beside them.
#include "bv_test.h"
#include "perf_chain.inc"

.macro fma_then_store acc
    vfmacc.vv  \acc, v4, v8
    vse64.v    \acc, (a1)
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
    fma_then_store v16
    fma_then_store v20
    fma_then_store v24
    fma_then_store v28
    .endr

    .rept 4
    vfmacc.vv  v16, v4, v8
    vfmacc.vv  v20, v4, v8
    vfmacc.vv  v24, v4, v8
    vfmacc.vv  v28, v4, v8
    .endr
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 512, 0x57f3
target:
    .zero 8192
barrier:
    .dword 0
