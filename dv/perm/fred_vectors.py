#!/usr/bin/env python3
"""Writes the FP reduction cases of the permute testbench.

Usage: fred_vectors.py OUT SEED COUNT. Each line holds one reduction:
op sew lmul vl vm frm vs1 expected fflags, then vl element words and the v0
bits as one hex number. op is 0 vfredusum, 1 vfredosum, 2 vfredmin,
3 vfredmax, 4 vfwredusum, 5 vfwredosum. Sums run in element order, which is
the order the specification allows for every form and the one Spike uses.
Expected values come from softfloatpy through the FPU vector generator.
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fpu"))
import fpu_vectors as fv  # noqa: E402

SEW_CODE = {16: 1, 32: 2, 64: 3}
LMULS = [0, 1, 2, 3, 5, 6, 7]  # vlmul encodings


def vlmax(sew, lmul):
    elements = 1024 // sew
    return elements << lmul if lmul <= 3 else elements >> (8 - lmul)


EXPONENT_BITS = {16: 5, 32: 8, 64: 11}


def quiet_empty(width, value):
    """An unordered sum with no active element: a NaN in vs1[0] becomes the
    canonical NaN, and a signaling one raises NV, as Spike does."""
    exponent = EXPONENT_BITS[width]
    fraction = width - 1 - exponent
    is_nan = (value >> fraction) & ((1 << exponent) - 1) == (1 << exponent) - 1 and value & ((1 << fraction) - 1)
    if not is_nan:
        return value, 0
    signaling = not (value >> (fraction - 1)) & 1
    canonical = ((1 << (exponent + 1)) - 1) << (fraction - 1)
    return canonical, 0x10 if signaling else 0


def reduce(op, sew, rm, vs1, elements, active):
    wide = op >= 4
    width = 2 * sew if wide else sew
    acc, flags = vs1, 0
    if op in (0, 4) and elements and not any(active):
        return quiet_empty(width, vs1)
    for value, on in zip(elements, active):
        if not on:
            continue
        if op in (2, 3):
            acc, f = fv.minmax(op == 3, sew, acc, value)
        else:
            if wide:
                value, f = fv.widen(sew, value)
                flags |= f
            acc, f = fv.add(width, rm, acc, value)
        flags |= f
    return acc, flags


def case(rng, source, forced=None):
    op = rng.randrange(6)
    sew = rng.choice((16, 32) if op >= 4 else (16, 32, 64))
    lmul = rng.choice([m for m in LMULS if vlmax(sew, m) > 0])
    top = vlmax(sew, lmul)
    vl = rng.choice([1, 2, top, rng.randint(1, top), rng.randint(1, min(top, 20))])
    vm = rng.randrange(2)
    rm = rng.randrange(5)
    width = 2 * sew if op >= 4 else sew
    share = rng.choice((0.0, 0.05, 0.3))
    vs1 = source.fp(width, share)
    elements = [source.fp(sew, share) for _ in range(vl)]
    # cancellation against an earlier element, so that rounding and NX depend on the order
    if vl > 2 and rng.randrange(3) == 0:
        elements[-1] = elements[0] ^ (1 << (sew - 1))
    active = [1 if vm else rng.randrange(2) for _ in range(vl)]
    if forced:
        op, sew, lmul, vl, vm, rm, vs1, elements, active = forced
    expected, flags = reduce(op, sew, rm, vs1, elements, active)
    mask = sum(bit << i for i, bit in enumerate(active))
    words = ["%d %d %d %d %d %d %x %x %x" % (op, SEW_CODE[sew], lmul, vl, vm, rm, vs1, expected, flags)]
    words += ["%x" % value for value in elements]
    words.append("%x" % mask)
    return " ".join(words)


def main():
    out, seed, count = sys.argv[1], int(sys.argv[2]), int(sys.argv[3])
    rng = random.Random(seed)
    source = fv.Source(rng)
    lines = []
    # the design review case: {1e8, 1, 1, 0, 0, 0, 0, 0, -1e8} at e32, m1, vl = 9
    review = [0x4CBEBC20, 0x3F800000, 0x3F800000, 0, 0, 0, 0, 0, 0xCCBEBC20]
    lines.append(case(rng, source, (0, 32, 0, 9, 1, 0, 0, review, [1] * 9)))
    for _ in range(count):
        lines.append(case(rng, source))
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
