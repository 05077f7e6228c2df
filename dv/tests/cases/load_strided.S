// Strided loads at every EEW under Sv39 in S mode: zero, negative and
// line-crossing strides, a masked one, and a vlse64 at LMUL=8 whose stride
// walks into an unmapped page. The handler saves the partly loaded group,
// maps the page and resumes at the reported vstart.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results
    la         a0, table_mid

    // one stride set per EEW: zero, negative, not a multiple of the line
    .irp eew, 8, 16, 32, 64
    vsetvli    t0, x0, e\eew, m2, tu, mu
    vmv.v.i    v8, 3
    li         t1, 0
    vlse\eew\().v v8, (a0), t1
    vs2r.v     v8, (a1)
    addi       a1, a1, 256
    li         t1, -72
    vlse\eew\().v v10, (a0), t1
    vs2r.v     v10, (a1)
    addi       a1, a1, 256
    li         t1, 200
    vlse\eew\().v v12, (a0), t1
    vs2r.v     v12, (a1)
    addi       a1, a1, 256
    .endr

    // masked, with tail undisturbed
    la         t2, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (t2)
    li         t3, 50
    vsetvli    t0, t3, e32, m4, tu, mu
    vmv.v.i    v16, 9
    li         t1, -136
    vlse32.v   v16, (a0), t1, v0.t
    vs4r.v     v16, (a1)
    addi       a1, a1, 512

    // LMUL 8, stride 40, faults at element 30 on the page after fault_base
    la         a0, fault_base
    li         t1, 4096
    add        t1, a0, t1
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e64, m8, tu, mu
    vmv.v.i    v24, 5
    li         t1, 136
    vlse64.v   v24, (a0), t1
    vs8r.v     v24, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a2, vstart
    csrw       vstart, x0
    la         t1, save_area
    vs8r.v     v24, (t1)
    csrw       vstart, a2
    csrr       a2, mtval
    page_map   a2, t1, t2
    ret

    .data
    .balign 64
results:
    .zero 0x2000
mask_bits:
    .dword 0xf0f0ff00f0f0f0ff, 0x0f0f0f0f0f0f0f0f
save_area:
    .zero 1024
    .balign PAGE
table_low:
    random_bytes 4096, 0x5151
table_mid:
    random_bytes 4096, 0x5252
    .balign PAGE
    .zero PAGE - 4080
fault_base:
    .zero 4080
    random_bytes 4096, 0x5353
