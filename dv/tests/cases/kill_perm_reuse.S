// A store that faults on its page, with a reserved encoding and a slide at
// LMUL 8 behind it. The handler maps the page again and returns to the store,
// with no fence, because the flush would hold back the instructions sent
// after the kill. Down the wrong path the slide takes the ROB entry after the
// reserved encoding. After the kill the resumed store goes first, so the
// reserved encoding takes the slide's entry and reports done while the
// killed slide still writes.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la         a0, source
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v24, (a0)
    vmv.v.i    v16, 0
    la         a1, unmapped_page
    page_unmap a1, t0, t1

    vs1r.v     v1, (a1)
    .word      0x04860657
    vslidedown.vi v16, v24, 1
    vadd.vi    v8, v16, 1
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a1, mtval
    pte_address t1, a1, t2
    ld         t2, 0(t1)
    ori        t2, t2, PTE_V
    sd         t2, 0(t1)
    ret

    .data
    .balign 64
source:
    random_bytes 1024, 0x3c71
    .balign PAGE
unmapped_page:
    .zero PAGE
