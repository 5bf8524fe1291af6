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
