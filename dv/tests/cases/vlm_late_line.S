// vlm.v of a 128-byte mask whose second line is slow in the tests, followed
// at once by masked operations at e8 and e16 with LMUL=8, whose last
// micro-ops take their mask bits from the late line.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a1, operand_a
    vsetvli    t0, x0, e8, m8, tu, mu
    vle8.v     v8, (a1)
    la         a1, operand_b
    vle8.v     v16, (a1)
    vmv.v.i    v24, 0

    la         a0, mask_bits
    vlm.v      v0, (a0)
    vadd.vv    v24, v8, v16, v0.t
    vsetvli    t0, x0, e16, m8, tu, mu
    vsub.vv    v24, v24, v8, v0.t
    vmseq.vv   v1, v8, v16, v0.t

    // the mask again, ahead of an op at e16 first
    addi       a0, a0, 128
    vlm.v      v0, (a0)
    vxor.vv    v24, v24, v16, v0.t
    vsetvli    t0, x0, e8, m8, tu, mu
    vor.vv     v24, v24, v8, v0.t
    TEST_PASS

    .data
    .balign 64
mask_bits:
    random_bytes 256, 0x4e4e
operand_a:
    random_bytes 1024, 0x5f5f
operand_b:
    random_bytes 1024, 0x6060
