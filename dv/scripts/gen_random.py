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


class BasicGenerator:
    """The first mix, kept so that the programs of the older CI seeds do not change."""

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

    def program(self, options):
        self.lines = [
            "// Generated by dv/scripts/gen_random.py %s; not committed." % options,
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


# FULL MIX
# Class weights of the default mix
CLASSES = (
    ("vtype", 7), ("integer", 13), ("carry", 3), ("moves", 4), ("mask", 4), ("reduction", 3),
    ("muldiv", 8), ("fp", 10), ("fp_convert", 4), ("fp_move", 2), ("fp_reduction", 2),
    ("fp_special", 3), ("unit_stride", 6), ("whole_mask", 3), ("strided", 4), ("indexed", 4),
    ("segment", 4), ("fault_first", 2), ("permute", 5), ("whole_move", 1), ("csr", 2),
    ("scalar", 3),
)

# Classes that the default mix leaves out, so that the programs of its existing
# seeds stay as they were. Each is offered by --with NAME, and all by --future.
FEATURES = {
    "segment_store": False,
    "grouped_permute": False,
}

VLEN = 1024
SHIFTS = ("vsll", "vsrl", "vsra", "vssrl", "vssra", "vnsrl", "vnsra", "vnclipu", "vnclip")
WIDE_SHAPES = ("widen", "widen_w", "widen_acc", "narrow")

# Each entry: mnemonic, operand forms (v, x, i, f), shape of the register groups
INT_OPS = [
    ("vadd", "vxi", "same"), ("vsub", "vx", "same"), ("vrsub", "xi", "same"),
    ("vand", "vxi", "same"), ("vor", "vxi", "same"), ("vxor", "vxi", "same"),
    ("vsll", "vxi", "same"), ("vsrl", "vxi", "same"), ("vsra", "vxi", "same"),
    ("vminu", "vx", "same"), ("vmin", "vx", "same"), ("vmaxu", "vx", "same"),
    ("vmax", "vx", "same"), ("vsaddu", "vxi", "same"), ("vsadd", "vxi", "same"),
    ("vssubu", "vx", "same"), ("vssub", "vx", "same"), ("vaaddu", "vx", "same"),
    ("vaadd", "vx", "same"), ("vasubu", "vx", "same"), ("vasub", "vx", "same"),
    ("vssrl", "vxi", "same"), ("vssra", "vxi", "same"),
    ("vwaddu", "vx", "widen"), ("vwadd", "vx", "widen"), ("vwsubu", "vx", "widen"),
    ("vwsub", "vx", "widen"), ("vwaddu", "vx", "widen_w"), ("vwadd", "vx", "widen_w"),
    ("vwsubu", "vx", "widen_w"), ("vwsub", "vx", "widen_w"),
    ("vnsrl", "vxi", "narrow"), ("vnsra", "vxi", "narrow"), ("vnclipu", "vxi", "narrow"),
    ("vnclip", "vxi", "narrow"),
    ("vmseq", "vxi", "compare"), ("vmsne", "vxi", "compare"), ("vmsltu", "vx", "compare"),
    ("vmslt", "vx", "compare"), ("vmsleu", "vxi", "compare"), ("vmsle", "vxi", "compare"),
    ("vmsgtu", "xi", "compare"), ("vmsgt", "xi", "compare"),
]
MULDIV_OPS = [
    ("vmul", "vx", "same"), ("vmulh", "vx", "same"), ("vmulhu", "vx", "same"),
    ("vmulhsu", "vx", "same"), ("vdivu", "vx", "same"), ("vdiv", "vx", "same"),
    ("vremu", "vx", "same"), ("vrem", "vx", "same"), ("vsmul", "vx", "same"),
    ("vmacc", "vx", "acc"), ("vnmsac", "vx", "acc"), ("vmadd", "vx", "acc"),
    ("vnmsub", "vx", "acc"),
    ("vwmulu", "vx", "widen"), ("vwmul", "vx", "widen"), ("vwmulsu", "vx", "widen"),
    ("vwmaccu", "vx", "widen_acc"), ("vwmacc", "vx", "widen_acc"),
    ("vwmaccsu", "vx", "widen_acc"), ("vwmaccus", "x", "widen_acc"),
]
FP_OPS = [
    ("vfadd", "vf", "same"), ("vfsub", "vf", "same"), ("vfrsub", "f", "same"),
    ("vfmul", "vf", "same"), ("vfdiv", "vf", "same"), ("vfrdiv", "f", "same"),
    ("vfmin", "vf", "same"), ("vfmax", "vf", "same"), ("vfsgnj", "vf", "same"),
    ("vfsgnjn", "vf", "same"), ("vfsgnjx", "vf", "same"),
    ("vfmacc", "vf", "acc"), ("vfnmacc", "vf", "acc"), ("vfmsac", "vf", "acc"),
    ("vfnmsac", "vf", "acc"), ("vfmadd", "vf", "acc"), ("vfnmadd", "vf", "acc"),
    ("vfmsub", "vf", "acc"), ("vfnmsub", "vf", "acc"),
    ("vfwadd", "vf", "widen"), ("vfwsub", "vf", "widen"), ("vfwmul", "vf", "widen"),
    ("vfwadd", "vf", "widen_w"), ("vfwsub", "vf", "widen_w"),
    ("vfwmacc", "vf", "widen_acc"), ("vfwnmacc", "vf", "widen_acc"),
    ("vfwmsac", "vf", "widen_acc"), ("vfwnmsac", "vf", "widen_acc"),
    ("vmfeq", "vf", "compare"), ("vmfne", "vf", "compare"), ("vmflt", "vf", "compare"),
    ("vmfle", "vf", "compare"), ("vmfgt", "f", "compare"), ("vmfge", "f", "compare"),
]
FP_UNARY_OPS = ["vfsqrt.v", "vfrec7.v", "vfrsqrt7.v", "vfclass.v", "vfcvt.xu.f.v",
                "vfcvt.x.f.v", "vfcvt.rtz.xu.f.v", "vfcvt.rtz.x.f.v", "vfcvt.f.xu.v",
                "vfcvt.f.x.v"]
# Widening conversions: mnemonic and the source SEWs it takes
FP_WIDEN_CVT = [("vfwcvt.xu.f.v", (16, 32)), ("vfwcvt.x.f.v", (16, 32)),
                ("vfwcvt.rtz.xu.f.v", (16, 32)), ("vfwcvt.rtz.x.f.v", (16, 32)),
                ("vfwcvt.f.xu.v", (8, 16, 32)), ("vfwcvt.f.x.v", (8, 16, 32)),
                ("vfwcvt.f.f.v", (16, 32))]
# Narrowing conversions: mnemonic and the destination SEWs it takes
FP_NARROW_CVT = [("vfncvt.xu.f.w", (8, 16, 32)), ("vfncvt.x.f.w", (8, 16, 32)),
                 ("vfncvt.rtz.xu.f.w", (8, 16, 32)), ("vfncvt.rtz.x.f.w", (8, 16, 32)),
                 ("vfncvt.f.xu.w", (16, 32)), ("vfncvt.f.x.w", (16, 32)),
                 ("vfncvt.f.f.w", (16, 32)), ("vfncvt.rod.f.f.w", (16, 32))]
FP_REDUCTION_OPS = ["vfredusum", "vfredosum", "vfredmin", "vfredmax"]
FP_WIDE_REDUCTION_OPS = ["vfwredusum", "vfwredosum"]

# FP values that every operation must handle, by width
FP_SPECIAL = {
    16: [0x0000, 0x8000, 0x7c00, 0xfc00, 0x7e00, 0x7d00, 0xfe01, 0x0001, 0x8001, 0x03ff,
         0x83ff, 0x0400, 0x7bff, 0xfbff, 0x3c00, 0xbc00, 0x3555, 0x5a3f],
    32: [0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7fa00000,
         0xffc00001, 0x00000001, 0x80000001, 0x007fffff, 0x807fffff, 0x00800000,
         0x7f7fffff, 0xff7fffff, 0x3f800000, 0xbf800000, 0x4effffff, 0xcf000000,
         0x5f000000, 0x3eaaaaab],
    64: [0x0000000000000000, 0x8000000000000000, 0x7ff0000000000000, 0xfff0000000000000,
         0x7ff8000000000000, 0x7ff4000000000000, 0xfff8000000000001, 0x0000000000000001,
         0x8000000000000001, 0x000fffffffffffff, 0x800fffffffffffff, 0x0010000000000000,
         0x7fefffffffffffff, 0xffefffffffffffff, 0x3ff0000000000000, 0xbff0000000000000,
         0x43dfffffffffffff, 0xc3e0000000000000, 0x43f0000000000000, 0x3fd5555555555555],
}

INDEX_TABLE = 1024
ZERO_STRIDE_STORE = 128
INDEX_LIMIT = WINDOW - 2 * PAGE
NAMES = {0.125: "mf8", 0.25: "mf4", 0.5: "mf2", 1: "m1", 2: "m2", 4: "m4", 8: "m8"}


def registers(emul):
    return max(1, int(emul))


class Generator(BasicGenerator):
    """Every built class, with legal encodings only."""

    def __init__(self, seed, length, features):
        super().__init__(seed, False, length)
        self.features = features
        self.vl = 0
        self.tail_policy = "tu"
        self.mask_policy = "mu"

    # REGISTER GROUPS
    def any_group(self, emul):
        return self.rng.randrange(0, 32, registers(emul))

    def overlap_legal(self, dest, source):
        """The overlap rule of the spec for one destination and one source group."""
        dest_base, dest_emul, dest_eew = dest
        source_base, source_emul, source_eew = source
        dest_end = dest_base + registers(dest_emul)
        source_end = source_base + registers(source_emul)
        if dest_end <= source_base or source_end <= dest_base:
            return True
        if dest_eew == source_eew:
            return dest_base == source_base and dest_end == source_end
        if dest_eew < source_eew:
            return dest_base == source_base and dest_end <= source_end
        return source_emul >= 1 and source_end == dest_end and source_base >= dest_base

    def destination(self, emul, eew, sources, masked, overlap=30, exclusive=()):
        """A destination group legal against the sources, overlapping one now and then.

        A masked destination that is not a mask stays clear of v0; groups in
        exclusive may not overlap at all."""
        count = registers(emul)
        legal = []
        for base in range(0, 32, count):
            if masked and eew > 1 and base == 0:
                continue
            if any(base < start + registers(size) and start < base + count
                   for start, size in exclusive):
                continue
            if all(self.overlap_legal((base, emul, eew), source) for source in sources):
                legal.append(base)
        touching = [base for base in legal
                    if any(base < start + registers(size) and start < base + count
                           for start, size, _ in sources)]
        if touching and self.chance(overlap):
            return self.rng.choice(touching)
        apart = [base for base in legal if base not in touching]
        return self.rng.choice(apart or legal)

    def fp_register(self):
        return "f%d" % self.rng.randrange(8)

    # VTYPE
    def set_vtype(self):
        sew = self.rng.choice(SEWS)
        lmul = self.rng.choice([name for name in LMULS if LMUL_VALUE[name] >= sew / 64])
        tail = self.rng.choice(["ta", "tu"])
        mask = self.rng.choice(["ma", "mu"])
        vlmax = int(VLEN * LMUL_VALUE[lmul] / sew)
        form = self.rng.randrange(8)
        if form == 0:
            avl = self.rng.randrange(32)
            self.emit("vsetivli   t5, %d, e%d, %s, %s, %s" % (avl, sew, lmul, tail, mask))
        elif form == 1:
            avl = vlmax
            self.emit("vsetvli    t5, x0, e%d, %s, %s, %s" % (sew, lmul, tail, mask))
        elif form == 2:
            vtype = (SEWS.index(sew) << 3) | (LMULS.index(lmul) + 5) % 8
            vtype |= (tail == "ta") << 6 | (mask == "ma") << 7
            avl = self.rng.randrange(vlmax + 3)
            self.emit("li         t6, %d" % vtype)
            self.emit("li         t5, %d" % avl)
            self.emit("vsetvl     t5, t5, t6")
        else:
            avl = self.rng.choice([0, vlmax, vlmax, vlmax - 1, 1, self.rng.randrange(1, vlmax + 1),
                                   self.rng.randrange(1, vlmax + 1), vlmax + self.rng.randrange(1, 40),
                                   2 * vlmax + self.rng.randrange(100)])
            self.emit("li         t6, %d" % avl)
            self.emit("vsetvli    t5, t6, e%d, %s, %s, %s" % (sew, lmul, tail, mask))
        self.sew, self.lmul, self.tail_policy, self.mask_policy = sew, lmul, tail, mask
        self.vl = min(avl, vlmax)
        self.legal = True
        return True

    def restore_vtype(self):
        self.emit("vsetvli    t6, t5, e%d, %s, %s, %s" % (self.sew, self.lmul, self.tail_policy,
                                                       self.mask_policy))

    # ARITHMETIC
    def binary(self, table, fp):
        name, forms, shape = self.rng.choice(table)
        sew, lmul = self.sew, self.lmul_value()
        if fp and sew < 16:
            return False
        if shape in WIDE_SHAPES and (sew > 32 or lmul > 4 or fp and sew > 32):
            return False
        form = self.rng.choice(forms)
        masked = self.chance(35)
        narrow = (lmul, sew)
        wide = (2 * lmul, 2 * sew)
        vd_type, vs2_type, vs1_type = {
            "same": (narrow, narrow, narrow), "acc": (narrow, narrow, narrow),
            "widen": (wide, narrow, narrow), "widen_w": (wide, wide, narrow),
            "widen_acc": (wide, narrow, narrow), "narrow": (narrow, wide, narrow),
            "compare": ((1, 1), narrow, narrow),
        }[shape]
        vs2 = self.any_group(vs2_type[0])
        sources = [(vs2,) + vs2_type]
        if form == "v":
            vs1 = self.any_group(vs1_type[0])
            sources.append((vs1,) + vs1_type)
            operand = "v%d" % vs1
        elif form == "x":
            operand = self.scalar()
        elif form == "f":
            operand = self.fp_register()
        elif name in SHIFTS:
            operand = str(self.rng.randrange(32))
        else:
            operand = str(self.rng.randrange(-16, 16))
        vd = self.destination(vd_type[0], vd_type[1], sources, masked)
        suffix = {"v": "v", "x": "x", "i": "i", "f": "f"}[form]
        suffix = ("w" if shape in ("widen_w", "narrow") else "v") + suffix
        if shape in ("acc", "widen_acc"):
            self.emit("%s.%s v%d, %s, v%d%s" % (name, suffix, vd, operand, vs2,
                                                self.mask_suffix(masked)))
        else:
            self.emit("%s.%s v%d, v%d, %s%s" % (name, suffix, vd, vs2, operand,
                                                self.mask_suffix(masked)))
        return True

    def integer(self):
        return self.binary(INT_OPS, False)

    def muldiv(self):
        return self.binary(MULDIV_OPS, False)

    def fp(self):
        return self.binary(FP_OPS, True)

    def carry(self):
        lmul, sew = self.lmul_value(), self.sew
        name, forms = self.rng.choice([("vadc", "vxi"), ("vsbc", "vx"), ("vmerge", "vxi"),
                                       ("vmadc", "vxi"), ("vmsbc", "vx")])
        form = self.rng.choice(forms)
        vs2 = self.any_group(lmul)
        sources = [(vs2, lmul, sew)]
        if form == "v":
            vs1 = self.any_group(lmul)
            sources.append((vs1, lmul, sew))
            operand = "v%d" % vs1
        elif form == "x":
            operand = self.scalar()
        else:
            operand = str(self.rng.randrange(-16, 16))
        if name in ("vmadc", "vmsbc"):
            carry_in = self.chance(50)
            vd = self.destination(1, 1, sources, carry_in, exclusive=[(0, 1)] if carry_in else ())
            self.emit("%s.v%s%s v%d, v%d, %s%s" % (name, form, "m" if carry_in else "", vd, vs2,
                                                 operand, ", v0" if carry_in else ""))
        else:
            vd = self.destination(lmul, sew, sources, True)
            self.emit("%s.v%sm v%d, v%d, %s, v0" % (name, form, vd, vs2, operand))
        return True

    def moves(self):
        lmul, sew = self.lmul_value(), self.sew
        choice = self.rng.randrange(7)
        if choice == 0:
            vs = self.any_group(lmul)
            vd = self.destination(lmul, sew, [(vs, lmul, sew)], False)
            self.emit("vmv.v.v    v%d, v%d" % (vd, vs))
        elif choice == 1:
            self.emit("vmv.v.x    v%d, %s" % (self.any_group(lmul), self.scalar()))
        elif choice == 2:
            self.emit("vmv.v.i    v%d, %d" % (self.any_group(lmul), self.rng.randrange(-16, 16)))
        elif choice == 3:
            self.emit("vmv.x.s    %s, v%d" % (self.scalar(), self.rng.randrange(32)))
        elif choice == 4:
            self.emit("vmv.s.x    v%d, %s" % (self.rng.randrange(32), self.scalar()))
        elif choice == 5:
            masked = self.chance(40)
            self.emit("vid.v      v%d%s" % (self.destination(lmul, sew, [], masked),
                                            self.mask_suffix(masked)))
        else:
            factor = self.rng.choice([2, 4, 8])
            if sew // factor < 8 or lmul / factor < 0.125:
                return False
            masked = self.chance(30)
            vs2 = self.any_group(lmul / factor)
            vd = self.destination(lmul, sew, [(vs2, lmul / factor, sew // factor)], masked)
            self.emit("v%sext.vf%d v%d, v%d%s" % (self.rng.choice("zs"), factor, vd, vs2,
                                                  self.mask_suffix(masked)))
        return True

    def mask(self):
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
            vd = self.destination(1, 1, [], False,
                                  exclusive=[(vs2, 1)] + ([(0, 1)] if masked else []))
            self.emit("%s.m v%d, v%d%s" % (self.rng.choice(["vmsbf", "vmsif", "vmsof"]), vd, vs2,
                                           self.mask_suffix(masked)))
        return True

    def reduction(self):
        masked = self.chance(30)
        if self.sew <= 32 and self.chance(25):
            name = self.rng.choice(WIDE_REDUCTIONS)
        else:
            name = self.rng.choice(REDUCTIONS)
        self.emit("%s.vs v%d, v%d, v%d%s" % (name, self.rng.randrange(32),
                                             self.any_group(self.lmul_value()),
                                             self.rng.randrange(32), self.mask_suffix(masked)))
        return True

    # FLOATING POINT
    def fp_convert(self):
        sew, lmul = self.sew, self.lmul_value()
        masked = self.chance(30)
        choice = self.rng.randrange(3)
        if choice == 0:
            if sew < 16:
                return False
            vs2 = self.any_group(lmul)
            vd = self.destination(lmul, sew, [(vs2, lmul, sew)], masked)
            name = self.rng.choice(FP_UNARY_OPS)
        else:
            table = FP_WIDEN_CVT if choice == 1 else FP_NARROW_CVT
            names = [name for name, widths in table if sew in widths]
            if not names or lmul > 4:
                return False
            name = self.rng.choice(names)
            if choice == 1:
                vs2 = self.any_group(lmul)
                vd = self.destination(2 * lmul, 2 * sew, [(vs2, lmul, sew)], masked)
            else:
                vs2 = self.any_group(2 * lmul)
                vd = self.destination(lmul, sew, [(vs2, 2 * lmul, 2 * sew)], masked)
        self.emit("%s v%d, v%d%s" % (name, vd, vs2, self.mask_suffix(masked)))
        return True

    def fp_move(self):
        if self.sew < 16:
            return False
        lmul, sew = self.lmul_value(), self.sew
        choice = self.rng.randrange(4)
        if choice == 0:
            vs2 = self.any_group(lmul)
            vd = self.destination(lmul, sew, [(vs2, lmul, sew)], True)
            self.emit("vfmerge.vfm v%d, v%d, %s, v0" % (vd, vs2, self.fp_register()))
        elif choice == 1:
            self.emit("vfmv.v.f   v%d, %s" % (self.any_group(lmul), self.fp_register()))
        elif choice == 2:
            self.emit("vfmv.s.f   v%d, %s" % (self.rng.randrange(32), self.fp_register()))
        else:
            self.emit("vfmv.f.s   %s, v%d" % (self.fp_register(), self.rng.randrange(32)))
        return True

    def fp_reduction(self):
        if self.sew < 16:
            return False
        masked = self.chance(30)
        if self.sew <= 32 and self.chance(30):
            name = self.rng.choice(FP_WIDE_REDUCTION_OPS)
        else:
            name = self.rng.choice(FP_REDUCTION_OPS)
        self.emit("%s.vs v%d, v%d, v%d%s" % (name, self.rng.randrange(32),
                                             self.any_group(self.lmul_value()),
                                             self.rng.randrange(32), self.mask_suffix(masked)))
        return True

    def fp_special(self):
        """Special FP values into a register group or a scalar FP register."""
        if self.chance(50) and self.sew >= 16:
            masked = self.chance(20)
            vd = self.destination(self.lmul_value(), self.sew, [], masked)
            self.emit("la         a1, fp_special_%d" % self.sew)
            self.emit("vle%d.v     v%d, (a1)%s" % (self.sew, vd, self.mask_suffix(masked)))
            return True
        width = self.rng.choice([16, 32, 64])
        value = self.rng.choice(FP_SPECIAL[width] + [self.rng.randrange(1 << width)])
        if width == 64 and self.chance(20):
            # not NaN-boxed for the narrower formats, so it reads as the canonical NaN
            value = self.rng.randrange(1 << 64)
        self.emit("li         t6, %d" % value)
        self.emit("fmv.%s.x    %s, t6" % ({16: "h", 32: "w", 64: "d"}[width], self.fp_register()))
        return True

    # MEMORY
    def placed(self, span, alignment, low=0):
        """Window offset of an access of span bytes, now and then across a page end."""
        if self.chance(30):
            boundary = PAGE * self.rng.randrange(1, WINDOW_PAGES)
            offset = boundary - alignment * self.rng.randrange(1, max(2, span // alignment + 1))
            offset = max(low, min(offset, WINDOW - span))
        else:
            offset = self.rng.randrange(low, max(low + 1, WINDOW - span + 1))
        return offset - offset % alignment

    def base(self, offset):
        self.emit("li         a0, %d" % offset)
        self.emit("add        a0, a0, s0")

    def fault(self, first, last):
        """Unmap one page of the bytes first to last; the handler maps it back."""
        if not self.chance(15):
            return
        page = self.rng.randrange(first // PAGE, last // PAGE + 1)
        self.emit("li         t0, %d" % (page * PAGE))
        self.emit("add        t0, t0, s0")
        self.emit("page_unmap t0, t1, t2")

    def check_store(self, alignment):
        if self.chance(40):
            # scalar load of the stored bytes, which waits for the store's done
            load = {1: "lbu", 2: "lh", 4: "lw", 8: "ld"}[alignment]
            self.emit("%-10s %s, %d(a0)" % (load, self.scalar(), alignment * self.rng.randrange(8)))

    def data_emul(self, eew):
        emul = eew / self.sew * self.lmul_value()
        return emul if 0.125 <= emul <= 8 else None

    def unit_stride(self):
        eew = self.rng.choice(SEWS)
        emul = self.data_emul(eew)
        if emul is None:
            return False
        store = self.chance(45)
        masked = self.chance(30)
        size = eew // 8
        span = max(1, self.vl) * size
        offset = self.placed(span, size)
        self.base(offset)
        self.fault(offset, offset + span - 1)
        if store:
            self.emit("vse%d.v    v%d, (a0)%s" % (eew, self.any_group(emul), self.mask_suffix(masked)))
            self.check_store(size)
        else:
            vd = self.destination(emul, eew, [], masked)
            self.emit("vle%d.v    v%d, (a0)%s" % (eew, vd, self.mask_suffix(masked)))
        return True

    def whole_mask(self):
        store = self.chance(45)
        if self.chance(60):
            count = self.rng.choice([1, 2, 4, 8])
            eew = self.rng.choice(SEWS)
            span = count * VLEN // 8
            offset = self.placed(span, eew // 8)
            self.base(offset)
            self.fault(offset, offset + span - 1)
            vd = self.rng.randrange(0, 32, count)
            if store:
                self.emit("vs%dr.v     v%d, (a0)" % (count, vd))
                self.check_store(eew // 8)
            else:
                self.emit("vl%dre%d.v  v%d, (a0)" % (count, eew, vd))
        else:
            span = max(1, (self.vl + 7) // 8)
            offset = self.placed(span, 1)
            self.base(offset)
            self.fault(offset, offset + span - 1)
            self.emit("v%sm.v      v%d, (a0)" % ("s" if store else "l", self.rng.randrange(32)))
            if store:
                self.check_store(1)
        return True

    def stride(self, size, extent, store):
        """A stride in bytes, the window offset of element 0 and the bytes reached."""
        count = max(1, self.vl)
        choices = [0, size, 2 * size, -size, 3 * size, -5 * size, extent, 9 * extent, 520,
                   PAGE, -PAGE - extent, size * self.rng.randrange(-64, 65)]
        # Each write to the same bytes waits for the B of the one before, so a
        # long zero-stride store outlasts the core model's progress timeout.
        fitting = [stride for stride in choices
                   if abs(stride) * (count - 1) + extent <= WINDOW and stride % size == 0
                   and (stride != 0 or not store or count <= ZERO_STRIDE_STORE)]
        stride = self.rng.choice(fitting)
        reach = abs(stride) * (count - 1)
        if stride >= 0:
            offset = self.placed(reach + extent, size)
            return stride, offset, offset, offset + reach + extent - 1
        offset = self.placed(extent, size, reach)
        return stride, offset, offset - reach, offset + extent - 1

    def strided(self):
        eew = self.rng.choice(SEWS)
        emul = self.data_emul(eew)
        if emul is None:
            return False
        store = self.chance(45)
        masked = self.chance(30)
        size = eew // 8
        stride, offset, first, last = self.stride(size, size, store)
        self.base(offset)
        self.emit("li         a1, %d" % stride)
        self.fault(first, last)
        if store:
            self.emit("vsse%d.v   v%d, (a0), a1%s" % (eew, self.any_group(emul),
                                                     self.mask_suffix(masked)))
            self.check_store(size)
        else:
            vd = self.destination(emul, eew, [], masked)
            self.emit("vlse%d.v   v%d, (a0), a1%s" % (eew, vd, self.mask_suffix(masked)))
        return True

    def load_index(self, eew, emul):
        """Offsets from the table of index EEW eew into a fresh group of EMUL emul."""
        index = self.any_group(emul)
        self.emit("la         a1, index_table_%d" % eew)
        self.emit("vsetvli    t6, x0, e%d, %s, ta, ma" % (eew, NAMES[emul]))
        self.emit("vle%d.v    v%d, (a1)" % (eew, index))
        self.restore_vtype()
        return index

    def index_limit(self, eew):
        return min(1 << eew, INDEX_LIMIT)

    def indexed(self):
        eew = self.rng.choice(SEWS)
        index_emul = self.data_emul(eew)
        if index_emul is None:
            return False
        lmul, sew = self.lmul_value(), self.sew
        store = self.chance(45)
        masked = self.chance(30)
        ordered = self.chance(50)
        # two elements of an unordered scatter never share bytes, because the
        # testbench cannot tell which one a later load must see
        if store and not ordered and eew == 8 and self.vl > self.index_limit(8) // 8:
            ordered = True
        index = self.load_index(eew, index_emul)
        offset = self.rng.randrange(0, WINDOW - self.index_limit(eew) - 64, 8)
        self.base(offset)
        self.fault(offset, offset + self.index_limit(eew) + 7)
        order = "o" if ordered else "u"
        if store:
            data = self.any_group(lmul)
            self.emit("vs%sxei%d.v v%d, (a0), v%d%s" % (order, eew, data, index,
                                                      self.mask_suffix(masked)))
            self.check_store(sew // 8)
        else:
            vd = self.destination(lmul, sew, [(index, index_emul, eew)], masked)
            self.emit("vl%sxei%d.v v%d, (a0), v%d%s" % (order, eew, vd, index,
                                                      self.mask_suffix(masked)))
        return True

    def segment(self):
        lmul, sew = self.lmul_value(), self.sew
        eew = self.rng.choice(SEWS)
        fields = self.rng.randrange(2, 9)
        store = self.features["segment_store"] and self.chance(45)
        masked = self.chance(30)
        mode = self.rng.choice(["unit", "strided", "indexed"])
        emul = lmul if mode == "indexed" else self.data_emul(eew)
        if emul is None or (mode == "indexed" and self.data_emul(eew) is None):
            return False
        count = registers(emul)
        if fields * count > 8:
            return False
        width = sew if mode == "indexed" else eew
        size = width // 8
        exclusive = []
        index = None
        if mode == "indexed":
            index = self.load_index(eew, self.data_emul(eew))
            exclusive.append((index, self.data_emul(eew)))
        if masked and not store:
            exclusive.append((0, 1))
        bases = [base for base in range(0, 33 - fields * count, count)
                 if not any(base < start + registers(size_) and start < base + fields * count
                            for start, size_ in exclusive)]
        if not bases:
            return False
        vd = self.rng.choice(bases)
        segment = fields * size
        if mode == "unit":
            span = max(1, self.vl) * segment
            offset = self.placed(span, size)
            first, last = offset, offset + span - 1
        elif mode == "strided":
            stride, offset, first, last = self.stride(size, segment, store)
        else:
            offset = self.rng.randrange(0, WINDOW - self.index_limit(eew) - 64, 8)
            first, last = offset, offset + self.index_limit(eew) + 63
        self.base(offset)
        if mode == "strided":
            self.emit("li         a1, %d" % stride)
        self.fault(first, last)
        kind = "s" if store else "l"
        suffix = self.mask_suffix(masked)
        if mode == "unit":
            self.emit("v%sseg%de%d.v v%d, (a0)%s" % (kind, fields, eew, vd, suffix))
        elif mode == "strided":
            self.emit("v%ssseg%de%d.v v%d, (a0), a1%s" % (kind, fields, eew, vd, suffix))
        else:
            # unordered segment scatters overlap across segments, so they go in order
            order = "o" if store else self.rng.choice("uo")
            self.emit("v%s%sxseg%dei%d.v v%d, (a0), v%d%s" % (kind, order, fields, eew, vd, index,
                                                            suffix))
        if store:
            self.check_store(size)
        return True

    def fault_first(self):
        eew = self.rng.choice(SEWS)
        emul = self.data_emul(eew)
        if emul is None:
            return False
        masked = self.chance(30)
        fields = 1 if self.chance(70) else self.rng.randrange(2, 9)
        count = registers(emul)
        if fields * count > 8:
            return False
        size = eew // 8
        span = max(1, self.vl) * size * fields
        if fields == 1:
            offset = self.placed(span, size)
        else:
            # A page end inside a segment would let Spike write the fields below
            # the fault past the trimmed vl, which the spec allows and the unit
            # need not do, so page ends fall between segments.
            boundary = PAGE * self.rng.randrange(1, WINDOW_PAGES)
            offset = boundary - size * fields * self.rng.randrange(max(1, self.vl) + 1)
            offset = max(0, offset)
        self.base(offset)
        if self.chance(40):
            # unmap a page the load reaches late, so that it trims vl instead of trapping
            page = (offset + span - 1) // PAGE
            self.emit("li         a1, %d" % (page * PAGE))
            self.emit("add        a1, a1, s0")
            self.emit("page_unmap a1, t1, t2")
        else:
            self.fault(offset, offset + span - 1)
        bases = [base for base in range(0, 33 - fields * count, count) if not masked or base > 0]
        vd = self.rng.choice(bases)
        if fields == 1:
            self.emit("vle%dff.v  v%d, (a0)%s" % (eew, vd, self.mask_suffix(masked)))
        else:
            self.emit("vlseg%de%dff.v v%d, (a0)%s" % (fields, eew, vd, self.mask_suffix(masked)))
        return True

    # PERMUTE
    def permute(self):
        lmul, sew = self.lmul_value(), self.sew
        if lmul > 1 and not self.features["grouped_permute"]:
            return False
        masked = self.chance(30)
        suffix = self.mask_suffix(masked)
        vs2 = self.any_group(lmul)
        source = (vs2, lmul, sew)
        choice = self.rng.randrange(10)
        if choice == 0:
            vd = self.destination(lmul, sew, [], masked, exclusive=[(vs2, lmul)])
            if self.chance(50):
                self.emit("vslideup.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
            else:
                self.emit("vslideup.vi v%d, v%d, %d%s" % (vd, vs2, self.rng.randrange(32), suffix))
        elif choice == 1:
            vd = self.destination(lmul, sew, [source], masked)
            if self.chance(50):
                self.emit("vslidedown.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
            else:
                self.emit("vslidedown.vi v%d, v%d, %d%s" % (vd, vs2, self.rng.randrange(32),
                                                           suffix))
        elif choice == 2:
            vd = self.destination(lmul, sew, [], masked, exclusive=[(vs2, lmul)])
            if sew >= 16 and self.chance(40):
                self.emit("vfslide1up.vf v%d, v%d, %s%s" % (vd, vs2, self.fp_register(), suffix))
            else:
                self.emit("vslide1up.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
        elif choice == 3:
            vd = self.destination(lmul, sew, [source], masked)
            if sew >= 16 and self.chance(40):
                self.emit("vfslide1down.vf v%d, v%d, %s%s" % (vd, vs2, self.fp_register(), suffix))
            else:
                self.emit("vslide1down.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
        elif choice == 4:
            vs1 = self.any_group(lmul)
            vd = self.destination(lmul, sew, [], masked, exclusive=[(vs2, lmul), (vs1, lmul)])
            self.emit("vrgather.vv v%d, v%d, v%d%s" % (vd, vs2, vs1, suffix))
        elif choice == 5:
            vd = self.destination(lmul, sew, [], masked, exclusive=[(vs2, lmul)])
            if self.chance(50):
                self.emit("vrgather.vx v%d, v%d, %s%s" % (vd, vs2, self.scalar(), suffix))
            else:
                self.emit("vrgather.vi v%d, v%d, %d%s" % (vd, vs2, self.rng.randrange(32), suffix))
        elif choice == 6:
            index_emul = 16 / sew * lmul
            if index_emul > 8 or index_emul > 1 and not self.features["grouped_permute"]:
                return False
            vs1 = self.any_group(index_emul)
            vd = self.destination(lmul, sew, [], masked,
                                  exclusive=[(vs2, lmul), (vs1, index_emul)])
            self.emit("vrgatherei16.vv v%d, v%d, v%d%s" % (vd, vs2, vs1, suffix))
        elif choice == 7:
            vs1 = self.rng.randrange(32)
            vd = self.destination(lmul, sew, [], False, exclusive=[(vs2, lmul), (vs1, 1)])
            self.emit("vcompress.vm v%d, v%d, v%d" % (vd, vs2, vs1))
        elif choice == 8:
            mask = self.rng.randrange(32)
            vd = self.destination(lmul, sew, [], masked, exclusive=[(mask, 1)])
            self.emit("viota.m    v%d, v%d%s" % (vd, mask, suffix))
        else:
            # small slide amounts and gather indices, so that elements move within vl
            self.emit("li         %s, %d" % (self.scalar(), self.rng.randrange(-2, 40)))
        return True

    def whole_move(self):
        count = self.rng.choice([1, 2, 4, 8])
        self.emit("vmv%dr.v    v%d, v%d" % (count, self.rng.randrange(0, 32, count),
                                           self.rng.randrange(0, 32, count)))
        return True

    # SCALAR SIDE
    def csr(self):
        choice = self.rng.randrange(4)
        if choice == 0:
            self.emit("csrwi      vxrm, %d" % self.rng.randrange(4))
        elif choice == 1:
            self.emit("fsrmi      x0, %d" % self.rng.randrange(5))
        elif choice == 2:
            self.emit("csrwi      fflags, 0")
        else:
            self.emit("csrwi      vxsat, %d" % self.rng.randrange(2))
        return True

    def scalar_side(self):
        choice = self.rng.randrange(3)
        if choice == 0:
            self.scalar_access()
        else:
            value = self.rng.choice([self.rng.randrange(-3, 70), self.vl, self.vl - 1,
                                     self.rng.randrange(-(1 << 63), 1 << 63), -1, 1 << 63])
            self.emit("li         %s, %d" % (self.scalar(), value))
        return True

    # PROGRAM
    def body(self):
        emitters = {
            "vtype": self.set_vtype, "integer": self.integer, "carry": self.carry,
            "moves": self.moves, "mask": self.mask, "reduction": self.reduction,
            "muldiv": self.muldiv, "fp": self.fp, "fp_convert": self.fp_convert,
            "fp_move": self.fp_move, "fp_reduction": self.fp_reduction,
            "fp_special": self.fp_special, "unit_stride": self.unit_stride,
            "whole_mask": self.whole_mask, "strided": self.strided, "indexed": self.indexed,
            "segment": self.segment, "fault_first": self.fault_first, "permute": self.permute,
            "whole_move": self.whole_move, "csr": self.csr, "scalar": self.scalar_side,
        }
        names = [name for name, _ in CLASSES]
        weights = [weight for _, weight in CLASSES]
        self.set_vtype()
        for _ in range(self.length):
            while not emitters[self.rng.choices(names, weights)[0]]():
                pass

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
            # distinct multiples of 8 first, then repeats
            slots = list(range(0, self.index_limit(eew), 8))
            self.rng.shuffle(slots)
            count = INDEX_TABLE * 8 // eew
            values = (slots + [self.rng.choice(slots) for _ in range(count)])[:count]
            lines.append("    .balign 8")
            lines.append("index_table_%d:" % eew)
            lines.append("    .%s %s" % ({8: "byte", 16: "half", 32: "word", 64: "dword"}[eew],
                                         ", ".join(str(value) for value in values)))
        for width, values in sorted(FP_SPECIAL.items()):
            lines.append("    .balign 8")
            lines.append("fp_special_%d:" % width)
            count = VLEN * 8 // width
            table = [self.rng.choice(values) if self.chance(60) else self.rng.randrange(1 << width)
                     for _ in range(count)]
            lines.append("    .%s %s" % ({16: "half", 32: "word", 64: "dword"}[width],
                                         ", ".join(str(value) for value in table)))
        return lines


# PERMUTE-HEAVY MIX
# Class weights of --perm-heavy, which also offers every class the default mix leaves out
PERMUTE_CLASSES = (
    ("vtype", 8), ("permute", 30), ("whole_move", 5), ("mask", 9), ("reduction", 8),
    ("fp_reduction", 6), ("moves", 5), ("fp_move", 3), ("fp_special", 6), ("unit_stride", 9),
    ("whole_mask", 3), ("strided", 2), ("indexed", 2), ("integer", 2), ("fp", 2), ("csr", 2),
    ("scalar", 2),
)
CHAIN_PERCENT = 60


class PermuteGenerator(Generator):
    """Mostly permutes, mask logic, reductions and scalar moves, each often reading
    the register group that the instruction before it wrote."""

    def __init__(self, seed, length):
        super().__init__(seed, length, {name: True for name in FEATURES})
        self.chained = None
        self.written = None

    # CHAINING
    def destination(self, emul, eew, sources, masked, overlap=30, exclusive=()):
        base = super().destination(emul, eew, sources, masked, overlap, exclusive)
        self.written = base
        return base

    def any_group(self, emul):
        if (self.chained is not None and self.chained % registers(emul) == 0
                and self.chance(CHAIN_PERCENT)):
            return self.chained
        return super().any_group(emul)

    def single(self):
        """One register, the chained one more often than not."""
        return self.any_group(1)

    # CLASSES
    def mask(self):
        choice = self.rng.randrange(7)
        masked = self.chance(30)
        if choice < 3:
            vd = self.rng.randrange(32)
            self.written = vd
            self.emit("%s.mm v%d, v%d, v%d" % (self.rng.choice(MASK_LOGIC), vd, self.single(),
                                              self.single()))
        elif choice == 3:
            self.emit("vcpop.m    %s, v%d%s" % (self.scalar(), self.single(),
                                                self.mask_suffix(masked)))
        elif choice == 4:
            self.emit("vfirst.m   %s, v%d%s" % (self.scalar(), self.single(),
                                                self.mask_suffix(masked)))
        else:
            vs2 = self.single()
            vd = self.destination(1, 1, [], False,
                                  exclusive=[(vs2, 1)] + ([(0, 1)] if masked else []))
            self.emit("%s.m v%d, v%d%s" % (self.rng.choice(["vmsbf", "vmsif", "vmsof"]), vd, vs2,
                                           self.mask_suffix(masked)))
        return True

    def reduction(self):
        masked = self.chance(30)
        if self.sew <= 32 and self.chance(25):
            name = self.rng.choice(WIDE_REDUCTIONS)
        else:
            name = self.rng.choice(REDUCTIONS)
        vd = self.rng.randrange(32)
        self.emit("%s.vs v%d, v%d, v%d%s" % (name, vd, self.any_group(self.lmul_value()),
                                             self.single(), self.mask_suffix(masked)))
        self.written = vd
        return True

    def fp_reduction(self):
        """An FP reduction, often over special values loaded just before it."""
        if self.sew < 16:
            return False
        if self.chance(50):
            self.fp_special()
            self.chained = self.written
        masked = self.chance(30)
        if self.sew <= 32 and self.chance(30):
            name = self.rng.choice(FP_WIDE_REDUCTION_OPS)
        else:
            name = self.rng.choice(FP_REDUCTION_OPS)
        vd = self.rng.randrange(32)
        self.emit("%s.vs v%d, v%d, v%d%s" % (name, vd, self.any_group(self.lmul_value()),
                                             self.single(), self.mask_suffix(masked)))
        self.written = vd
        return True

    def whole_move(self):
        count = self.rng.choice([1, 2, 4, 8])
        vd = self.rng.randrange(0, 32, count)
        self.emit("vmv%dr.v    v%d, v%d" % (count, vd, self.any_group(count)))
        self.written = vd
        return True

    # PROGRAM
    def body(self):
        emitters = {
            "vtype": self.set_vtype, "integer": self.integer, "mask": self.mask,
            "reduction": self.reduction, "moves": self.moves, "fp": self.fp,
            "fp_move": self.fp_move, "fp_reduction": self.fp_reduction,
            "fp_special": self.fp_special, "unit_stride": self.unit_stride,
            "whole_mask": self.whole_mask, "strided": self.strided, "indexed": self.indexed,
            "permute": self.permute, "whole_move": self.whole_move, "csr": self.csr,
            "scalar": self.scalar_side,
        }
        names = [name for name, _ in PERMUTE_CLASSES]
        weights = [weight for _, weight in PERMUTE_CLASSES]
        self.set_vtype()
        for _ in range(self.length):
            self.written = None
            while not emitters[self.rng.choices(names, weights)[0]]():
                self.written = None
            if self.written is not None:
                self.chained = self.written


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--mix", choices=["full", "basic"], default="full",
                        help="basic is the first mix, which the older CI seeds keep")
    parser.add_argument("--with", dest="features", action="append", default=[],
                        choices=sorted(FEATURES), help="offer one class that the default mix leaves out")
    parser.add_argument("--future", action="store_true",
                        help="offer every class that the default mix leaves out")
    parser.add_argument("--perm-heavy", action="store_true",
                        help="draw mostly permutes, mask logic, reductions and scalar moves, chained")
    parser.add_argument("--length", type=int, default=300)
    parser.add_argument("-o", "--output", required=True)
    arguments = parser.parse_args()
    options = "--seed %d" % arguments.seed
    if arguments.perm_heavy:
        options += " --perm-heavy"
        generator = PermuteGenerator(arguments.seed, arguments.length)
    elif arguments.mix == "basic":
        options += " --mix basic"
        generator = BasicGenerator(arguments.seed, arguments.future, arguments.length)
    else:
        features = dict(FEATURES)
        for name in features:
            features[name] |= arguments.future or name in arguments.features
        generator = Generator(arguments.seed, arguments.length, features)
        options += "".join(" --with %s" % name for name in sorted(arguments.features))
    if arguments.future:
        options += " --future"
    with open(arguments.output, "w") as handle:
        handle.write(generator.program(options))


if __name__ == "__main__":
    main()
