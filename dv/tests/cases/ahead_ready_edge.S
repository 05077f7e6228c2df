// A consumer chained on a load whose other operand (vs2 or the accumulator)
// is written by an older instruction in the last cycles before the consumer
// reaches its queue. The producer is an ALU, multiply, FMA, load, permute or
// divide instruction, and 0 to 6 vsetvli that keep vtype and vl sit between
// it and the consumer, so the producer's last group write moves across the
// cycle in which the consumer's operands can first be read ahead. Everything
// runs at e64 and LMUL 1.
#include "bv_test.h"
#include "perf_chain.inc"

.macro produce kind, dest
.ifc \kind, alu
    vadd.vv    \dest, v4, v12
.endif
.ifc \kind, mul
    vmul.vv    \dest, v4, v12
.endif
.ifc \kind, fma
    vfmul.vv   \dest, v4, v12
.endif
.ifc \kind, load
    vle64.v    \dest, (a2)
.endif
.ifc \kind, permute
    vslidedown.vi \dest, v4, 1
.endif
.ifc \kind, divide
    vdivu.vv   \dest, v4, v12
.endif
.endm

// The producer writes v20 (vs2) or v16 (the accumulator) of the consumer,
// which reads the load's v8 as its chained operand.
.macro edge consumer, kind, target, distance
    vle64.v    v8, (a0)
    produce    \kind, \target
    .rept \distance
    vsetvli    x0, x0, e64, m1, tu, mu
    .endr
    \consumer  v16, v8, v20
    vse64.v    v16, (a1)
    addi       a0, a0, 128
    addi       a1, a1, 128
.endm

.macro series consumer, target
    la         a0, stream
    .irp kind, alu, mul, fma, load, permute, divide
    .irp distance, 0, 1, 2, 3, 4, 5, 6
    edge       \consumer, \kind, \target, \distance
    .endr
    .endr
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m1, tu, mu
    la         a0, preset
    .irp reg, 4, 12, 16, 20
    vle64.v    v\reg, (a0)
    addi       a0, a0, 128
    .endr
    la         a1, target
    la         a2, other

    series     vfmacc.vv, v20
    series     vfmacc.vv, v16
    series     vmacc.vv, v20
    series     vmacc.vv, v16
    series     vadd.vv, v20
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 64, 0x7e57
other:
    fraction_doubles 16, 0x0dd5
stream:
    fraction_doubles 672, 0xed9e
target:
    .zero 26880
