// Unit-stride loads and stores at every EEW, with EEW equal to SEW over every
// legal LMUL and with EEW differing from SEW. Each pass loads and stores at
// VLMAX, masked, at VLMAX-3 and with nonzero vstart. Loaded registers are
// stored whole, so masked-off and tail bytes are compared as well.
#include "bv_test.h"

.macro ls_pass eew, sew, lmul
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    vle\eew\().v v8, (a0)
    vse\eew\().v v8, (a1)
    addi       a1, a1, 1024
    addi       t4, a0, 64
    vle\eew\().v v16, (t4), v0.t
    vs8r.v     v16, (a1)
    addi       a1, a1, 1024
    vse\eew\().v v8, (a1), v0.t
    addi       a1, a1, 1024

    addi       t3, t0, -3
    vsetvli    t0, t3, e\sew, \lmul, tu, mu
    vle\eew\().v v16, (a0)
    vs8r.v     v16, (a1)
    addi       a1, a1, 1024
    vse\eew\().v v16, (a1)
    addi       a1, a1, 1024

    csrwi      vstart, 2
    vle\eew\().v v8, (t4)
    vs8r.v     v8, (a1)
    addi       a1, a1, 1024
    csrwi      vstart, 5
    vse\eew\().v v16, (a1), v0.t
    addi       a1, a1, 1024
.endm

TEST_BEGIN(PRIV_M)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m8, ta, ma
    vlm.v      v0, (a0)
    la         a0, source
    la         a1, results

    .irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
    ls_pass    8, 8, \lmul
    .endr
    .irp lmul, mf4, mf2, m1, m2, m4, m8
    ls_pass    16, 16, \lmul
    .endr
    .irp lmul, mf2, m1, m2, m4, m8
    ls_pass    32, 32, \lmul
    .endr
    .irp lmul, m1, m2, m4, m8
    ls_pass    64, 64, \lmul
    .endr

    // EEW differs from SEW
    ls_pass    8, 32, m4
    ls_pass    16, 64, m2
    ls_pass    64, 16, m2
    ls_pass    32, 8, mf2
    TEST_PASS

    .data
    .balign 64
mask_bits:
    random_bytes 128, 0x3a3a
source:
    random_bytes 1152, 0x4b4b
    .bss
    .balign 64
results:
    .zero 0x40000
