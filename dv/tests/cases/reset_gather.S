// Gathers at e64, m8 over random lines, for a reset with reads outstanding.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, indices
    vle64.v    v8, (a0)
    la         a1, table
    .rept 3
    vluxei64.v v16, (a1), v8
    vadd.vv    v24, v16, v24
    vloxei64.v v0, (a1), v8
    .endr
    vse64.v    v16, (a0)
    TEST_PASS

    .data
    .balign 64
indices:
    .set lcg_state, 0x9a7e
    .rept 128
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .dword (lcg_state >> 4) & 0xfff8
    .endr
    .balign 4096
table:
    random_bytes 4096, 0x9a7f
