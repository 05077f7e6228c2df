// Mask-logic rate: 16 independent vmand.mm at vl 1024 (e8, m8), then 16 at vl 32 (e32, m1).
#include "bv_test.h"

.macro random_words count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .word lcg_state
    .endr
.endm

// Sixteen destinations, each from its own pair of v8 to v15, so no two results repeat.
.macro vmand_run
    vmand.mm   v16, v8, v9
    vmand.mm   v17, v9, v10
    vmand.mm   v18, v10, v11
    vmand.mm   v19, v11, v12
    vmand.mm   v20, v12, v13
    vmand.mm   v21, v13, v14
    vmand.mm   v22, v14, v15
    vmand.mm   v23, v15, v8
    vmand.mm   v24, v8, v11
    vmand.mm   v25, v9, v12
    vmand.mm   v26, v10, v13
    vmand.mm   v27, v11, v14
    vmand.mm   v28, v12, v15
    vmand.mm   v29, v13, v8
    vmand.mm   v30, v14, v9
    vmand.mm   v31, v15, v10
.endm

TEST_BEGIN(PRIV_M)
    li         t1, 1024
    vsetvli    t0, t1, e8, m8, ta, ma
    la         a0, first_sources
    vle8.v     v8, (a0)
    vmand_run

    la         a0, second_sources
    vle8.v     v8, (a0)
    li         t1, 32
    vsetvli    t0, t1, e32, m1, ta, ma
    vmand_run
    TEST_PASS

    .data
    .balign 64
first_sources:
    random_words 256, 0x5a01
second_sources:
    random_words 256, 0x5a02
