// vle32.v at e32/m8 faults at element 100 on an unmapped page. The handler
// saves v8-v15 with vs8r.v at vstart 0, maps the page, restores vstart and
// resumes, so the load finishes from element 100.
#include "bv_test.h"

TEST_BEGIN(PRIV_S)
    la      a0, load_buffer
    addi    a1, a0, 400
    page_unmap a1, t1, t2

    vsetvli t0, x0, e32, m8, ta, mu
    vmv.v.i v8, 7
    vle32.v v8, (a0)
    vadd.vi v16, v8, 1
    vse32.v v16, (a0)
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr    a0, vstart
    csrw    vstart, x0
    la      t1, save_area
    vs8r.v  v8, (t1)
    csrw    vstart, a0

    csrr    a1, mtval
    page_map a1, t1, t2
    ret

// DATA
    .data
    .balign PAGE
    .zero PAGE - 400
load_buffer:
    .set value, 1
    .rept 256
    .word value
    .set value, value + 1
    .endr
    .balign PAGE
save_area:
    .zero 1024
