#!/usr/bin/env python3
"""Writes rtl/bv_fpu_est_table.v, the 128-entry tables of vfrec7.v and vfrsqrt7.v.

Each entry is the estimate at the middle of its input interval, rounded to nearest, less the
implicit 128. This reproduces the tables of the RVV 1.0 specification, sections "Vector
Floating-Point Reciprocal Estimate Instruction" and "Vector Floating-Point Reciprocal
Square-Root Estimate Instruction", which the assertions below pin at a few entries.

Usage: gen_fp_estimate.py OUTPUT.v
"""

import math
import sys


def reciprocal(index):
    # significand 1 + (index + 1/2) / 128 = (257 + 2 index) / 256; estimate 2^8 / significand
    den = 257 + 2 * index
    return (2 * 65536 + den) // (2 * den) - 128


def reciprocal_sqrt(index):
    # index bit 6 is the low bit of the biased exponent: set means x = m, clear means x = 2 m,
    # with m = (129 + 2 low) / 128; estimate 2^8 / sqrt(x), rounded as floor(v + 1/2)
    low = index & 63
    n = 129 + 2 * low
    scaled = 65536 * (128 if index & 64 else 64)
    return (math.isqrt(4 * scaled // n) + 1) // 2 - 128


def main():
    rec = [reciprocal(i) for i in range(128)]
    rsqrt = [reciprocal_sqrt(i) for i in range(128)]
    assert rec[:4] == [127, 125, 123, 121] and rec[-4:] == [2, 1, 1, 0]
    assert rsqrt[:4] == [52, 51, 50, 48] and rsqrt[64:68] == [127, 125, 123, 121]
    assert rsqrt[-4:] == [56, 55, 54, 53]
    assert all(0 <= v < 128 for v in rec + rsqrt)

    lines = [
        "// Seven-bit estimate tables of vfrec7 and vfrsqrt7, written by dv/scripts/gen_fp_estimate.py.",
        "",
        "module bv_fpu_est_table (",
        "    input  wire       s_sqrt,",
        "    input  wire [6:0] s_index,",
        "    output reg  [6:0] m_value",
        ");",
        "",
        "  wire [7:0] entry = {s_sqrt, s_index};",
        "",
        "  always @(*) begin",
        "    case (entry)",
    ]
    for table, sqrt in ((rec, 0), (rsqrt, 1)):
        for index, value in enumerate(table):
            label = "8'h%02x:" % ((sqrt << 7) | index)
            lines.append("      %-9sm_value = 7'd%d;" % (label, value))
    lines += [
        "      default: m_value = 7'd0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    with open(sys.argv[1], "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
