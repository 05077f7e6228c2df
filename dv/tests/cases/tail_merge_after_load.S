// A whole-register load, then a compare at e8, mf8 into the first register
// of the loaded group. The compare's body is 16 bits of group 0, and every
// other byte of its destination must come from the load. Found by the
// random program of seed 206.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, source
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v0, (a0)
    vle8.v     v8, (a0)
    vle8.v     v16, (a0)
    vle8.v     v24, (a0)
    vsetvli    t0, x0, e8, mf8, tu, mu
    li         a2, 77
    vmsltu.vx  v2, v3, a2

    la         a0, fresh_page
    vl4re32.v  v16, (a0)
    vmslt.vv   v25, v22, v12, v0.t
    vmsle.vi   v16, v2, 13
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1024, 0x7a11
    .balign 4096
    .zero 2048
fresh_page:
    random_bytes 1024, 0x7a12
