// A masked store whose v0 comes from a long compare chain waits in the
// store queue, and a younger load of the same bytes must not pass it.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a1, source
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a1)
    vadd.vi    v16, v8, 3
    la         a0, target

    .irp reg, 24, 25, 26
    vmsltu.vv  v0, v8, v16
    vmseq.vv   v1, v8, v16
    vmor.mm    v0, v0, v1
    vsetivli   t0, 16, e64, m1, ta, ma
    vse64.v    v16, (a0), v0.t
    vle64.v    v\reg, (a0)
    vadd.vi    v16, v16, 5
    vsetvli    t0, x0, e8, m8, ta, ma
    addi       a0, a0, 128
    .endr
    TEST_PASS

    .data
    .balign 64
target:
    random_bytes 384, 0xc8c8
source:
    random_bytes 1024, 0xd9d9
