// Two independent streams of one lane class whose micro-ops interleave in
// their queue. In each shape one instruction waits on a load while another of
// the same class, with every source ready or chained on a different producer,
// steps past it, so the micro-op whose operands are read ahead is often not
// the next one to send a group-op. Each shape runs at LMUL 4 and at LMUL 8,
// for vfmacc.vv (FP class) and for vadd.vv (integer class).
#include "bv_test.h"
#include "perf_chain.inc"

// A ready instruction overtakes one that waits on the load
.macro overtake consumer, loaded, other, waiting, ready, step
    vle64.v    \loaded, (a0)
    \consumer  \waiting, \loaded, \other
    \consumer  \ready, \other, \other
    vse64.v    \waiting, (a1)
    addi       a0, a0, \step
    addi       a1, a1, \step
.endm

// The second instruction chains on the first, which chains on the load, so
// their micro-ops become ready in turn
.macro relay consumer, loaded, other, first, second, step
    vle64.v    \loaded, (a0)
    \consumer  \first, \loaded, \other
    \consumer  \second, \first, \other
    vse64.v    \second, (a1)
    addi       a0, a0, \step
    addi       a1, a1, \step
.endm

// Two loads, and the consumer of the later one comes first in the queue
.macro reversed consumer, early, late, other, late_dest, early_dest, step
    vle64.v    \early, (a0)
    addi       a0, a0, \step
    vle64.v    \late, (a0)
    \consumer  \late_dest, \late, \other
    \consumer  \early_dest, \early, \other
    vse64.v    \early_dest, (a1)
    addi       a0, a0, \step
    addi       a1, a1, \step
.endm

.macro shapes_m4 consumer
    vsetvli    t0, x0, e64, m4, ta, ma
    la         a0, stream
    overtake   \consumer, v8, v4, v16, v20, 512
    overtake   \consumer, v12, v24, v28, v4, 512
    overtake   \consumer, v8, v20, v12, v24, 512
    relay      \consumer, v8, v4, v16, v20, 512
    relay      \consumer, v12, v28, v24, v8, 512
    relay      \consumer, v16, v20, v4, v28, 512
    reversed   \consumer, v8, v12, v4, v16, v20, 512
    reversed   \consumer, v24, v28, v20, v4, v8, 512
    reversed   \consumer, v16, v4, v12, v28, v24, 512
.endm

.macro shapes_m8 consumer
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, stream
    overtake   \consumer, v8, v24, v16, v0, 1024
    overtake   \consumer, v16, v0, v24, v8, 1024
    relay      \consumer, v8, v24, v16, v0, 1024
    relay      \consumer, v0, v16, v24, v8, 1024
    reversed   \consumer, v8, v16, v24, v0, v24, 1024
    reversed   \consumer, v0, v24, v8, v16, v8, 1024
.endm

TEST_BEGIN(PRIV_M)
    vsetvli    t0, x0, e64, m8, ta, ma
    la         a0, preset
    .irp reg, 0, 8, 16, 24
    vle64.v    v\reg, (a0)
    addi       a0, a0, 1024
    .endr
    la         a1, target

    shapes_m4  vfmacc.vv
    shapes_m8  vfmacc.vv
    shapes_m4  vadd.vv
    shapes_m8  vadd.vv
    TEST_PASS

    .data
    .balign 64
preset:
    fraction_doubles 512, 0x1a7e
stream:
    fraction_doubles 1024, 0x5eed
target:
    .zero 49152
