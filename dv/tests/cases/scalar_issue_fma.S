// vcpop.m, vmv.x.s and vredsum.vs at LMUL 1, each sent into the independence
// stream: a vluxei64 gather at EMUL 4 on slow memory, then vfmacc.vv at e64
// and LMUL 4 over four accumulators, before and after it. A scalar store
// starts each stream in an idle unit. The timed instructions read none of
// the stream's registers.
#include "bv_test.h"
#include "perf_independence.inc"

.macro fmas
    vsetvli    t0, x0, e64, m4, ta, ma
    vfmacc.vv  v16, v8, v8
    vfmacc.vv  v20, v8, v8
    vfmacc.vv  v24, v8, v8
    vfmacc.vv  v28, v8, v8
    vsetvli    t0, x0, e32, m1, ta, ma
.endm

.macro stream
    sd         zero, 0(a5)
    vsetvli    t0, x0, e64, m4, ta, ma
    vluxei64.v v4, (a2), v12
    fmas
.endm

.macro timed first, second
    stream
    vcpop.m    a3, v\first
    fmas
    stream
    vmv.x.s    a4, v\second
    fmas
    stream
    vredsum.vs v0, v\first, v\second
    fmas
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, operands
    vle64.v    v8, (a0)
    vle64.v    v16, (a0)
    vle64.v    v20, (a0)
    vle64.v    v24, (a0)
    vle64.v    v28, (a0)
    la         a0, indices_64
    vle64.v    v12, (a0)
    la         a0, words
    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v1, (a0)
    addi       a0, a0, 128
    vle32.v    v2, (a0)
    addi       a0, a0, 128
    vle32.v    v3, (a0)
    la         a2, table
    la         a5, barrier

    .irp pair, "1, 2", "2, 3", "3, 1", "1, 3"
    timed      \pair
    .endr
    TEST_PASS

    independence_data
words:
    random_bytes 384, 0xf3a1
barrier:
    .dword 0
