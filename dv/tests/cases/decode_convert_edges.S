// Reserved funct6 values of the integer, mask-integer and FP arithmetic
// formats, which Spike raises as illegal instructions, the extensions by
// eight at SEW 64, unsigned 16-bit integers converted to FP16 past its
// largest finite value under each rounding mode, 32-bit integers narrowed
// past it under the directed modes, an FP16 product far below
// the smallest subnormal, and FP reductions rounded down and up, with a
// cancellation, a sticky bit and an infinity, at every SEW.
#include "bv_test.h"

// funct6, vm, vs2, vs1 or rs1, funct3, vd
.macro varith funct6, vm, vs2, vs1, funct3, vd
    .word (\funct6 << 26) | (\vm << 25) | (\vs2 << 20) | (\vs1 << 15) | (\funct3 << 12) | (\vd << 7) | 0x57
.endm

// three sets of four elements: positive, negative, and with an infinity
.macro reduce_sets sew, bytes, widen
    vsetivli   x0, 4, e\sew, m1, tu, mu
    vmv.v.i    v25, 0
    .irp set, 0, 1, 2
    addi       a1, a0, \set * 4 * \bytes
    vle\sew\().v v24, (a1)
    .irp rounding, 2, 3
    fsrmi      x0, \rounding
    vfredosum.vs v26, v24, v25
    vfredusum.vs v27, v24, v25
    .if \widen
    vfwredosum.vs v28, v24, v25
    vfwredusum.vs v29, v24, v25
    .endif
    .endr
    .endr
.endm

TEST_BEGIN(PRIV_M)
    la         a0, operand
    vsetvli    t0, x0, e32, m1, tu, mu
    vle32.v    v8, (a0)
    vadd.vi    v4, v8, 3
    li         a1, 5

    // OPIVV, OPIVX and OPIVI with funct6 000001
    varith     0x01, 1, 8, 4, 0, 12
    varith     0x01, 1, 8, 11, 4, 12
    varith     0x01, 0, 8, 7, 3, 12
    vadd.vv    v12, v8, v4

    // OPMVV and OPMVX with funct6 010011
    varith     0x13, 1, 8, 4, 2, 13
    varith     0x13, 1, 8, 11, 6, 13
    vmul.vv    v13, v8, v4

    // OPFVV and OPFVF with funct6 011010
    varith     0x1a, 1, 8, 4, 1, 14
    varith     0x1a, 1, 8, 10, 5, 14
    vfadd.vv   v14, v8, v4

    // extensions by eight
    vsetvli    t0, x0, e64, m2, ta, ma
    vzext.vf8  v16, v8
    vsext.vf8  v18, v8

    // FP16 overflow from unsigned integers
    la         a0, unsigned_halves
    vsetvli    t0, x0, e16, m1, tu, mu
    vle16.v    v20, (a0)
    .irp rounding, 0, 1, 2, 3, 4
    fsrmi      x0, \rounding
    csrwi      fflags, 0
    vfcvt.f.xu.v v21, v20
    csrr       t1, fflags
    .endr

    // FP16 overflow from 32-bit integers, with no rounding up
    la         a0, large_words
    vsetivli   x0, 4, e16, mf2, tu, mu
    vle32.v    v19, (a0)
    .irp rounding, 1, 2, 3
    fsrmi      x0, \rounding
    vfncvt.f.xu.w v18, v19
    vfncvt.f.x.w v17, v19
    .endr

    // FP16 product far below the subnormals
    fsrmi      x0, 0
    vsetivli   x0, 2, e16, m1, tu, mu
    vfmul.vv   v22, v20, v20
    la         a0, tiny_halves
    vle16.v    v23, (a0)
    vfmul.vv   v22, v23, v23

    // reductions
    la         a0, reduce_e16
    reduce_sets 16, 2, 1
    la         a0, reduce_e32
    reduce_sets 32, 4, 1
    la         a0, reduce_e64
    reduce_sets 64, 8, 0
    TEST_PASS

    .data
    .balign 64
operand:
    random_bytes 128, 0x5d21
unsigned_halves:
    .half 0xffff, 0xfff0, 0xffef, 0xffe0, 0x8000, 0x0001, 0xfffe, 0xffdf
    .fill 56, 2, 0xfff1
large_words:
    .word 0x7fffffff, 0x80000000, 0x00010000, 0xffff0000
tiny_halves:
    .half 0x0001, 0x8003
    .balign 8
reduce_e16:
    .half 0x4300, 0xbc01, 0x3c00, 0x0a00
    .half 0xc300, 0x3c01, 0xbc00, 0x8a00
    .half 0x3c00, 0x7c00, 0x4000, 0x4200
reduce_e32:
    .word 0x40600000, 0xbf800001, 0x3f800000, 0x32c00000
    .word 0xc0600000, 0x3f800001, 0xbf800000, 0xb2c00000
    .word 0x3f800000, 0x7f800000, 0x40000000, 0x40400000
reduce_e64:
    .dword 0x400c000000000000, 0xbff0000000000001, 0x3ff0000000000000, 0x3c88000000000000
    .dword 0xc00c000000000000, 0x3ff0000000000001, 0xbff0000000000000, 0xbc88000000000000
    .dword 0x3ff0000000000000, 0x7ff0000000000000, 0x4000000000000000, 0x4008000000000000
