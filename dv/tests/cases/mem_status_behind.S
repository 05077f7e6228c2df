// Element-mode accesses sent right behind a long access of the same vl: a
// store behind an element store whose pairs fill the request RAM ring, a
// store whose index reads meet an older store's data reads, and loads and a
// store behind long loads. Then strided and indexed accesses that put every
// element or segment on its own 2 MiB page.
#include "bv_test.h"

#define FAR_BASE 0x80400000
#define FAR_STRIDE 0x400000

.macro line_offsets count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .half ((lcg_state >> 8) & 0xffc0)
    .endr
.endm

.macro byte_offsets count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .byte ((lcg_state >> 8) & 0xff)
    .endr
.endm

.macro word_offsets count, stride, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .word ((lcg_state >> 8) & 0xff) * \stride
    .endr
.endm

.macro far_offsets count, seed
    .set lcg_state, \seed
    .rept \count
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .dword ((lcg_state >> 8) & 0xff) * FAR_STRIDE
    .endr
.endm

.macro start sew, lmul
    vsetvli    t0, x0, e\sew, \lmul, tu, mu
.endm

TEST_BEGIN(PRIV_M)
    la         a0, operand
    start      8, m8
    vle8.v     v8, (a0)
    la         a2, source
    la         a3, target_a
    la         a4, target_b
    li         s1, 64

    // a line an element, so no two elements merge into one write
    start      8, m8
    vsse8.v    v8, (a3), s1
    vsse8.v    v8, (a4), s1

    // ordered scatters of 1,024 bytes
    start      8, m8
    la         t1, index_8
    vle8.v     v16, (t1)
    start      8, m8
    vsoxei8.v  v8, (a3), v16
    vsoxei8.v  v8, (a4), v16

    // scatters of 512 elements on distinct lines, unordered then ordered
    start      16, m8
    la         t1, index_16
    vle16.v    v16, (t1)
    start      8, m4
    vsuxei16.v v8, (a3), v16
    vsuxei16.v v8, (a4), v16
    start      8, m4
    vsoxei16.v v8, (a3), v16
    vsoxei16.v v8, (a4), v16

    // 1,024 fields behind 1,024 fields
    start      8, m1
    vssseg8e8.v v8, (a3), s1
    vssseg8e8.v v8, (a4), s1

    // index reads beside the older store's data reads, with the ring clear
    start      32, m8
    la         t1, index_32
    vle32.v    v16, (t1)
    start      8, m2
    vsse8.v    v8, (a3), s1
    vsoxei32.v v8, (a4), v16

    // loads and a store behind a strided load of a line an element
    start      8, m8
    la         t1, index_8
    vle8.v     v16, (t1)
    start      8, m8
    vlse8.v    v24, (a2), s1
    vluxei8.v  v0, (a2), v16
    start      8, m8
    vlse8.v    v24, (a2), s1
    vsse8.v    v8, (a4), s1

    // a strided load behind a unit-stride one
    start      8, m8
    vle8.v     v24, (a2)
    vlse8.v    v0, (a2), s1

    // one element or segment a 2 MiB page
    li         a5, FAR_BASE
    li         s2, FAR_STRIDE
    li         t2, 255
    vsetvli    t0, t2, e8, m8, tu, mu
    vsse8.v    v8, (a5), s2
    vsetvli    t0, t2, e8, m8, tu, mu
    vlse8.v    v24, (a5), s2
    li         t2, 128
    vsetvli    t0, t2, e64, m8, tu, mu
    vsse64.v   v8, (a5), s2
    vsetvli    t0, t2, e64, m8, tu, mu
    vlse64.v   v24, (a5), s2
    start      8, m1
    vlsseg8e8.v v24, (a5), s2
    start      8, m1
    vssseg8e8.v v8, (a5), s2

    // indices of 0 to 255 pages
    start      64, m8
    la         t1, index_far
    vle64.v    v16, (t1)
    start      64, m8
    vluxei64.v v24, (a5), v16
    start      64, m8
    vsoxei64.v v8, (a5), v16
    start      32, m8
    la         t1, index_far32
    vle32.v    v16, (t1)
    li         t2, 255
    vsetvli    t0, t2, e8, m2, tu, mu
    vloxei32.v v24, (a5), v16
    vsetvli    t0, t2, e8, m2, tu, mu
    vsuxei32.v v8, (a5), v16
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x5b01
    .balign 8
index_8:
    byte_offsets 1024, 0x5b02
index_16:
    line_offsets 512, 0x5b03
index_32:
    word_offsets 256, 64, 0x5b04
index_far:
    far_offsets 128, 0x5b05
index_far32:
    word_offsets 256, FAR_STRIDE, 0x5b06
    .balign 4096
source:
    random_bytes 0x10000, 0x5b07

    .bss
    .balign 4096
target_a:
    .zero      0x10000
target_b:
    .zero      0x10000
