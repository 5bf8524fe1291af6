import copy
import random
from collections import Counter

from . import asm, isa, qemu
from .model import VLENB, VectorModel

OPERAND_REGS = [6, 7, 10, 11, 12, 13, 14, 15, 16, 17]
BASE_REGS = [18, 19, 20, 21]
STRIDE_REGS = [22, 23, 24, 25]
INDEX_MASK_REG = 26
AVL_REGS = [27, 28, 29, 30, 31]

STRIDES = [4, -8, 0, 12]
INDEX_MASK = 0x7FC
BASE_WINDOW = (0x2000, 0x2400)
SPECIAL_SCALARS = [0, 1, 2, 0x7F, 0x80, 0xFF, 0x7FFF, 0x8000, 0xFFFF, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF]
AVL_VALUES = [0, 1, 3, 7, 17, 64, 100, 255, 1000, 0xFFFFFFFF]

LMULS_FOR_SEW = {
    8: ["mf4", "mf2", "m1", "m2", "m4", "m8"],
    16: ["mf2", "m1", "m2", "m4", "m8"],
    32: ["m1", "m2", "m4", "m8"],
}

def standard_arithmetic():
    return [entry.mnemonic for entry in isa.ENTRIES if entry.opcode == isa.OPCODE_OPV]


def standard_memory(max_fields=4):
    names = []
    for name, (store, eew, mop, lumop, nf, kind) in asm.MEMORY.items():
        if eew == 64 or (kind != "whole" and nf > max_fields):
            continue
        names.append(name)
    return names


def permutation_and_mask():
    return [entry.mnemonic for entry in isa.ENTRIES if entry.group in (isa.GROUP_PERM, isa.GROUP_MASK)]


class StreamGenerator:
    """Random legal instruction streams, run on the model as they are made.

    Each candidate is stepped on the model first; one the model rejects as
    illegal is dropped, so the stream holds only instructions both sides
    must execute. The accepted counts show which mnemonics were exercised.
    A masked instruction never reads v0 as a data source, because QEMU
    follows the later draft rule that reserves reading one register at two
    element widths.
    """

    def __init__(self, seed, vtypes, model=None):
        self.random = random.Random(seed)
        self.vtypes = vtypes
        self.model = model or VectorModel()
        self.accepted = Counter()
        self.lines = []
        self.words = []
        self.expected_results = []

        registers = bytes(self.random.getrandbits(8) for _ in range(32 * VLENB))
        memory = bytes(self.random.getrandbits(8) for _ in range(qemu.MEMORY_SIZE))
        scalars = {}
        for reg in OPERAND_REGS:
            scalars[reg] = self._scalar_value()
        for reg in BASE_REGS:
            low, high = BASE_WINDOW
            scalars[reg] = qemu.MEMORY + self.random.randrange(low, high, 4)
        for reg, stride in zip(STRIDE_REGS, STRIDES):
            scalars[reg] = stride & 0xFFFFFFFF
        scalars[INDEX_MASK_REG] = INDEX_MASK
        for reg in AVL_REGS:
            scalars[reg] = self.random.choice(AVL_VALUES)
        self.scalars = scalars
        vxrm = self.random.randrange(4)
        self.program = qemu.Program(registers, memory, scalars, vxrm=vxrm, vxsat=0)

        for reg in range(32):
            self.model.set_vreg(reg, registers[reg * VLENB : (reg + 1) * VLENB])
        self.model.memory.write(qemu.MEMORY, memory)
        self.model.step(asm.csr("csrrwi", 0, isa.CSR_VXRM, vxrm))
        self.model.step(asm.csr("csrrw", 0, isa.CSR_SCPRLIMIT, 1), opa=0xFFFFFFE0)
        self.model.step(asm.csr("csrrwi", 0, isa.CSR_SCPRPERM, 3))

        self.arithmetic = standard_arithmetic()
        self.memory_ops = standard_memory()
        self.permutations = permutation_and_mask()

    def _scalar_value(self):
        if self.random.random() < 0.4:
            return self.random.choice(SPECIAL_SCALARS)
        return self.random.getrandbits(32)

    def _emit(self, word, line, opa=0, opb=0, result=False, label=None):
        response = self.model.step(word, opa, opb)
        if response.trap:
            return False
        if result:
            self.program.add_result(line)
            self.expected_results.append(response.data)
        else:
            self.program.add(line)
        self.lines.append(line)
        self.words.append(word)
        self.accepted[label or line.split()[0]] += 1
        return True

    def _register(self):
        lmul8 = self.model.lmul8 if not self.model.vill else 8
        align = self.random.choice([max(1, lmul8 // 8), min(8, max(1, lmul8 // 4))])
        return self.random.randrange(0, 32, align)

    def vset(self):
        sew, lmul, ta, ma = self.random.choice(self.vtypes)
        value = asm.vtype(sew, lmul, ta, ma)
        if self.random.random() < 0.1:
            line = f"vsetvli x0, x0, {asm.vtype_text(value)}"
            self._emit(asm.vsetvli(0, 0, value), line, label="vsetvli")
            return
        if self.random.random() < 0.25:
            rs1, avl = 0, 0
        else:
            rs1 = self.random.choice(AVL_REGS)
            avl = self.scalars[rs1]
        line = f"vsetvli x{qemu.SCRATCH}, x{rs1}, {asm.vtype_text(value)}"
        self._emit(asm.vsetvli(qemu.SCRATCH, rs1, value), line, opa=avl, result=True, label="vsetvli")

    def csr(self):
        choice = self.random.randrange(4)
        if choice == 3:
            start = self.random.choice([1, 2, 5, 17, 31])
            self._emit(asm.csr("csrrwi", 0, isa.CSR_VSTART, start), f"csrrwi x0, vstart, {start}", label="vstart")
        elif choice == 0:
            mode = self.random.randrange(4)
            self._emit(asm.csr("csrrwi", 0, isa.CSR_VXRM, mode), f"csrrwi x0, vxrm, {mode}", label="csrrwi")
        elif choice == 1:
            word = asm.csr("csrrs", qemu.SCRATCH, isa.CSR_VXSAT, 0)
            self._emit(word, f"csrrs x{qemu.SCRATCH}, vxsat, x0", result=True, label="csrrs")
        else:
            word = asm.csr("csrrwi", qemu.SCRATCH, isa.CSR_VXSAT, 0)
            self._emit(word, f"csrrwi x{qemu.SCRATCH}, vxsat, 0", result=True, label="csrrwi")

    def _mixed_widths(self, entry, operands, vm):
        """True when one register would be read at two element widths."""
        if self.model.vill:
            return False
        sew, lmul8 = self.model.sew, self.model.lmul8
        named = dict(zip(entry.syntax, operands))
        form = entry.form
        reads = []
        if "vs2" in named:
            eew, emul8 = sew, lmul8
            if form in ("narrow", "widen_w"):
                eew, emul8 = 2 * sew, 2 * lmul8
            elif form == "extend":
                factor = entry.extra["factor"]
                eew, emul8 = sew // factor, lmul8 // factor
            elif form in ("iota", "set_first", "cpop", "first", "mask_logic"):
                eew, emul8 = 1, 8
            reads.append((named["vs2"], eew, emul8))
        if "vs1" in named:
            eew, emul8 = sew, lmul8
            if form == "gather16":
                eew, emul8 = 16, 16 * lmul8 // sew
            elif form in ("compress", "mask_logic"):
                eew, emul8 = 1, 8
            elif form == "wreduce":
                eew, emul8 = 2 * sew, 8
            elif form == "reduce":
                emul8 = 8
            reads.append((named["vs1"], eew, emul8))
        if form == "widen_macc":
            reads.append((named["vd"], 2 * sew, 2 * lmul8))
        if vm == 0 or entry.vm == 0:
            reads.append((0, 1, 8))
        for first, (reg_a, eew_a, emul_a) in enumerate(reads):
            for reg_b, eew_b, emul_b in reads[first + 1 :]:
                count_a, count_b = max(1, emul_a // 8), max(1, emul_b // 8)
                if eew_a != eew_b and reg_a < reg_b + count_b and reg_b < reg_a + count_a:
                    return True
        return False

    def arithmetic_op(self, mnemonic=None):
        mnemonic = mnemonic or self.random.choice(self.arithmetic)
        entry = isa.BY_MNEMONIC[mnemonic]
        if entry.form == "mv_s_x" and (self.model.vta or self.model.vstart):
            # qemu leaves the tail of vmv.s.x undisturbed under ta and writes element 0 below vstart
            return False
        return self._operand_op(mnemonic, entry, {})

    def _operand_op(self, mnemonic, entry, fixed):
        """Draw operands until the instruction is legal, keeping the registers given in fixed by operand name."""
        for _ in range(40):
            operands = []
            opa = 0
            for name in entry.syntax:
                if name in fixed:
                    operands.append(fixed[name])
                elif name in ("vd", "vs1", "vs2"):
                    operands.append(self._register())
                elif name == "rs1":
                    reg = self.random.choice(OPERAND_REGS)
                    operands.append(reg)
                    opa = self.scalars[reg]
                elif name == "rd":
                    operands.append(qemu.SCRATCH)
                else:
                    operands.append(self.random.randrange(32))
            vm = 0 if entry.vm is None and self.random.random() < 0.4 else 1
            if self._mixed_widths(entry, operands, vm):
                continue
            word = asm.encode(mnemonic, *operands, vm=vm)
            line = asm.text(mnemonic, *operands, vm=vm)
            if self._emit(word, line, opa=opa, result="rd" in entry.syntax, label=mnemonic):
                return True
        return False

    def memory_op(self, mnemonic=None):
        mnemonic = mnemonic or self.random.choice(self.memory_ops)
        store, eew, mop, lumop, nf, kind = asm.MEMORY[mnemonic]
        if kind == "indexed" and (self.model.vill or eew != self.model.sew):
            return False
        for _ in range(40):
            vd = self._register()
            base = self.random.choice(BASE_REGS)
            second = None
            opb = 0
            if kind == "strided":
                second = self.random.choice(STRIDE_REGS)
                opb = self.scalars[second]
            elif kind == "indexed":
                second = self._register()
            vm = 0 if kind not in ("whole", "mask") and self.random.random() < 0.4 else 1
            if vm == 0 and 0 in ((vd, second) if store else (second,)):
                continue
            word = asm.mem(mnemonic, vd, base, second, vm=vm)
            if kind == "indexed":
                trial = copy.deepcopy(self.model)
                if trial.step(word, self.scalars[base], opb).cause == isa.CAUSE_ILLEGAL:
                    continue
                # keep offsets inside the buffer
                clamp = asm.vand_vx(second, second, INDEX_MASK_REG)
                if self.model.step(clamp, INDEX_MASK).trap:
                    continue
                self.program.add(asm.text("vand.vx", second, second, INDEX_MASK_REG))
                self.lines.append(asm.text("vand.vx", second, second, INDEX_MASK_REG))
                self.words.append(clamp)
            line = asm.mem_text(mnemonic, vd, base, second, vm=vm)
            if self._emit(word, line, opa=self.scalars[base], opb=opb, label=mnemonic):
                return True
        return False

    def chained_permutation(self):
        """A producer (vadd.vv or a unit-stride load) and a permutation or mask instruction that reads its destination."""
        if self.model.vill:
            return False
        produced = self._register()
        if self.random.random() < 0.5:
            operands = (produced, self._register(), self._register())
            if not self._emit(asm.encode("vadd.vv", *operands), asm.text("vadd.vv", *operands), label="vadd.vv"):
                return False
        else:
            base = self.random.choice(BASE_REGS)
            mnemonic = f"vle{self.model.sew}.v"
            word = asm.mem(mnemonic, produced, base)
            if not self._emit(word, asm.mem_text(mnemonic, produced, base), opa=self.scalars[base], label=mnemonic):
                return False
        mnemonic = self.random.choice(self.permutations)
        entry = isa.BY_MNEMONIC[mnemonic]
        if entry.form == "mv_s_x" and (self.model.vta or self.model.vstart):
            return False
        source = "vs2" if "vs2" in entry.syntax else "vd"
        return self._operand_op(mnemonic, entry, {source: produced})

    def generate(self, count, memory_share=0.2, permutation_share=0.0):
        self.vset()
        while len(self.words) < count:
            roll = self.random.random()
            if roll < 0.1 or self.model.vill:
                self.vset()
            elif roll < 0.14:
                self.csr()
            elif roll < 0.14 + memory_share:
                self.memory_op()
            elif roll < 0.14 + memory_share + permutation_share:
                self.chained_permutation()
            else:
                self.arithmetic_op()
        return self.program
