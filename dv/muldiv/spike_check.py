#!/usr/bin/env python3
"""Runs the operations that tb_muldiv wrote with +dump in Spike and compares the results.

Usage: spike_check.py SPIKE WORKDIR, with WORKDIR/ops.txt written by the testbench.
Each operation runs masked, with v0 holding its active elements, because the unit's
result does not depend on vm or the mask otherwise. Operations with no active
element are left out.
"""

import os
import subprocess
import sys

WIDE = {"vwmul", "vwmulu", "vwmulsu", "vwmaccu", "vwmacc", "vwmaccsu", "vwmaccus"}

HEAD = """
    .section .text.init, "ax"
    .globl _start
_start:
    li      t0, 1 << 9
    csrs    mstatus, t0
    la      s0, begin_signature
    la      s1, operands
"""

TAIL = """
    li      t0, 1
    la      t1, tohost
    sd      t0, 0(t1)
1:  j       1b

    .section .tohost, "aw"
    .globl tohost
tohost: .dword 0
    .globl fromhost
fromhost: .dword 0
"""

BLOCK = """
    # %(name)s
    li      t1, %(operands)d
    add     t1, s1, t1
    vsetivli zero, 1, e64, m1, tu, mu
    vle64.v v16, (t1)
    addi    t2, t1, 8
    vle64.v v24, (t2)
    addi    t2, t1, 16
    vle64.v v8, (t2)
    addi    t2, t1, 24
    vle64.v v0, (t2)
    ld      t2, 32(t1)
    li      t3, %(vxrm)d
    csrw    vxrm, t3
    csrw    vxsat, zero
    vsetivli zero, %(count)d, e%(sew)d, m1, tu, mu
    .word   0x%(insn)08x
    csrr    t3, vxsat
    li      t1, %(result)d
    add     t1, s0, t1
    vsetivli zero, 1, e64, m1, tu, mu
    vse64.v v8, (t1)
    sd      t3, 8(t1)
"""


def run_batch(spike, work, batch):
    body = []
    data = []
    for k, op in enumerate(batch):
        insn = op["insn"] & ~((0x1F << 7) | (0x1F << 20) | (0x1F << 15))
        insn |= (8 << 7) | (16 << 20)
        insn |= (7 << 15) if (op["insn"] >> 14) & 1 else (24 << 15)
        body.append(BLOCK % dict(name=op["name"], operands=40 * k, vxrm=op["vxrm"], count=op["count"],
                                 sew=op["sew"], insn=insn, result=16 * k))
        data += [op["vs2"], op["vs1"], op["vd"], op["mask"], op["scalar"]]
    source = HEAD + "".join(body) + TAIL
    source += "\n    .data\n    .balign 8\noperands:\n" + "".join("    .dword 0x%016x\n" % d for d in data)
    source += "    .balign 8\n    .globl begin_signature\nbegin_signature:\n    .fill %d, 8, 0\n" % (2 * len(batch))
    source += "    .globl end_signature\nend_signature:\n"
    asm = os.path.join(work, "muldiv_check.S")
    elf = os.path.join(work, "muldiv_check.elf")
    sig = os.path.join(work, "muldiv_check.sig")
    with open(asm, "w") as handle:
        handle.write(source)
    ld = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "fixtures", "link.ld")
    subprocess.run(["riscv64-unknown-elf-gcc", "-march=rv64gcv", "-mabi=lp64d", "-nostdlib",
                    "-nostartfiles", "-T", ld, asm, "-o", elf], check=True)
    subprocess.run([spike, "--isa=rv64gcv_zvl1024b", "+signature=" + sig, "+signature-granularity=8", elf],
                   check=True, timeout=300)
    words = [int(x, 16) for x in open(sig).read().split()]
    if len(words) < 2 * len(batch):
        sys.exit("spike_check: signature holds %d words, expected %d" % (len(words), 2 * len(batch)))
    mismatches = 0
    for k, op in enumerate(batch):
        result, vxsat = words[2 * k], words[2 * k + 1] & 1
        if (result & op["care"]) != op["data"] or vxsat != op["vxsat"]:
            mismatches += 1
            print("MISMATCH %s sew=%d vxrm=%d vs2=%016x vs1=%016x scalar=%016x vd=%016x active=%02x: "
                  "model %016x/%d spike %016x/%d" % (op["name"], op["sew"], op["vxrm"], op["vs2"], op["vs1"],
                                                   op["scalar"], op["vd"], op["active"], op["data"],
                                                   op["vxsat"], result & op["care"], vxsat))
    return mismatches


def main():
    spike, work = sys.argv[1], sys.argv[2]
    path = os.path.join(work, "ops.txt")
    if not os.path.exists(path):
        sys.exit("spike_check: %s is missing" % path)
    chosen = []
    total = 0
    for text in open(path):
        parts = text.split()
        if len(parts) != 13:
            sys.exit("spike_check: unreadable line: %s" % text)
        total += 1
        insn, sew, vxrm = int(parts[0], 16), 8 << int(parts[1]), int(parts[2])
        values = [int(x, 16) for x in parts[3:11]]
        op = dict(insn=insn, sew=sew, vxrm=vxrm, scalar=values[0], vs1=values[1], vs2=values[2], vd=values[3],
                  mask=values[4], active=values[5], data=values[6], care=values[7], vxsat=int(parts[11]),
                  name=parts[12])
        op["count"] = 64 // (2 * sew if op["name"] in WIDE else sew)
        op["insn"] &= ~(1 << 25)
        op["mask"] = op["active"]
        if op["active"]:
            chosen.append(op)
    if not chosen:
        sys.exit("spike_check: no operation to run")
    mismatches = 0
    # the test programs' link map leaves 64 KiB for text, so the operations run in batches
    for first in range(0, len(chosen), 500):
        mismatches += run_batch(spike, work, chosen[first:first + 500])
    print("spike_check: %d of %d operations run, %d mismatches" % (len(chosen), total, mismatches))
    sys.exit(1 if mismatches else 0)


if __name__ == "__main__":
    main()
