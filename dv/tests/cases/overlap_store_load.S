// Runs of overlapping stores at different widths and offsets, with loads
// behind them that cover parts of several stores, inside a line, across
// beats and across lines.
#include "bv_test.h"

.macro round offset
    addi       a2, a0, \offset
    vsetivli   t0, 16, e32, m1, ta, ma
    vse32.v    v8, (a2)
    addi       a3, a2, 4
    vse32.v    v9, (a3)
    li         t1, 37
    vsetvli    t0, t1, e8, m1, ta, ma
    addi       a3, a2, 3
    vse8.v     v10, (a3)
    vsetivli   t0, 8, e64, m1, ta, ma
    addi       a3, a2, 24
    vle64.v    v12, (a3)
    vse64.v    v11, (a2)
    vsetivli   t0, 16, e16, m1, ta, ma
    addi       a3, a2, 2
    vle16.v    v13, (a3)
    addi       a3, a2, 40
    vse16.v    v12, (a3)
    vsetivli   t0, 24, e32, m1, ta, ma
    vle32.v    v14, (a2)
    vadd.vv    v15, v15, v14
    vadd.vv    v15, v15, v13
.endm

TEST_BEGIN(PRIV_M)
    la         a0, target
    la         a1, source
    vsetvli    t0, x0, e8, m4, ta, ma
    vle8.v     v8, (a1)
    vsetvli    t0, x0, e8, m1, ta, ma
    vmv.v.i    v15, 0

    .irp offset, 0, 8, 24, 56, 104, 160, 248, 512
    round      \offset
    .endr

    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v16, (a0)
    TEST_PASS

    .data
    .balign 64
target:
    random_bytes 1024, 0x2c2c
source:
    random_bytes 512, 0x3d3d
