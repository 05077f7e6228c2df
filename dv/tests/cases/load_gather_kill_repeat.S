// A zero-stride vlse8.v waits for its beat on the write side while the
// vlse16.v behind three reserved encodings is taken by the gather engine
// and killed three times. Run with +trap_hold, so that each copy is taken
// before the trap ahead of it retires.
#include "bv_test.h"

TEST_BEGIN(PRIV_M)
    la         a0, old_values
    vl2re64.v  v18, (a0)
    vl1re64.v  v1, (a0)
    la         a2, scratch
    vs1r.v     v1, (a2)
    ld         t1, 0(a2)

    // The illegal-instruction traps go to a handler without memory
    // accesses, so that the core can send past them at once.
    csrr       s0, mtvec
    la         t0, skip_insn
    csrw       mtvec, t0

    la         a0, byte_page
    addi       a0, a0, 0x6c7
    la         a1, half_page
    addi       a1, a1, 0x21a
    li         t2, 0
    li         t3, 32

    vsetivli   t0, 6, e64, m2, tu, mu
    vlse8.v    v18, (a0), t2

    // The adds hold back the traps, so that every copy of the vlse16.v
    // reaches the gather engine while the vlse8.v waits for its beat.
    .rept 10
    vadd.vi    v8, v8, 1
    .endr
    vsetivli   t0, 4, e64, m2, tu, mu
    .word      0x02508007
    .word      0x02508007
    .word      0x02508007
    vlse16.v   v1, (a1), t3

    csrw       mtvec, s0
    TEST_PASS

    .balign 4
skip_insn:
    csrr       t6, mepc
    addi       t6, t6, 4
    csrw       mepc, t6
    mret

    .data
    .balign 64
old_values:
    random_bytes 256, 0x51d3
scratch:
    .zero 128
    .balign 4096
byte_page:
    random_bytes 4096, 0x51d4
half_page:
    random_bytes 4096, 0x51d5
