// A block of a load, an FMA chained on it, a slide, two stores and a
// reduction behind a marker instruction (vadd.vi v28, v28, 1), repeated. The
// testbench kills once after each acceptance of the marker, one cycle later
// in every round (+kill_sweep, +kill_mark=03c0be57), so the kills fall in
// every cycle of the transfers between the units.
#include "bv_test.h"
#include "perf_chain.inc"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, preset
    .irp reg, 4, 16, 20, 24, 28
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr
    la         a0, stream
    la         a1, target
    addi       a2, a1, 512

    .rept 100
    vadd.vi    v28, v28, 1
    vle64.v    v8, (a0)
    vfmacc.vv  v16, v8, v20
    vslidedown.vi v24, v16, 1
    vse64.v    v16, (a1)
    vredsum.vs v4, v24, v4
    vse64.v    v24, (a2)
    .endr
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 320, 0x4b1d
stream:
    fraction_doubles 64, 0x9e9e
target:
    .zero 1024
