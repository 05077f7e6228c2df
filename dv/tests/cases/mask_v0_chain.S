// Masked ops chained behind each kind of v0 write: vlm.v, a compare, mask
// logic and vmv.v.v into v0, at e8 and e16 with LMUL=8 so that micro-ops 4 to
// 7 take their mask bits from the last groups of v0.
#include "bv_test.h"

.macro save_result
    vs8r.v  v24, (a1)
    addi    a1, a1, 1024
.endm

.macro chain_pass sew
    vsetvli    t0, x0, e\sew, m8, tu, mu
    la         a0, operand_a
    vle\sew\().v v8, (a0)
    la         a0, operand_b
    vle\sew\().v v16, (a0)

    la         a0, mask_a
    vlm.v      v0, (a0)
    vadd.vv    v24, v8, v16, v0.t
    save_result

    vmsltu.vv  v0, v16, v8
    vsub.vv    v24, v8, v16, v0.t
    save_result

    la         a0, mask_b
    vlm.v      v1, (a0)
    vmxor.mm   v0, v0, v1
    vor.vv     v24, v8, v16, v0.t
    save_result

    vmnand.mm  v0, v1, v1
    vmerge.vxm v24, v8, a2, v0
    save_result

    vsetvli    t1, x0, e8, m1, tu, mu
    vmv.v.v    v0, v1
    vsetvli    t0, x0, e\sew, m8, tu, mu
    vand.vx    v24, v16, a2, v0.t
    save_result
.endm

TEST_BEGIN(PRIV_M)
    la         a1, results
    li         a2, 0x0f0f00ff55aa3cc3
    chain_pass 8
    chain_pass 16
    chain_pass 32
    TEST_PASS

    .data
    .balign 64
operand_a:
    random_bytes 1024, 0x5151
operand_b:
    random_bytes 1024, 0x6262
mask_a:
    random_bytes 128, 0x7373
mask_b:
    random_bytes 128, 0x8484
    .bss
    .balign 64
results:
    .zero 0x10000
