// 16 independent mask-logic instructions, vmand.mm and vmxor.mm in turn, at
// vl = 1024 bits.
#include "bv_test.h"
#include "perm_rate.inc"

.macro logic_pair first, second
    vmand.mm   v\first, v24, v25
    vmxor.mm   v\second, v24, v25
.endm

TEST_BEGIN(PRIV_M)
    la         a0, source
    vsetvli    t0, x0, e8, m1, ta, ma
    vle8.v     v24, (a0)
    addi       a0, a0, 128
    vle8.v     v25, (a0)
    li         a1, 1024
    barrier

    vsetvli    t0, a1, e8, m8, ta, ma
    .irp pair, "1, 2", "3, 4", "5, 6", "7, 8", "9, 10", "11, 12", "13, 14", "15, 16"
    logic_pair \pair
    .endr
    TEST_PASS

    rate_data
