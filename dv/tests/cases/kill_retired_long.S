// Long-running work at the head with 31 short instructions behind it: an
// e64 vdiv at m8, a vfsqrt at m1, a vfsqrt at m8, and two m8 vfsqrt followed
// by four vmv.v.i at m8. Run with +retire_batch, the core retires every
// reported instruction at once and then kills, while the long one still
// holds the ROB and the old registers.
#include "bv_test.h"

.macro short_tail count, lmul
    .rept \count
    vsetvli    x0, x0, e64, \lmul, ta, ma
    .endr
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, dividend
    vle64.v    v8, (a0)
    la         a0, divisor
    vle64.v    v16, (a0)
    la         a0, radicand
    vle64.v    v0, (a0)

    // not a memory access, so the loads are all reported before the long ones
    vsetvli    x0, x0, e64, m8, ta, ma

    vdiv.vv    v24, v8, v16
    short_tail 31, m8

    vsetvli    t0, x0, e64, m1, ta, ma
    vfsqrt.v   v24, v0
    short_tail 31, m1

    vsetvli    t0, x0, e64, m8, ta, ma
    vfsqrt.v   v24, v0
    short_tail 31, m8

    vfsqrt.v   v16, v0
    vfsqrt.v   v24, v0
    vmv.v.i    v0, 1
    vmv.v.i    v8, 2
    vmv.v.i    v16, 3
    vmv.v.i    v24, 4
    short_tail 26, m8
    TEST_PASS

    .data
    .balign 64
dividend:
    random_bytes 1024, 0x5d1f
divisor:
    random_bytes 1024, 0x7ab3
radicand:
    .rept 128
    .dword 0x4000000000000000
    .endr
