// The gather and store of gather_page_store.inc in S mode, with the first
// 2 MiB mapped as one page.
#include "bv_test.h"
#include "gather_page_store.inc"

TEST_BEGIN(PRIV_S)
    gather_then_store

// SETUP
// The level-1 entry of the first 2 MiB becomes a leaf.
    .text
    .globl test_setup
test_setup:
    li         t0, PT_LEVEL1
    li         t1, (0x80000 << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
    sd         t1, 0(t0)
    ret
