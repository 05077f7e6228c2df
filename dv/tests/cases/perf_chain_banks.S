// The chaining kernel of perf_chain over many register assignments, so that
// every bank offset of the accumulator and of the result from the loaded
// register occurs.
//
// After reset architectural register i maps to physical register i. The
// LMUL 1 loads first rename every architectural register once in a mixed
// order, which returns physical registers 0 to 31 to the free list in that
// order, so later groups are no longer made of consecutive registers. The
// steps then draw their registers from the allocator. The order of the free
// list is the unit's own, so the testbench counts the offsets that occurred
// (+measure_chain_banks) and fails when one is missing.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m1, ta, ma
    la         a2, preset
    .irp reg, 22, 28, 2, 23, 18, 24, 14, 11, 7, 31, 10, 20, 4, 12, 19, 29, 13, 6, 3, 9, 27, 8, 5, 15, 21, 26, 1, 30, 0, 17, 16, 25
    vle64.v    v\reg, (a2)
    addi       a2, a2, 128
    .endr

    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, stream
    la         a1, target
    chain_step vfmacc.vv, v20, v4, v12
    chain_step vfmacc.vv, v0, v28, v16
    chain_step vfmacc.vv, v4, v8, v16
    chain_step vfmacc.vv, v0, v16, v4
    chain_step vfmacc.vv, v0, v28, v12
    chain_step vfmacc.vv, v24, v0, v4
    chain_step vfmacc.vv, v4, v16, v12
    chain_step vfmacc.vv, v0, v24, v16
    chain_step vfmacc.vv, v4, v28, v20
    chain_step vfmacc.vv, v0, v16, v24
    chain_step vfmacc.vv, v24, v0, v4
    chain_step vfmacc.vv, v0, v16, v4
    chain_step vfmacc.vv, v16, v12, v4
    chain_step vfmacc.vv, v4, v16, v8
    chain_step vfmacc.vv, v8, v0, v16
    chain_step vfmacc.vv, v12, v8, v0
    chain_step vfmacc.vv, v4, v16, v0
    chain_step vfmacc.vv, v12, v28, v20
    chain_step vfmacc.vv, v24, v28, v8
    chain_step vfmacc.vv, v28, v16, v12
    chain_step vfmacc.vv, v20, v8, v4
    chain_step vfmacc.vv, v8, v20, v4
    chain_step vfmacc.vv, v4, v16, v8
    chain_step vfmacc.vv, v28, v8, v20
    chain_step vfmacc.vv, v28, v24, v16
    chain_step vfmacc.vv, v28, v12, v16
    chain_step vfmacc.vv, v12, v4, v16
    chain_step vfmacc.vv, v28, v20, v16
    chain_step vfmacc.vv, v8, v0, v12
    chain_step vfmacc.vv, v16, v4, v0
    chain_step vfmacc.vv, v0, v16, v12
    chain_step vfmacc.vv, v28, v20, v24
    chain_step vfmacc.vv, v8, v16, v0
    chain_step vfmacc.vv, v4, v0, v24
    chain_step vfmacc.vv, v12, v4, v16
    chain_step vfmacc.vv, v0, v24, v12
    chain_step vfmacc.vv, v20, v12, v16
    chain_step vfmacc.vv, v12, v16, v4
    chain_step vfmacc.vv, v16, v12, v0
    chain_step vfmacc.vv, v4, v12, v20
    chain_step vfmacc.vv, v16, v12, v28
    chain_step vfmacc.vv, v4, v20, v8
    chain_step vfmacc.vv, v20, v24, v4
    chain_step vfmacc.vv, v16, v0, v24
    chain_step vfmacc.vv, v4, v12, v0
    chain_step vfmacc.vv, v16, v12, v0
    chain_step vfmacc.vv, v0, v24, v20
    chain_step vfmacc.vv, v0, v4, v24
    chain_step vfmacc.vv, v0, v12, v24
    chain_step vfmacc.vv, v24, v12, v0
    chain_step vfmacc.vv, v12, v24, v20
    chain_step vfmacc.vv, v16, v8, v0
    chain_step vfmacc.vv, v16, v8, v0
    chain_step vfmacc.vv, v24, v28, v0
    chain_step vfmacc.vv, v8, v4, v20
    chain_step vfmacc.vv, v4, v0, v24
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 512, 0xb4a5
stream:
    fraction_doubles 3584, 0xc4a1
target:
    .zero 28672
