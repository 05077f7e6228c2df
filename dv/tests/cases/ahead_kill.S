// Chained FMA, multiply-add and add streams behind a marker instruction
// (vadd.vi v28, v28, 1), in two blocks that alternate and use different
// registers. The testbench kills once after each marker, one cycle later in
// every round, so the kills fall while the consumers wait on their loads with
// operands read ahead. A round is seven or six instructions long, so ROB
// indices pass from one block's instructions to the other block's, which read
// other registers.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, preset
    .irp reg, 0, 4, 8, 12, 16, 20, 24, 28
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr
    la         a0, stream
    la         a1, target
    addi       a2, a1, 512

    .rept 45
    vadd.vi    v28, v28, 1
    vle64.v    v8, (a0)
    vfmacc.vv  v16, v8, v20
    vmacc.vv   v24, v28, v0
    vfmacc.vv  v4, v8, v12
    vse64.v    v16, (a1)
    vadd.vv    v0, v24, v28

    vadd.vi    v28, v28, 1
    vle64.v    v12, (a0)
    vfmacc.vv  v20, v12, v4
    vadd.vv    v24, v12, v28
    vfmacc.vv  v16, v20, v4
    vse64.v    v20, (a2)
    .endr
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 512, 0x4e11
stream:
    fraction_doubles 64, 0xb10c
target:
    .zero 1024
