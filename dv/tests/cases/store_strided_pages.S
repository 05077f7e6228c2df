// vsse8.v with a stride of one page at e8 and LMUL 8, vl = 1024, so that each
// element writes its own page of the 4 MiB above the program's first 2 MiB.
// Every element needs its own walk, and the translation should keep four
// walks in flight. Two level-0 tables map that window.
#include "bv_test.h"

#define WINDOW 0x80200000

TEST_BEGIN(PRIV_S)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    li         a1, WINDOW + 0x7c0
    li         a2, PAGE
    vsse8.v    v8, (a1), a2
    li         t1, WINDOW + 0x3ff7c0
    lb         t2, 0(t1)
    TEST_PASS

// SETUP
// Level-1 entries 1 and 2 point at the two new level-0 tables.
    .globl test_setup
test_setup:
    li         t0, PT_LEVEL1
    la         t1, window_level0
    srli       t1, t1, 12
    slli       t1, t1, 10
    ori        t1, t1, PTE_V
    sd         t1, 8(t0)
    li         t2, 1 << 10
    add        t1, t1, t2
    sd         t1, 16(t0)
    ret

    .data
    .balign 64
operand:
    random_bytes 1024, 0x6b04
    .balign 4096
window_level0:
    .set page_number, WINDOW >> 12
    .rept 1024
    .dword (page_number << 10) | PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
    .set page_number, page_number + 1
    .endr
