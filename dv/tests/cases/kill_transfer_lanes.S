// A multiply, an FMA and two adds at LMUL 4 behind a marker instruction
// (vadd.vi v28, v28, 1), repeated. The testbench kills once a round, one
// cycle later in each round, so the kills meet the micro-ops on their way
// from dispatch to the three lane queues, from the queues to the sequencer
// and from the sequencer to the lanes.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, preset
    .irp reg, 4, 8, 12, 16, 20, 24, 28
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr

    .rept 60
    vadd.vi    v28, v28, 1
    vmul.vv    v8, v12, v16
    vfmacc.vv  v20, v12, v16
    vadd.vv    v24, v8, v28
    vfadd.vv   v4, v20, v16
    vxor.vv    v8, v24, v12
    .endr
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 448, 0x5a17
