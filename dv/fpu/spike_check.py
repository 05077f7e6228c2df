#!/usr/bin/env python3
"""Runs a sample of the FPU vectors in Spike and compares Spike's results with the vectors'.

Usage: spike_check.py SPIKE WORKDIR [COUNT]. The vectors are those of fpu_vectors.py
for seed 1 of every group, plus COUNT random ones spread over every instruction and
SEW. Only vectors whose active elements Spike can express (every body element
active, or exactly the mask) are run.
"""

import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fpu_vectors as fv  # noqa: E402

ASM_HEAD = """
    .section .text.init, "ax"
    .globl _start
_start:
    li      t0, (1 << 9) | (1 << 13)
    csrs    mstatus, t0
    la      s0, begin_signature
    la      s1, operands
"""

ASM_TAIL = """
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


def expressible(v, op):
    count = 64 // (2 * (8 << v.sew)) if (fv.is_widening(op) or fv.is_narrowing(op)) else 64 // (8 << v.sew)
    body = fv.mask(count)
    vm = (v.insn >> 25) & 1
    if op.kind == "merge" or vm:
        return v.active == body, count
    return v.active == (v.mask & body), count


def block(k, v, count):
    insn = v.insn & ~((0x1F << 7) | (0x1F << 20))
    insn |= (8 << 7) | (16 << 20)
    funct3 = (insn >> 12) & 7
    if funct3 == fv.OPFVF:
        insn = (insn & ~(0x1F << 15)) | (1 << 15)
    elif ((insn >> 26) & 0x3F) not in (0b010010, 0b010011):
        insn = (insn & ~(0x1F << 15)) | (24 << 15)
    if ((insn >> 26) & 0x3F) == 0b010111 and (insn >> 25) & 1:
        insn &= ~(0x1F << 20)
    sew = 8 << v.sew
    return """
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
    fmv.d.x f1, t2
    li      t2, %(frm)d
    csrw    frm, t2
    csrw    fflags, zero
    vsetivli zero, %(count)d, e%(sew)d, m1, tu, mu
    .word   0x%(insn)08x
    csrr    t3, fflags
    li      t1, %(result)d
    add     t1, s0, t1
    vsetivli zero, 1, e64, m1, tu, mu
    vse64.v v8, (t1)
    sd      t3, 8(t1)
""" % dict(name=v.name, operands=40 * k, frm=v.frm, count=count, sew=sew, insn=insn, result=16 * k)


def run_batch(spike, work, chosen):
    body = []
    data = []
    for k, (v, op, count) in enumerate(chosen):
        body.append(block(k, v, count))
        data += [v.vs2, v.vs1, v.vd, v.mask, v.scalar]
    source = ASM_HEAD + "".join(body) + ASM_TAIL
    source += "\n    .data\n    .balign 8\noperands:\n" + "".join("    .dword 0x%016x\n" % d for d in data)
    source += "    .balign 8\n    .globl begin_signature\nbegin_signature:\n    .fill %d, 8, 0\n" % (2 * len(chosen))
    source += "    .globl end_signature\nend_signature:\n"
    asm = os.path.join(work, "fpu_check.S")
    elf = os.path.join(work, "fpu_check.elf")
    sig = os.path.join(work, "fpu_check.sig")
    with open(asm, "w") as handle:
        handle.write(source)
    ld = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "fixtures", "link.ld")
    subprocess.run(["riscv64-unknown-elf-gcc", "-march=rv64gcv_zvfh", "-mabi=lp64d", "-nostdlib",
                    "-nostartfiles", "-T", ld, asm, "-o", elf], check=True)
    subprocess.run([spike, "--isa=rv64gcv_zvfh_zvl1024b", "+signature=" + sig,
                    "+signature-granularity=8", elf], check=True, timeout=300)
    words = [int(x, 16) for x in open(sig).read().split()]
    if len(words) < 2 * len(chosen):
        sys.exit("spike_check: signature holds %d words, expected %d" % (len(words), 2 * len(chosen)))
    mismatches = 0
    for k, (v, op, count) in enumerate(chosen):
        result, flags = words[2 * k], words[2 * k + 1] & 0x1F
        if op.kind == "cmp":
            good = (result & v.bits_care) == v.bits
            expected, seen = v.bits, result & v.bits_care
        else:
            good = (result & v.care) == v.data
            expected, seen = v.data, result & v.care
        if not good or flags != v.flags:
            mismatches += 1
            print("MISMATCH %s sew=%d frm=%d vs2=%016x vs1=%016x scalar=%016x vd=%016x active=%02x: "
                  "vectors %016x/%02x spike %016x/%02x" % (v.name, 8 << v.sew, v.frm, v.vs2, v.vs1,
                                                          v.scalar, v.vd, v.active, expected, v.flags,
                                                          seen, flags))
    return mismatches


def main():
    spike, work = sys.argv[1], sys.argv[2]
    wanted = int(sys.argv[3]) if len(sys.argv) > 3 else 400
    os.makedirs(work, exist_ok=True)
    rng = random.Random(99)
    chosen = []
    for op in fv.OPS:
        for sew in op.sews:
            tries = 0
            found = 0
            while found < max(2, wanted // 100) and tries < 400:
                tries += 1
                form = rng.choice(op.forms.split())
                v = fv.make_vector(rng, None, op, form, sew, rng.randrange(5), rng.getrandbits(1))
                ok, count = expressible(v, op)
                if ok and v.active:
                    chosen.append((v, op, count))
                    found += 1
    for group in ("fma", "misc", "cvt", "div"):
        for v in fv.build(group, 1):
            ok, count = expressible(v, v.op)
            if ok and v.active:
                chosen.append((v, v.op, count))
    mismatches = 0
    # the test programs' link map leaves 64 KiB for text, so the sample runs in batches
    for first in range(0, len(chosen), 500):
        mismatches += run_batch(spike, work, chosen[first:first + 500])
    print("spike_check: %d vectors, %d mismatches" % (len(chosen), mismatches))
    sys.exit(1 if mismatches else 0)


if __name__ == "__main__":
    main()
