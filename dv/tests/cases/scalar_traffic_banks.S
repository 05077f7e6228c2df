// vredsum.vs, vcpop.m and vmv.x.s at e32 and LMUL 1 behind the heaviest mix
// of traffic: a gather on slow memory, vfmacc.vv at LMUL 4 reading three
// registers a group, a unit-stride store and a slide at LMUL 4. The FMAs and
// the gather's reads should still be running when the timed instructions
// leave the permute queue.
//
// v1 to v4 are the first LMUL 1 registers loaded after the traffic's own
// registers, so they take physical registers of four consecutive numbers and
// sit in four different banks. Each block pairs every vs2 with the vs1 a
// fixed number of registers on, and writes v0 anew, so the bank offsets of
// vs1 and v0 from vs2 run through every value. The destinations take
// whatever the free list gives, and the testbench counts the bank placements
// that occurred.
#include "bv_test.h"
#include "perf_chain.inc"

// LMUL 1 register allocations, to move the free list on
.macro allocate count
    .rept \count
    vmv.v.i    v7, 0
    .endr
.endm

// One more FMA ahead of the next timed instructions
.macro refresh
    vsetvli    t0, x0, e64, m4, ta, ma
    vfmacc.vv  v24, v28, v20
    vsetvli    t0, x0, e32, m1, ta, ma
.endm

// A gather of 64 elements, a store, a slide and two FMAs. The permute unit
// takes the slide before the timed instructions behind it.
.macro memory
    vsetvli    t0, x0, e64, m4, ta, ma
    vluxei64.v v8, (a2), v12
    vfmacc.vv  v24, v28, v20
    vse64.v    v20, (a1)
    vslidedown.vi v16, v28, 3
    vfmacc.vv  v24, v28, v20
    vsetvli    t0, x0, e32, m1, ta, ma
.endm

.macro traffic shift
    sd         zero, 0(a5)
    vsetvli    t0, x0, e32, m1, ta, ma
    addi       a4, a4, 0x3d5
    allocate   \shift
    vmsltu.vx  v0, v5, a4
    memory
.endm

.macro reduce_masked vs2, vs1
    vredsum.vs v6, v\vs2, v\vs1, v0.t
.endm

.macro reduce vs2, vs1
    vredsum.vs v6, v\vs2, v\vs1
.endm

// vs2 = v1 to v4, each with the vs1 given for it
.macro run form, vs1_1, vs1_2, vs1_3, vs1_4, spacing
    refresh
    \form      1, \vs1_1
    allocate   \spacing
    \form      2, \vs1_2
    allocate   \spacing
    refresh
    \form      3, \vs1_3
    allocate   \spacing
    \form      4, \vs1_4
    allocate   \spacing
.endm

// vs2 = v1 to v4 with vs1 \vs1_1 to \vs1_4, masked, then with the vs1
// two registers further on, masked, and unmasked at every distance
.macro block vs1_1, vs1_2, vs1_3, vs1_4, spacing, cpop, shift
    traffic    \shift
    vmv.x.s    a7, v\cpop
    vcpop.m    a6, v\cpop
    run        reduce_masked, \vs1_1, \vs1_2, \vs1_3, \vs1_4, \spacing
    refresh
    // Behind four reductions the first gather has no read left, so the masked
    // vcpop.m waits for the second.
    memory
    vcpop.m    a6, v\cpop, v0.t
    reduce     \vs1_1, \vs1_1
    reduce     \vs1_1, \vs1_2
    run        reduce_masked, \vs1_3, \vs1_4, \vs1_1, \vs1_2, 3-\spacing
    refresh
    reduce     \vs1_1, \vs1_3
    reduce     \vs1_1, \vs1_4
.endm

// vs1 0 to 3 registers past vs2
.macro blocks spacing, shift
    block      1, 2, 3, 4, \spacing, 1, \shift
    block      2, 3, 4, 1, \spacing, 2, \shift
    block      3, 4, 1, 2, \spacing, 3, \shift
    block      4, 1, 2, 3, \spacing, 4, \shift
.endm

TEST_BEGIN(PRIV_M)
    la         a0, words
    la         a1, target
    la         a2, table
    la         a5, barrier
    li         a4, 0x1234567
    vsetvli    t0, x0, e64, m4, ta, ma
    .irp reg, 8, 16, 20, 24, 28
    vle64.v    v\reg, (a0)
    addi       a0, a0, 512
    .endr
    la         a3, indices
    vle64.v    v12, (a3)
    vsetvli    t0, x0, e32, m1, ta, ma
    .irp reg, 1, 2, 3, 4, 5
    vle32.v    v\reg, (a0)
    addi       a0, a0, 128
    .endr

    .irp shift, 0, 1
    .irp spacing, 0, 1, 2, 3
    blocks     \spacing, \shift
    .endr
    .endr
    TEST_PASS

    .data
    .balign 64
words:
    fraction_doubles 384, 0x2b1d
indices:
    .set index, 0
    .rept 64
    .dword (index * 1096) & 0x1ff8
    .set index, index + 1
    .endr
target:
    .zero 512
barrier:
    .dword 0
    .balign 4096
table:
    random_bytes 8192, 0x6a6a
