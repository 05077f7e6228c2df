// Integer and fixed-point ops at SEW=16 over every legal LMUL, fractional
// included: masked and unmasked, vl at VLMAX and VLMAX-3, vstart 3 and 1,
// reductions, vmv.x.s, vcpop.m and vfirst.m. Results are stored whole.
#include "bv_test.h"
#include "int_ops.inc"

TEST_BEGIN(PRIV_M)
    int_program 16
    TEST_PASS

    int_data
