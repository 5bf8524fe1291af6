import random

from program import BUILD

from scpmodel import asm, isa

LMULS = {"mf2": 0.5, "m1": 1, "m2": 2, "m4": 4}
SCALAR_SOURCES = [5, 6, 7, 28, 29]
FORMS = ("arith", "compare", "merge", "carry", "mcarry", "narrow", "widen", "widen_w", "extend")
SLOW = ("vdiv", "vrem")


class StreamWriter:
    def __init__(self, seed, name):
        self.random = random.Random(seed)
        self.name = name
        self.lines = []
        self.lmul = 1
        self.sew = 32
        by_form = {}
        for entry in isa.ENTRIES:
            if entry.group == isa.GROUP_ALU and entry.form in FORMS:
                by_form.setdefault(entry.form, []).append(entry)
        self.entries = by_form

    def emit(self, line):
        self.lines.append(f"  {line}")

    def scalars(self):
        for register in SCALAR_SOURCES:
            self.emit(f"li x{register}, {self.random.randint(-(1 << 31), (1 << 31) - 1)}")

    def vsetvli(self, lmuls=tuple(LMULS)):
        rng = self.random
        while True:
            lmul = rng.choice(lmuls)
            sew = rng.choice([8, 16, 32])
            if LMULS[lmul] * 32 >= sew:
                break
        self.lmul, self.sew = LMULS[lmul], sew
        vlmax = int(1024 * self.lmul // sew)
        avl = rng.choice([vlmax, vlmax, rng.randint(1, vlmax), rng.randint(vlmax, 2 * vlmax), 0])
        self.emit(f"li t1, {avl}")
        policy = f"{rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}"
        self.emit(f"vsetvli t0, t1, e{sew}, {lmul}, {policy}")

    def register(self, width=1, avoid=()):
        """A register group of width registers that overlaps none of the groups in avoid."""
        step = max(1, int(width))
        while True:
            base = self.random.randrange(0, 32, step)
            if base == 0 and width >= 1:
                continue
            span = set(range(base, base + step))
            if not any(span & set(range(other, other + max(1, int(size)))) for other, size in avoid):
                return base

    def alu(self):
        rng = self.random
        lmul, sew = self.lmul, self.sew
        forms = ["arith"] * 6 + ["compare", "merge", "carry", "mcarry"]
        if sew < 32 and lmul <= 2:
            forms += ["narrow", "widen", "widen_w"] * 2
        if sew >= 16 and lmul >= 1:
            forms += ["extend"]
        form = rng.choice(forms)
        candidates = [e for e in self.entries[form] if not e.mnemonic.startswith(SLOW) or rng.random() < 0.1]
        if form == "extend":
            factor = sew // 8 if rng.random() < 0.5 else 2
            candidates = [e for e in candidates if e.mnemonic.endswith(f"vf{factor}") and sew // factor >= 8 and lmul / factor >= 0.125]
            if not candidates:
                return self.alu()
        entry = rng.choice(candidates)
        masked = entry.vm is None and rng.random() < 0.3
        single = max(1, lmul)
        wide = max(1, 2 * lmul)
        operands = []
        if form in ("arith", "merge", "carry"):
            vd = self.register(single)
            sources = [self.register(single), self.register(single)]
        elif form in ("compare", "mcarry"):
            sources = [self.register(single), self.register(single)]
            vd = self.register(1, avoid=[(s, single) for s in sources]) if lmul > 1 else self.register(1)
        elif form == "narrow":
            vs2 = self.register(wide)
            vd = self.register(single, avoid=[(vs2, wide)])
            sources = [vs2, self.register(single, avoid=[(vs2, wide)])]
        elif form == "widen":
            sources = [self.register(single), self.register(single)]
            vd = self.register(wide, avoid=[(s, single) for s in sources])
        elif form == "widen_w":
            # a register may not supply sources of two widths
            vs2 = self.register(wide)
            vs1 = self.register(single, avoid=[(vs2, wide)])
            vd = self.register(wide, avoid=[(vs1, single)])
            sources = [vs2, vs1]
        else:
            factor = int(entry.mnemonic[-1])
            narrow = max(1, int(lmul / factor))
            source = self.register(narrow)
            vd = self.register(single, avoid=[(source, narrow)])
            sources = [source]
        for name in entry.syntax:
            if name == "vd":
                operands.append(vd)
            elif name == "vs2":
                operands.append(sources[0])
            elif name == "vs1":
                operands.append(sources[-1])
            elif name == "rs1":
                operands.append(rng.choice(SCALAR_SOURCES))
            elif name == "imm":
                operands.append(rng.randint(0, 15) if entry.unsigned_imm else rng.randint(-16, 15))
        self.emit(asm.text(entry.mnemonic, *operands, vm=0 if masked else 1))

    def memory(self, guard=False):
        rng = self.random
        eew = rng.choice([8, 16, 32])
        emul = self.lmul * eew / self.sew
        if emul > 8 or emul < 0.125:
            return self.alu()
        group = max(1, int(emul))
        register = self.register(group)
        offset = rng.randrange(0, 2048, eew // 8)
        base = "s0" if guard else "s1"
        if guard:
            offset = -rng.randrange(0, 1024, eew // 8)
        self.emit(f"li t2, {offset}")
        self.emit(f"add t2, {base}, t2")
        store = rng.random() < 0.4
        masked = rng.random() < 0.25
        mnemonic = f"{'vse' if store else 'vle'}{eew}.v"
        self.emit(asm.mem_text(mnemonic, register, 7, vm=0 if masked else 1).replace("(x7)", "(t2)"))

    def source(self, handler):
        body = "\n".join(self.lines)
        text = f'#include "case.h"\n\n  .text\n  .globl _start\n_start:\n'
        if handler:
            text += "  install_handler\n"
        text += f"  init_vregs\n  la s1, buffer\n  la s0, guard\n{body}\n\n  dump_and_exit\n"
        if handler:
            text += "\nhandler:\n  log_trap\n  open_guard\n  mret\n"
        text += "\n  case_data\n"
        return text

    def write(self, handler=False):
        directory = BUILD / "streams"
        directory.mkdir(parents=True, exist_ok=True)
        path = directory / f"{self.name}.S"
        path.write_text(self.source(handler))
        return path


def alu_stream(seed, length=60):
    writer = StreamWriter(seed, f"alu_{seed:08x}")
    writer.scalars()
    for index in range(length):
        if index % 12 == 0:
            writer.vsetvli()
        writer.alu()
    return writer.write()


def memory_stream(seed, length=50):
    writer = StreamWriter(seed, f"memory_{seed:08x}")
    writer.scalars()
    for index in range(length):
        if index % 10 == 0:
            writer.vsetvli()
        if writer.random.random() < 0.5:
            writer.memory()
        else:
            writer.alu()
    return writer.write()


def trap_stream(seed, length=40):
    """Loads and stores that may reach the guard page, which the handler opens before resuming."""
    writer = StreamWriter(seed, f"trap_{seed:08x}")
    writer.scalars()
    for index in range(length):
        if index % 10 == 0:
            writer.vsetvli()
        roll = writer.random.random()
        if roll < 0.15:
            writer.memory(guard=True)
            writer.emit("csrw SCP_CSR_SCPRPERM(2), x0")
        elif roll < 0.45:
            writer.memory()
        else:
            writer.alu()
    return writer.write(handler=True)


PERM_FORMS = ("reduce", "wreduce", "slideup", "slidedown", "slide1up", "slide1down", "gather", "gather16", "compress", "mv_s_x")
MASK_FORMS = ("mask_logic", "cpop", "first", "set_first", "iota", "id")
CHAIN_PRODUCERS = ("vadd.vv", "vxor.vv", "vminu.vv", "vsub.vx", "vsll.vi")


class PermStreamWriter(StreamWriter):
    """Adds permutation, mask, strided, indexed and segment instructions to the random streams.

    A permutation often reads the destination of the instruction just ahead of it, so that it chains
    behind an ALU instruction or a load. vmv.s.x is kept to tu, where QEMU follows the specification.
    """

    def __init__(self, seed, name, forms=PERM_FORMS + MASK_FORMS):
        super().__init__(seed, name)
        self.tail_agnostic = True
        self.forms = forms
        self.perm = {}
        for entry in isa.ENTRIES:
            if entry.group in (isa.GROUP_PERM, isa.GROUP_MASK) and entry.form in forms:
                self.perm.setdefault(entry.form, []).append(entry)

    def vsetvli(self, lmuls=tuple(LMULS)):
        super().vsetvli(lmuls)
        self.tail_agnostic = self.lines[-1].split(",")[-2].strip() == "ta"
        avl = int(self.lines[-2].split(",")[-1])
        self.vl = min(avl, int(1024 * self.lmul // self.sew))

    def producer(self):
        """An ALU instruction or a load that writes a fresh group, whose number is returned."""
        rng = self.random
        single = max(1, self.lmul)
        vd = self.register(single)
        if rng.random() < 0.4:
            self.emit(f"li t2, {rng.randrange(0, 4096, 4)}")
            self.emit("add t2, s1, t2")
            self.emit(f"vle{self.sew}.v v{vd}, (t2)")
        else:
            mnemonic = rng.choice(CHAIN_PRODUCERS)
            first, second = self.register(single), self.register(single)
            if mnemonic.endswith(".vv"):
                self.emit(f"{mnemonic} v{vd}, v{first}, v{second}")
            elif mnemonic.endswith(".vx"):
                self.emit(f"{mnemonic} v{vd}, v{first}, x{rng.choice(SCALAR_SOURCES)}")
            else:
                self.emit(f"{mnemonic} v{vd}, v{first}, {rng.randint(0, 7)}")
        return vd

    def permutation(self, source=None):
        rng = self.random
        sew, lmul = self.sew, self.lmul
        single = max(1, lmul)
        forms = list(self.forms)
        if sew == 32 and "wreduce" in forms:
            forms.remove("wreduce")
        if (16 / sew * lmul > 8 or 16 / sew * lmul < 0.125) and "gather16" in forms:
            forms.remove("gather16")
        if self.tail_agnostic and "mv_s_x" in forms:
            forms.remove("mv_s_x")
        form = rng.choice(forms)
        entry = rng.choice(self.perm[form])
        masked = entry.vm is None and rng.random() < 0.3
        suffix = ", v0.t" if masked else ""
        data = source if source is not None else self.register(single)
        if form in ("reduce", "wreduce"):
            scalar = self.register(1, avoid=[(data, single)])
            vd = self.register(1, avoid=[(data, single)] if form == "wreduce" else [])
            self.emit(f"{entry.mnemonic} v{vd}, v{data}, v{scalar}{suffix}")
        elif form in ("slideup", "slidedown", "slide1up", "slide1down"):
            vd = self.register(single, avoid=[(data, single)])
            if entry.mnemonic.endswith(".vi"):
                self.emit(f"{entry.mnemonic} v{vd}, v{data}, {rng.randint(0, 31)}{suffix}")
            else:
                self.emit(f"{entry.mnemonic} v{vd}, v{data}, x{rng.choice(SCALAR_SOURCES)}{suffix}")
        elif form in ("gather", "gather16"):
            vd = self.register(single, avoid=[(data, single)])
            if entry.mnemonic.endswith(".vv"):
                index_width = max(1, int(16 / sew * lmul)) if form == "gather16" else single
                index = self.register(index_width, avoid=[(data, single), (vd, single)])
                self.emit(f"{entry.mnemonic} v{vd}, v{data}, v{index}{suffix}")
            elif entry.mnemonic.endswith(".vi"):
                self.emit(f"{entry.mnemonic} v{vd}, v{data}, {rng.randint(0, 31)}{suffix}")
            else:
                self.emit(f"{entry.mnemonic} v{vd}, v{data}, x{rng.choice(SCALAR_SOURCES)}{suffix}")
        elif form == "compress":
            selector = self.register(1, avoid=[(data, single)])
            vd = self.register(single, avoid=[(data, single), (selector, 1)])
            self.emit(f"vcompress.vm v{vd}, v{data}, v{selector}")
        elif form == "mv_s_x":
            self.emit(f"vmv.s.x v{self.register(1)}, x{rng.choice(SCALAR_SOURCES)}")
        elif form == "mask_logic":
            self.emit(f"{entry.mnemonic} v{self.register(1)}, v{data}, v{self.register(1)}")
        elif form in ("cpop", "first"):
            self.emit(f"{entry.mnemonic} t3, v{data}{suffix}")
        elif form == "set_first":
            self.emit(f"{entry.mnemonic} v{self.register(1, avoid=[(data, 1)])}, v{data}{suffix}")
        elif form == "iota":
            self.emit(f"viota.m v{self.register(single, avoid=[(data, 1)])}, v{data}{suffix}")
        else:
            self.emit(f"vid.v v{self.register(single)}{suffix}")

    def memory_form(self):
        """A strided, indexed or segment access inside the 8 KB buffer."""
        rng = self.random
        sew, lmul = self.sew, self.lmul
        size = sew // 8
        single = max(1, lmul)
        masked = rng.random() < 0.25
        suffix = ", v0.t" if masked else ""
        store = rng.random() < 0.4
        kind = rng.choice(["strided", "indexed", "segment"])
        nf = rng.randint(2, max(2, min(8, int(8 // single)))) if kind == "segment" else 1

        # these forms move one element per cycle, so long ones give way to a unit-stride access
        if nf * single > 8 or nf * self.vl > 160:
            return self.memory()
        while True:
            vd = self.register(single)
            if vd + nf * single <= 32:
                break
        if kind == "strided":
            stride = rng.choice([0, size, -size, 3 * size, 16 + size])
            self.emit(f"li t2, {4096}")
            self.emit("add t2, s1, t2")
            self.emit(f"li t4, {stride}")
            self.emit(f"{'vsse' if store else 'vlse'}{sew}.v v{vd}, (t2), t4{suffix}")
            return
        if kind == "segment":
            self.emit(f"li t2, {rng.randrange(0, 2048, size)}")
            self.emit("add t2, s1, t2")
            self.emit(f"{'vsseg' if store else 'vlseg'}{nf}e{sew}.v v{vd}, (t2){suffix}")
            return

        # offsets made by an ALU instruction right ahead of the access
        index = self.register(single, avoid=[(vd, single)])
        self.emit(f"li t4, {min(2047, (1 << sew) - 1) & ~(size - 1)}")
        self.emit(f"vand.vx v{index}, v{self.register(single)}, t4")
        self.emit("mv t2, s1")
        mnemonic = rng.choice(["vsoxei"]) if store else rng.choice(["vluxei", "vloxei"])
        self.emit(f"{mnemonic}{sew}.v v{vd}, (t2), v{index}{suffix}")


PERM_STREAM_SEEDS = [0x9E45_0001, 0x9E45_0002]
MASK_STREAM_SEEDS = [0x3A55_0001, 0x3A55_0002]
FORMS_STREAM_SEEDS = [0x3E35_0001, 0x3E35_0002]
PERM_TRAP_SEEDS = [0x7A95_0001]


def perm_stream(seed, length=50, forms=PERM_FORMS + MASK_FORMS):
    writer = PermStreamWriter(seed, f"perm_{seed:08x}", forms)
    writer.scalars()
    for index in range(length):
        if index % 10 == 0:
            writer.vsetvli()
        roll = writer.random.random()
        if roll < 0.45:
            writer.permutation(writer.producer())
        elif roll < 0.7:
            writer.permutation()
        else:
            writer.alu()
    return writer.write()


def memory_forms_stream(seed, length=40):
    writer = PermStreamWriter(seed, f"memory_forms_{seed:08x}")
    writer.scalars()
    for index in range(length):
        if index % 8 == 0:
            writer.vsetvli()
        roll = writer.random.random()
        if roll < 0.5:
            writer.memory_form()
        elif roll < 0.65:
            writer.memory()
        else:
            writer.alu()
    return writer.write()


def perm_trap_stream(seed, length=36):
    """Guard-page loads with permutations behind them, so a trap meets reductions in flight."""
    writer = PermStreamWriter(seed, f"perm_trap_{seed:08x}")
    writer.scalars()
    for index in range(length):
        if index % 8 == 0:
            writer.vsetvli(("m1", "m2", "m4"))
        roll = writer.random.random()
        if roll < 0.25:
            writer.memory(guard=True)
            writer.permutation()
            writer.permutation()
            writer.emit("csrw SCP_CSR_SCPRPERM(2), x0")
        elif roll < 0.6:
            writer.permutation(writer.producer())
        else:
            writer.alu()
    return writer.write(handler=True)


def mask_stream(seed, length=50):
    return perm_stream(seed, length, MASK_FORMS)
