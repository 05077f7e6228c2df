// Segment loads: vlseg8e32.v at LMUL=1 whose segments straddle a page and
// fault in the fifth field, a strided vlsseg4e16.v, an unordered and an
// ordered indexed segment load, vluxseg8ei64.v at e8 and m1, and a
// vlsseg2e32.v at LMUL=4 resumed from a nonzero vstart. Each fault is taken
// by a handler that maps the page and resumes at the reported vstart.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results

    // eight fields of 4 bytes; segment 9 starts 16 bytes below the page end
    la         a0, seg_base
    li         t1, 4096
    add        t1, a0, t1
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e32, m1, tu, mu
    vlseg8e32.v v8, (a0)
    vs8r.v     v8, (a1)
    addi       a1, a1, 1024

    // strided segments
    la         a0, table
    li         t1, 72
    vsetvli    t0, x0, e16, m1, tu, mu
    vlsseg4e16.v v16, (a0), t1
    vs4r.v     v16, (a1)
    addi       a1, a1, 512

    // indexed segments, indices from a table
    la         t2, offsets
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v24, (t2)
    vsetivli   t0, 16, e32, m1, tu, mu
    vluxseg3ei64.v v8, (a0), v24
    vloxseg3ei64.v v12, (a0), v24
    vs4r.v     v8, (a1)
    addi       a1, a1, 512
    vs4r.v     v12, (a1)
    addi       a1, a1, 512

    // eight data registers, eight index registers and v0
    la         t2, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (t2)
    vluxseg8ei64.v v8, (a0), v24, v0.t
    vs8r.v     v8, (a1)
    addi       a1, a1, 1024

    // resume from vstart at LMUL 4
    la         a0, resume_base
    li         t1, 4096
    add        t1, a0, t1
    page_unmap t1, t2, t3
    li         t1, 24
    vsetvli    t0, x0, e32, m4, tu, mu
    vlsseg2e32.v v16, (a0), t1
    vs8r.v     v16, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a2, mtval
    page_map   a2, t1, t2
    ret

    .data
    .balign 64
results:
    .zero 0x2000
mask_bits:
    .dword 0xa5a5f00fff00ff0f, 0x0f0f0f0f3c3c3c3c
offsets:
    .irp n, 0, 40, 8, 8, 4000, 96, 512, 40, 1024, 2048, 4088, 16, 3000, 64, 200, 8
    .dword \n
    .endr
    .balign PAGE
table:
    random_bytes 4096, 0x7171
    random_bytes 4096, 0x7272
    .balign PAGE
    .zero PAGE - 9 * 32 - 16
seg_base:
    random_bytes 4096, 0x7373
    .balign PAGE
    .zero PAGE - 24 * 20
resume_base:
    random_bytes 4096, 0x7474
