// vmv.x.s right behind the vredsum.vs or vmv.s.x that writes its source, at
// e32 and m1 over written destinations. A scalar store starts each pair in an
// idle unit.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, source
    la         a5, barrier
    vsetvli    t0, x0, e32, m1, ta, ma
    vl4re32.v  v4, (a0)

    .rept 4
    sd         zero, 0(a5)
    vredsum.vs v5, v4, v6
    vmv.x.s    a2, v5
    .endr

    li         a1, 0x1b2d3c4e
    .rept 4
    sd         zero, 0(a5)
    vmv.s.x    v7, a1
    vmv.x.s    a3, v7
    addi       a1, a1, 1
    .endr
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 512, 0x7e51
    .bss
    .balign 64
barrier:
    .zero 64
