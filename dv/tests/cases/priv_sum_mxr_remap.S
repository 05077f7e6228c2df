// Privilege, SUM and MXR on every access, and a remap behind sfence.vma, in
// S mode. A load from a U page faults while SUM is clear, and the handler sets
// SUM. A load from an execute-only page faults while MXR is clear, and the
// handler sets MXR. A page is then remapped to another frame and fenced, and
// the store and load after the fence must use the new frame.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    vsetvli    t0, x0, e32, m1, tu, mu

    // U page from S mode
    la         a0, user_page
    pte_address t1, a0, t2
    ld         t2, 0(t1)
    ori        t2, t2, PTE_U
    sd         t2, 0(t1)
    sfence.vma
    vle32.v    v1, (a0)
    vadd.vi    v1, v1, 1
    vse32.v    v1, (a0)

    // execute-only page
    la         a0, exec_page
    pte_address t1, a0, t2
    ld         t2, 0(t1)
    andi       t2, t2, ~(PTE_R | PTE_W)
    sd         t2, 0(t1)
    sfence.vma
    vle32.v    v2, (a0)

    // remap to another frame
    la         a0, remap_page
    la         a1, other_page
    vle32.v    v3, (a0)
    pte_address t1, a0, t2
    srli       t3, a1, 12
    slli       t3, t3, 10
    ori        t3, t3, TEST_LEAF_FLAGS
    sd         t3, 0(t1)
    sfence.vma
    vadd.vi    v3, v3, 5
    vse32.v    v3, (a0)
    vle32.v    v4, (a0)
    la         a1, results
    vs1r.v     v1, (a1)
    addi       a1, a1, 128
    vs1r.v     v2, (a1)
    addi       a1, a1, 128
    vs1r.v     v4, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    li         t1, 1 << 18
    csrr       t2, mstatus
    and        t2, t2, t1
    bnez       t2, 1f
    csrs       mstatus, t1
    ret
1:  li         t1, 1 << 19
    csrs       mstatus, t1
    ret

    .data
    .balign 64
results:
    .zero 512
    .balign PAGE
user_page:
    random_bytes 256, 0x1111
    .balign PAGE
exec_page:
    random_bytes 256, 0x2222
    .balign PAGE
remap_page:
    random_bytes 256, 0x3333
    .balign PAGE
other_page:
    random_bytes 256, 0x4444
