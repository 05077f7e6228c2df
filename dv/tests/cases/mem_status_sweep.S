// Element-mode loads and stores at the largest vl of each shape, each sent to
// an idle unit: strided at every EEW, indexed at every data and index EEW in
// both orders, segments of two, four and eight fields, masked forms and a few
// resumed at a nonzero vstart. The vsetvli ahead of each access holds it
// until the unit is idle under +serial.
#include "bv_test.h"

#define TABLE_BYTES 0x4000

.macro offsets count, size, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
  .if \size == 1
    .byte ((lcg_state >> 8) & 0xf8)
  .elseif \size == 2
    .half ((lcg_state >> 8) & (TABLE_BYTES - 8))
  .elseif \size == 4
    .word ((lcg_state >> 8) & (TABLE_BYTES - 8))
  .else
    .dword ((lcg_state >> 8) & (TABLE_BYTES - 8))
  .endif
    .endr
.endm

.macro mask_from label
    vsetvli    t0, x0, e8, m8, ta, ma
    la         t1, \label
    vlm.v      v0, (t1)
.endm

// every access below starts at VLMAX of its SEW and LMUL
.macro start sew, lmul
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
.endm

.macro strided eew
    start      \eew, m8
    vlse\eew\().v v24, (a2), s0
    start      \eew, m8
    vsse\eew\().v v8, (a3), s0
.endm

.macro indexed sew, ieew, lmul
    start      \ieew, m8
    la         t1, index_\ieew
    vle\ieew\().v v16, (t1)
    start      \sew, \lmul
    vloxei\ieew\().v v24, (a2), v16
    start      \sew, \lmul
    vluxei\ieew\().v v24, (a2), v16
    start      \sew, \lmul
    vsoxei\ieew\().v v8, (a3), v16
    start      \sew, \lmul
    vsuxei\ieew\().v v8, (a3), v16
.endm

.macro segments nf, eew, lmul
    start      \eew, \lmul
    vlsseg\nf\()e\eew\().v v24, (a2), s1
    start      \eew, \lmul
    vssseg\nf\()e\eew\().v v8, (a3), s1
    start      \eew, \lmul
    vlseg\nf\()e\eew\().v v24, (a2)
    start      \eew, \lmul
    vsseg\nf\()e\eew\().v v8, (a3)
.endm

.macro indexed_segments nf, eew, lmul, ieew
    start      \ieew, m8
    la         t1, index_\ieew
    vle\ieew\().v v16, (t1)
    start      \eew, \lmul
    vloxseg\nf\()ei\ieew\().v v24, (a2), v16
    start      \eew, \lmul
    vluxseg\nf\()ei\ieew\().v v24, (a2), v16
    start      \eew, \lmul
    vsoxseg\nf\()ei\ieew\().v v8, (a3), v16
.endm

.macro masked_forms label
    mask_from  \label
    start      8, m8
    vlse8.v    v24, (a2), s0, v0.t
    start      8, m8
    vsse8.v    v8, (a3), s0, v0.t
    start      8, m8
    la         t1, index_8
    vle8.v     v16, (t1)
    start      8, m8
    vloxei8.v  v24, (a2), v16, v0.t
    start      8, m8
    vsoxei8.v  v8, (a3), v16, v0.t
    start      8, m8
    vsuxei8.v  v8, (a3), v16, v0.t
    start      8, m1
    vlsseg8e8.v v24, (a2), s1, v0.t
    start      8, m1
    vssseg8e8.v v8, (a3), s1, v0.t
    start      8, m1
    vsoxseg8ei8.v v8, (a3), v16, v0.t
.endm

TEST_BEGIN(PRIV_M)
    la         a0, operand
    start      8, m8
    vle8.v     v8, (a0)
    la         a2, source
    la         a3, target
    li         s0, 24
    li         s1, 64

    // strided, then backwards
    strided    8
    strided    16
    strided    32
    strided    64
    li         s0, -24
    li         t1, 0x6000
    add        a2, a2, t1
    add        a3, a3, t1
    strided    8
    sub        a2, a2, t1
    sub        a3, a3, t1
    li         s0, 24

    // indexed, every data and index EEW
    indexed    8, 8, m8
    indexed    8, 16, m4
    indexed    8, 32, m2
    indexed    8, 64, m1
    indexed    16, 8, m8
    indexed    16, 16, m8
    indexed    16, 32, m4
    indexed    16, 64, m2
    indexed    32, 8, m8
    indexed    32, 16, m8
    indexed    32, 32, m8
    indexed    32, 64, m4
    indexed    64, 8, m8
    indexed    64, 16, m8
    indexed    64, 32, m8
    indexed    64, 64, m8

    // segments
    segments   8, 8, m1
    segments   8, 64, m1
    segments   2, 16, m4
    indexed_segments 8, 8, m1, 8
    indexed_segments 8, 64, m1, 8
    indexed_segments 2, 16, m4, 8
    indexed_segments 8, 8, m1, 64
    indexed_segments 4, 16, m2, 32

    // masked: random, one in 64 and only the last element
    masked_forms mask_random
    masked_forms mask_sparse
    masked_forms mask_last

    // resumed at vstart 1000
    li         t2, 1000
    start      8, m8
    csrw       vstart, t2
    vlse8.v    v24, (a2), s0
    start      8, m8
    csrw       vstart, t2
    vsse8.v    v8, (a3), s0
    start      8, m8
    la         t1, index_8
    vle8.v     v16, (t1)
    start      8, m8
    csrw       vstart, t2
    vloxei8.v  v24, (a2), v16
    start      8, m8
    csrw       vstart, t2
    vsoxei8.v  v8, (a3), v16
    start      8, m1
    li         t2, 100
    csrw       vstart, t2
    vlsseg8e8.v v24, (a2), s1
    start      8, m1
    csrw       vstart, t2
    vssseg8e8.v v8, (a3), s1
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5a01
mask_random:
    random_bytes 128, 0x5a02
mask_sparse:
    .rept 16
    .dword 0x0000000000000001
    .endr
mask_last:
    .zero 127
    .byte 0x80
    .balign 8
index_8:
    offsets    1024, 1, 0x5a03
index_16:
    offsets    512, 2, 0x5a04
index_32:
    offsets    256, 4, 0x5a05
index_64:
    offsets    128, 8, 0x5a06
    .balign 4096
source:
    random_bytes 0x8000, 0x5a07

    .bss
    .balign 4096
target:
    .zero      0x8000
