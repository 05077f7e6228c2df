#!/usr/bin/env python3
"""Runs the decode cases of the dispatch testbench in Spike and writes Spike's verdict on each.

Usage: decode_verdicts.py SPIKE OUT. Each line of OUT holds one case: form sew lmul avl insn
trap, where trap is 1 when Spike raised an illegal instruction with the encoding as tval.
"""
import argparse
import os
import re
import subprocess
import sys
import tempfile

OPIVV, OPFVV, OPMVV, OPIVI, OPIVX, OPFVF, OPMVX = 0, 1, 2, 3, 4, 5, 6

VD, VS2, VS1 = 4, 8, 12
SPIKE_ISA = "rv64gcv_zvfh_zvl1024b"
AVL = 16
LMUL_NAMES = ("m1", "m2", "m4", "m8", None, "mf8", "mf4", "mf2")
LINK_SCRIPT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "fixtures", "link.ld")


def varith(funct6, vm, vs2, vs1, funct3, vd=VD):
    return (funct6 << 26) | (vm << 25) | (vs2 << 20) | (vs1 << 15) | (funct3 << 12) | (vd << 7) | 0x57


def vmem(store, nf, vm, lumop, width, vd, rs1=10):
    opcode = 0x27 if store else 0x07
    return (nf << 29) | (vm << 25) | (lumop << 20) | (rs1 << 15) | (width << 12) | (vd << 7) | opcode


# CASES
# Each case is (form, sew, lmul, encoding). The form names the testbench's description of the
# instruction. Every case runs at vl = AVL, or at VLMAX where that is smaller.
def vm_cases():
    cases = []
    for vm in (1, 0):
        for vs1 in (0, 1, 3, 7):
            cases.append(("vmvnr", 0, 0, varith(0x27, vm, 16, vs1, OPIVI, 8)))
            cases.append(("vmvnr", 3, 0, varith(0x27, vm, 16, vs1, OPIVI, 8)))
        for funct6, funct3 in ((0x10, OPIVV), (0x10, OPIVX), (0x10, OPIVI), (0x12, OPIVV), (0x12, OPIVX)):
            cases.append(("vadc", 2, 0, varith(funct6, vm, VS2, VS1, funct3)))
        for funct6, funct3 in ((0x11, OPIVV), (0x11, OPIVX), (0x11, OPIVI), (0x13, OPIVV), (0x13, OPIVX)):
            cases.append(("vmadc", 2, 0, varith(funct6, vm, VS2, VS1, funct3)))
        for funct3 in (OPIVV, OPIVX, OPIVI):
            cases.append(("vmerge", 2, 0, varith(0x17, vm, VS2, VS1, funct3)))
            if vm:
                cases.append(("vmerge", 2, 0, varith(0x17, vm, 0, VS1, funct3)))
        for funct3 in (OPFVF, OPFVV):
            cases.append(("vfmerge", 2, 0, varith(0x17, vm, VS2, VS1, funct3)))
            if vm:
                cases.append(("vfmerge", 2, 0, varith(0x17, vm, 0, VS1, funct3)))
        cases.append(("vcompress", 2, 0, varith(0x17, vm, VS2, VS1, OPMVV)))
        for funct6 in range(0x18, 0x20):
            cases.append(("vmand", 2, 0, varith(funct6, vm, VS2, VS1, OPMVV)))
        for vs1 in (0x00, 0x10, 0x11):
            cases.append(("vwxunary0", 2, 0, varith(0x10, vm, VS2, vs1, OPMVV)))
        cases.append(("vmv.s.x", 2, 0, varith(0x10, vm, 0, 11, OPMVX)))
        for sew in (0, 1, 3):
            cases.append(("vfmv.f.s", sew, 0, varith(0x10, vm, VS2, 0, OPFVV)))
            cases.append(("vfmv.s.f", sew, 0, varith(0x10, vm, 0, 10, OPFVF)))
        for nf, width in ((0, 0), (1, 5), (3, 6), (7, 7)):
            cases.append(("vlr", 2, 0, vmem(0, nf, vm, 0x08, width, 8)))
            cases.append(("vsr", 2, 0, vmem(1, nf, vm, 0x08, 0, 8)))
        cases.append(("vlm", 2, 0, vmem(0, 0, vm, 0x0B, 0, VD)))
        cases.append(("vsm", 2, 0, vmem(1, 0, vm, 0x0B, 0, VD)))

    # masked forms that write v0
    for funct6, funct3 in ((0x10, OPIVV), (0x12, OPIVX)):
        cases.append(("vadc", 2, 0, varith(funct6, 0, VS2, VS1, funct3, 0)))
    for funct6, funct3 in ((0x11, OPIVV), (0x13, OPIVX), (0x11, OPIVI)):
        cases.append(("vmadc", 2, 0, varith(funct6, 0, VS2, VS1, funct3, 0)))
    cases.append(("vmerge", 2, 0, varith(0x17, 0, VS2, VS1, OPIVI, 0)))
    cases.append(("vfmerge", 2, 0, varith(0x17, 0, VS2, VS1, OPFVF, 0)))
    return cases


def width_cases():
    cases = []
    for sew in range(4):
        for vm in (1, 0):
            for funct6 in (0x31, 0x33):
                cases.append(("vfwred", sew, 0, varith(funct6, vm, VS2, VS1, OPFVV)))
            for funct6 in (0x30, 0x31):
                cases.append(("vwred", sew, 0, varith(funct6, vm, VS2, VS1, OPIVV)))
        for funct6 in (0x30, 0x32, 0x38, 0x3C, 0x3D, 0x3E, 0x3F):
            for funct3 in (OPFVV, OPFVF):
                cases.append(("vfwiden", sew, 0, varith(funct6, 1, VS2, VS1, funct3)))
        for funct6 in (0x34, 0x36):
            for funct3 in (OPFVV, OPFVF):
                cases.append(("vfwiden.w", sew, 0, varith(funct6, 1, VS2, VS1, funct3)))
        for vs1 in (0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0E, 0x0F):
            cases.append(("vfwcvt", sew, 0, varith(0x12, 1, VS2, vs1, OPFVV)))
        for vs1 in range(0x10, 0x18):
            cases.append(("vfncvt", sew, 0, varith(0x12, 1, VS2, vs1, OPFVV)))
        for funct6 in (0x30, 0x31, 0x32, 0x33, 0x38, 0x3A, 0x3B, 0x3C, 0x3D, 0x3F):
            for funct3 in (OPMVV, OPMVX):
                cases.append(("vwiden", sew, 0, varith(funct6, 1, VS2, VS1, funct3)))
        cases.append(("vwiden", sew, 0, varith(0x3E, 1, VS2, VS1, OPMVX)))
        for funct6 in (0x34, 0x35, 0x36, 0x37):
            cases.append(("vwiden.w", sew, 0, varith(funct6, 1, VS2, VS1, OPMVV)))
        for funct6 in (0x2C, 0x2D, 0x2E, 0x2F):
            for funct3 in (OPIVV, OPIVX, OPIVI):
                cases.append(("vnarrow", sew, 0, varith(funct6, 1, VS2, VS1, funct3)))
        for vs1 in range(2, 8):
            cases.append(("vext", sew, 0, varith(0x12, 1, VS2, vs1, OPMVV)))

    # group sizes: a reduction result is one register at any LMUL
    for sew, lmul in ((1, 3), (2, 3), (2, 2), (1, 7), (2, 7), (1, 6)):
        vd, vs2 = (16, 8) if lmul == 3 else (8, 16)
        cases.append(("vfwred", sew, lmul, varith(0x31, 1, vs2, VS1, OPFVV, VD)))
        cases.append(("vwred", sew, lmul, varith(0x30, 1, vs2, VS1, OPIVV, VD)))
        cases.append(("vfwiden", sew, lmul, varith(0x30, 1, vs2, 24, OPFVV, vd)))
        cases.append(("vfwcvt", sew, lmul, varith(0x12, 1, vs2, 0x0C, OPFVV, vd)))
        cases.append(("vfncvt", sew, lmul, varith(0x12, 1, vs2, 0x14, OPFVV, vd)))
    return cases


# SPIKE RUN
def program(cases):
    lines = [
        "    .section .text.init, \"ax\"",
        "    .globl _start",
        "_start:",
        "    la t0, skip",
        "    csrw mtvec, t0",
        "    li t0, (1 << 9) | (1 << 13)",
        "    csrs mstatus, t0",
        "    la a0, buffer",
        "    li a1, 5",
        "    fmv.d.x fa0, x0",
        f"    li t1, {AVL}",
    ]
    for index, (_, sew, lmul, bits) in enumerate(cases):
        lines.append(f"    vsetvli x0, t1, e{8 << sew}, {LMUL_NAMES[lmul]}, ta, ma")
        lines.append(f"case_{index}:")
        lines.append(f"    .word 0x{bits:08x}")
    lines += [
        "    li t0, 1",
        "    la t1, tohost",
        "    sd t0, 0(t1)",
        "1:  j 1b",
        "    .balign 4",
        "skip:",
        "    csrr t6, mepc",
        "    addi t6, t6, 4",
        "    csrw mepc, t6",
        "    mret",
        "    .section .tohost, \"aw\", @progbits",
        "    .balign 64",
        "    .globl tohost",
        "tohost: .dword 0",
        "    .balign 64",
        "    .globl fromhost",
        "fromhost: .dword 0",
        "    .data",
        "    .balign 64",
        "buffer: .zero 8192",
    ]
    return "\n".join(lines) + "\n"


def run_spike(spike, cases, work):
    source = os.path.join(work, "verdicts.S")
    elf = os.path.join(work, "verdicts.elf")
    log = os.path.join(work, "verdicts.log")
    with open(source, "w") as handle:
        handle.write(program(cases))
    subprocess.run(["riscv64-unknown-elf-gcc", "-march=rv64gcv_zvfh", "-mabi=lp64d", "-nostdlib",
                    "-nostartfiles", "-T", LINK_SCRIPT, source, "-o", elf], check=True)
    symbols = subprocess.run(["riscv64-unknown-elf-nm", elf], check=True, capture_output=True,
                             text=True).stdout
    where = {}
    for line in symbols.splitlines():
        address, _, name = line.split()
        if name.startswith("case_"):
            where[int(address, 16)] = int(name[5:])
    subprocess.run(["timeout", "60", spike, f"--isa={SPIKE_ISA}", "-l", f"--log={log}", elf],
                   check=True)

    # Spike logs a trap as an exception line with its epc, followed by its tval.
    traps = {}
    pending = None
    with open(log) as handle:
        for line in handle:
            found = re.search(r"exception (\S+), epc 0x([0-9a-f]+)", line)
            if found:
                pending = (found.group(1), int(found.group(2), 16))
                continue
            found = re.search(r"tval 0x([0-9a-f]+)", line)
            if found and pending:
                traps[pending[1]] = (pending[0], int(found.group(1), 16))
                pending = None
    verdicts = []
    for address in sorted(traps):
        if address not in where:
            sys.exit(f"decode_verdicts: trap at 0x{address:x} outside the cases")
    for address, index in sorted(where.items()):
        bits = cases[index][3]
        trap = traps.get(address)
        if trap and (trap[0] != "trap_illegal_instruction" or trap[1] != bits):
            sys.exit(f"decode_verdicts: case {index} ({bits:08x}) raised {trap[0]} tval {trap[1]:x}")
        verdicts.append(1 if trap else 0)
    if len(verdicts) != len(cases):
        sys.exit("decode_verdicts: a case has no address")
    return verdicts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("spike")
    parser.add_argument("output")
    args = parser.parse_args()
    cases = vm_cases() + width_cases()
    with tempfile.TemporaryDirectory() as work:
        verdicts = run_spike(args.spike, cases, work)
    with open(args.output, "w") as handle:
        handle.write(f"# python3 dv/dispatch/decode_verdicts.py SPIKE {args.output}"
                     f" with Spike --isa={SPIKE_ISA}, avl {AVL}\n")
        handle.write("# form sew lmul avl insn trap\n")
        for (form, sew, lmul, bits), trap in zip(cases, verdicts):
            handle.write(f"{form} {sew} {lmul} {AVL} {bits:08x} {trap}\n")
    print(f"{len(cases)} cases, {sum(verdicts)} trap in Spike")


if __name__ == "__main__":
    main()
