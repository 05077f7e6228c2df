// vcpop.m, vmv.x.s and vredsum.vs at LMUL 1, each sent into a stream of
// vle64.v and vse64.v at LMUL 8 on slow memory. A scalar store starts each
// group in an idle unit. The timed instructions read none of the stream's
// registers.
#include "bv_test.h"

.macro accesses
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v8, (a0)
    vse64.v    v16, (a1)
    vle64.v    v24, (a0)
    vse64.v    v16, (a1)
    vsetvli    t0, x0, e32, m1, ta, ma
.endm

.macro timed first, second
    sd         zero, 0(a5)
    accesses
    vcpop.m    a3, v\first
    accesses
    vmv.x.s    a4, v\second
    accesses
    vredsum.vs v0, v\first, v\second
    accesses
.endm

TEST_BEGIN(PRIV_M)
    la         a0, table
    la         a1, results
    la         a5, barrier
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v16, (a0)
    la         a2, words
    vsetvli    t0, x0, e32, m1, ta, ma
    vle32.v    v1, (a2)
    addi       a2, a2, 128
    vle32.v    v2, (a2)
    addi       a2, a2, 128
    vle32.v    v3, (a2)

    .irp pair, "1, 2", "2, 3", "3, 1", "1, 3"
    timed      \pair
    .endr
    TEST_PASS

    .data
    .balign 64
table:
    random_bytes 1024, 0x7e57
words:
    random_bytes 384, 0x3c3c
barrier:
    .dword 0
    .bss
    .balign 64
results:
    .zero 1024
