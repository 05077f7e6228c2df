// A vluxei64.v at LMUL=8 retires while its reads are still in flight, then
// the program remaps the table's page to another physical page and runs
// sfence.vma. The gather must finish with the old mapping. A second gather
// after the fence must see the new one.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results
    la         t2, offsets
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v16, (t2)
    la         a0, table
    vluxei64.v v8, (a0), v16

    // point the table's page at the spare page
    pte_address t3, a0, t4
    ld         t4, 0(t3)
    la         t5, spare
    srli       t5, t5, 12
    slli       t5, t5, 10
    li         t6, 0x3ff
    and        t4, t4, t6
    or         t4, t4, t5
    sd         t4, 0(t3)
    sfence.vma

    vs8r.v     v8, (a1)
    addi       a1, a1, 1024
    vluxei64.v v24, (a0), v16
    vs8r.v     v24, (a1)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    ret

    .data
    .balign 64
results:
    .zero 0x800
offsets:
    .set offset, 16
    .rept 128
    .dword offset
    .set offset, (offset * 29 + 200) & 0xff8
    .endr
    .balign PAGE
table:
    random_bytes 4096, 0x9191
spare:
    random_bytes 4096, 0x9292
