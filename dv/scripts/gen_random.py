#!/usr/bin/env python3
"""Writes a seeded random vector program for the top-level testbench."""

import argparse
import random

SEWS = (8, 16, 32, 64)
LMULS = ("mf8", "mf4", "mf2", "m1", "m2", "m4", "m8")
LMUL_VALUE = {"mf8": 0.125, "mf4": 0.25, "mf2": 0.5, "m1": 1, "m2": 2, "m4": 4, "m8": 8}
WINDOW_PAGES = 4
PAGE = 4096
WINDOW = WINDOW_PAGES * PAGE
MAX_ACCESS = 1024

# INSTRUCTION TABLES
# Each entry: mnemonic, operand forms, kind. Kinds decide register groups.
INTEGER = [
    ("vadd", "vxi", "single"), ("vsub", "vx", "single"), ("vrsub", "xi", "single"),
    ("vand", "vxi", "single"), ("vor", "vxi", "single"), ("vxor", "vxi", "single"),
    ("vsll", "vxi", "single"), ("vsrl", "vxi", "single"), ("vsra", "vxi", "single"),
    ("vminu", "vx", "single"), ("vmin", "vx", "single"), ("vmaxu", "vx", "single"),
    ("vmax", "vx", "single"),
    ("vsaddu", "vxi", "single"), ("vsadd", "vxi", "single"), ("vssubu", "vx", "single"),
    ("vssub", "vx", "single"), ("vaaddu", "vx", "single"), ("vaadd", "vx", "single"),
    ("vasubu", "vx", "single"), ("vasub", "vx", "single"), ("vssrl", "vxi", "single"),
    ("vssra", "vxi", "single"),
    ("vwaddu", "vx", "widen"), ("vwadd", "vx", "widen"), ("vwsubu", "vx", "widen"),
    ("vwsub", "vx", "widen"), ("vwaddu.w", "vx", "widen_w"), ("vwadd.w", "vx", "widen_w"),
    ("vwsubu.w", "vx", "widen_w"), ("vwsub.w", "vx", "widen_w"),
    ("vnsrl", "wxi", "narrow"), ("vnsra", "wxi", "narrow"), ("vnclipu", "wxi", "narrow"),
    ("vnclip", "wxi", "narrow"),
    ("vmseq", "vxi", "compare"), ("vmsne", "vxi", "compare"), ("vmsltu", "vx", "compare"),
    ("vmslt", "vx", "compare"), ("vmsleu", "vxi", "compare"), ("vmsle", "vxi", "compare"),
    ("vmsgtu", "xi", "compare"), ("vmsgt", "xi", "compare"),
]
CARRY = [("vadc", "vxi", "carry"), ("vsbc", "vx", "carry"), ("vmerge", "vxi", "carry"),
         ("vmadc", "vxi", "carry_out"), ("vmsbc", "vx", "carry_out")]
REDUCTIONS = ["vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu",
              "vredmax"]
WIDE_REDUCTIONS = ["vwredsumu", "vwredsum"]
MASK_LOGIC = ["vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"]

# Built in parallel today and trapped by dispatch as illegal
MULDIV = [
    ("vmul", "vx", "single"), ("vmulh", "vx", "single"), ("vmulhu", "vx", "single"),
    ("vmulhsu", "vx", "single"), ("vdivu", "vx", "single"), ("vdiv", "vx", "single"),
    ("vremu", "vx", "single"), ("vrem", "vx", "single"), ("vsmul", "vx", "single"),
    ("vmacc", "vx", "accumulate"), ("vnmsac", "vx", "accumulate"),
    ("vmadd", "vx", "accumulate"), ("vnmsub", "vx", "accumulate"),
    ("vwmulu", "vx", "widen"), ("vwmul", "vx", "widen"), ("vwmulsu", "vx", "widen"),
    ("vwmaccu", "vx", "widen_acc"), ("vwmacc", "vx", "widen_acc"),
]
FP = [
    ("vfadd", "vf", "single"), ("vfsub", "vf", "single"), ("vfmul", "vf", "single"),
    ("vfdiv", "vf", "single"), ("vfmin", "vf", "single"), ("vfmax", "vf", "single"),
    ("vfsgnj", "vf", "single"), ("vfsgnjn", "vf", "single"), ("vfsgnjx", "vf", "single"),
    ("vfmacc", "vf", "accumulate"), ("vfnmsac", "vf", "accumulate"),
    ("vfmadd", "vf", "accumulate"), ("vfwadd", "vf", "widen"), ("vfwmul", "vf", "widen"),
    ("vmfeq", "vf", "compare"), ("vmflt", "vf", "compare"), ("vmfle", "vf", "compare"),
]
FP_UNARY = ["vfsqrt.v", "vfrec7.v", "vfrsqrt7.v", "vfclass.v", "vfcvt.x.f.v", "vfcvt.f.x.v",
            "vfcvt.xu.f.v", "vfcvt.rtz.x.f.v"]
FP_REDUCTIONS = ["vfredusum", "vfredosum", "vfredmin", "vfredmax"]


class Generator:
    def __init__(self, seed, future, length):
        self.rng = random.Random(seed)
        self.future = future
        self.length = length
        self.lines = []
        self.sew = 8
        self.lmul = "m1"
        self.legal = False

    # HELPERS
    def emit(self, text):
        self.lines.append("    " + text)

    def chance(self, percent):
        return self.rng.randrange(100) < percent

    def emul_regs(self, emul):
        return max(1, int(emul))

    def group(self, emul, avoid=(), allow_misaligned=True):
        """A register group of EMUL registers, aligned, clear of the groups in avoid."""
        count = self.emul_regs(emul)
        for _ in range(50):
            base = self.rng.randrange(0, 32, count)
            if allow_misaligned and count > 1 and self.chance(1):
                base = self.rng.randrange(1, 33 - count)
            if not any(base < start + size and start < base + count for start, size in avoid):
                return base
        return base

    def scalar(self):
        return self.rng.choice(["a2", "a3", "a4", "a5", "a6", "a7", "t3", "t4"])

    def mask_suffix(self, masked):
        return ", v0.t" if masked else ""

    # VTYPE
    def set_vtype(self):
        sew = self.rng.choice(SEWS)
        legal = [lmul for lmul in LMULS if LMUL_VALUE[lmul] >= sew / 64]
        lmul = self.rng.choice(legal)
        tail = self.rng.choice(["ta", "tu"])
        mask = self.rng.choice(["ma", "mu"])
        vlmax = int(1024 * LMUL_VALUE[lmul] / sew)
        form = self.rng.randrange(10)
        if form == 0:
            self.emit("vsetivli   t5, %d, e%d, %s, %s, %s" % (self.rng.randrange(32), sew, lmul,
                                                            tail, mask))
        elif form == 1:
            self.emit("li         t6, 0")
            self.emit("vsetvli    t5, t6, e%d, %s, %s, %s" % (sew, lmul, tail, mask))
        elif form in (2, 3):
            self.emit("vsetvli    t5, x0, e%d, %s, %s, %s" % (sew, lmul, tail, mask))
        elif form == 4:
            vtype = (SEWS.index(sew) << 3) | (LMULS.index(lmul) + 5) % 8
            vtype |= (tail == "ta") << 6 | (mask == "ma") << 7
            if self.chance(10):
                vtype |= 1 << 8
            self.emit("li         t6, %d" % vtype)
            self.emit("li         t5, %d" % self.rng.randrange(vlmax + 3))
            self.emit("vsetvl     t5, t5, t6")
            if vtype >> 8:
                self.legal = False
                return
        else:
            avl = self.rng.choice([vlmax, vlmax - 1, 1, self.rng.randrange(1, vlmax + 1),
                                   vlmax + self.rng.randrange(1, 40)])
            self.emit("li         t6, %d" % avl)
            self.emit("vsetvli    t5, t6, e%d, %s, %s, %s" % (sew, lmul, tail, mask))
        self.sew, self.lmul, self.legal = sew, lmul, True

    def lmul_value(self):
        return LMUL_VALUE[self.lmul]

    # ARITHMETIC
    def operand(self, form, count):
        if form == "v":
            return None
        if form == "x":
            return self.scalar()
        if form == "f":
            return "f%d" % self.rng.randrange(8)
        return str(self.rng.randrange(-16, 16) if count != "u" else self.rng.randrange(32))

    def arithmetic(self, table):
        name, forms, kind = self.rng.choice(table)
        form = self.rng.choice(forms)
        lmul = self.lmul_value()
        wide = lmul * 2
        masked = self.chance(35)
        avoid_mask = [(0, 1)] if masked else []
        suffix = {"v": "vv", "x": "vx", "i": "vi", "f": "vf", "w": "wv"}[form]
        if form == "w":
            suffix, form = "wv", "v"
        if kind == "narrow":
            suffix = {"v": "wv", "x": "wx", "i": "wi"}[form]
        if name.endswith(".w"):
            name = name[:-2]
            suffix = {"v": "wv", "x": "wx"}[form]
        if form == "f":
            suffix = "vf"
            form = "x"
        source_emul = wide if kind in ("narrow", "widen_w") else lmul
        vs2 = self.group(source_emul, avoid_mask)
        vs1 = self.group(lmul, avoid_mask)
        if kind in ("widen", "widen_w", "widen_acc"):
            vd = self.group(wide, avoid_mask + [(vs1, max(1, int(lmul)))] +
                            ([(vs2, max(1, int(lmul)))] if kind != "widen_w" else []))
        elif kind == "narrow":
            vd = vs2 if self.chance(30) else self.group(lmul, avoid_mask + [(vs2, max(1, int(wide)))])
        elif kind == "compare":
            vd = vs2 if self.chance(20) and lmul <= 1 else self.group(1, [(vs2, max(1, int(lmul))),
                                                                           (vs1, max(1, int(lmul)))])
        else:
            vd = vs2 if self.chance(20) else self.group(lmul, avoid_mask)
        if form == "v":
            operand = "v%d" % vs1
        elif form == "x":
            operand = self.operand("f" if suffix == "vf" else "x", None)
        else:
            unsigned = name in ("vsll", "vsrl", "vsra", "vssrl", "vssra", "vnsrl", "vnsra",
                                "vnclipu", "vnclip")
            operand = self.operand("i", "u" if unsigned else None)
        if kind in ("accumulate", "widen_acc"):
            self.emit("%s.%s v%d, %s, v%d%s" % (name, suffix, vd, operand, vs2,
                                                self.mask_suffix(masked)))
        else:
            self.emit("%s.%s v%d, v%d, %s%s" % (name, suffix, vd, vs2, operand,
                                                self.mask_suffix(masked)))

    def carry(self):
        name, forms, kind = self.rng.choice(CARRY)
        form = self.rng.choice(forms)
        lmul = self.lmul_value()
        operand = {"v": "v%d" % self.group(lmul), "x": self.scalar(),
                   "i": str(self.rng.randrange(-16, 16))}[form]
        vs2 = self.group(lmul, [(0, 1)])
        if kind == "carry_out":
            vd = self.group(1, [(vs2, max(1, int(lmul)))])
            if self.chance(50):
                self.emit("%s.v%sm v%d, v%d, %s, v0" % (name, form, vd, vs2, operand))
            else:
                self.emit("%s.v%s v%d, v%d, %s" % (name, form, vd, vs2, operand))
        else:
            vd = self.group(lmul, [(0, 1)])
            self.emit("%s.v%sm v%d, v%d, %s, v0" % (name, form, vd, vs2, operand))

    def moves(self):
        lmul = self.lmul_value()
        choice = self.rng.randrange(8)
        if choice == 0:
            self.emit("vmv.v.v    v%d, v%d" % (self.group(lmul), self.group(lmul)))
        elif choice == 1:
            self.emit("vmv.v.x    v%d, %s" % (self.group(lmul), self.scalar()))
        elif choice == 2:
            self.emit("vmv.v.i    v%d, %d" % (self.group(lmul), self.rng.randrange(-16, 16)))
        elif choice == 3:
            self.emit("vmv.x.s    %s, v%d" % (self.scalar(), self.rng.randrange(32)))
        elif choice == 4:
            self.emit("vmv.s.x    v%d, %s" % (self.rng.randrange(32), self.scalar()))
        elif choice == 5:
            masked = self.chance(40)
            self.emit("vid.v      v%d%s" % (self.group(lmul, [(0, 1)] if masked else []),
                                            self.mask_suffix(masked)))
        elif choice == 6:
            factor = self.rng.choice([2, 4, 8])
            masked = self.chance(30)
            vs2 = self.group(lmul / factor)
            vd = self.group(lmul, [(vs2, max(1, int(lmul / factor)))] +
                            ([(0, 1)] if masked else []))
            self.emit("v%sext.vf%d v%d, v%d%s" % (self.rng.choice("zs"), factor, vd, vs2,
                                                  self.mask_suffix(masked)))
        elif self.sew >= 16:
            if self.chance(50):
                self.emit("vfmv.f.s   f%d, v%d" % (self.rng.randrange(8), self.rng.randrange(32)))
            else:
                self.emit("vfmv.s.f   v%d, f%d" % (self.rng.randrange(32), self.rng.randrange(8)))

    def mask_ops(self):
        choice = self.rng.randrange(6)
        masked = self.chance(30)
        if choice < 2:
            self.emit("%s.mm v%d, v%d, v%d" % (self.rng.choice(MASK_LOGIC), self.rng.randrange(32),
                                              self.rng.randrange(32), self.rng.randrange(32)))
        elif choice == 2:
            self.emit("vcpop.m    %s, v%d%s" % (self.scalar(), self.rng.randrange(32),
                                                self.mask_suffix(masked)))
        elif choice == 3:
            self.emit("vfirst.m   %s, v%d%s" % (self.scalar(), self.rng.randrange(32),
                                                self.mask_suffix(masked)))
        else:
            vs2 = self.rng.randrange(32)
            vd = self.group(1, [(vs2, 1)] + ([(0, 1)] if masked else []))
            self.emit("%s.m v%d, v%d%s" % (self.rng.choice(["vmsbf", "vmsif", "vmsof"]), vd, vs2,
                                           self.mask_suffix(masked)))

    def reduction(self):
        lmul = self.lmul_value()
        masked = self.chance(30)
        if self.sew <= 32 and self.chance(25):
            name = self.rng.choice(WIDE_REDUCTIONS)
        else:
            name = self.rng.choice(REDUCTIONS)
        vs2 = self.group(lmul)
        self.emit("%s.vs v%d, v%d, v%d%s" % (name, self.rng.randrange(32), vs2,
                                             self.rng.randrange(32), self.mask_suffix(masked)))

    # MEMORY
    def address(self, alignment, extent):
        offset = self.rng.randrange(0, WINDOW - extent, alignment)
        self.emit("li         a0, %d" % offset)
        self.emit("add        a0, a0, s0")
        return offset

    def maybe_fault(self, offset, extent):
        """Unmap a page that the access touches; the handler maps it back."""
        if not self.chance(12):
            return
        page = (offset + self.rng.randrange(max(1, extent))) // PAGE
        self.emit("li         a1, %d" % (page * PAGE))
        self.emit("add        a1, a1, s0")
        self.emit("page_unmap a1, t1, t2")

    def memory(self):
        lmul = self.lmul_value()
        choice = self.rng.randrange(10)
        store = self.chance(45)
        alignment = 1
        if choice < 6:
            eew = self.rng.choice(SEWS)
            emul = eew / self.sew * lmul
            if not 0.125 <= emul <= 8:
                eew = self.sew
                emul = lmul
            masked = self.chance(30)
            extent = max(1, int(emul)) * 128
            alignment = eew // 8
            offset = self.address(alignment, extent)
            self.maybe_fault(offset, extent)
            vd = self.group(emul, [(0, 1)] if masked else [])
            self.emit("v%s%d.v v%d, (a0)%s" % ("se" if store else "le", eew, vd,
                                              self.mask_suffix(masked)))
        elif choice < 8:
            count = self.rng.choice([1, 2, 4, 8])
            eew = self.rng.choice(SEWS)
            alignment = eew // 8
            offset = self.address(alignment, count * 128)
            self.maybe_fault(offset, count * 128)
            vd = self.rng.randrange(0, 32, count)
            if store:
                self.emit("vs%dr.v v%d, (a0)" % (count, vd))
            else:
                self.emit("vl%dre%d.v v%d, (a0)" % (count, eew, vd))
        else:
            offset = self.address(1, 128)
            self.maybe_fault(offset, 128)
            self.emit("v%sm.v v%d, (a0)" % ("s" if store else "l", self.rng.randrange(32)))
        if store and self.chance(40):
            # scalar load of the stored bytes, which waits for the store's done
            load = {1: "lbu", 2: "lh", 4: "lw", 8: "ld"}[alignment]
            self.emit("%-10s %s, %d(a0)" % (load, self.scalar(), alignment * self.rng.randrange(8)))

    def scalar_access(self):
        offset = self.rng.randrange(0, WINDOW - 8, 8)
        self.emit("li         a0, %d" % offset)
        self.emit("add        a0, a0, s0")
        if self.chance(50):
            self.emit("sd         %s, 0(a0)" % self.scalar())
        else:
            self.emit("ld         %s, 0(a0)" % self.scalar())

    # INSTRUCTIONS BUILT IN PARALLEL
    def strided_indexed(self):
        lmul = self.lmul_value()
        eew = self.rng.choice(SEWS)
        masked = self.chance(30)
        store = self.chance(45)
        choice = self.rng.randrange(4)
        if choice == 0:
            emul = eew / self.sew * lmul
            if not 0.125 <= emul <= 8:
                return
            stride = self.rng.choice([0, eew // 8, 2 * eew // 8, -eew // 8, 24 * eew // 8])
            self.address(eew // 8, MAX_ACCESS * 3)
            self.emit("addi       a0, a0, %d" % MAX_ACCESS)
            self.emit("li         a1, %d" % stride)
            vd = self.group(emul, [(0, 1)] if masked else [])
            self.emit("v%sse%d.v v%d, (a0), a1%s" % ("s" if store else "l", eew, vd,
                                                  self.mask_suffix(masked)))
        elif choice == 1:
            index_emul = eew / self.sew * lmul
            if not 0.125 <= index_emul <= 8:
                return
            index = self.group(index_emul, [(0, 1)])
            self.emit("la         a1, index_table_%d" % eew)
            self.emit("vsetvli    t6, x0, e%d, %s, ta, ma" % (eew, self.index_lmul(index_emul)))
            self.emit("vle%d.v v%d, (a1)" % (eew, index))
            self.emit("vsetvli    t6, t5, e%d, %s, ta, ma" % (self.sew, self.lmul))
            self.address(8, MAX_ACCESS * 2)
            vd = self.group(lmul, [(0, 1), (index, max(1, int(index_emul)))])
            order = self.rng.choice("uo")
            self.emit("v%s%sxei%d.v v%d, (a0), v%d%s" % ("s" if store else "l", order, eew, vd,
                                                        index, self.mask_suffix(masked)))
        elif choice == 2:
            fields = self.rng.randrange(2, 9)
            emul = max(1, eew / self.sew * lmul)
            if fields * emul > 8 or eew / self.sew * lmul < 0.125:
                return
            self.address(eew // 8, MAX_ACCESS * 2)
            vd = self.group(fields * emul if fields * emul in (1, 2, 4, 8) else 8, [(0, 1)])
            vd -= vd % int(emul)
            self.emit("v%sseg%de%d.v v%d, (a0)%s" % ("s" if store else "l", fields, eew, vd,
                                                    self.mask_suffix(masked)))
        else:
            emul = eew / self.sew * lmul
            if not 0.125 <= emul <= 8:
                return
            offset = self.address(eew // 8, MAX_ACCESS)
            self.maybe_fault(offset, MAX_ACCESS)
            self.emit("vle%dff.v v%d, (a0)%s" % (eew, self.group(emul, [(0, 1)] if masked else []),
                                                self.mask_suffix(masked)))

    def index_lmul(self, emul):
        return {0.125: "mf8", 0.25: "mf4", 0.5: "mf2", 1: "m1", 2: "m2", 4: "m4", 8: "m8"}[emul]

    def permute(self):
        lmul = self.lmul_value()
        masked = self.chance(30)
        avoid = [(0, 1)] if masked else []
        vs2 = self.group(lmul, avoid)
        vd = self.group(lmul, avoid + [(vs2, max(1, int(lmul)))])
        choice = self.rng.randrange(8)
        suffix = self.mask_suffix(masked)
        if choice == 0:
            self.emit("vslideup.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
        elif choice == 1:
            self.emit("vslidedown.vi v%d, v%d, %d%s" % (vd, vs2, self.rng.randrange(32), suffix))
        elif choice == 2:
            self.emit("vslide1up.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
        elif choice == 3:
            self.emit("vslide1down.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
        elif choice == 4:
            vs1 = self.group(lmul, avoid + [(vd, max(1, int(lmul)))])
            self.emit("vrgather.vv v%d, v%d, v%d%s" % (vd, vs2, vs1, suffix))
        elif choice == 5:
            self.emit("vrgather.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
        elif choice == 6:
            vs1 = self.group(1, [(vd, max(1, int(lmul))), (vs2, max(1, int(lmul)))])
            self.emit("vcompress.vm v%d, v%d, v%d" % (vd, vs2, vs1))
        else:
            self.emit("viota.m    v%d, v%d%s" % (vd, self.rng.randrange(32), suffix))
        if self.chance(20):
            count = self.rng.choice([1, 2, 4, 8])
            self.emit("vmv%dr.v    v%d, v%d" % (count, self.rng.randrange(0, 32, count),
                                               self.rng.randrange(0, 32, count)))

    def floating(self):
        if self.sew < 16:
            return
        choice = self.rng.randrange(10)
        if choice == 0:
            self.emit("fsrmi      x0, %d" % self.rng.choice([0, 1, 2, 3, 4]))
        elif choice < 7:
            self.arithmetic(FP)
        elif choice < 9:
            lmul = self.lmul_value()
            masked = self.chance(30)
            self.emit("%s v%d, v%d%s" % (self.rng.choice(FP_UNARY), self.group(lmul, [(0, 1)]),
                                        self.group(lmul), self.mask_suffix(masked)))
        else:
            self.emit("%s.vs v%d, v%d, v%d" % (self.rng.choice(FP_REDUCTIONS),
                                               self.rng.randrange(32),
                                               self.group(self.lmul_value()),
                                               self.rng.randrange(32)))

    # PROGRAM
    def body(self):
        self.set_vtype()
        for _ in range(self.length):
            roll = self.rng.randrange(100)
            if roll < 8 or not self.legal and roll < 50:
                self.set_vtype()
            elif roll < 34:
                self.arithmetic(INTEGER)
            elif roll < 40:
                self.carry()
            elif roll < 48:
                self.moves()
            elif roll < 55:
                self.mask_ops()
            elif roll < 61:
                self.reduction()
            elif roll < 78:
                self.memory()
            elif roll < 80:
                self.scalar_access()
            elif roll < 82:
                self.emit("csrwi      vxrm, %d" % self.rng.randrange(4))
            elif self.future and roll < 88:
                self.arithmetic(MULDIV)
            elif self.future and roll < 92:
                self.floating()
            elif self.future and roll < 96:
                self.strided_indexed()
            elif self.future:
                self.permute()
            else:
                self.arithmetic(INTEGER)

    def data(self):
        lines = ["    .data", "    .balign PAGE", "window:"]
        for _ in range(WINDOW // 16):
            lines.append("    .byte " + ", ".join("0x%02x" % self.rng.randrange(256)
                                                   for _ in range(16)))
        lines.append("initial_registers:")
        for _ in range(4096 // 16):
            lines.append("    .byte " + ", ".join("0x%02x" % self.rng.randrange(256)
                                                   for _ in range(16)))
        for eew in SEWS:
            # offsets below the window's last 2 KiB, aligned to every EEW
            limit = min(1 << eew, WINDOW - MAX_ACCESS * 2)
            lines.append("    .balign 8")
            lines.append("index_table_%d:" % eew)
            values = [self.rng.randrange(0, limit, 8) for _ in range(1024 * 8 // eew)]
            lines.append("    .%s %s" % ({8: "byte", 16: "half", 32: "word", 64: "dword"}[eew],
                                         ", ".join(str(value) for value in values)))
        return lines

    def program(self, seed):
        self.lines = [
            "// Generated by dv/scripts/gen_random.py --seed %d%s; not committed." %
            (seed, " --future" if self.future else ""),
            '#include "bv_test.h"',
            "",
            "TEST_BEGIN(PRIV_S)",
        ]
        self.emit("la         s0, window")
        self.emit("la         a0, initial_registers")
        self.emit("vsetvli    t5, x0, e8, m8, ta, ma")
        for register in (0, 8, 16, 24):
            self.emit("vle8.v     v%d, (a0)" % register)
        for register in ("a2", "a3", "a4", "a5", "a6", "a7", "t3", "t4"):
            self.emit("li         %s, %d" % (register, self.rng.randrange(-(1 << 63), 1 << 63)))
        for register in range(8):
            self.emit("li         t6, %d" % self.rng.randrange(-(1 << 63), 1 << 63))
            self.emit("fmv.d.x    f%d, t6" % register)
        self.body()
        self.lines += [
            "    TEST_PASS",
            "",
            "    .globl test_trap",
            "test_trap:",
            "    csrr       a1, mtval",
            "    page_map   a1, t1, t2",
            "    ret",
            "",
        ]
        self.lines += self.data()
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--future", action="store_true",
                        help="add multiply-divide, FP, strided, indexed, segment, "
                             "fault-only-first, slide and gather instructions")
    parser.add_argument("--length", type=int, default=300)
    parser.add_argument("-o", "--output", required=True)
    arguments = parser.parse_args()
    generator = Generator(arguments.seed, arguments.future, arguments.length)
    with open(arguments.output, "w") as handle:
        handle.write(generator.program(arguments.seed))


if __name__ == "__main__":
    main()
