// M-mode accesses at and above 2^38, up to the top of the 48-bit physical
// space: unit-stride, strided and indexed stores and loads at 2^38, at
// 2^47 and in the last 256 KiB below 2^48, read back by scalar loads. Spike
// and the L2 model map 256 KiB at each of the three addresses.
#include "bv_test.h"

#define LOW_WINDOW  0x4000000000
#define HIGH_WINDOW 0x800000000000
#define TOP_WINDOW  0xfffffffc0000

.macro round base
    li         a1, \base
    vsetvli    t0, x0, e8, m8, ta, ma
    vse8.v     v8, (a1)
    vle8.v     v16, (a1)
    li         t1, 4096
    add        a2, a1, t1
    vsetvli    t0, x0, e32, m4, ta, ma
    li         t2, 260
    vsse32.v   v16, (a2), t2
    vlse32.v   v24, (a2), t2
    li         t1, 8192
    add        a3, a1, t1
    vsetvli    t0, x0, e64, m8, ta, ma
    vsoxei64.v v8, (a3), v0
    vluxei64.v v16, (a3), v0
    ld         t3, 8(a1)
    lw         t4, 260(a2)
    ld         t5, 0(a3)
.endm

TEST_BEGIN(PRIV_M)
    la         a0, operand
    vsetvli    t0, x0, e8, m8, ta, ma
    vle8.v     v8, (a0)
    la         a0, indices
    vsetvli    t0, x0, e64, m8, ta, ma
    vle64.v    v0, (a0)
    round      LOW_WINDOW
    round      HIGH_WINDOW
    round      TOP_WINDOW + 0x30000
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 1024, 0x6b08
indices:
    .set value, 7
    .rept 128
    .dword (value % 509) * 8
    .set value, (value * 37 + 11) % 4093
    .endr
