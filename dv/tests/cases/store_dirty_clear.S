// Stores to pages whose D bit is clear take a store page fault, as in Spike,
// and the walker never sets A or D. A load from such a page is allowed, and a
// later store that hits its TLB entry walks again and faults. The handler
// sets D and resumes at the reported vstart.
#include "bv_test.h"

.macro page_clean va, scratch1, scratch2
    pte_address \scratch1, \va, \scratch2
    ld         \scratch2, 0(\scratch1)
    andi       \scratch2, \scratch2, ~PTE_D
    sd         \scratch2, 0(\scratch1)
    sfence.vma
.endm

TEST_BEGIN(PRIV_S)
    la         a1, source
    vsetvli    t0, x0, e32, m8, ta, ma
    vle32.v    v8, (a1)

    // e32 at LMUL=8, the second page is clean from element 25
    la         a0, clean_e32
    addi       t1, a0, 100
    page_clean t1, t2, t3
    vse32.v    v8, (a0)

    // a load fills the TLB from a clean page, then a strided store to it
    la         a0, clean_strided
    page_clean a0, t2, t3
    vsetivli   t0, 16, e64, m1, ta, ma
    vle64.v    v16, (a0)
    li         t1, 72
    vsse64.v   v8, (a0), t1

    // a masked store whose first clean element is masked off
    la         a0, mask_bits
    vlm.v      v0, (a0)
    la         a0, clean_masked
    addi       t1, a0, 24
    page_clean t1, t2, t3
    vsetivli   t0, 16, e64, m1, ta, mu
    vse64.v    v9, (a0), v0.t
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a1, mtval
    pte_address t1, a1, t2
    ld         t2, 0(t1)
    ori        t2, t2, PTE_D
    sd         t2, 0(t1)
    sfence.vma
    ret

    .data
    .balign 64
source:
    random_bytes 1024, 0x0d17
mask_bits:
    .byte 0x36, 0xfb
    .balign PAGE
    .zero PAGE - 100
clean_e32:
    .zero 1024
    .balign PAGE
clean_strided:
    .zero 2048
    .balign PAGE
    .zero PAGE - 24
clean_masked:
    .zero 256
