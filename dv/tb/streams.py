import random

from cover_streams import CORNER_REGISTERS, CORNER_FIRST, CORNER_SECOND, LMUL_VALUES, LMULS_FOR_SEW, SCALAR_REGISTERS, AluCover, ChainWriter
from program import BUILD, CASES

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


def random_steps(writer, length, period, steps, lmuls=tuple(LMULS)):
    """Emit length steps, each the first of (bound, step) whose bound is above one roll, with a vsetvli every period steps."""
    for index in range(length):
        if index % period == 0:
            writer.vsetvli(lmuls)
        roll = writer.random.random()
        next(step for bound, step in steps if roll < bound)()


def memory_stream(seed, length=50):
    writer = StreamWriter(seed, f"memory_{seed:08x}")
    writer.scalars()
    random_steps(writer, length, 10, [(0.5, writer.memory), (1, writer.alu)])
    return writer.write()


def guarded_memory(writer, *followers):
    """A load or store that may reach the guard page, then followers, then the write that closes the page again."""
    writer.memory(guard=True)
    for follower in followers:
        follower()
    writer.emit("csrw SCP_CSR_SCPRPERM(2), x0")


def trap_stream(seed, length=40):
    """Loads and stores that may reach the guard page, which the handler opens before resuming."""
    writer = StreamWriter(seed, f"trap_{seed:08x}")
    writer.scalars()
    steps = [(0.15, lambda: guarded_memory(writer)), (0.45, writer.memory), (1, writer.alu)]
    random_steps(writer, length, 10, steps)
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


LMUL_TEXT = {0.125: "mf8", 0.25: "mf4", 0.5: "mf2", 1: "m1", 2: "m2", 4: "m4", 8: "m8"}


class FormsStreamWriter(PermStreamWriter):
    """Adds strided and indexed segments, fault-only-first loads, index widths other than SEW and
    unordered indexed stores to the forms of the memory streams.

    Indices of another width are made under a vsetvli x0, x0 of the same SEW/LMUL ratio, which keeps
    vl. Unordered stores take offsets from vid.v, because two of them to one address may land in either
    order.
    """

    KINDS = ("base", "strided_segment", "indexed_segment", "indexed_width", "unordered_store", "fault_first")

    def vsetvli(self, lmuls=tuple(LMULS)):
        super().vsetvli(lmuls)
        self.vtype_text = self.lines[-1].split("t1, ", 1)[1]

    def memory_form(self):
        rng = self.random
        kind = rng.choice(self.KINDS)
        if kind == "base":
            return super().memory_form()
        sew, lmul = self.sew, self.lmul
        size = sew // 8
        single = max(1, lmul)
        suffix = ", v0.t" if rng.random() < 0.25 else ""
        store = kind == "unordered_store" or (kind != "fault_first" and rng.random() < 0.4)
        segmented = kind in ("strided_segment", "indexed_segment") or (kind == "fault_first" and rng.random() < 0.5)
        nf = rng.randint(2, max(2, min(8, int(8 // single)))) if segmented else 1
        if nf * single > 8 or nf * self.vl > 160 or (kind == "unordered_store" and self.vl > 128):
            return self.memory()
        while True:
            vd = self.register(single)
            if vd + nf * single <= 32:
                break
        fields = f"seg{nf}" if nf > 1 else ""

        if kind == "strided_segment":
            stride = rng.choice([nf * size, -nf * size, (nf + 1) * size] + ([] if store else [0]))
            self.emit("li t2, 4096")
            self.emit("add t2, s1, t2")
            self.emit(f"li t4, {stride}")
            self.emit(f"{'vssseg' if store else 'vlsseg'}{nf}e{sew}.v v{vd}, (t2), t4{suffix}")
            return
        if kind == "fault_first":
            self.emit(f"li t2, {rng.randrange(0, 2048, size)}")
            self.emit("add t2, s1, t2")
            mnemonic = f"vlseg{nf}e{sew}ff.v" if nf > 1 else f"vle{sew}ff.v"
            self.emit(f"{mnemonic} v{vd}, (t2){suffix}")
            return

        # index width and its register group, apart from the data
        index_eew = sew if kind == "unordered_store" else rng.choice([8, 16, 32])
        index_lmul = index_eew / sew * lmul
        if index_lmul > 8 or index_lmul < 0.125:
            index_eew, index_lmul = sew, lmul
        index_width = max(1, index_lmul)
        index = self.register(index_width, avoid=[(vd, nf * single)])

        self.emit(f"vsetvli x0, x0, e{index_eew}, {LMUL_TEXT[index_lmul]}, ta, ma")
        if kind == "unordered_store":
            self.emit(f"vid.v v{index}")
            self.emit(f"vsll.vi v{index}, v{index}, {size.bit_length() - 1 + rng.randint(0, 1)}")
        else:
            self.emit(f"li t4, {min(2047, (1 << index_eew) - 1) & ~(size - 1)}")
            self.emit(f"vand.vx v{index}, v{self.register(index_width)}, t4")
        self.emit(f"vsetvli x0, x0, {self.vtype_text}")
        self.emit("mv t2, s1")
        if kind == "unordered_store":
            mnemonic = "vsuxei"
        elif store:
            mnemonic = f"vsox{fields}ei"
        else:
            mnemonic = f"vl{rng.choice('uo')}x{fields}ei"
        self.emit(f"{mnemonic}{index_eew}.v v{vd}, (t2), v{index}{suffix}")


PERM_STREAM_SEEDS = [0x9E45_0001, 0x9E45_0002]
MASK_STREAM_SEEDS = [0x3A55_0001, 0x3A55_0002]
FORMS_STREAM_SEEDS = [0x3E35_0001, 0x3E35_0002]
PERM_TRAP_SEEDS = [0x7A95_0001]


def perm_stream(seed, length=50, forms=PERM_FORMS + MASK_FORMS):
    writer = PermStreamWriter(seed, f"perm_{seed:08x}", forms)
    writer.scalars()
    steps = [(0.45, lambda: writer.permutation(writer.producer())), (0.7, writer.permutation), (1, writer.alu)]
    random_steps(writer, length, 10, steps)
    return writer.write()


def memory_forms_stream(seed, length=40):
    writer = PermStreamWriter(seed, f"memory_forms_{seed:08x}")
    writer.scalars()
    random_steps(writer, length, 8, [(0.5, writer.memory_form), (0.65, writer.memory), (1, writer.alu)])
    return writer.write()


FORMS_FULL_STREAM_SEEDS = [0x3E36_0001, 0x3E36_0002, 0x3E36_0003]


def memory_forms_full_stream(seed, length=40):
    writer = FormsStreamWriter(seed, f"memory_forms_full_{seed:08x}")
    writer.scalars()
    random_steps(writer, length, 8, [(0.55, writer.memory_form), (0.65, writer.memory), (1, writer.alu)])
    return writer.write()


def perm_trap_stream(seed, length=36):
    """Guard-page loads with permutations behind them, so a trap meets reductions in flight."""
    writer = PermStreamWriter(seed, f"perm_trap_{seed:08x}")
    writer.scalars()
    steps = [
        (0.25, lambda: guarded_memory(writer, writer.permutation, writer.permutation)),
        (0.6, lambda: writer.permutation(writer.producer())),
        (1, writer.alu),
    ]
    random_steps(writer, length, 8, steps, ("m1", "m2", "m4"))
    return writer.write(handler=True)


def mask_stream(seed, length=50):
    return perm_stream(seed, length, MASK_FORMS)

CHAIN_HEAD_SEEDS = [0xC4A1_0101, 0xC4A1_0102]


class HeadLoadChainWriter(ChainWriter):
    """Producer and consumer pairs behind a load at the head of the window."""

    def head_case(self, lmul, between):
        rng = self.random
        number = len(self.cases)
        name = f"alu m{lmul} behind load{' between' if between else ''}"
        sew = self.open_case(name, lmul)
        head = self.group(lmul)
        self.emit(f"vle{sew}.v v{head}, (s0)")
        busy = [(head, lmul)]
        producer = self.group(lmul, avoid=busy)
        busy.append((producer, lmul))
        self.label(f"chain_{number}_producer")
        self.alu_op(producer, self.group(lmul, avoid=[(head, lmul)]), self.group(lmul, avoid=[(head, lmul)]))
        if between:
            independent = self.group(lmul, avoid=busy)
            clear = [(head, lmul), (producer, lmul)]
            self.alu_op(independent, self.group(lmul, avoid=clear), self.group(lmul, avoid=clear))
            busy.append((independent, lmul))
        consumer = self.group(lmul)
        other = self.group(lmul, avoid=busy) if lmul < 8 else producer
        self.label(f"chain_{number}_consumer")
        self.alu_op(consumer, producer, other, single_source=rng.random() >= 0.8)
        self.cases.append([(name, f"chain_{number}_producer", f"chain_{number}_consumer")])


def chain_head_stream(seed):
    writer = HeadLoadChainWriter(seed)
    writer.name = f"chain_head_{seed:08x}"
    writer.emit(f"li s2, {writer.random.getrandbits(32)}")
    for lmul in (1, 2, 4, 8):
        for between in (False, True):
            writer.head_case(lmul, between)
    return writer.write(), [pair for pairs in writer.cases for pair in pairs]


MAC_COVER_SEEDS = {8: 0x3AC0_0008, 16: 0x3AC0_0016, 32: 0x3AC0_0032}
MAC_STREAM_SEEDS = [0x3AC0_0101, 0x3AC0_0102]
DOT_STREAM_SEEDS = [0xD070_0001, 0xD070_0002]
RQ_STREAM_SEEDS = [0x5C00_0001, 0x5C00_0002]


def mac_entries(sew):
    """Every standard multiply encoding that is legal at some LMUL for this SEW."""
    entries = []
    for entry in isa.ENTRIES:
        if entry.group != isa.GROUP_MAC or entry.opcode != isa.OPCODE_OPV:
            continue
        if entry.form in ("widen", "widen_macc") and sew == 32:
            continue
        entries.append(entry)
    return entries


def mac_fits(entry, sew, lmul):
    return lmul <= 4 if entry.form in ("widen", "widen_macc") else True


class MacCover(AluCover):
    def __init__(self, seed, sew):
        super().__init__(seed, sew)
        self.name = f"mac_cover_e{sew}_{seed:08x}"

    def try_instruction(self, entry):
        if entry.form != "widen_macc":
            return super().try_instruction(entry)
        rng = self.random
        single = max(1, self.lmul)
        wide = max(1, 2 * self.lmul)
        destinations = set(range(1, 32)) - CORNER_REGISTERS
        masked = rng.random() < 0.35
        if self.lmul <= 4 and rng.random() < 0.5:
            sources = [CORNER_FIRST, CORNER_SECOND]
        else:
            sources = [self.group(single, corners=True), self.group(single, corners=True)]
        vd = self.group(wide, avoid=[(s, single) for s in sources], pool=destinations)
        operands = []
        for name in entry.syntax:
            if name == "vd":
                operands.append(vd)
            elif name == "vs2":
                operands.append(sources[0])
            elif name == "vs1":
                operands.append(sources[1])
            elif name == "rs1":
                operands.append(rng.choice(SCALAR_REGISTERS))
        if rng.random() < 0.2:
            self.mid_group_vstart()
        self.emit(asm.text(entry.mnemonic, *operands, vm=0 if masked else 1))


def mac_cover_stream(sew, seed, passes=2, per_segment=6):
    """Every standard multiply instruction legal at this SEW, over rotating LMUL, policies and vxrm."""
    writer = MacCover(seed, sew)
    writer.prologue()
    pending = []
    for _ in range(passes):
        batch = mac_entries(sew)
        writer.random.shuffle(batch)
        pending += batch
    lmuls = [lmul for lmul in LMULS_FOR_SEW[sew] if LMUL_VALUES[lmul] >= 1]
    index = 0
    while pending:
        lmul = lmuls[index % len(lmuls)]
        chosen = [entry for entry in pending if mac_fits(entry, sew, LMUL_VALUES[lmul])][:per_segment]
        for entry in chosen:
            pending.remove(entry)
        writer.segment(index, chosen, lmul)
        index += 1
    return writer.write(), writer.results


def mac_stream(seed, length=60):
    """ALU and standard multiply instructions in random order, so that the two units chain on each other."""
    writer = StreamWriter(seed, f"mac_{seed:08x}")
    writer.scalars()
    multiply = [entry for entry in isa.ENTRIES if entry.group == isa.GROUP_MAC and entry.opcode == isa.OPCODE_OPV]
    for index in range(length):
        if index % 12 == 0:
            writer.vsetvli()
        if writer.random.random() < 0.5:
            writer.alu()
            continue
        rng = writer.random
        entry = rng.choice([e for e in multiply if writer.sew < 32 and writer.lmul <= 2 or e.form == "arith"])
        single = max(1, writer.lmul)
        wide = max(1, 2 * writer.lmul)
        if entry.form == "arith":
            vd, sources = writer.register(single), [writer.register(single), writer.register(single)]
        else:
            sources = [writer.register(single), writer.register(single)]
            vd = writer.register(wide, avoid=[(s, single) for s in sources])
        operands = {"vd": vd, "vs2": sources[0], "vs1": sources[1], "rs1": rng.choice(SCALAR_SOURCES)}
        masked = rng.random() < 0.3
        writer.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))
    return writer.write()


def dot_stream(seed, length=50, requantize=False):
    """Dot products at e32 mixed with ALU instructions that feed and read the accumulators, and with
    requantize a scp.vrq of the accumulators now and then."""
    writer = StreamWriter(seed, f"{'rq' if requantize else 'dot'}_{seed:08x}")
    writer.scalars()
    rng = writer.random
    dots = [entry for entry in isa.ENTRIES if entry.form == "qdot"]
    for index in range(length):
        if index % 10 == 0:
            lmul = rng.choice(["m1", "m2", "m4", "m8"])
            vlmax = 32 * LMUL_VALUES[lmul]
            avl = rng.choice([vlmax, vlmax, rng.randint(1, vlmax)])
            writer.lmul, writer.sew = LMUL_VALUES[lmul], 32
            writer.emit(f"li t1, {avl}")
            writer.emit(f"vsetvli t0, t1, e32, {lmul}, {rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}")
            writer.emit(f"csrwi vxrm, {rng.randrange(4)}")
        roll = rng.random()
        if roll < 0.4:
            writer.alu()
        elif requantize and roll < 0.6:
            writer.emit(requantize_text(rng, int(writer.lmul)))
        else:
            entry = rng.choice(dots)
            single = max(1, int(writer.lmul))
            operands = {"vd": writer.register(single), "vs2": writer.register(single), "vs1": writer.register(single)}
            operands["rs1"] = rng.choice(SCALAR_SOURCES)
            masked = rng.random() < 0.3
            writer.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))
    return writer.write()


def requantize_text(rng, lmul):
    """A legal scp.vrq at this LMUL: vs1 and its shift group clear of vd, vd meeting vs2 only at its lowest register."""
    outputs = max(1, lmul // 4)
    while True:
        vs2 = rng.randrange(0, 32, lmul)
        vs1 = rng.randrange(0, 32 - lmul, lmul)
        vd = rng.randrange(0, 32, outputs)
        masked = rng.random() < 0.3
        destination = set(range(vd, vd + outputs))
        if destination & set(range(vs1, vs1 + 2 * lmul)) or (masked and vd == 0):
            continue
        if destination & set(range(vs2 + 1, vs2 + lmul)):
            continue
        return f".word {asm.vrq(vd, vs2, vs1, rng.choice(SCALAR_SOURCES), vm=0 if masked else 1):#010x}"


CONV_PIXELS = 8
CONV_CHANNELS = 64
CONV_OUTPUTS = 128

# the pipelined loop alternates two accumulator groups and requantizes each in place
CONV_ACCUMULATORS = (8, 12)

# seed, signed activations and output headroom of each layer
CONV_LAYERS = {"accuracy": (0x0A11_0001, True, False), "throughput": (0x7C0F_0001, False, True)}

# layer, dot product and schedule of each loop file
CONV_PROGRAMS = {
    "rq_accuracy": ("accuracy", "vqdot", False),
    "conv_loop": ("throughput", "vqdotus", False),
    "conv_loop_pipelined": ("throughput", "vqdotus", True),
}

# The include holds the loop steps and, after them, the data of the layer that both convolution loops
# run. The steps are written by hand and only the data below the mark is generated.
CONV_INCLUDE = "conv.h"
CONV_SHARED_LAYER = "throughput"
CONV_LAYER_MARK = f"// data of the {CONV_SHARED_LAYER} layer, written by dv/tb/streams.py"
CONV_FUNCT6 = {"vqdot": "SCP_FUNCT6_VQDOT", "vqdotus": "SCP_FUNCT6_VQDOTUS"}


class ConvInputs:
    """Random int8 inputs and per-channel scales of one QLinearMatMul, and the Q31 form of its scales."""

    def __init__(self, seed, signed_activations, headroom=False):
        import numpy as np

        rng = np.random.default_rng(seed)
        low = -128 if signed_activations else 0
        self.activations = rng.integers(low, low + 256, (CONV_PIXELS, CONV_CHANNELS)).astype(np.int8 if signed_activations else np.uint8)
        self.weights = rng.integers(-128, 128, (CONV_CHANNELS, CONV_OUTPUTS)).astype(np.int8)
        self.a_scale = np.float32(0.02)
        self.b_scale = rng.uniform(0.005, 0.02, CONV_OUTPUTS).astype(np.float32)
        self.y_scale = np.float32(0.2)
        if headroom:
            # no output may saturate, so that the loop also runs with both trap enables set
            real = (self.activations.astype(np.int64) @ self.weights.astype(np.int64)) * self.a_scale * self.b_scale
            self.y_scale = np.float32(np.abs(real).max() / 100)
        self.y_zero_point = -3
        self.multipliers, self.shifts = zip(*(quantized_multiplier(self.a_scale * scale / self.y_scale) for scale in self.b_scale))


def quantized_multiplier(scale):
    """A Q31 multiplier in [2^30, 2^31) and a right shift with scale = multiplier x 2^-31 x 2^-shift."""
    import math

    fraction, exponent = math.frexp(float(scale))
    multiplier = round(fraction * (1 << 31))
    if multiplier == 1 << 31:
        multiplier, exponent = 1 << 30, exponent + 1
    return multiplier, -exponent


def conv_source(layer, dot, pipelined):
    """A 1x1 convolution loop file over CONV_PIXELS pixels, and the inputs of its layer.

    The pipelined loop issues the requantize and store of each pixel inside the next pixel. Its pointer
    increment goes with the activation block of the next half pixel rather than behind the store,
    because a scalar instruction waits for the response of every older instruction.
    """
    inputs = ConvInputs(*CONV_LAYERS[layer])
    text = [f"#define CONV_DOT_FUNCT6 {CONV_FUNCT6[dot]}", f'#include "{CONV_INCLUDE}"', ""]
    text += ["  .text", "  .globl _start", "_start:", f"  conv_setup {inputs.y_zero_point}", "", "loop_start:", "  conv_prefetch"]
    for pixel in range(CONV_PIXELS):
        words = [int.from_bytes(inputs.activations[pixel, 4 * quad : 4 * quad + 4].tobytes(), "little") for quad in range(CONV_CHANNELS // 4)]
        low, high = (", ".join(f"{word:#010x}" for word in half) for half in (words[:8], words[8:]))
        last = ", last=1" if pixel == CONV_PIXELS - 1 else ""
        text += ["", f"  // pixel {pixel}"]
        if not pipelined:
            text += [f"  conv_low 8, {low}", f"  conv_high 8, {high}{last}", "  conv_requantize 12, 8", f"  addi s7, s7, {CONV_OUTPUTS}"]
            continue
        accumulator = CONV_ACCUMULATORS[pixel % 2]
        if pixel == 0:
            text += [f"  conv_low {accumulator}, {low}"]
        else:
            text += [f"  conv_low {accumulator}, {low}, finished={CONV_ACCUMULATORS[(pixel - 1) % 2]}", f"  addi s7, s7, {CONV_OUTPUTS}"]
        text.append(f"  conv_high {accumulator}, {high}{last}")
    if pipelined:
        accumulator = CONV_ACCUMULATORS[(CONV_PIXELS - 1) % 2]
        text += ["", "  // last pixel", f"  conv_requantize {accumulator}, {accumulator}"]
    text += ["loop_end:", "  csrr a0, vxsat", "  dump_and_exit", ""]
    text += [f"  conv_{CONV_SHARED_LAYER}_layer"] if layer == CONV_SHARED_LAYER else conv_data(inputs)
    text += ["  conv_outputs", "  case_data", ""]
    return "\n".join(text), inputs


def conv_include():
    """The text of the include, with the data of the shared layer after its loop steps."""
    steps = (CASES / CONV_INCLUDE).read_text().split(CONV_LAYER_MARK)[0]
    inputs = ConvInputs(*CONV_LAYERS[CONV_SHARED_LAYER])
    text = [steps + CONV_LAYER_MARK, f".macro conv_{CONV_SHARED_LAYER}_layer"] + conv_data(inputs) + [".endm", "", "#endif", ""]
    return "\n".join(text)


def conv_data(inputs):
    quads = CONV_CHANNELS // 4

    # each weight quad is 4 bytes per output channel, channel-major within the quad
    layout = inputs.weights.reshape(quads, 4, CONV_OUTPUTS).transpose(0, 2, 1).reshape(-1)
    text = ["  .data", "  .balign 64", "weights:"] + byte_lines(layout.tobytes())
    text += ["multipliers:"] + word_lines([f"{value:#010x}" for value in inputs.multipliers], 8)
    text += ["shifts:"] + word_lines([str(value) for value in inputs.shifts], 16)
    return text


def byte_lines(data, per_line=16):
    return [f"  .byte {', '.join(f'{b:#04x}' for b in data[i : i + per_line])}" for i in range(0, len(data), per_line)]


def word_lines(words, per_line):
    return [f"  .word {', '.join(words[i : i + per_line])}" for i in range(0, len(words), per_line)]


if __name__ == "__main__":
    (CASES / CONV_INCLUDE).write_text(conv_include())
    for name, arguments in CONV_PROGRAMS.items():
        (CASES / f"{name}.S").write_text(conv_source(*arguments)[0])
