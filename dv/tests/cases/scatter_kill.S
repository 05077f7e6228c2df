// An unordered scatter at e64 and LMUL 8 whose 128 elements each sit on a
// page of their own, in a shuffled page order, so that every element needs
// a walk. The tests slow the walker and kill the scatter after a set number
// of its walks have been answered. The copy sent again after the kill must
// write every element.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, source
    la         a1, offsets
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v8, (a0)
    vle64.v    v16, (a1)
    la         a2, pages
    vsuxei64.v v8, (a2), v16
    TEST_PASS

    .data
    .balign 64
source:
    random_bytes 1024, 0x5c47
offsets:
    .set element, 0
    .rept 128
    .dword ((element * 37) % 128) * PAGE + ((element * 13) % 64) * 8
    .set element, element + 1
    .endr
    .balign PAGE
pages:
    .zero 128 * PAGE
