// Two ordered scatters 32 instructions apart, so that the second takes the
// ROB index of the first, with the line writes of a whole-register store
// still awaiting B on the first scatter's write ID.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetivli   t0, 2, e64, m1, tu, mu
    la         a0, indices
    vle64.v    v8, (a0)
    la         a0, source
    vl4re64.v  v16, (a0)
    la         a1, first_table
    la         a2, lines
    la         a3, second_table

    // first scatter, drained before the rest is sent
    vsoxei64.v v16, (a1), v8
    ld         t1, 0(a1)

    // 30 fillers and the line store complete the ROB round
    .rept 30
    vadd.vi    v24, v24, 1
    .endr
    vs4r.v     v16, (a2)
    vsoxei64.v v16, (a3), v8

    ld         t1, 0(a3)
    ld         t2, 64(a3)
    TEST_PASS

    .data
    .balign 64
lines:
    .zero 512
indices:
    .dword 0, 64
    .balign 64
source:
    random_bytes 512, 0x3c91
    .balign 4096
first_table:
    .zero 256
    .balign 4096
second_table:
    .zero 256
