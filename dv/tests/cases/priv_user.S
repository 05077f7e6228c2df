// U-mode vector accesses. A load from a page without U faults, the handler
// grants U and fences, and the load resumes. A store to a read-only U page
// faults, the handler grants W, and the store resumes.
#define TEST_LEAF_FLAGS (PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D)
#include "bv_test.h"

TEST_BEGIN(PRIV_U)
    vsetvli    t0, x0, e64, m2, tu, mu
    la         a0, kernel_page
    vle64.v    v2, (a0)
    vadd.vx    v2, v2, a0
    la         a1, read_only_page
    vse64.v    v2, (a1)
    vle64.v    v4, (a1)
    la         a1, results
    vs2r.v     v2, (a1)
    addi       a1, a1, 256
    vs2r.v     v4, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a1, mtval
    pte_address t1, a1, t2
    ld         t2, 0(t1)
    ori        t2, t2, PTE_U | PTE_W
    sd         t2, 0(t1)
    sfence.vma
    ret

// SETUP
    .globl test_setup
test_setup:
    la         a0, kernel_page
    pte_address t1, a0, t2
    ld         t2, 0(t1)
    andi       t2, t2, ~PTE_U
    sd         t2, 0(t1)
    la         a0, read_only_page
    pte_address t1, a0, t2
    ld         t2, 0(t1)
    andi       t2, t2, ~PTE_W
    sd         t2, 0(t1)
    ret

    .data
    .balign 64
results:
    .zero 512
    .balign PAGE
kernel_page:
    random_bytes 256, 0x5555
    .balign PAGE
read_only_page:
    random_bytes 256, 0x6666
