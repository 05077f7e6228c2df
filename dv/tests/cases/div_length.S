// vdiv.vv at LMUL 8, first at SEW 64 and then at SEW 8, each sent to an idle
// unit so that its time from acceptance and from its first group-op to the
// done report can be read off. A few divisors are zero.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, dividends
    la         a1, divisors
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v8, (a0)
    vle64.v    v16, (a1)

    // not a memory access, so the serial core waits here for the loads
    vsetvli    t0, x0, e64, m8, ta, ma
    vdiv.vv    v24, v8, v16

    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    vle8.v     v16, (a1)
    vsetvli    t0, x0, e8, m8, ta, ma
    vdiv.vv    v24, v8, v16
    TEST_PASS

    .data
    .balign 64
dividends:
    random_bytes 1024, 0xd1d1
divisors:
    .dword 0, 1, -1, 0x8000000000000000
    random_bytes 992, 0xd2d2
