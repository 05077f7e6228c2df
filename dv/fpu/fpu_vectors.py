#!/usr/bin/env python3
"""Writes the FPU testbench's vector file for one test group and seed.

Usage: fpu_vectors.py OUT, where OUT is named GROUP_sSEED.vec (for example
build/fpu/fma_s1.vec), or GROUP_long_sSEED.vec for 40,000 more random vectors. Expected results come from softfloatpy (Berkeley
SoftFloat with the RISC-V NaN rules) and, where SoftFloat has no operation,
from the RISC-V "V" Vector Extension 1.0 and the F extension's definitions.
"""

import os
import random
import re
import sys

import softfloatpy as sf

# FORMATS
WIDTHS = {16: (5, 10), 32: (8, 23), 64: (11, 52)}
TYPES = {16: sf.Float16, 32: sf.Float32, 64: sf.Float64}
CANONICAL = {16: 0x7E00, 32: 0x7FC00000, 64: 0x7FF8000000000000}
SEW_CODE = {8: 0, 16: 1, 32: 2, 64: 3}
ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RNE, RTZ, RDN, RUP, RMM = range(5)

NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1

OPFVV = 0b001
OPFVF = 0b101
OP_V = 0b1010111


def mask(bits):
    return (1 << bits) - 1


def fields(w, x):
    e, m = WIDTHS[w]
    return x >> (w - 1), (x >> m) & mask(e), x & mask(m)


def bias(w):
    return mask(WIDTHS[w][0] - 1)


def sign_bit(w):
    return 1 << (w - 1)


def is_nan(w, x):
    _, exp, sig = fields(w, x)
    return exp == mask(WIDTHS[w][0]) and sig != 0


def is_snan(w, x):
    m = WIDTHS[w][1]
    return is_nan(w, x) and not (x >> (m - 1)) & 1


def to_sf(w, x):
    return TYPES[w].from_bytes(x.to_bytes(w // 8, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def call(rm, function, *args):
    """Runs a SoftFloat operation under rounding mode rm; returns (bits, flags)."""
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)
    result = function(*args)
    return result, int(sf.get_exception_flags())


def sfop(w, name):
    return getattr(sf, "f%d_%s" % (w, name))


# ARITHMETIC
def add(w, rm, a, b):
    r, f = call(rm, sfop(w, "add"), to_sf(w, a), to_sf(w, b))
    return from_sf(r), f


def sub(w, rm, a, b):
    r, f = call(rm, sfop(w, "sub"), to_sf(w, a), to_sf(w, b))
    return from_sf(r), f


def mul(w, rm, a, b):
    r, f = call(rm, sfop(w, "mul"), to_sf(w, a), to_sf(w, b))
    return from_sf(r), f


def div(w, rm, a, b):
    r, f = call(rm, sfop(w, "div"), to_sf(w, a), to_sf(w, b))
    return from_sf(r), f


def sqrt(w, rm, a):
    r, f = call(rm, sfop(w, "sqrt"), to_sf(w, a))
    return from_sf(r), f


def mul_add(w, rm, a, b, c):
    r, f = call(rm, sfop(w, "mul_add"), to_sf(w, a), to_sf(w, b), to_sf(w, c))
    return from_sf(r), f


def widen(w, x):
    """Exact conversion to twice the width (sNaN raises NV)."""
    r, f = call(RNE, getattr(sf, "f%d_to_f%d" % (w, 2 * w)), to_sf(w, x))
    return from_sf(r), f


def narrow_fp(w, rm, x, odd=False):
    """Conversion from 2w to w bits; odd selects round-to-odd."""
    function = getattr(sf, "f%d_to_f%d" % (2 * w, w))
    if not odd:
        r, f = call(rm, function, to_sf(2 * w, x))
        return from_sf(r), f
    r, f = call(RTZ, function, to_sf(2 * w, x))
    r = from_sf(r)
    if f & NX:
        r |= 1
    return r, f


# FMA FAMILY: (negate product, negate addend, multiplicand from vd)
FMA_FORMS = {
    "vfmacc": (0, 0, 0),
    "vfnmacc": (1, 1, 0),
    "vfmsac": (0, 1, 0),
    "vfnmsac": (1, 0, 0),
    "vfmadd": (0, 0, 1),
    "vfnmadd": (1, 1, 1),
    "vfmsub": (0, 1, 1),
    "vfnmsub": (1, 0, 1),
    "vfwmacc": (0, 0, 0),
    "vfwnmacc": (1, 1, 0),
    "vfwmsac": (0, 1, 0),
    "vfwnmsac": (1, 0, 0),
}


def fma_element(name, w, rm, a, b, d):
    """a is vs2, b is vs1 or the scalar, d is vd; all at width w."""
    neg_product, neg_addend, from_vd = FMA_FORMS[name]
    if from_vd:
        x, y, z = b, d, a
    else:
        x, y, z = b, a, d
    if neg_product:
        x ^= sign_bit(w)
    if neg_addend:
        z ^= sign_bit(w)
    return mul_add(w, rm, x, y, z)


# COMPARES, MIN/MAX, SIGN INJECTION, CLASSIFY
def compare(name, w, a, b):
    x, y = to_sf(w, a), to_sf(w, b)
    if name == "vmfeq":
        r, f = call(RNE, sfop(w, "eq"), x, y)
    elif name == "vmfne":
        r, f = call(RNE, sfop(w, "eq"), x, y)
        r = not r
    elif name == "vmflt":
        r, f = call(RNE, sfop(w, "lt"), x, y)
    elif name == "vmfle":
        r, f = call(RNE, sfop(w, "le"), x, y)
    elif name == "vmfgt":
        r, f = call(RNE, sfop(w, "lt"), y, x)
    else:
        r, f = call(RNE, sfop(w, "le"), y, x)
    return int(bool(r)), f


def minmax(is_max, w, a, b):
    """IEEE 754-2019 minimumNumber and maximumNumber, -0 below +0."""
    flags = NV if is_snan(w, a) or is_snan(w, b) else 0
    if is_nan(w, a) and is_nan(w, b):
        return CANONICAL[w], flags
    if is_nan(w, a):
        return b, flags
    if is_nan(w, b):
        return a, flags
    lt, _ = call(RNE, sfop(w, "lt_quiet"), to_sf(w, a), to_sf(w, b))
    gt, _ = call(RNE, sfop(w, "lt_quiet"), to_sf(w, b), to_sf(w, a))
    if lt:
        return (b if is_max else a), flags
    if gt:
        return (a if is_max else b), flags
    negative = a if a & sign_bit(w) else b
    positive = b if a & sign_bit(w) else a
    return (positive if is_max else negative), flags


def sign_inject(name, w, a, b):
    s = sign_bit(w)
    if name == "vfsgnj":
        return (a & ~s) | (b & s), 0
    if name == "vfsgnjn":
        return (a & ~s) | (~b & s), 0
    return a ^ (b & s), 0


def classify(w, x):
    sign, exp, sig = fields(w, x)
    if exp == mask(WIDTHS[w][0]):
        if sig == 0:
            bit = 0 if sign else 7
        else:
            bit = 9 if (sig >> (WIDTHS[w][1] - 1)) & 1 else 8
    elif exp == 0:
        bit = (3 if sign else 4) if sig == 0 else (2 if sign else 5)
    else:
        bit = 1 if sign else 6
    return 1 << bit, 0


# ESTIMATES
# Tables of the RISC-V "V" Vector Extension 1.0, vfrsqrt7.v and vfrec7.v sections.
RSQRT7_TABLE = [
    52, 51, 50, 48, 47, 46, 44, 43, 42, 41, 40, 39, 38, 36, 35, 34,
    33, 32, 31, 30, 30, 29, 28, 27, 26, 25, 24, 23, 23, 22, 21, 20,
    19, 19, 18, 17, 16, 16, 15, 14, 14, 13, 12, 12, 11, 10, 10, 9,
    9, 8, 7, 7, 6, 6, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
    127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
    100, 99, 97, 96, 95, 93, 92, 91, 90, 88, 87, 86, 85, 84, 83, 82,
    80, 79, 78, 77, 76, 75, 74, 73, 72, 71, 70, 70, 69, 68, 67, 66,
    65, 64, 63, 63, 62, 61, 60, 59, 59, 58, 57, 56, 56, 55, 54, 53,
]
REC7_TABLE = [
    127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
    99, 97, 96, 94, 93, 91, 90, 88, 87, 85, 84, 83, 81, 80, 79, 77,
    76, 75, 74, 72, 71, 70, 69, 68, 66, 65, 64, 63, 62, 61, 60, 59,
    58, 57, 56, 55, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45, 44, 43,
    42, 41, 40, 40, 39, 38, 37, 36, 35, 35, 34, 33, 32, 31, 31, 30,
    29, 28, 28, 27, 26, 25, 25, 24, 23, 23, 22, 21, 21, 20, 19, 19,
    18, 17, 17, 16, 15, 15, 14, 14, 13, 12, 12, 11, 11, 10, 9, 9,
    8, 8, 7, 7, 6, 5, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
]


def normalize(w, exp, sig):
    m = WIDTHS[w][1]
    if exp != 0:
        return exp, sig
    leading = m - sig.bit_length()
    norm_exp = -leading
    return norm_exp, (sig << (1 - norm_exp)) & mask(m)


def rec7(w, rm, x):
    e, m = WIDTHS[w]
    b = bias(w)
    sign, exp, sig = fields(w, x)
    s = sign << (w - 1)
    if exp == mask(e):
        if sig == 0:
            return s, 0
        return CANONICAL[w], NV if is_snan(w, x) else 0
    if exp == 0 and sig == 0:
        return s | (mask(e) << m), DZ
    norm_exp, norm_sig = normalize(w, exp, sig)
    out_exp = 2 * b - 1 - norm_exp
    if out_exp > 2 * b:
        to_infinity = rm in ((RUP, RNE, RMM) if not sign else (RDN, RNE, RMM))
        if to_infinity:
            return s | (mask(e) << m), NX | OF
        return s | ((mask(e) - 1) << m) | mask(m), NX | OF
    out_sig = REC7_TABLE[norm_sig >> (m - 7)] << (m - 7)
    if out_exp <= 0:
        out_sig = ((1 << m) | out_sig) >> (1 - out_exp)
        out_exp = 0
    return s | (out_exp << m) | out_sig, 0


def rsqrt7(w, x):
    e, m = WIDTHS[w]
    b = bias(w)
    sign, exp, sig = fields(w, x)
    if is_nan(w, x):
        return CANONICAL[w], NV if is_snan(w, x) else 0
    if exp == 0 and sig == 0:
        return (sign << (w - 1)) | (mask(e) << m), DZ
    if sign:
        return CANONICAL[w], NV
    if exp == mask(e):
        return 0, 0
    norm_exp, norm_sig = normalize(w, exp, sig)
    index = ((norm_exp & 1) << 6) | (norm_sig >> (m - 6))
    out_exp = (3 * b - 1 - norm_exp) // 2
    return (out_exp << m) | (RSQRT7_TABLE[index] << (m - 7)), 0


# CONVERSIONS
INT_CONVERT = {(32, True): "i32", (64, True): "i64", (32, False): "ui32", (64, False): "ui64"}


def float_to_int(w, rm, x, bits, signed):
    """RISC-V fcvt rules: out-of-range and NaN saturate with NV alone."""
    wide = 64 if bits == 64 else 32
    function = getattr(sf, "f%d_to_%s" % (w, INT_CONVERT[(wide, signed)]))
    sf.set_exception_flags(0)
    result = function(to_sf(w, x), ROUNDING[rm], True)
    flags = int(sf.get_exception_flags())
    value = result.to_int() if hasattr(result, "to_int") else int(result)
    if bits < wide:
        low, high = (-(1 << (bits - 1)), mask(bits - 1)) if signed else (0, mask(bits))
        if value > high or value < low:
            value = high if value > high else low
            flags = NV
    return value & mask(bits), flags


def int_to_float(w, rm, x, bits, signed):
    if signed and x >> (bits - 1):
        x -= 1 << bits
    wide = 64 if bits == 64 else 32
    kind = INT_CONVERT[(wide, signed)]
    source = getattr(sf, {"i32": "Int32", "i64": "Int64", "ui32": "UInt32", "ui64": "UInt64"}[kind])
    r, f = call(rm, getattr(sf, "%s_to_f%d" % (kind, w)), source.from_int(x))
    return from_sf(r), f


# OPERATION TABLE
# kind: bin, fma, wbin, wbinw, wfma, cmp, unary, merge, mv, div, sqrt, cvt
class Op:
    def __init__(self, name, group, funct6, forms, kind, sews, selector=0):
        self.name = name
        self.group = group
        self.funct6 = funct6
        self.forms = forms
        self.kind = kind
        self.sews = sews
        self.selector = selector


FP_SEWS = (16, 32, 64)
WIDE_SEWS = (16, 32)
OPS = [
    Op("vfadd", "fma", 0b000000, "vv vf", "bin", FP_SEWS),
    Op("vfsub", "fma", 0b000010, "vv vf", "bin", FP_SEWS),
    Op("vfrsub", "fma", 0b100111, "vf", "bin", FP_SEWS),
    Op("vfmul", "fma", 0b100100, "vv vf", "bin", FP_SEWS),
    Op("vfmadd", "fma", 0b101000, "vv vf", "fma", FP_SEWS),
    Op("vfnmadd", "fma", 0b101001, "vv vf", "fma", FP_SEWS),
    Op("vfmsub", "fma", 0b101010, "vv vf", "fma", FP_SEWS),
    Op("vfnmsub", "fma", 0b101011, "vv vf", "fma", FP_SEWS),
    Op("vfmacc", "fma", 0b101100, "vv vf", "fma", FP_SEWS),
    Op("vfnmacc", "fma", 0b101101, "vv vf", "fma", FP_SEWS),
    Op("vfmsac", "fma", 0b101110, "vv vf", "fma", FP_SEWS),
    Op("vfnmsac", "fma", 0b101111, "vv vf", "fma", FP_SEWS),
    Op("vfwadd", "fma", 0b110000, "vv vf", "wbin", WIDE_SEWS),
    Op("vfwsub", "fma", 0b110010, "vv vf", "wbin", WIDE_SEWS),
    Op("vfwadd.w", "fma", 0b110100, "vv vf", "wbinw", WIDE_SEWS),
    Op("vfwsub.w", "fma", 0b110110, "vv vf", "wbinw", WIDE_SEWS),
    Op("vfwmul", "fma", 0b111000, "vv vf", "wbin", WIDE_SEWS),
    Op("vfwmacc", "fma", 0b111100, "vv vf", "wfma", WIDE_SEWS),
    Op("vfwnmacc", "fma", 0b111101, "vv vf", "wfma", WIDE_SEWS),
    Op("vfwmsac", "fma", 0b111110, "vv vf", "wfma", WIDE_SEWS),
    Op("vfwnmsac", "fma", 0b111111, "vv vf", "wfma", WIDE_SEWS),
    Op("vmfeq", "misc", 0b011000, "vv vf", "cmp", FP_SEWS),
    Op("vmfle", "misc", 0b011001, "vv vf", "cmp", FP_SEWS),
    Op("vmflt", "misc", 0b011011, "vv vf", "cmp", FP_SEWS),
    Op("vmfne", "misc", 0b011100, "vv vf", "cmp", FP_SEWS),
    Op("vmfgt", "misc", 0b011101, "vf", "cmp", FP_SEWS),
    Op("vmfge", "misc", 0b011111, "vf", "cmp", FP_SEWS),
    Op("vfmin", "misc", 0b000100, "vv vf", "bin", FP_SEWS),
    Op("vfmax", "misc", 0b000110, "vv vf", "bin", FP_SEWS),
    Op("vfsgnj", "misc", 0b001000, "vv vf", "bin", FP_SEWS),
    Op("vfsgnjn", "misc", 0b001001, "vv vf", "bin", FP_SEWS),
    Op("vfsgnjx", "misc", 0b001010, "vv vf", "bin", FP_SEWS),
    Op("vfclass", "misc", 0b010011, "v", "unary", FP_SEWS, 0b10000),
    Op("vfrsqrt7", "misc", 0b010011, "v", "unary", FP_SEWS, 0b00100),
    Op("vfrec7", "misc", 0b010011, "v", "unary", FP_SEWS, 0b00101),
    Op("vfmerge", "misc", 0b010111, "vf", "merge", FP_SEWS),
    Op("vfmv.v.f", "misc", 0b010111, "vf", "mv", FP_SEWS),
    Op("vfcvt.xu.f", "cvt", 0b010010, "v", "cvt", FP_SEWS, 0b00000),
    Op("vfcvt.x.f", "cvt", 0b010010, "v", "cvt", FP_SEWS, 0b00001),
    Op("vfcvt.f.xu", "cvt", 0b010010, "v", "cvt", FP_SEWS, 0b00010),
    Op("vfcvt.f.x", "cvt", 0b010010, "v", "cvt", FP_SEWS, 0b00011),
    Op("vfcvt.rtz.xu.f", "cvt", 0b010010, "v", "cvt", FP_SEWS, 0b00110),
    Op("vfcvt.rtz.x.f", "cvt", 0b010010, "v", "cvt", FP_SEWS, 0b00111),
    Op("vfwcvt.xu.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b01000),
    Op("vfwcvt.x.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b01001),
    Op("vfwcvt.f.xu", "cvt", 0b010010, "v", "cvt", (8, 16, 32), 0b01010),
    Op("vfwcvt.f.x", "cvt", 0b010010, "v", "cvt", (8, 16, 32), 0b01011),
    Op("vfwcvt.f.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b01100),
    Op("vfwcvt.rtz.xu.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b01110),
    Op("vfwcvt.rtz.x.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b01111),
    Op("vfncvt.xu.f", "cvt", 0b010010, "v", "cvt", (8, 16, 32), 0b10000),
    Op("vfncvt.x.f", "cvt", 0b010010, "v", "cvt", (8, 16, 32), 0b10001),
    Op("vfncvt.f.xu", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b10010),
    Op("vfncvt.f.x", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b10011),
    Op("vfncvt.f.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b10100),
    Op("vfncvt.rod.f.f", "cvt", 0b010010, "v", "cvt", WIDE_SEWS, 0b10101),
    Op("vfncvt.rtz.xu.f", "cvt", 0b010010, "v", "cvt", (8, 16, 32), 0b10110),
    Op("vfncvt.rtz.x.f", "cvt", 0b010010, "v", "cvt", (8, 16, 32), 0b10111),
    Op("vfdiv", "div", 0b100000, "vv vf", "div", FP_SEWS),
    Op("vfrdiv", "div", 0b100001, "vf", "div", FP_SEWS),
    Op("vfsqrt", "div", 0b010011, "v", "sqrt", FP_SEWS, 0b00000),
]


def is_widening(op):
    return op.kind in ("wbin", "wbinw", "wfma") or (op.kind == "cvt" and op.name.startswith("vfwcvt"))


def is_narrowing(op):
    return op.kind == "cvt" and op.name.startswith("vfncvt")


# OPERANDS
def specials(w):
    e, m = WIDTHS[w]
    b = bias(w)
    s = sign_bit(w)
    one = b << m
    values = [
        0, s, 1, s | 1, mask(m), 1 << m, s | (1 << m),
        ((mask(e) - 1) << m) | mask(m), s | ((mask(e) - 1) << m) | mask(m),
        one, s | one, one + 1, one - 1, (b + 1) << m, (b - 1) << m,
        mask(e) << m, s | (mask(e) << m),
        CANONICAL[w], CANONICAL[w] | s | 5, (mask(e) << m) | 1, s | (mask(e) << m) | (1 << (m - 2)),
    ]
    return values


class Source:
    def __init__(self, rng):
        self.rng = rng

    def fp(self, w, special_share=0.3):
        rng = self.rng
        e, m = WIDTHS[w]
        pick = rng.random()
        if pick < special_share:
            return rng.choice(specials(w))
        if pick < special_share + 0.15:
            return rng.getrandbits(w)
        if pick < special_share + 0.25:
            exp = rng.choice((0, 1, 2, mask(e) - 1, mask(e) - 2))
            return (rng.getrandbits(1) << (w - 1)) | (exp << m) | rng.getrandbits(m)
        exp = bias(w) + rng.randint(-12, 12)
        return (rng.getrandbits(1) << (w - 1)) | (exp << m) | rng.getrandbits(m)

    def integer(self, bits, signed):
        rng = self.rng
        pick = rng.randrange(10)
        if pick == 0:
            return rng.choice([0, 1, mask(bits), 1 << (bits - 1), mask(bits - 1), 2, mask(bits) - 1])
        if pick == 1 and bits > 11:
            # around the FP precision, where integer conversions round
            p = rng.choice([11, 24, 53])
            p = min(p, bits - 1)
            value = (1 << p) + rng.randint(-3, 3)
            return (-value if signed and rng.getrandbits(1) else value) & mask(bits)
        if pick < 5:
            return rng.getrandbits(rng.randint(1, bits))
        return rng.getrandbits(bits)

    def convertible(self, w, bits):
        """An FP value near the range of a bits-wide integer."""
        rng = self.rng
        e, m = WIDTHS[w]
        pick = rng.randrange(6)
        if pick == 0:
            return self.fp(w, 0.8)
        limit_exp = min(bits, mask(e) - bias(w) - 1)
        exp = bias(w) + rng.randint(-2, limit_exp)
        if pick == 1:
            # halfway and near-integer values
            exp = bias(w) + rng.randint(0, min(m, limit_exp))
            frac_bits = max(m - (exp - bias(w)), 0)
            value = (exp << m) | (rng.getrandbits(m) & ~mask(frac_bits))
            if frac_bits:
                value |= 1 << (frac_bits - 1)
            return value | (rng.getrandbits(1) << (w - 1))
        return (rng.getrandbits(1) << (w - 1)) | (exp << m) | rng.getrandbits(m)


# ELEMENT RESULTS
def element(op, form, sew, rm, a, b, d, mask_bit):
    """Returns (result bits, result width, flags, compare bit)."""
    name = op.name
    w = sew
    if op.kind == "bin":
        if name == "vfadd":
            r, f = add(w, rm, a, b)
        elif name == "vfsub":
            r, f = sub(w, rm, a, b)
        elif name == "vfrsub":
            r, f = sub(w, rm, b, a)
        elif name == "vfmul":
            r, f = mul(w, rm, a, b)
        elif name in ("vfmin", "vfmax"):
            r, f = minmax(name == "vfmax", w, a, b)
        else:
            r, f = sign_inject(name, w, a, b)
        return r, w, f, 0
    if op.kind == "fma":
        r, f = fma_element(name, w, rm, a, b, d)
        return r, w, f, 0
    if op.kind in ("wbin", "wbinw", "wfma"):
        wa, fa = (a, 0) if op.kind == "wbinw" else widen(w, a)
        wb, fb = widen(w, b)
        if name in ("vfwadd", "vfwadd.w"):
            r, f = add(2 * w, rm, wa, wb)
        elif name in ("vfwsub", "vfwsub.w"):
            r, f = sub(2 * w, rm, wa, wb)
        elif name == "vfwmul":
            r, f = mul(2 * w, rm, wa, wb)
        else:
            r, f = fma_element(name, 2 * w, rm, wa, wb, d)
        return r, 2 * w, f | fa | fb, 0
    if op.kind == "cmp":
        bit, f = compare(name, w, a, b)
        return 0, w, f, bit
    if op.kind == "unary":
        if name == "vfclass":
            r, f = classify(w, a)
        elif name == "vfrec7":
            r, f = rec7(w, rm, a)
        else:
            r, f = rsqrt7(w, a)
        return r, w, f, 0
    if op.kind == "merge":
        return (b if mask_bit else a), w, 0, 0
    if op.kind == "mv":
        return b, w, 0, 0
    if op.kind == "div":
        r, f = div(w, rm, b, a) if name == "vfrdiv" else div(w, rm, a, b)
        return r, w, f, 0
    if op.kind == "sqrt":
        r, f = sqrt(w, rm, a)
        return r, w, f, 0
    return convert(op, sew, rm, a)


def convert(op, sew, rm, a):
    parts = op.name.split(".")
    rtz = "rtz" in parts
    odd = "rod" in parts
    if rtz:
        rm = RTZ
    target, source = parts[-2], parts[-1]
    if parts[0] == "vfcvt":
        dest_w, src_w = sew, sew
    elif parts[0] == "vfwcvt":
        dest_w, src_w = 2 * sew, sew
    else:
        dest_w, src_w = sew, 2 * sew
    if source == "f" and target == "f":
        if dest_w > src_w:
            r, f = widen(src_w, a)
        else:
            r, f = narrow_fp(dest_w, rm, a, odd)
    elif source == "f":
        r, f = float_to_int(src_w, rm, a, dest_w, target == "x")
    else:
        r, f = int_to_float(dest_w, rm, a, src_w, source == "x")
    return r, dest_w, f, 0


# TRANSACTIONS
class Vector:
    pass


def box(rng, w, value):
    """An f register image of a w-bit value, sometimes not NaN-boxed."""
    if w == 64:
        return value
    if rng.randrange(8) == 0:
        return rng.getrandbits(64 - w) << w | value if rng.getrandbits(1) else value
    return (mask(64 - w) << w) | value


def unbox(w, scalar):
    if w == 64:
        return scalar
    if scalar >> w != mask(64 - w):
        return CANONICAL[w]
    return scalar & mask(w)


def source_widths(op, sew):
    """Element widths of (vs2, vs1 or scalar, vd) in the lane word."""
    if op.kind in ("wbin", "wfma"):
        return sew, sew, 2 * sew
    if op.kind == "wbinw":
        return 2 * sew, sew, 2 * sew
    if op.kind == "cvt":
        if op.name.startswith("vfwcvt"):
            return sew, sew, 2 * sew
        if op.name.startswith("vfncvt"):
            return 2 * sew, sew, sew
    return sew, sew, sew


def mnemonic(op, form):
    if op.kind == "mv":
        return "vfmv.v.f"
    if op.kind == "merge":
        return "vfmerge.vfm"
    if op.name.endswith(".w"):
        return op.name[:-2] + (".wf" if form == "vf" else ".wv")
    if op.kind in ("unary", "sqrt", "cvt"):
        return op.name + ".v" if op.kind != "cvt" or not op.name.startswith("vfncvt") else op.name + ".w"
    return "%s.%s" % (op.name, form)


def make_vector(rng, source, op, form, sew, rm, masked, operands=None):
    v = Vector()
    v.op = op
    src = Source(rng) if source is None else source
    wide = is_widening(op) or is_narrowing(op)
    count = 64 // (2 * sew) if wide else 64 // sew
    a_w, b_w, d_w = source_widths(op, sew)
    vm = 0 if (masked or op.kind == "merge") else 1
    if op.kind == "mv":
        vm = 1
    funct3 = OPFVF if form == "vf" else OPFVV
    vs1_field = op.selector if op.kind in ("unary", "sqrt", "cvt") else rng.getrandbits(5)
    vs2_field = 0 if op.kind == "mv" else rng.getrandbits(5)
    v.insn = (op.funct6 << 26) | (vm << 25) | (vs2_field << 20) | (vs1_field << 15) | (funct3 << 12)
    v.insn |= (rng.getrandbits(5) << 7) | OP_V
    v.name = mnemonic(op, form)
    v.sew = SEW_CODE[sew]
    v.frm = rm
    v.mask = rng.choice([0xFF, 0x00, rng.getrandbits(8), rng.getrandbits(8)])
    v.active = rng.choice([0xFF, 0xFF, rng.getrandbits(8), rng.getrandbits(8), 0x00])
    if not vm and op.kind != "merge":
        v.active &= v.mask
    v.active &= mask(count)

    def operand(width, kind):
        if op.kind == "cvt":
            src_is_int = op.name.split(".")[-1] in ("x", "xu")
            if kind == "a" and src_is_int:
                return src.integer(width, op.name.endswith(".x"))
            if kind == "a":
                dest_bits = {"vfcvt": width, "vfwcvt": 2 * width, "vfncvt": width // 2}[op.name.split(".")[0]]
                if op.name.split(".")[-2] in ("x", "xu"):
                    return src.convertible(width, dest_bits)
        return src.fp(width) if width >= 16 else rng.getrandbits(width)

    scalar_w = b_w
    if form == "vf":
        scalar_value = operands[0][1] if operands else operand(scalar_w, "b")
        v.scalar = box(rng, scalar_w, scalar_value)
    else:
        v.scalar = rng.getrandbits(64)
    v.vs1 = rng.getrandbits(64)
    v.vs2 = rng.getrandbits(64)
    v.vd = rng.getrandbits(64)
    v.data = v.care = v.bits = v.bits_care = v.flags = 0
    results = []
    for i in range(count):
        if operands and i < len(operands):
            a, b, d = operands[i]
        else:
            a, b, d = operand(a_w, "a"), operand(b_w, "b"), operand(d_w, "d")
        v.vs2 = (v.vs2 & ~(mask(a_w) << (i * a_w))) | ((a & mask(a_w)) << (i * a_w))
        v.vs1 = (v.vs1 & ~(mask(b_w) << (i * b_w))) | ((b & mask(b_w)) << (i * b_w))
        v.vd = (v.vd & ~(mask(d_w) << (i * d_w))) | ((d & mask(d_w)) << (i * d_w))
        if form == "vf":
            b = unbox(scalar_w, v.scalar)
        r, r_w, f, bit = element(op, form, sew, rm, a, b, d, (v.mask >> i) & 1)
        results.append((r, r_w, f, bit, d))
    is_div = op.kind in ("div", "sqrt")
    v.kind = "D" if is_div else "P"
    for i, (r, r_w, f, bit, d) in enumerate(results):
        active = (v.active >> i) & 1
        if is_div and not active:
            r = d
        if active or is_div:
            v.data |= (r & mask(r_w)) << (i * r_w)
            v.care |= mask(r_w) << (i * r_w)
        if active:
            v.flags |= f
            if op.kind == "cmp":
                v.bits |= bit << i
                v.bits_care |= 1 << i
    if op.kind == "cmp":
        v.care = 0
        v.data = 0
    return v


def line(v):
    return "%s %s %08x %x %x %016x %016x %016x %016x %02x %02x %016x %016x %02x %02x %02x" % (
        v.kind, v.name, v.insn, v.sew, v.frm, v.scalar, v.vs1, v.vs2, v.vd, v.mask, v.active,
        v.data, v.care, v.bits, v.bits_care, v.flags)


# DIRECTED CASES
def boundary_operands(rng, op, sew, rm):
    """Operand triples near overflow, underflow and the tininess boundary."""
    w = 2 * sew if op.kind in ("wbin", "wbinw", "wfma") else sew
    e, m = WIDTHS[w]
    b = bias(w)
    narrow = op.kind in ("wbin", "wfma")
    out = []
    for _ in range(200):
        if len(out) >= 4:
            break
        kind = rng.randrange(3)
        if narrow:
            ne, nm = WIDTHS[sew]
            nb = bias(sew)
            a = (rng.getrandbits(1) << (sew - 1)) | (rng.choice((1, 2, mask(ne) - 1, mask(ne) - 2)) << nm) | rng.getrandbits(nm)
            bb = (rng.choice((1, 2, nb, mask(ne) - 1)) << nm) | rng.getrandbits(nm)
            d = rng.getrandbits(2 * sew)
            out.append((a, bb, d))
            continue
        if kind == 0 and op.kind == "div":
            # quotients just above the largest finite value, which overflow only when rounded up
            a = ((mask(e) - 1) << m) | (mask(m) - rng.randint(0, 3))
            bb = ((b - 1) << m) | (mask(m) - rng.randint(0, 3))
        elif kind == 0:
            # products and sums near the largest finite value
            a = ((mask(e) - 1 - rng.randint(0, 1)) << m) | rng.getrandbits(m)
            bb = ((b + rng.randint(0, 1)) << m) | rng.getrandbits(m)
        elif kind == 1:
            # results near the smallest normal
            a = (rng.randint(1, 3) << m) | rng.getrandbits(m)
            bb = ((b - rng.randint(1, 2)) << m) | (mask(m) - rng.getrandbits(max(m - 6, 1)))
        else:
            a = rng.getrandbits(m) | (rng.randint(0, 1) << m)
            bb = ((b + rng.randint(-1, 1)) << m) | rng.getrandbits(m)
        a |= rng.getrandbits(1) << (w - 1)
        d = (rng.getrandbits(1) << (w - 1)) | (rng.randint(0, 2) << m) | rng.getrandbits(m)
        if op.kind == "wbinw" or w != sew:
            bb &= mask(sew)
        out.append((a, bb, d))
    return out


def tininess_operands(rng, w, rm):
    """Multiplications whose underflow flag differs between tininess before and after rounding."""
    e, m = WIDTHS[w]
    b = bias(w)
    found = []
    for _ in range(3000):
        if len(found) >= 2:
            break
        a = (1 << m) | rng.getrandbits(m)
        bb = ((b - 1) << m) | (mask(m) - rng.getrandbits(m // 2))
        a |= rng.getrandbits(1) << (w - 1)
        after = mul(w, rm, a, bb)
        sf.set_rounding_mode(ROUNDING[rm])
        sf.set_tininess_mode(sf.TininessMode.BEFORE_ROUNDING)
        sf.set_exception_flags(0)
        sfop(w, "mul")(to_sf(w, a), to_sf(w, bb))
        before = int(sf.get_exception_flags())
        if before != after[1]:
            found.append((a, bb, 0))
    return found


def special_pairs(w):
    values = specials(w)
    return [(a, b) for a in values for b in values]


ROUNDED = ("vfadd", "vfsub", "vfrsub", "vfmul", "vfrec7")


def convert_edges(op, width):
    """Conversion sources: FP specials and values at the integer limits, or integer limits."""
    if op.name.split(".")[-1] in ("x", "xu"):
        values = [0, 1, 2, 3, mask(width), mask(width) - 1, 1 << (width - 1), mask(width - 1),
                  (1 << (width - 1)) + 1]
        for p in (11, 12, 24, 25, 53, 54):
            if p < width - 1:
                values += [(1 << p) - 1, (1 << p) + 1, (1 << p) + 3, ((1 << p) + 1) << 2]
                values += [(-((1 << p) + 1)) & mask(width)]
        return values
    e, m = WIDTHS[width]
    b = bias(width)
    values = list(specials(width))
    for bits in (8, 16, 32, 64):
        exp = b + bits - 1
        if exp >= mask(e):
            continue
        limit = exp << m
        values += [limit, limit - 1, limit + 1, limit | sign_bit(width), (limit - 1) | sign_bit(width),
                   ((exp - 1) << m) | mask(m), (exp + 1) << m]
    half = (b - 1) << m
    values += [half, half | sign_bit(width), half + 1, (b << m) | (1 << (m - 1)),
               ((b + 1) << m) | (1 << (m - 2)), ((b + 1) << m) | (1 << (m - 2)) | sign_bit(width)]
    return values


def directed(rng, op, sew):
    """Every pair of special operands, packed into words, under every rounding mode that matters."""
    vectors = []
    a_w, b_w, d_w = source_widths(op, sew)
    if op.kind == "cvt":
        pairs = [(x, 0) for x in convert_edges(op, a_w)]
    elif op.kind in ("unary", "sqrt"):
        pairs = [(x, 0) for x in specials(a_w)]
    else:
        pairs = [(x, y) for x in specials(a_w) for y in specials(b_w)]
    count = 64 // (2 * sew) if is_widening(op) else 64 // sew
    forms = op.forms.split()
    rounded = op.name in ROUNDED or op.kind in ("fma", "wbin", "wbinw", "wfma", "div", "sqrt", "cvt")
    values_a = [x for x, _ in pairs] if op.kind == "cvt" else specials(a_w)
    chunks = []
    if "vv" in forms or "v" in forms:
        for start in range(0, len(pairs), count):
            chunks.append((forms[0] if "v" in forms else "vv", pairs[start:start + count]))
    if "vf" in forms:
        for y in specials(b_w):
            for start in range(0, len(values_a), count):
                chunks.append(("vf", [(x, y) for x in values_a[start:start + count]]))
    for rm in range(5) if rounded else (None,):
        for number, (form, chunk) in enumerate(chunks):
            triples = [(x, y, rng.getrandbits(d_w) if d_w < 16 else
                        rng.choice(specials(d_w)) if rng.random() < 0.5 else Source(rng).fp(d_w))
                       for x, y in chunk]
            mode = number % 5 if rm is None else rm
            vectors.append(make_vector(rng, None, op, form, sew, mode, False, triples))
    return vectors


# GROUPS
def build(group, seed, extra=0):
    rng = random.Random(seed * 7919 + sum(map(ord, group)))
    fillers = []
    if group == "divmix":
        fillers = [op for op in OPS if op.group == "fma"]
        ops = [op for op in OPS if op.group == "div"]
    else:
        ops = [op for op in OPS if op.group == group]
    vectors = []

    # directed special operands
    for op in ops:
        for sew in op.sews:
            vectors += directed(rng, op, sew)

    # boundary cases under every rounding mode
    for op in ops:
        if op.kind not in ("bin", "fma", "wbin", "wbinw", "wfma", "div"):
            continue
        for sew in op.sews:
            for rm in range(5):
                for form in op.forms.split():
                    triples = boundary_operands(rng, op, sew, rm)
                    if form == "vf":
                        triples = triples[:1]
                    vectors.append(make_vector(rng, None, op, form, sew, rm, False, triples))
                if op.name == "vfmul":
                    for a, bb, d in tininess_operands(rng, sew, rm):
                        vectors.append(make_vector(rng, None, op, "vv", sew, rm, False, [(a, bb, d)]))

    # every operation, SEW, rounding mode and masking state, random operands
    sweep = {"div": 2, "divmix": 2, "cvt": 10}.get(group, 3)
    for op in ops:
        for sew in op.sews:
            for rm in range(5):
                for masked in (False, True):
                    for form in op.forms.split():
                        for _ in range(sweep):
                            vectors.append(make_vector(rng, None, op, form, sew, rm, masked))

    # random mix
    for _ in range((600 if group != "divmix" else 150) + extra):
        op = rng.choice(ops)
        vectors.append(make_vector(rng, None, op, rng.choice(op.forms.split()), rng.choice(op.sews),
                                   rng.randrange(5), rng.getrandbits(1)))
    rng.shuffle(vectors)

    if fillers:
        mixed = []
        for v in vectors:
            mixed.append(v)
            for _ in range(rng.randrange(12)):
                op = rng.choice(fillers)
                mixed.append(make_vector(rng, None, op, rng.choice(op.forms.split()), rng.choice(op.sews),
                                         rng.randrange(5), rng.getrandbits(1)))
        vectors = mixed
    return vectors


def self_check():
    """The worked examples of the vector specification's estimate sections."""
    checks = [
        (rec7(32, RNE, 0x00718ABC)[0], 0x7E900000),
        (rec7(32, RNE, 0x7F765432)[0], 0x00214000),
        (rsqrt7(32, 0x00718ABC)[0], 0x5F080000),
        (rsqrt7(32, 0x7F765432)[0], 0x1F820000),
        (narrow_fp(16, RNE, 0x477FF000, True)[0], 0x7BFF),
        (float_to_int(16, RNE, 0x5BD0, 8, True), (0x7F, NV)),
        (float_to_int(16, RTZ, 0xBC00, 8, False), (0, NV)),
    ]
    for seen, expected in checks:
        if seen != expected:
            sys.exit("fpu_vectors: self-check failed: %r, expected %r" % (seen, expected))


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: fpu_vectors.py OUT/GROUP_sSEED.vec")
    out = sys.argv[1]
    match = re.fullmatch(r"(fma|misc|cvt|div|divmix)(_long)?_s(\d+)\.vec", os.path.basename(out))
    if not match:
        sys.exit("fpu_vectors: cannot read group and seed from %s" % out)
    group, seed = match.group(1), int(match.group(3))
    extra = 40000 if match.group(2) else 0
    self_check()
    vectors = build(group, seed, extra)
    os.makedirs(os.path.dirname(out) or ".", exist_ok=True)
    temporary = out + ".tmp"
    with open(temporary, "w") as handle:
        handle.write("# Generated by dv/fpu/fpu_vectors.py (group %s, seed %d) from softfloatpy %s.\n"
                     % (group, seed, sf.__version__))
        handle.write("# kind name insn sew frm scalar vs1 vs2 vd mask active data care bits bits_care fflags\n")
        for v in vectors:
            handle.write(line(v) + "\n")
        handle.write("# end %d\n" % len(vectors))
    os.replace(temporary, out)


if __name__ == "__main__":
    main()
