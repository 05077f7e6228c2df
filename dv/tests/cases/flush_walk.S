// A load faults on an unmapped page, and the core sends the next accesses
// down the wrong path, where a store walks a fresh page under a slow
// walker. The kill leaves that walk in flight, and the flush of the
// handler's sfence.vma must wait for its answer.
#include "bv_test.h"

.macro pass fault_va, fresh_va
    la         a0, \fault_va
    page_unmap a0, t1, t2
    la         a1, \fresh_va
    vle64.v    v8, (a0)
    vse64.v    v16, (a1)
    vle64.v    v9, (a1)
    vadd.vv    v16, v16, v8
.endm

TEST_BEGIN(PRIV_S)
    vsetivli   t0, 8, e64, m1, ta, ma
    vmv.v.i    v16, 7
    pass       fault_a, fresh_a
    pass       fault_b, fresh_b
    pass       fault_c, fresh_c
    pass       fault_d, fresh_d
    pass       fault_e, fresh_e
    pass       fault_f, fresh_f
    TEST_PASS

// TRAP HANDLER
    .globl test_trap
test_trap:
    csrr       a1, mtval
    page_map   a1, t1, t2
    ret

    .data
    .balign PAGE
fault_a:
    random_bytes 64, 0x0a0a
    .balign PAGE
fresh_a:
    random_bytes 64, 0x0b0b
    .balign PAGE
fault_b:
    random_bytes 64, 0x0c0c
    .balign PAGE
fresh_b:
    random_bytes 64, 0x0d0d
    .balign PAGE
fault_c:
    random_bytes 64, 0x0e0e
    .balign PAGE
fresh_c:
    random_bytes 64, 0x0f0f
    .balign PAGE
fault_d:
    random_bytes 64, 0x1a1a
    .balign PAGE
fresh_d:
    random_bytes 64, 0x1b1b
    .balign PAGE
fault_e:
    random_bytes 64, 0x1c1c
    .balign PAGE
fresh_e:
    random_bytes 64, 0x1d1d
    .balign PAGE
fault_f:
    random_bytes 64, 0x1e1e
    .balign PAGE
fresh_f:
    random_bytes 64, 0x1f1f
