// Unit-stride accesses that cross a 4 KiB page at every EEW, under Sv39 in
// S mode. Then a vse64 at LMUL=4, a vl8re32.v and a vle16 whose second page
// is unmapped: each faults part way, the handler maps the page, and the
// access resumes at the reported vstart.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results

    // both pages mapped
    la         a0, cross_low
    .irp eew, 8, 16, 32, 64
    vsetvli    t0, x0, e\eew, m4, tu, mu
    vle\eew\().v v8, (a0)
    vadd.vi    v8, v8, 1
    vse\eew\().v v8, (a0)
    vs4r.v     v8, (a1)
    addi       a1, a1, 512
    .endr

    // store fault
    la         a0, fault_store
    addi       t1, a0, 200
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e64, m4, ta, ma
    vle64.v    v16, (a1)
    vse64.v    v16, (a0)

    // whole-register load fault
    la         a0, fault_whole
    addi       t1, a0, 400
    page_unmap t1, t2, t3
    vl8re32.v  v16, (a0)
    vs8r.v     v16, (a1)
    addi       a1, a1, 1024

    // masked load fault
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    la         a0, fault_load
    addi       t1, a0, 100
    page_unmap t1, t2, t3
    li         t3, 200
    vsetvli    t0, t3, e16, m4, tu, mu
    vle16.v    v8, (a0), v0.t
    vs4r.v     v8, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a1, mtval
    page_map   a1, t1, t2
    ret

    .data
    .balign 64
results:
    .zero 0x2000
mask_bits:
    .dword 0xfff0ff00f0f0f0ff, 0xffffffffffff0f0f, 0xff00ff00ff00ff00, 0xf0f0f0f0f0f0f0f0
    .balign PAGE
    .zero PAGE - 96
cross_low:
    random_bytes 2048, 0x6d6d
    .balign PAGE
    .zero PAGE - 200
fault_store:
    .zero 1024
    .balign PAGE
    .zero PAGE - 400
fault_whole:
    random_bytes 1024, 0x7e7e
    .balign PAGE
    .zero PAGE - 100
fault_load:
    random_bytes 512, 0x8f8f
