// Gather rate: vluxei64.v at e64 and m8 (128 random indices into a 256 KiB
// table) under one 2 MiB page, first alone and then as a run of four gathers
// over two index groups and two bases.
#include "bv_test.h"

#define TABLE_BYTES 0x40000

// Random offsets into the table, multiples of 8
.macro offsets count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .dword ((lcg_state >> 4) & (TABLE_BYTES / 2 - 8))
    .endr
.endm

.macro table_dwords count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .dword (lcg_state << 32) | (lcg_state ^ 0x5a5a5a5a)
    .endr
.endm

// A scalar load behind a vector store holds back every later vector
// instruction until the store is done, so the windows do not overlap.
.macro fence_vector vs, base
    vse64.v    \vs, (\base)
    ld         t3, 0(\base)
.endm

TEST_BEGIN(PRIV_S)
    la         a0, indices_a
    la         a1, indices_b
    la         a2, table
    li         t1, TABLE_BYTES / 2
    add        a3, a2, t1
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a4, results
    vle64.v    v16, (a0)
    vle64.v    v24, (a1)
    fence_vector v24, a4

    // one gather
    vluxei64.v v8, (a2), v16
    fence_vector v8, a4

    // a run of gathers
    vluxei64.v v0, (a2), v24
    vluxei64.v v8, (a3), v16
    vluxei64.v v0, (a3), v24
    vluxei64.v v8, (a2), v24
    TEST_PASS

// SETUP
// The level-1 entry of the first 2 MiB becomes a leaf, so the table sits in
// one 2 MiB page.
    .globl test_setup
test_setup:
    li         t0, PT_LEVEL1
    li         t1, (0x80000 << 10) | PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
    sd         t1, 0(t0)
    ret

    .data
    .balign 64
results:
    .zero 1024
indices_a:
    offsets    128, 0x2a01
indices_b:
    offsets    128, 0x2a02
    .balign 4096
table:
    table_dwords TABLE_BYTES / 8, 0x2a03
