// Compares, vmadc and vmsbc at LMUL 2, 4 and 8 for every SEW, each writing v0
// and followed at once by a masked consumer, so the consumer must wait for
// every word of the packed mask. A second round writes a mask to v4 and ORs
// it into v0 before the consumer.
#include "bv_test.h"

.macro save_result
    vs8r.v  v24, (a1)
    addi    a1, a1, 1024
    vs1r.v  v0, (a1)
    addi    a1, a1, 128
.endm

.macro mask_pass sew, lmul
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    la         a0, operand_a
    vle\sew\().v v8, (a0)
    la         a0, operand_b
    vle\sew\().v v16, (a0)

    vmseq.vv   v0, v8, v16
    vadd.vv    v24, v8, v16, v0.t
    save_result
    vmsltu.vv  v0, v8, v16
    vsub.vv    v24, v8, v16, v0.t
    save_result
    vmslt.vx   v0, v8, a2
    vxor.vv    v24, v8, v16, v0.t
    save_result
    vmsleu.vi  v0, v16, 9
    vor.vi     v24, v8, 5, v0.t
    save_result
    vmsgt.vx   v0, v16, a2
    vmerge.vvm v24, v8, v16, v0
    save_result
    vmsne.vv   v0, v8, v16
    vadd.vx    v24, v16, a2, v0.t
    save_result
    vmadc.vv   v0, v8, v16
    vadc.vvm   v24, v8, v16, v0
    save_result
    vmadc.vvm  v4, v8, v16, v0
    vmor.mm    v0, v0, v4
    vsub.vv    v24, v16, v8, v0.t
    save_result
    vmsbc.vx   v0, v8, a2
    vsbc.vvm   v24, v8, v16, v0
    save_result
    vmsbc.vvm  v4, v16, v8, v0
    vmand.mm   v0, v4, v0
    vand.vv    v24, v8, v16, v0.t
    save_result

    // shorter vl: tail bits of the mask destination stay undisturbed
    addi       t3, t0, -5
    vsetvli    t0, t3, e\sew, \lmul, tu, mu
    vmsltu.vv  v0, v16, v8
    vadd.vv    v24, v8, v16, v0.t
    save_result
    vmadc.vx   v0, v16, a2
    vsub.vx    v24, v8, a2, v0.t
    save_result
.endm

TEST_BEGIN(PRIV_M)
    la         a1, results
    li         a2, 0x3141592653589793
    .irp sew, 8, 16, 32, 64
    mask_pass  \sew, m2
    mask_pass  \sew, m4
    mask_pass  \sew, m8
    .endr
    TEST_PASS

    .data
    .balign 64
operand_a:
    random_bytes 1024, 0x2718
operand_b:
    random_bytes 1024, 0x1618
    .bss
    .balign 64
results:
    .zero 0x80000
