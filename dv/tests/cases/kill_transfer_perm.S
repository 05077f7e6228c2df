// A load feeding slides, gathers, a compress, an iota, a whole-register move
// and a reduction behind a marker instruction (vadd.vi v28, v28, 1),
// repeated. The testbench kills once a round, one cycle later in each round,
// so the kills meet the load's register writes and the permute unit's
// issues, reads and writes.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m2, ta, ma
    la         a0, preset
    .irp reg, 4, 12, 16, 20, 24, 28
    vle64.v    v\reg, (a0)
    addi       a0, a0, 256
    .endr
    vid.v      v6
    vrsub.vi   v6, v6, 15
    vmv.v.i    v0, 5
    la         a0, stream

    .rept 60
    vadd.vi    v28, v28, 1
    vle64.v    v8, (a0)
    vslideup.vi v16, v8, 3
    vrgather.vv v20, v8, v6
    vcompress.vm v24, v8, v0
    vredsum.vs v12, v16, v12
    vslidedown.vi v4, v20, 1
    vslidedown.vi v10, v8, 2
    vrgather.vv v14, v20, v6
    viota.m    v18, v0
    vmv2r.v    v22, v16
    .endr
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 192, 0x77e1
stream:
    fraction_doubles 32, 0x1c3d
