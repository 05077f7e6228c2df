// vcpop.m, vmv.x.s and vredsum.vs at e32 and LMUL 1, masked and unmasked,
// each sent behind the heaviest traffic the unit carries at once: a
// vluxei64 gather at EMUL 4 on slow memory, vfmacc.vv at e64 and LMUL 4
// over four accumulators, a vse64 stream at m8 and a vslidedown.vi at m8.
// Each round renames the timed registers again, so their physical
// registers move through the banks from round to round.
#include "bv_test.h"
#include "perf_independence.inc"

.macro fmas
    vsetvli    t0, x0, e64, m4, ta, ma
    vfmacc.vv  v16, v8, v8
    vfmacc.vv  v20, v8, v8
    vfmacc.vv  v24, v8, v8
    vfmacc.vv  v28, v8, v8
.endm

// The gather goes behind the store, so that its reads wait for the store to
// leave its queue and then run beside its writes. Sent ahead of the FMAs, the
// gather ends its reads before the timed instruction leaves the permute queue.
.macro traffic
    sd         zero, 0(a5)
    fmas
    vsetvli    t0, x0, e64, m8, ta, ma
    vse64.v    v16, (a6)
    vslidedown.vi v24, v16, 3
    vsetvli    t0, x0, e64, m4, ta, ma
    vluxei64.v v4, (a2), v12
    fmas
    vsetvli    t0, x0, e32, m1, ta, ma
.endm

.macro timed first, second, dest
    traffic
    vcpop.m    a3, v\first
    traffic
    vcpop.m    a3, v\first, v0.t
    traffic
    vmv.x.s    a4, v\second
    traffic
    vredsum.vs v\dest, v\first, v\second
    traffic
    vredsum.vs v\dest, v\second, v\first, v0.t
    vmv.v.v    v\first, v\dest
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
    vle32.v    v0, (a0)
    addi       a0, a0, 128
    vle32.v    v1, (a0)
    addi       a0, a0, 128
    vle32.v    v2, (a0)
    addi       a0, a0, 128
    vle32.v    v3, (a0)
    la         a2, table
    la         a5, barrier
    la         a6, store_area

    .irp triple, "1, 2, 3", "2, 3, 1", "3, 1, 2", "1, 3, 2", "2, 1, 3", "3, 2, 1", "1, 2, 3", "2, 3, 1"
    timed      \triple
    .endr
    TEST_PASS

    independence_data
words:
    random_bytes 512, 0x5e1d
barrier:
    .dword 0
    .balign 64
store_area:
    .space 1024
