// Every integer multiply, multiply-add and divide instruction at every SEW,
// LMUL 1/2, 1, 4 and 8, unmasked and masked, with vl three short of VLMAX so
// that every group has a tail. vsmul runs under each vxrm. The operands
// start with INT_MIN, -1 and zero at every SEW, so the divides meet their
// overflow and divide-by-zero cases.
#include "bv_test.h"

.macro op name, a, b, m
  .if \m
    \name v24, \a, \b, v0.t
  .else
    \name v24, \a, \b
  .endif
.endm

.macro single_ops m
    op vmul.vv, v8, v16, \m
    op vmul.vx, v8, a2, \m
    op vmulh.vv, v8, v16, \m
    op vmulh.vx, v8, a3, \m
    op vmulhu.vv, v8, v16, \m
    op vmulhu.vx, v8, a2, \m
    op vmulhsu.vv, v8, v16, \m
    op vmulhsu.vx, v8, a3, \m
#ifndef NO_DIVIDES
    op vdivu.vv, v8, v16, \m
    op vdivu.vx, v8, a2, \m
    op vdiv.vv, v8, v16, \m
    op vdiv.vx, v8, a4, \m
    op vremu.vv, v8, v16, \m
    op vremu.vx, v8, a4, \m
    op vrem.vv, v8, v16, \m
    op vrem.vx, v8, a3, \m
#endif
    op vmacc.vv, v16, v8, \m
    op vmacc.vx, a2, v8, \m
    op vnmsac.vv, v16, v8, \m
    op vnmsac.vx, a3, v8, \m
    op vmadd.vv, v16, v8, \m
    op vmadd.vx, a2, v8, \m
    op vnmsub.vv, v16, v8, \m
    op vnmsub.vx, a3, v8, \m
    .irp mode, 0, 1, 2, 3
    csrwi      vxrm, \mode
    op vsmul.vv, v8, v16, \m
    op vsmul.vx, v8, a3, \m
    .endr
.endm

.macro widening_ops m
    op vwmul.vv, v8, v16, \m
    op vwmul.vx, v8, a3, \m
    op vwmulu.vv, v8, v16, \m
    op vwmulu.vx, v8, a2, \m
    op vwmulsu.vv, v8, v16, \m
    op vwmulsu.vx, v8, a3, \m
    op vwmacc.vv, v16, v8, \m
    op vwmacc.vx, a3, v8, \m
    op vwmaccu.vv, v16, v8, \m
    op vwmaccu.vx, a2, v8, \m
    op vwmaccsu.vv, v16, v8, \m
    op vwmaccsu.vx, a3, v8, \m
    op vwmaccus.vx, a2, v8, \m
.endm

// One SEW and LMUL: vl = VLMAX - 3, then the ops unmasked and masked
.macro block sew, lmul, wide
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    single_ops 0
    single_ops 1
  .if \wide
    widening_ops 0
    widening_ops 1
  .endif
.endm

.macro sew_blocks sew, wide
    vsetvli    t0, x0, e\sew, m8, ta, ma
    la         a0, operand_a
    vle\sew\().v v8, (a0)
    la         a0, operand_b
    vle\sew\().v v16, (a0)
    vmv.v.i    v24, 0
  .if \sew < 64
    block      \sew, mf2, \wide
  .endif
    block      \sew, m1, \wide
    block      \sew, m4, \wide
    block      \sew, m8, 0
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    li         a2, 0x9e3779b97f4a7c15
    li         a3, -3
    li         a4, 0
    sew_blocks 8, 1
    sew_blocks 16, 1
    sew_blocks 32, 1
    sew_blocks 64, 0
    TEST_PASS

    .data
    .balign 64
operand_a:
    .dword 0x8000000000000000, 0x8000000080000000, 0x8000800080008000
    .dword 0x8080808080808080, 0x7fffffffffffffff
    random_bytes 1024 - 40, 0x3141
operand_b:
    .dword -1, -1, -1, -1, 0, 0
    random_bytes 1024 - 48, 0x2718
mask_bits:
    random_bytes 128, 0x1618
