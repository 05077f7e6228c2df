// Scatters at e64, m8 to random lines, for a reset with writes awaiting
// their responses.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, indices
    vle64.v    v8, (a0)
    la         a0, source
    vle64.v    v16, (a0)
    la         a1, table
    .rept 3
    vsuxei64.v v16, (a1), v8
    vadd.vi    v16, v16, 1
    vsoxei64.v v16, (a1), v8
    .endr
    TEST_PASS

    .data
    .balign 64
indices:
    .set lcg_state, 0x5ca7
    .rept 128
    .set lcg_state, (lcg_state * 1103515245 + 12345) & 0xffffffff
    .dword (lcg_state >> 4) & 0xfff8
    .endr
source:
    random_bytes 1024, 0x5ca8
    .balign 4096
table:
    .zero 65536
