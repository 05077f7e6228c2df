// vcpop.m, vmv.x.s and vredsum.vs at LMUL 1, each sent right behind a gather
// on slow memory, two FMAs at LMUL 8 and a store, and timed from its
// permute-queue issue. The FMAs fill their queue, which holds the timed
// instruction back until the gather's reads are out. A scalar store starts
// each group in an idle unit. The timed instruction reads none of their
// registers.
#include "bv_test.h"

.macro traffic
    sd         zero, 0(a5)
    vsetvli    t0, x0, e64, m4, ta, ma
    vluxei64.v v8, (a0), v12
    vsetvli    t0, x0, e64, m8, ta, ma
    vfmacc.vv  v16, v24, v24
    vfmacc.vv  v16, v24, v24
    vsetvli    t0, x0, e64, m1, ta, ma
    vse64.v    v24, (a1)
    addi       a1, a1, 128
    vsetvli    t0, x0, e32, m1, ta, ma
.endm

.macro timed first, second
    traffic
    vcpop.m    a3, v0
    traffic
    vmv.x.s    a4, v\first
    traffic
    vredsum.vs v7, v\first, v\second
.endm

TEST_BEGIN(PRIV_M)
    la         a0, table
    la         a1, results
    la         a5, barrier
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v16, (a0)
    vle64.v    v24, (a0)
    la         a2, offsets
    vsetvli    t0, x0, e64, m4, ta, ma
    vle64.v    v12, (a2)
    vsetvli    t0, x0, e32, m1, ta, ma
    vlm.v      v0, (a0)
    addi       a2, a0, 1024
    vle32.v    v1, (a2)
    addi       a2, a2, 128
    vle32.v    v2, (a2)
    addi       a2, a2, 128
    vle32.v    v3, (a2)
    addi       a2, a2, 128
    vle32.v    v4, (a2)
    addi       a2, a2, 128
    vle32.v    v5, (a2)
    addi       a2, a2, 128
    vle32.v    v6, (a2)

    .irp pair, "1, 6", "2, 5", "3, 4", "4, 3"
    timed      \pair
    .endr
    TEST_PASS

    .data
    .balign 64
table:
    random_bytes 2048, 0xb5b5
// Gather offsets, multiples of 8 spread over 64 lines
offsets:
    .set value, 3
    .rept 64
    .dword (value % 256) * 8
    .set value, (value * 37 + 11) % 1021
    .endr
barrier:
    .dword 0
    .bss
    .balign 64
results:
    .zero 128 * 12
