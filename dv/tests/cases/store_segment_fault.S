// Segment stores that store_segment leaves out: six fields in every form,
// indexed forms whose index EEW differs from the data SEW, and faults. Each
// fault falls in a middle field of a segment that straddles a page, and the
// handler maps the page so that the store resumes at the reported vstart,
// once at LMUL 4.
#include "bv_test.h"

.macro forms nf, sew, ieew, m
  .if \m
    vsseg\nf\()e\sew\().v v8, (a1), v0.t
    add        a1, a1, a3
    vssseg\nf\()e\sew\().v v8, (a1), a2, v0.t
    add        a1, a1, a3
    vsoxseg\nf\()ei\ieew\().v v8, (a1), v24, v0.t
    add        a1, a1, a3
    vsuxseg\nf\()ei\ieew\().v v8, (a1), v24, v0.t
  .else
    vsseg\nf\()e\sew\().v v8, (a1)
    add        a1, a1, a3
    vssseg\nf\()e\sew\().v v8, (a1), a2
    add        a1, a1, a3
    vsoxseg\nf\()ei\ieew\().v v8, (a1), v24
    add        a1, a1, a3
    vsuxseg\nf\()ei\ieew\().v v8, (a1), v24
  .endif
    add        a1, a1, a3
.endm

// Indices at EEW ieew in v24, vl three short of VLMAX
.macro block sew, lmul, nf, ieew
    vsetvli    t0, x0, e\ieew, m8, ta, ma
    la         a0, index_\ieew
    vle\ieew\().v v24, (a0)
    li         a2, \nf * \sew / 8 + 8
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
    addi       t0, t0, -3
    vsetvli    x0, t0, e\sew, \lmul, tu, mu
    forms      \nf, \sew, \ieew, 0
    forms      \nf, \sew, \ieew, 1
.endm

TEST_BEGIN(PRIV_S)
    la         a0, mask_bits
    vsetvli    t0, x0, e8, m1, ta, ma
    vlm.v      v0, (a0)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    vle8.v     v16, (a0)
    la         a1, target
    li         a3, 4096
    block      8, m1, 6, 16
    block      16, m1, 6, 8
    block      32, m1, 6, 64
    block      64, m1, 6, 32
    block      32, m1, 3, 8
    block      64, m1, 7, 16
    block      8, mf2, 2, 64
    block      16, m2, 4, 32
    block      32, m2, 3, 64
    block      64, m4, 2, 8
    block      8, mf4, 5, 32

    // eight fields of 4 bytes, segment 9 starts 16 bytes below the page end
    la         a0, fault_unit
    li         t1, PAGE
    add        t1, a0, t1
    page_unmap t1, t2, t3
    vsetvli    t0, x0, e32, m1, tu, mu
    vsseg8e32.v v8, (a0)

    // strided, segment 5 starts 4 bytes below the page end, field 2 faults
    la         a0, fault_strided
    li         t1, PAGE
    add        t1, a0, t1
    page_unmap t1, t2, t3
    li         t1, 24
    vsetvli    t0, x0, e16, m1, tu, mu
    vssseg4e16.v v8, (a0), t1

    // ordered indexed and masked, segment 7 starts 2 bytes below the page end
    la         a0, fault_indexed
    li         t1, PAGE
    add        t1, a0, t1
    page_unmap t1, t2, t3
    la         t2, offsets_fault
    vsetivli   t0, 16, e32, m1, ta, ma
    vle32.v    v24, (t2)
    vsetivli   t0, 16, e16, m1, tu, mu
    vsoxseg3ei32.v v8, (a0), v24, v0.t

    // LMUL 4, segment 20 starts 4 bytes below the page end, resumed at vstart 20
    la         a0, fault_resume
    li         t1, PAGE
    add        t1, a0, t1
    page_unmap t1, t2, t3
    li         t1, 24
    vsetvli    t0, x0, e32, m4, tu, mu
    vssseg2e32.v v8, (a0), t1
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a2, mtval
    page_map   a2, t1, t2
    ret

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5f61
mask_bits:
    .dword 0xa5a5f00fff00ffff, 0x0f0f0f0f3c3c3c3c
    random_bytes 112, 0x5f62
    .balign 8
// Segment offsets, multiples of 64 below 4 KiB with repeats
index_8:
    .set value, 0
    .rept 1024
    .byte (value % 4) * 64
    .set value, value + 1
    .endr
index_16:
    .set value, 0
    .rept 512
    .half (value % 48) * 64
    .set value, value + 7
    .endr
index_32:
    .set value, 0
    .rept 256
    .word (value % 48) * 64
    .set value, value + 5
    .endr
index_64:
    .set value, 0
    .rept 128
    .dword (value % 48) * 64
    .set value, value + 11
    .endr
offsets_fault:
    .word 0, 64, 8, 128, 256, 16, 512, PAGE - 2, 24, 1024, 32, 2048, 40, 3000, 48, 56
    .balign PAGE
target:
    .zero 4096 * 8 * 11
    .balign PAGE
    .zero PAGE - 9 * 32 - 16
fault_unit:
    .zero 2 * PAGE
    .balign PAGE
    .zero PAGE - 5 * 24 - 4
fault_strided:
    .zero 2 * PAGE
    .balign PAGE
fault_indexed:
    .zero 2 * PAGE
    .balign PAGE
    .zero PAGE - 20 * 24 - 4
fault_resume:
    .zero 2 * PAGE
