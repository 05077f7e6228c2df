// Slides timed at the top level: vslidedown.vi and vslideup.vx at e8, m8 with vl at VLMAX,
// then sixteen independent vslidedown.vi at e8, m1, unmasked and then masked. Each part reads
// the results of the part before it, and a vmv.x.s of the first of those results sits between
// them, so no slide of a part is taken before the permute unit has emptied.
#include "bv_test.h"

.macro stream d0, d1, d2, d3, d4, d5, d6, d7, d8, d9, d10, d11, d12, d13, d14, d15, s0, s1, s2, s3, s4, s5, s6, s7, mask:vararg
    vslidedown.vi \d0, \s0, 5 \mask
    vslidedown.vi \d1, \s1, 5 \mask
    vslidedown.vi \d2, \s2, 5 \mask
    vslidedown.vi \d3, \s3, 5 \mask
    vslidedown.vi \d4, \s4, 5 \mask
    vslidedown.vi \d5, \s5, 5 \mask
    vslidedown.vi \d6, \s6, 5 \mask
    vslidedown.vi \d7, \s7, 5 \mask
    vslidedown.vi \d8, \s0, 5 \mask
    vslidedown.vi \d9, \s1, 5 \mask
    vslidedown.vi \d10, \s2, 5 \mask
    vslidedown.vi \d11, \s3, 5 \mask
    vslidedown.vi \d12, \s4, 5 \mask
    vslidedown.vi \d13, \s5, 5 \mask
    vslidedown.vi \d14, \s6, 5 \mask
    vslidedown.vi \d15, \s7, 5 \mask
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    vsetvli    t0, x0, e8, m8, tu, mu
    la         a0, operand
    vle8.v     v8, (a0)
    la         a0, old_bytes
    vle8.v     v16, (a0)
    vle8.v     v24, (a0)
    vmv.x.s    t1, v24

    vslidedown.vi v16, v8, 5
    vmv.x.s    t1, v16
    li         a2, 40
    vslideup.vx v24, v16, a2
    vmv.x.s    t1, v24

    vsetvli    t0, x0, e8, m1, tu, mu
    stream     v8, v9, v10, v11, v12, v13, v14, v15, v16, v17, v18, v19, v20, v21, v22, v23, v24, v25, v26, v27, v28, v29, v30, v31
    vmv.x.s    t1, v8
    stream     v16, v17, v18, v19, v20, v21, v22, v23, v24, v25, v26, v27, v28, v29, v30, v31, v8, v9, v10, v11, v12, v13, v14, v15, , v0.t
    vmv.x.s    t1, v16
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5e11
old_bytes:
    random_bytes 1024, 0x5e22
mask_bits:
    random_bytes 128, 0x5e33
