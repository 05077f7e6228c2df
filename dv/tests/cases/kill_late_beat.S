// Long loads back to back, so that a kill from the core finds reads still
// outstanding. Their R beats arrive after the kill or in the kill cycle
// itself, and the load runs again from the start with the same data.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e64, m8, ta, ma
    vmv.v.i    v16, 0

    .rept 12
    vle64.v    v8, (a0)
    vadd.vv    v16, v16, v8
    addi       a1, a0, 32
    vle64.v    v24, (a1)
    vxor.vv    v16, v16, v24
    addi       a0, a0, 64
    .endr
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1856, 0xa6a6
