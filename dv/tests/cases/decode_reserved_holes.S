// Encodings that RVV 1.0 reserves and Spike raises as illegal instructions:
// the widening FP sum reductions at SEW 64, whose 128-bit result is wider than
// ELEN, and a whole-register move with vm clear. Each must trap with the
// encoding as tval and leave its destination as it was.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, operand
    vsetivli   t0, 16, e64, m1, tu, mu
    vle64.v    v4, (a0)
    addi       a0, a0, 128
    vle64.v    v8, (a0)
    addi       a0, a0, 128
    vle64.v    v12, (a0)

    // vfwredusum.vs and vfwredosum.vs v4, v8, v12 at SEW 64
    .word      0xc6861257
    .word      0xce861257

    // vmv1r.v v8, v16 with vm clear
    addi       a0, a0, 128
    vsetvli    t0, x0, e8, m1, ta, ma
    vle8.v     v16, (a0)
    .word      0x9d003457
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 512, 0x7e19
