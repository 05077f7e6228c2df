// Indexed loads: vluxei64.v with indices that alias one line and cross a
// page, vloxei16.v at e64 with index EMUL below data EMUL, vluxei64.v at e8
// and m1 (eight index registers), and a vluxei32.v at e32 and m8 whose
// indices walk into an unmapped page, so that it faults part way and is
// resumed from the reported vstart.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a1, results
    la         a0, table

    // aliasing and page-crossing offsets
    la         t2, alias_offsets
    vsetivli   t0, 16, e64, m2, tu, mu
    vle64.v    v16, (t2)
    vmv.v.i    v8, 1
    vluxei64.v v8, (a0), v16
    vs2r.v     v8, (a1)
    addi       a1, a1, 256

    // 16-bit indices against 64-bit data
    la         t2, short_offsets
    vsetvli    t0, x0, e16, m1, ta, ma
    vle16.v    v20, (t2)
    vsetvli    t0, x0, e64, m4, tu, mu
    vloxei16.v v8, (a0), v20
    vs4r.v     v8, (a1)
    addi       a1, a1, 512

    // e8 data, eight index registers
    la         t2, wide_offsets
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v16, (t2)
    vsetvli    t0, x0, e8, m1, tu, mu
    vluxei64.v v1, (a0), v16
    vs1r.v     v1, (a1)
    addi       a1, a1, 128

    // resume from vstart at LMUL 8
    la         t2, walk_offsets
    vsetvli    t0, x0, e32, m8, ta, ma
    vle32.v    v16, (t2)
    la         a0, walk_base
    li         t1, 8192
    add        t1, a0, t1
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e32, m8, tu, mu
    vluxei32.v v8, (a0), v16
    vs8r.v     v8, (a1)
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
    .zero 0x1000
alias_offsets:
    .irp n, 8, 8, 16, 8, 4088, 4096, 8, 4080, 4104, 24, 0, 4088, 56, 8, 4096, 48
    .dword \n
    .endr
short_offsets:
    .set offset, 0
    .rept 64
    .hword offset
    .set offset, (offset * 5 + 328) & 0x1ff8
    .endr
wide_offsets:
    .set offset, 7
    .rept 128
    .dword offset
    .set offset, (offset * 13 + 101) & 0x1fff
    .endr
walk_offsets:
    .set offset, 0
    .rept 256
    .word offset
    .set offset, offset + 48
    .endr
    .balign PAGE
table:
    random_bytes 8192, 0x8181
    .balign PAGE
walk_base:
    random_bytes 12288, 0x8282
