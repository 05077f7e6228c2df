// vsetvl family edges: AVL above VLMAX at every SEW and LMUL, rd and rs1 set
// to x0 (keep vl), rd set and rs1 x0 (VLMAX), vsetivli, vsetvl with vtype from
// a register, reserved and unsupported vtypes that set vill, and an add
// under vill, which must trap as illegal.
#include "bv_test.h"

.macro avl_sweep sew
    .irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
    vsetvli    t0, a2, e\sew, \lmul, ta, ma
    sd         t0, 0(a1)
    addi       a1, a1, 8
    vsetvli    x0, x0, e\sew, \lmul, tu, mu
    csrr       t1, vl
    sd         t1, 0(a1)
    addi       a1, a1, 8
    .endr
.endm

TEST_BEGIN(PRIV_M)
    la         a1, results

    li         a2, 5000
    avl_sweep  8
    avl_sweep  16
    avl_sweep  32
    avl_sweep  64

    // VLMAX forms and keep-vl forms
    vsetvli    t0, x0, e16, m2, ta, ma
    vsetvli    x0, x0, e32, m4, ta, ma
    vsetvli    x0, x0, e8, m1, ta, ma
    vsetivli   t0, 31, e8, mf2, tu, mu
    vsetivli   t0, 0, e64, m1, tu, mu
    vsetivli   x0, 17, e16, m1, ta, mu

    // vsetvl with vtype in a register
    li         a3, 0xd3
    li         a4, 77
    vsetvl     t0, a4, a3
    li         a3, 0x8000000000000000
    vsetvl     t0, a4, a3

    // reserved vlmul, reserved vsew, LMUL below SEW/ELEN
    li         a3, 0x04
    vsetvl     t0, a4, a3
    vadd.vv    v1, v2, v3
    li         a3, 0x20
    vsetvl     t0, a4, a3
    vmv.x.s    t2, v1
    vsetvli    t0, a4, e64, mf8, ta, ma
    vadd.vi    v1, v2, 1

    // back to a legal vtype with the keep-vl form from vill
    vsetvli    t0, x0, e32, m1, tu, mu
    vadd.vi    v1, v1, 3
    vmv.x.s    t2, v1
    sd         t2, 0(a1)
    TEST_PASS

    .bss
    .balign 64
results:
    .zero 4096
