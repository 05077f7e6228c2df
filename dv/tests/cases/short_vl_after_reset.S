// Short-vl work as the very first instructions: tail elements come from
// registers never written since reset, which must read as zero. The longer
// body after it gives a reset in mid-traffic something to cut into.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetivli   x0, 4, e32, m1, tu, mu
    la         a0, source
    vle32.v    v1, (a0)
    vadd.vv    v2, v5, v1
    vsetivli   x0, 3, e8, m2, tu, mu
    vadd.vi    v6, v8, 9
    vsetivli   x0, 1, e64, m8, tu, mu
    vle64.v    v16, (a0)
    la         a1, results
    vs1r.v     v1, (a1)
    addi       a1, a1, 128
    vs1r.v     v2, (a1)
    addi       a1, a1, 128
    vs2r.v     v6, (a1)
    addi       a1, a1, 256
    vs8r.v     v16, (a1)
    addi       a1, a1, 1024

    // body
    .rept 6
    vsetvli    t0, x0, e16, m4, tu, mu
    vle16.v    v8, (a0)
    vadd.vv    v12, v8, v16
    vmseq.vi   v0, v12, 3
    vsub.vv    v4, v12, v8, v0.t
    vse16.v    v4, (a1)
    addi       a1, a1, 512
    vsetivli   x0, 7, e64, m2, tu, mu
    vxor.vv    v20, v20, v8
    vse64.v    v20, (a1)
    addi       a1, a1, 64
    .endr
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1024, 0x9a9a
    .bss
    .balign 64
results:
    .zero 0x4000
