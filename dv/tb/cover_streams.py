import random

from program import BUILD

from scpmodel import asm, isa

LMUL_VALUES = {"mf4": 0.25, "mf2": 0.5, "m1": 1, "m2": 2, "m4": 4, "m8": 8}
LMULS_FOR_SEW = {
    8: ["mf4", "mf2", "m1", "m2", "m4", "m8"],
    16: ["mf2", "m1", "m2", "m4", "m8"],
    32: ["m1", "m2", "m4", "m8"],
}
SLOW = ("vdiv", "vrem")

ALU_COVER_SEEDS = {8: 0xA1C0_0008, 16: 0xA1C0_0016, 32: 0xA1C0_0032}
ALU_MIXED_SEEDS = [0xA1C0_0100, 0xA1C0_0101]
LSU_COVER_SEEDS = {"busy0": 0x15C0_0001, "busy40": 0x15C0_0002, "busy100": 0x15C0_0003}
CHAIN_SEEDS = [0xC4A1_0001, 0xC4A1_0002, 0xC4A1_0003]

# v16 to v19 hold first operands and v20 to v23 second operands, paired element by element
CORNER_FIRST = 16
CORNER_SECOND = 20
CORNER_REGISTERS = set(range(16, 24))

# scalar operands live in s2 to s6 so that vsetvli and the case macros leave them alone
SCALAR_REGISTERS = [18, 19, 20, 21, 22]
RESULT_POINTER = "s7"


def corner_pairs(sew):
    low, high = -(1 << (sew - 1)), (1 << (sew - 1)) - 1
    return [
        (low, -1), (low, 0), (5, 0), (0, 0), (low, low), (high, high), (high, 1), (low, 1),
        (-1, -1), (high, low), (low, high), (1, sew - 1), (low, sew - 1), (high, sew), (-1, sew + 1),
        (low, 2 * sew - 1), (-7, -1), (low, -2), (high, -1), (-1, 0), (low + 1, -1), (high - 1, 2),
        (1, 1), (-2, 3),
    ]


def corner_bytes(sew, rng):
    """Two 512-byte blocks, each pair of corner values at the same element index."""
    count = 512 * 8 // sew
    pairs = corner_pairs(sew)
    first, second = bytearray(), bytearray()
    width = sew // 8
    mask = (1 << sew) - 1
    for index in range(count):
        if index < len(pairs) * 2:
            a, b = pairs[index % len(pairs)]
        else:
            a, b = rng.getrandbits(sew), rng.choice([rng.getrandbits(sew), rng.randint(0, 2 * sew)])
        first += (a & mask).to_bytes(width, "little")
        second += (b & mask).to_bytes(width, "little")
    return bytes(first + second)


def scalar_corners(sew, rng):
    low = -(1 << (sew - 1))
    high = (1 << (sew - 1)) - 1
    values = [low, -1, sew - 1, sew + 3, 0, high, 2 * sew - 1, -(1 << 31), rng.getrandbits(32)]
    rng.shuffle(values)
    return values[: len(SCALAR_REGISTERS)]


def data_lines(label, data):
    lines = ["  .balign 64", f"{label}:"]
    for offset in range(0, len(data), 16):
        lines.append("  .byte " + ", ".join(f"0x{b:02x}" for b in data[offset : offset + 16]))
    return lines


class NoRoom(Exception):
    pass


class CoverWriter:
    def __init__(self, seed, name):
        self.random = random.Random(seed)
        self.name = name
        self.lines = []
        self.data = []
        self.results = 0
        self.sew = 32
        self.lmul = 1
        self.vl = 0

    def emit(self, line):
        self.lines.append(f"  {line}")

    def label(self, name):
        self.lines.append(f"{name}:")

    def store_result(self, register):
        self.emit(f"sw {register}, {4 * self.results}({RESULT_POINTER})")
        self.results += 1

    def vsetvli(self, sew, lmul, avl, ta=True, ma=True):
        self.sew, self.lmul = sew, LMUL_VALUES[lmul]
        vlmax = int(1024 * self.lmul) // sew
        self.vl = min(avl, vlmax)
        self.emit(f"li a6, {avl}")
        self.emit(f"vsetvli t0, a6, e{sew}, {lmul}, {'ta' if ta else 'tu'}, {'ma' if ma else 'mu'}")

    def group(self, width, avoid=(), corners=False, pool=None):
        """A register group of width registers that overlaps none of the groups in avoid."""
        step = max(1, int(width))
        rng = self.random
        for _ in range(200):
            if corners and step <= 4 and rng.random() < 0.6:
                base = rng.choice([CORNER_FIRST, CORNER_SECOND])
            else:
                base = rng.randrange(0, 32, step)
            span = set(range(base, base + step))
            if base == 0:
                continue
            if pool is not None and not span <= pool:
                continue
            if not any(span & set(range(other, other + max(1, int(size)))) for other, size in avoid):
                return base
        raise NoRoom(f"no group of {step} registers clear of {list(avoid)}")

    def source(self):
        text = ['#include "case.h"', "", "  .text", "  .globl _start", "_start:"]
        text += ["  init_vregs", "  la s1, buffer", "  la s0, guard", f"  la {RESULT_POINTER}, results"]
        text += self.lines
        text += [
            "",
            "  # scalar results ahead of the register dump",
            "  li a0, 1",
            f"  mv a1, {RESULT_POINTER}",
            f"  li a2, {4 * max(1, self.results)}",
            "  li a7, 64",
            "  ecall",
            "  dump_and_exit",
        ]
        text += ["", "  .data"]
        for label, data in self.data:
            text += data_lines(label, data)
        text += ["  .balign 64", "results:", f"  .space {4 * max(1, self.results)}", "", "  case_data", ""]
        return "\n".join(text)

    def write(self):
        directory = BUILD / "streams"
        directory.mkdir(parents=True, exist_ok=True)
        path = directory / f"{self.name}.S"
        path.write_text(self.source())
        return path


def alu_entries(sew):
    """Every ALU encoding that is legal at some LMUL for this SEW."""
    entries = []
    for entry in isa.ENTRIES:
        if entry.group != isa.GROUP_ALU or entry.opcode != isa.OPCODE_OPV:
            continue
        if entry.form in ("widen", "widen_w", "narrow") and sew == 32:
            continue
        if entry.form == "extend":
            factor = entry.extra["factor"]
            if sew // factor < 8:
                continue
        entries.append(entry)
    return entries


def fits(entry, sew, lmul):
    if entry.form in ("widen", "widen_w", "narrow"):
        return lmul <= 4
    if entry.form == "extend":
        return lmul / entry.extra["factor"] >= 0.125
    if entry.mnemonic.startswith(SLOW):
        return lmul <= 2
    return True


class AluCover(CoverWriter):
    def __init__(self, seed, sew):
        super().__init__(seed, f"alu_cover_e{sew}_{seed:08x}")
        self.cover_sew = sew
        self.data.append(("corners", corner_bytes(sew, self.random)))

    def prologue(self):
        self.emit("la a0, corners")
        self.emit(f"vl8re8.v v{CORNER_FIRST}, (a0)")

    def segment(self, index, entries, lmul=None, read_vxsat=True):
        rng = self.random
        sew = self.cover_sew
        lmuls = LMULS_FOR_SEW[sew]
        lmul = lmul or lmuls[index % len(lmuls)]
        vlmax = int(1024 * LMUL_VALUES[lmul]) // sew
        roll = rng.random()
        if index % 11 == 5:
            avl = 0
        elif roll < 0.5:
            avl = vlmax
        elif roll < 0.8:
            avl = rng.randint(1, vlmax)
        else:
            avl = rng.randint(vlmax, 3 * vlmax)
        ta, ma, vxrm = rng.random() < 0.5, rng.random() < 0.5, rng.randrange(4)
        self.emit("")
        self.emit(f"# segment {index}: e{sew} {lmul} vl {min(avl, vlmax)} vxrm {vxrm}")
        self.vsetvli(sew, lmul, avl, ta, ma)
        self.emit(f"csrwi vxrm, {vxrm}")
        for register, value in zip(SCALAR_REGISTERS, scalar_corners(sew, rng)):
            self.emit(f"li x{register}, {value & 0xFFFFFFFF}")
        if rng.random() < 0.3:
            source = self.group(max(1, self.lmul), corners=True)
            self.emit(f"vmsltu.vx v0, v{source}, x{rng.choice(SCALAR_REGISTERS)}")
        for entry in entries:
            self.instruction(entry)
        if read_vxsat:
            self.emit("csrr a4, vxsat")
            self.store_result("a4")
            self.emit("csrwi vxsat, 0")

    def mid_group_vstart(self):
        rng = self.random
        per_group = 256 // self.sew
        if self.vl == 0:
            return
        choices = [k * per_group + per_group // 2 + rng.randint(-2, 2) for k in range(4 * max(1, int(self.lmul)))]
        choices = [c for c in choices if 0 < c < self.vl] or [self.vl // 2]
        vstart = rng.choice(choices + [self.vl, self.vl + 1]) if rng.random() < 0.85 else self.vl
        if vstart <= 0:
            return
        self.emit(f"li a7, {vstart}")
        self.emit("csrw vstart, a7")

    def instruction(self, entry):
        for _ in range(20):
            try:
                return self.try_instruction(entry)
            except NoRoom:
                continue
        raise NoRoom(f"no legal registers found for {entry.mnemonic}")

    def try_instruction(self, entry):
        rng = self.random
        lmul = self.lmul
        single = max(1, lmul)
        wide = max(1, 2 * lmul)
        form = entry.form
        destinations = set(range(1, 32)) - CORNER_REGISTERS
        masked = entry.vm is None and rng.random() < 0.35
        if form == "mv_x_s":
            vs2 = self.group(single, corners=True)
            self.emit(f"vmv.x.s a5, v{vs2}")
            self.store_result("a5")
            return
        if form == "move_whole":
            count = entry.vs1 + 1
            vs2 = self.group(count, corners=True)
            vd = self.group(count, pool=destinations | ({0} if count == 1 else set()))
            if rng.random() < 0.3:
                self.mid_group_vstart()
            self.emit(f"{entry.mnemonic} v{vd}, v{vs2}")
            return
        paired = lmul <= 4 and rng.random() < 0.5
        if form in ("arith", "merge", "carry"):
            sources = [self.group(single, corners=True), self.group(single, corners=True)]
            if paired:
                sources = [CORNER_FIRST, CORNER_SECOND]
            vd = self.group(single, pool=destinations)
        elif form in ("compare", "mcarry"):
            sources = [self.group(single, corners=True), self.group(single, corners=True)]
            if paired:
                sources = [CORNER_FIRST, CORNER_SECOND]
            avoid = [(s, single) for s in sources] if lmul > 1 else []
            vd = self.group(1, avoid=avoid, pool=destinations)
        elif form == "narrow":
            vs2 = self.group(wide, corners=True)
            vd = self.group(single, avoid=[(vs2, wide)], pool=destinations)
            sources = [vs2, self.group(single, avoid=[(vs2, wide)], corners=True)]
        elif form == "widen":
            sources = [self.group(single, corners=True), self.group(single, corners=True)]
            vd = self.group(wide, avoid=[(s, single) for s in sources], pool=destinations)
        elif form == "widen_w":
            vs2 = self.group(wide, corners=True)
            vs1 = self.group(single, avoid=[(vs2, wide)], corners=True)
            vd = self.group(wide, avoid=[(vs1, single)], pool=destinations)
            sources = [vs2, vs1]
        else:
            factor = entry.extra["factor"]
            narrow = max(1, lmul / factor)
            source = self.group(narrow, corners=True)
            vd = self.group(single, avoid=[(source, narrow)], pool=destinations)
            sources = [source]
        if masked and vd == 0 and form not in ("compare", "mcarry"):
            masked = False
        operands = []
        for name in entry.syntax:
            if name == "vd":
                operands.append(vd)
            elif name == "vs2":
                operands.append(sources[0])
            elif name == "vs1":
                operands.append(sources[-1])
            elif name == "rs1":
                operands.append(rng.choice(SCALAR_REGISTERS))
            elif name == "imm":
                if entry.unsigned_imm:
                    operands.append(rng.choice([0, 1, self.sew - 1, 31, rng.randint(0, 31)]))
                else:
                    operands.append(rng.choice([-16, -1, 0, 1, 15, rng.randint(-16, 15)]))
        if rng.random() < 0.2:
            self.mid_group_vstart()
        self.emit(asm.text(entry.mnemonic, *operands, vm=0 if masked else 1))


def alu_cover_stream(sew, seed, passes=3, per_segment=6):
    """Every ALU instruction legal at this SEW, passes times, over rotating LMUL and random policy and vxrm."""
    writer = AluCover(seed, sew)
    writer.prologue()
    entries = alu_entries(sew)
    pending = []
    for _ in range(passes):
        batch = list(entries)
        writer.random.shuffle(batch)
        pending += batch
    index = 0
    while pending:
        lmul = LMUL_VALUES[LMULS_FOR_SEW[sew][index % len(LMULS_FOR_SEW[sew])]]
        chosen = [entry for entry in pending if fits(entry, sew, lmul)][:per_segment]
        for entry in chosen:
            pending.remove(entry)
        writer.segment(index, chosen)
        index += 1
    return writer.write(), writer.results


def alu_mixed_stream(seed, segments=90, per_segment=2):
    """Short segments of random SEW and LMUL, so that instructions of different vtypes meet in the pipe."""
    writer = AluCover(seed, 16)
    writer.name = f"alu_mixed_{seed:08x}"
    writer.prologue()
    rng = writer.random
    for index in range(segments):
        sew = rng.choice([8, 16, 32])
        lmul = rng.choice(LMULS_FOR_SEW[sew])
        entries = [entry for entry in alu_entries(sew) if fits(entry, sew, LMUL_VALUES[lmul])]
        writer.cover_sew = sew
        writer.segment(index, rng.sample(entries, per_segment), lmul, read_vxsat=index % 10 == 9)
    return writer.write(), writer.results


CHAIN_OPS = ["vadd.vv", "vsub.vv", "vxor.vv", "vand.vv", "vor.vv", "vmax.vv", "vminu.vv", "vsaddu.vv", "vsll.vv"]


class ChainWriter(CoverWriter):
    """Producer and dependent consumer pairs, each started from an empty pipeline."""

    def __init__(self, seed):
        super().__init__(seed, f"chain_{seed:08x}")
        self.cases = []

    def barrier(self):
        # a vxsat read waits for every older instruction to complete
        self.emit("csrr a4, vxsat")

    def alu_op(self, vd, first, second, single_source=False):
        """A .vv operation, or with single_source a .vx or .vi one that reads first alone."""
        rng = self.random
        if single_source:
            if rng.random() < 0.5:
                self.emit(f"{rng.choice(['vadd', 'vxor', 'vrsub', 'vsll'])}.vi v{vd}, v{first}, {rng.randint(0, 7)}")
            else:
                self.emit(f"{rng.choice(['vadd', 'vsub', 'vand', 'vmax', 'vsra'])}.vx v{vd}, v{first}, s2")
            return
        mnemonic = rng.choice(CHAIN_OPS)
        if rng.random() < 0.5:
            first, second = second, first
        self.emit(f"{mnemonic} v{vd}, v{first}, v{second}")

    def open_case(self, name, lmul):
        sew = self.random.choice([8, 16, 32])
        self.emit("")
        self.emit(f"# {name}")
        self.barrier()
        self.emit(f"vsetvli t0, x0, e{sew}, m{lmul}, ta, ma")
        return sew

    def case(self, kind, lmul, between, depth=2):
        rng = self.random
        number = len(self.cases)
        name = f"{kind} m{lmul}{' between' if between else ''}{' three-deep' if depth == 3 else ''}"
        sew = self.open_case(name, lmul)
        producer = self.group(lmul)
        busy = [(producer, lmul)]
        if kind == "alu older":
            older = self.group(lmul, avoid=busy)
            busy.append((older, lmul))
            self.alu_op(older, self.group(lmul, avoid=busy), self.group(lmul, avoid=busy))
        self.label(f"chain_{number}_producer")
        if kind == "load":
            self.emit(f"vle{sew}.v v{producer}, (s0)")
        else:
            self.alu_op(producer, self.group(lmul), self.group(lmul))
        if between:
            independent = self.group(lmul, avoid=busy)
            busy.append((independent, lmul))
            self.alu_op(independent, self.group(lmul, avoid=[(producer, lmul)]), self.group(lmul, avoid=[(producer, lmul)]))
        consumer = self.group(lmul)
        other = self.group(lmul, avoid=busy)
        self.label(f"chain_{number}_consumer")
        roll = rng.random()
        self.alu_op(consumer, producer, other if roll < 0.6 else producer, single_source=roll >= 0.8)
        pairs = [(name, f"chain_{number}_producer", f"chain_{number}_consumer")]
        if depth == 3:
            third = self.group(lmul)
            other = self.group(lmul, avoid=busy + [(consumer, lmul)])
            self.label(f"chain_{number}_third")
            self.alu_op(third, consumer, other, single_source=rng.random() < 0.3)
            pairs.append((f"{name} (third)", f"chain_{number}_consumer", f"chain_{number}_third"))
        self.cases.append(pairs)


def chain_stream(seed):
    writer = ChainWriter(seed)
    writer.emit(f"li s2, {writer.random.getrandbits(32)}")
    for kind in ("alu", "load"):
        for lmul in (1, 2, 4, 8):
            for between in (False, True):
                writer.case(kind, lmul, between)
    for lmul in (1, 2, 4, 8):
        writer.case("alu older", lmul, False)
    for lmul in (1, 2, 4, 8):
        writer.case("alu", lmul, False, depth=3)
    return writer.write(), [pair for pairs in writer.cases for pair in pairs]


EMUL_LIMITS = (0.125, 8)


class LsuCover(CoverWriter):
    """Unit-stride, mask and whole-register accesses around 4 KB boundaries, with same-byte pairs."""

    SCRATCH_BYTES = 8192
    SOURCE_BYTES = 5120

    def __init__(self, seed):
        super().__init__(seed, f"lsu_cover_{seed:08x}")
        self.eew_lmul = None

    def prologue(self):
        self.emit("la s4, scratch")
        self.emit("la s5, guard")

    def configure(self):
        rng = self.random
        sew = rng.choice([8, 16, 32])
        lmul = rng.choice(LMULS_FOR_SEW[sew])
        vlmax = int(1024 * LMUL_VALUES[lmul]) // sew
        avl = rng.choice([vlmax, vlmax, rng.randint(1, vlmax), rng.randint(1, 40)])
        self.emit("")
        self.vsetvli(sew, lmul, avl, ta=rng.random() < 0.5, ma=rng.random() < 0.5)

    def base(self, register, total, eew, area, size):
        """Put a base address in register so that total bytes fit in the area, often across 4 KB."""
        rng = self.random
        step = eew // 8
        if rng.random() < 0.35 and total > step:
            offset = 4096 - rng.randrange(step, total, step)
        elif rng.random() < 0.3:
            offset = rng.randrange(0, size - total + 1, 32)
        else:
            offset = rng.randrange(0, size - total + 1, step)
        self.emit(f"li t2, {offset}")
        self.emit(f"add {register}, {area}, t2")
        return offset

    def unit_stride(self):
        rng = self.random
        eew = rng.choice([8, 16, 32])
        emul = self.lmul * eew / self.sew
        if not EMUL_LIMITS[0] <= emul <= EMUL_LIMITS[1]:
            return
        width = max(1, int(emul))
        total = max(1, self.vl) * eew // 8
        roll = rng.random()
        masked = rng.random() < 0.3
        register = self.group(width)
        other = self.group(width)
        if roll < 0.4:
            self.base("a1", total, eew, "s5", self.SOURCE_BYTES)
            suffix = "ff" if rng.random() < 0.2 else ""
            self.emit(asm.mem_text(f"vle{eew}{suffix}.v", register, 11, vm=0 if masked else 1))
        elif roll < 0.7:
            self.base("a1", total, eew, "s4", self.SCRATCH_BYTES)
            self.emit(asm.mem_text(f"vse{eew}.v", register, 11, vm=0 if masked else 1))
        elif roll < 0.85:
            # store, then load of the same bytes
            self.base("a1", total, eew, "s4", self.SCRATCH_BYTES)
            self.emit(asm.mem_text(f"vse{eew}.v", register, 11, vm=0 if masked else 1))
            self.emit(asm.mem_text(f"vle{eew}.v", other, 11))
        else:
            # load, then store of the same bytes
            self.base("a1", total, eew, "s4", self.SCRATCH_BYTES)
            self.emit(asm.mem_text(f"vle{eew}.v", register, 11))
            self.emit(asm.mem_text(f"vse{eew}.v", other, 11, vm=0 if masked else 1))

    def mask_access(self):
        rng = self.random
        total = (max(1, self.vl) + 7) // 8
        register = self.group(1) if rng.random() < 0.7 else 0
        if rng.random() < 0.5:
            self.base("a1", total, 8, "s5", self.SOURCE_BYTES)
            self.emit(f"vlm.v v{register}, (a1)")
        else:
            self.base("a1", total, 8, "s4", self.SCRATCH_BYTES)
            self.emit(f"vsm.v v{register}, (a1)")

    def whole(self):
        rng = self.random
        count = rng.choice([1, 2, 4, 8])
        register = self.group(count) if count > 1 else rng.randrange(0, 32)
        if rng.random() < 0.5:
            eew = rng.choice([8, 16, 32])
            self.base("a1", count * 128, eew, "s5", self.SOURCE_BYTES)
            self.emit(f"vl{count}re{eew}.v v{register}, (a1)")
        else:
            self.base("a1", count * 128, 8, "s4", self.SCRATCH_BYTES)
            self.emit(f"vs{count}r.v v{register}, (a1)")

    def access(self):
        roll = self.random.random()
        if roll < 0.65:
            self.unit_stride()
        elif roll < 0.8:
            self.mask_access()
        else:
            self.whole()

    def source(self):
        return super().source() + "  .bss\n  .balign 4096\nscratch:\n  .space 8192\n"


def lsu_cover_stream(seed, count=36):
    writer = LsuCover(seed)
    writer.prologue()

    # every whole-register count once each way, at unaligned element addresses
    for registers, eew, loaded, stored in ((1, 8, 0, 0), (2, 16, 8, 4), (4, 32, 16, 8), (8, 8, 24, 24)):
        writer.emit(f"li t2, {4096 - 64 * registers + eew // 8}")
        writer.emit("add a1, s5, t2")
        writer.emit(f"vl{registers}re{eew}.v v{loaded}, (a1)")
        writer.emit(f"li t2, {4096 - 64 * registers + 3}")
        writer.emit("add a1, s4, t2")
        writer.emit(f"vs{registers}r.v v{stored}, (a1)")
    for index in range(count):
        if index % 4 == 0:
            writer.configure()
        writer.access()
    return writer.write(), writer.results


def load_stream(count=8, lmul=8):
    """Back-to-back vle32 from the guard page and the words after it, for the R beat rate."""
    writer = CoverWriter(0, f"load_stream_{count}_m{lmul}")
    writer.emit(f"li a6, {32 * lmul}")
    writer.emit(f"vsetvli t0, a6, e32, m{lmul}, ta, ma")
    writer.emit("csrr a4, vxsat")
    for index in range(count):
        writer.emit(f"li t2, {128 * lmul * (index % (40 // lmul))}")
        writer.emit("add a1, s0, t2")
        if index == 0:
            writer.label("stream_start")
        writer.emit(f"vle32.v v{lmul * (index % (32 // lmul))}, (a1)")
    return writer.write()


LSU_FORM_SEEDS = {"strided": 0x5F0E_0001, "indexed": 0x5F0E_0002, "segment": 0x5F0E_0003}
ELEMENT_LIMITS = {"strided": 128, "indexed": 64, "segment": 24}
SCRATCH_POINTER = "s4"
SOURCE_POINTER = "s5"
INDEX_TABLE = "index_table"
DISTINCT_TABLE = "distinct_table"
MASK_TABLE = "mask_table"


def fits_emul(emul):
    return EMUL_LIMITS[0] <= emul <= EMUL_LIMITS[1]


class LsuForms(CoverWriter):
    """Strided, indexed and segment accesses at every EEW, loads from the guard page and stores to scratch.

    The scratch area is printed with the results, so QEMU sees every store as well as every load.
    """

    SOURCE_BYTES = 5120
    SCRATCH_BYTES = 8192

    def __init__(self, seed, name):
        super().__init__(seed, name)
        rng = self.random
        self.data.append((INDEX_TABLE, bytes(rng.getrandbits(8) for _ in range(1024))))
        self.data.append((MASK_TABLE, bytes(rng.getrandbits(8) for _ in range(128))))
        self.distinct = {}
        self.vtype = (32, "m1")

    def prologue(self):
        self.emit(f"la {SCRATCH_POINTER}, scratch")
        self.emit(f"la {SOURCE_POINTER}, guard")

    def fields(self, group, nf, avoid=()):
        """A segment destination: nf groups of group registers, aligned to group and inside v1 to v31."""
        for _ in range(200):
            base = self.random.randrange(group, 32 - nf * group + 1, group)
            span = set(range(base, base + nf * group))
            if not any(span & set(range(other, other + size)) for other, size in avoid):
                return base
        raise NoRoom(f"no {nf} fields of {group} registers")

    def distinct_table(self, index_eew, count, step):
        """count distinct offsets, multiples of step, so that unordered stores never meet on one address."""
        key = (index_eew, count, step)
        if key not in self.distinct:
            order = list(range(count))
            self.random.shuffle(order)
            label = f"{DISTINCT_TABLE}_{index_eew}_{count}_{step}"
            self.data.append((label, b"".join((value * step).to_bytes(index_eew // 8, "little") for value in order)))
            self.distinct[key] = label
        return self.distinct[key]

    def configure(self, sew, lmul, limit):
        """vl of at most limit elements, since these forms move one element per cycle."""
        rng = self.random
        vlmax = int(1024 * LMUL_VALUES[lmul]) // sew
        top = min(vlmax, limit)
        avl = rng.choice([top, rng.randint(1, top), rng.randint(1, 12), 0 if rng.random() < 0.1 else top])
        self.emit("")
        self.vsetvli(sew, lmul, avl, ta=rng.random() < 0.5, ma=rng.random() < 0.5)
        self.vtype = (sew, lmul)

    def mask(self):
        """v0 from the random mask table, loaded at the current vtype."""
        self.emit(f"la t3, {MASK_TABLE}")
        self.emit(f"addi t3, t3, {self.random.randrange(0, 96)}")
        self.emit("vlm.v v0, (t3)")

    def vstart(self, limit):
        if self.vl > 2 and self.random.random() < 0.2:
            self.emit(f"li a7, {self.random.randrange(1, min(self.vl, limit))}")
            self.emit("csrw vstart, a7")

    def base(self, register, low, high, size, area, area_bytes):
        """Base in register such that every address lies inside the area, low and high relative to the base."""
        first = -low
        last = area_bytes - high - size
        if last < first:
            raise NoRoom("range does not fit")
        offset = self.random.randrange(first, last + 1)
        offset -= offset % size
        if offset < first:
            offset += size
        self.emit(f"li t2, {offset}")
        self.emit(f"add {register}, {area}, t2")

    def strided(self, store, eew, nf=1):
        rng = self.random
        sew, lmul = self.vtype
        emul = LMUL_VALUES[lmul] * eew / sew
        if not fits_emul(emul) or nf * max(1, emul) > 8:
            return
        size = eew // 8
        count = max(1, self.vl)
        if eew == 8:
            strides = [0, 1, 3, -5, 7, 33, -1, 4096 // count]
        else:
            strides = [0, size, -size, 3 * size, -7 * size, nf * size, 33 * size, -(4096 // count // size) * size]
        stride = rng.choice(strides)
        span = (count - 1) * stride
        low, high = min(0, span), max(0, span) + (nf - 1) * size
        area, area_bytes = (SCRATCH_POINTER, self.SCRATCH_BYTES) if store else (SOURCE_POINTER, self.SOURCE_BYTES)
        self.base("a1", low, high, size, area, area_bytes)
        if stride == 0 and rng.random() < 0.5:
            stride_register = 0
        else:
            self.emit(f"li a2, {stride}")
            stride_register = 12
        group = max(1, int(emul))
        register = self.fields(group, nf)
        masked = rng.random() < 0.35
        if masked:
            self.mask()
        self.vstart(count)
        prefix = "vs" if store else "vl"
        mnemonic = f"{prefix}se{eew}.v" if nf == 1 else f"{prefix}sseg{nf}e{eew}.v"
        self.emit(asm.mem_text(mnemonic, register, 11, stride_register, vm=0 if masked else 1))

    def indexed(self, store, index_eew, ordered, nf=1):
        rng = self.random
        sew, lmul = self.vtype
        data_emul = LMUL_VALUES[lmul]
        index_emul = data_emul * index_eew / sew
        if not fits_emul(index_emul) or nf * max(1, data_emul) > 8:
            return
        size = sew // 8
        count = max(1, self.vl)
        area, area_bytes = (SCRATCH_POINTER, self.SCRATCH_BYTES) if store else (SOURCE_POINTER, self.SOURCE_BYTES)
        reach = min(1 << index_eew, 4096)
        distinct = store and not ordered
        step = size * nf
        top = (count - 1) * step + (nf - 1) * size
        if distinct and top + size > reach:
            return
        data_group = max(1, int(data_emul))
        index_group = max(1, int(index_emul))
        register = self.fields(data_group, nf)
        index = self.group(index_group, avoid=[(register, data_group * nf)])
        table = self.group(index_group, avoid=[(register, data_group * nf), (index, index_group)])
        index_lmul = next(name for name, value in LMUL_VALUES.items() if value == index_emul)

        # indices made by an ALU instruction just ahead of the access
        self.emit(f"vsetvli t0, a6, e{index_eew}, {index_lmul}, ta, ma")
        if distinct:
            shift = rng.randrange(0, (reach - top - size) // size + 1) * size
            self.emit(f"la t3, {self.distinct_table(index_eew, count, step)}")
            self.emit(f"vle{index_eew}.v v{table}, (t3)")
            self.emit(f"li t4, {shift}")
            self.emit(f"vadd.vx v{index}, v{table}, t4")
            high = top + shift
        else:
            self.emit(f"la t3, {INDEX_TABLE}")
            self.emit(f"addi t3, t3, {rng.randrange(0, 64) * 4}")
            self.emit(f"vle{index_eew}.v v{table}, (t3)")
            limit = min(reach, 2048)
            self.emit(f"li t4, {(limit - 1) & ~(size - 1)}")
            self.emit(f"vand.vx v{index}, v{table}, t4")
            high = limit - 1 + (nf - 1) * size
        self.emit(f"vsetvli t0, a6, e{sew}, {lmul}, {'ta' if rng.random() < 0.5 else 'tu'}, {'ma' if rng.random() < 0.5 else 'mu'}")
        self.base("a1", 0, high, size, area, area_bytes)
        masked = rng.random() < 0.35
        if masked:
            self.mask()
        self.vstart(count)
        prefix = "vs" if store else "vl"
        kind = "o" if ordered else "u"
        mnemonic = f"{prefix}{kind}xei{index_eew}.v" if nf == 1 else f"{prefix}{kind}xseg{nf}ei{index_eew}.v"
        self.emit(asm.mem_text(mnemonic, register, 11, index, vm=0 if masked else 1))

    def unit_segment(self, store, eew, nf, fault_first=False):
        rng = self.random
        sew, lmul = self.vtype
        emul = LMUL_VALUES[lmul] * eew / sew
        if not fits_emul(emul) or nf * max(1, emul) > 8:
            return
        size = eew // 8
        area, area_bytes = (SCRATCH_POINTER, self.SCRATCH_BYTES) if store else (SOURCE_POINTER, self.SOURCE_BYTES)
        self.base("a1", 0, max(1, self.vl) * nf * size - size, size, area, area_bytes)
        register = self.fields(max(1, int(emul)), nf)
        masked = rng.random() < 0.35
        if masked:
            self.mask()
        if not fault_first:
            self.vstart(self.vl)
        prefix = "vs" if store else "vl"
        mnemonic = f"{prefix}seg{nf}e{eew}{'ff' if fault_first else ''}.v"
        self.emit(asm.mem_text(mnemonic, register, 11, vm=0 if masked else 1))

    def source(self):
        text = super().source()
        dump = [
            "  # scratch ahead of the results",
            "  li a0, 1",
            f"  mv a1, {SCRATCH_POINTER}",
            f"  li a2, {self.SCRATCH_BYTES}",
            "  li a7, 64",
            "  ecall",
            "",
            "  # scalar results ahead of the register dump",
        ]
        text = text.replace("  # scalar results ahead of the register dump", "\n".join(dump), 1)
        return text + "  .bss\n  .balign 4096\nscratch:\n  .space 8192\n"


def lsu_forms_stream(kind, seed):
    """Every EEW (and index EEW, or field count) of one access kind, loads and stores, over random vtypes."""
    writer = LsuForms(seed, f"lsu_{kind}_{seed:08x}")
    writer.prologue()
    rng = writer.random
    fields = 0
    for _ in range(2 if kind == "strided" else 1):
        for sew in (8, 16, 32):
            for eew in (8, 16, 32):
                for _ in range(8):
                    lmul = rng.choice(LMULS_FOR_SEW[sew])
                    emul = LMUL_VALUES[lmul] * eew / sew
                    if fits_emul(emul) and (kind != "segment" or emul <= 2):
                        break
                writer.configure(sew, lmul, ELEMENT_LIMITS[kind])
                for store in (False, True):
                    try:
                        if kind == "strided":
                            writer.strided(store, eew)
                        elif kind == "indexed":
                            writer.indexed(store, eew, ordered=rng.random() < 0.5)
                            writer.indexed(store, eew, ordered=store)
                        else:
                            # field counts 2 to 8 in turn
                            nf = [2 + (fields + k) % 7 for k in range(4)]
                            fields += 4
                            writer.unit_segment(store, eew, nf[0])
                            writer.strided(store, eew, nf=nf[1])
                            if sew == eew:
                                writer.indexed(store, rng.choice([8, 16, 32]), ordered=rng.random() < 0.5, nf=nf[2])
                            if not store:
                                writer.unit_segment(False, eew, nf[3], fault_first=True)
                    except NoRoom:
                        continue
    return writer.write(), writer.results


def strided_load_stream(count=2, elements=256):
    """Long strided loads, one single transfer per element, so that the AR channel can fill every ID."""
    writer = CoverWriter(0, f"strided_loads_{count}_{elements}")
    writer.emit(f"li a6, {elements}")
    writer.emit("vsetvli t0, a6, e32, m8, ta, ma")
    writer.emit("li a2, 20")
    for index in range(count):
        writer.emit(f"li t2, {4 * index}")
        writer.emit("add a1, s0, t2")
        if index == 0:
            writer.label("stream_start")
        writer.emit(f"vlse32.v v{8 * (index % 4)}, (a1), a2")
    return writer.write()


PERM_COVER_SEEDS = {8: 0x9E4A_0008, 16: 0x9E4A_0016, 32: 0x9E4A_0032}
MASK_COVER_SEEDS = {8: 0x3A5C_0008, 16: 0x3A5C_0016, 32: 0x3A5C_0032}
SLIDE_AMOUNTS = [0, 1, 3, 7, 8, 31, 33, 100, 255, 1023, 1024, 5000, 0xFFFFFFFF]


def perm_entries(sew, group):
    return [entry for entry in isa.ENTRIES if entry.group == group and not (entry.form == "wreduce" and sew == 32)]


class PermCover(CoverWriter):
    """Permutation and mask instructions over rotating LMUL, with random masks, policies and vl.

    vmv.s.x runs only under tu and with vstart 0, where QEMU follows the specification.
    """

    def __init__(self, seed, sew, group):
        super().__init__(seed, f"{group}_cover_e{sew}_{seed:08x}")
        self.cover_sew = sew
        self.data.append((MASK_TABLE, bytes(self.random.getrandbits(8) for _ in range(256))))
        self.data.append((INDEX_TABLE, bytes(self.random.getrandbits(8) for _ in range(1024))))
        self.ta = True

    def segment(self, index, entries, lmul):
        rng = self.random
        sew = self.cover_sew
        vlmax = int(1024 * LMUL_VALUES[lmul]) // sew
        roll = rng.random()
        if index % 9 == 4:
            avl = 0
        elif roll < 0.45:
            avl = vlmax
        elif roll < 0.85:
            avl = rng.randint(1, vlmax)
        else:
            avl = rng.randint(1, 9)
        self.ta = rng.random() < 0.5
        self.emit("")
        self.emit(f"# segment {index}: e{sew} {lmul} vl {min(avl, vlmax)}")
        self.vsetvli(sew, lmul, avl, self.ta, rng.random() < 0.5)
        self.emit(f"la t3, {MASK_TABLE}")
        self.emit(f"addi t3, t3, {rng.randrange(0, 128)}")
        self.emit("vlm.v v0, (t3)")
        for register, value in zip(SCALAR_REGISTERS, [rng.choice(SLIDE_AMOUNTS) for _ in SCALAR_REGISTERS]):
            self.emit(f"li x{register}, {value}")
        for entry in entries:
            for _ in range(20):
                try:
                    self.instruction(entry)
                    break
                except NoRoom:
                    continue

    def vstart(self):
        if self.vl > 2 and self.random.random() < 0.25:
            self.emit(f"li a7, {self.random.randrange(1, self.vl)}")
            self.emit("csrw vstart, a7")

    def instruction(self, entry):
        rng = self.random
        form = entry.form
        single = max(1, self.lmul)
        masked = entry.vm is None and rng.random() < 0.4
        vm = 0 if masked else 1
        if form in ("reduce", "wreduce"):
            vs2 = self.group(single)
            vs1 = self.group(1, avoid=[(vs2, single)])
            vd = self.group(1, avoid=[(vs2, single)] if form == "wreduce" else [])
            self.emit(asm.text(entry.mnemonic, vd, vs2, vs1, vm=vm))
        elif form in ("slideup", "slidedown", "slide1up", "slide1down"):
            vs2 = self.group(single)
            vd = self.group(single, avoid=[(vs2, single)] if form in ("slideup", "slide1up") else [])
            self.vstart()
            if entry.mnemonic.endswith(".vi"):
                amount = rng.choice([0, 1, 5, 8, 9, 17, 31])
                self.emit(f"{entry.mnemonic} v{vd}, v{vs2}, {amount}{', v0.t' if masked else ''}")
            else:
                self.emit(f"{entry.mnemonic} v{vd}, v{vs2}, x{rng.choice(SCALAR_REGISTERS)}{', v0.t' if masked else ''}")
        elif form in ("gather", "gather16"):
            index_emul = 16 / self.sew * self.lmul if form == "gather16" else self.lmul
            if form == "gather16" and not fits_emul(index_emul):
                return
            index_group = max(1, int(index_emul))
            vs2 = self.group(single)
            if entry.mnemonic.endswith(".vv"):
                # indices up to twice VLMAX, so about half of them are out of range
                index_sew = 16 if form == "gather16" else self.sew
                vlmax = int(1024 * self.lmul) // self.sew
                table = self.group(index_group, avoid=[(vs2, single)])
                vs1 = self.group(index_group, avoid=[(vs2, single), (table, index_group)])
                index_lmul = next(name for name, value in LMUL_VALUES.items() if value == index_emul)
                vtype = f"e{self.sew}, {next(n for n, v in LMUL_VALUES.items() if v == self.lmul)}, {'ta' if self.ta else 'tu'}, mu"
                self.emit(f"vsetvli t0, a6, e{index_sew}, {index_lmul}, ta, ma")
                self.emit(f"la t3, {INDEX_TABLE}")
                self.emit(f"vle{index_sew}.v v{table}, (t3)")
                self.emit(f"li t4, {min(2 * vlmax, 1 << index_sew) - 1}")
                self.emit(f"vand.vx v{vs1}, v{table}, t4")
                self.emit(f"vsetvli t0, a6, {vtype}")
                vd = self.group(single, avoid=[(vs2, single), (vs1, index_group)])
                self.vstart()
                self.emit(asm.text(entry.mnemonic, vd, vs2, vs1, vm=vm))
            else:
                vd = self.group(single, avoid=[(vs2, single)])
                self.vstart()
                if entry.mnemonic.endswith(".vi"):
                    self.emit(f"{entry.mnemonic} v{vd}, v{vs2}, {rng.choice([0, 1, 7, 30, 31])}{', v0.t' if masked else ''}")
                else:
                    self.emit(f"{entry.mnemonic} v{vd}, v{vs2}, x{rng.choice(SCALAR_REGISTERS)}{', v0.t' if masked else ''}")
        elif form == "compress":
            vs2 = self.group(single)
            vs1 = self.group(1, avoid=[(vs2, single)])
            vd = self.group(single, avoid=[(vs2, single), (vs1, 1)])
            self.emit(f"vcompress.vm v{vd}, v{vs2}, v{vs1}")
        elif form == "mv_s_x":
            if self.ta:
                return
            vd = self.group(1)
            self.emit(f"vmv.s.x v{vd}, x{rng.choice(SCALAR_REGISTERS)}")
        elif form == "mask_logic":
            vs2, vs1, vd = self.group(1), self.group(1), self.group(1)
            self.vstart()
            self.emit(asm.text(entry.mnemonic, vd, vs2, vs1))
        elif form in ("cpop", "first"):
            vs2 = self.group(1)
            self.emit(f"{entry.mnemonic} a5, v{vs2}{', v0.t' if masked else ''}")
            self.store_result("a5")
        elif form == "set_first":
            vs2 = self.group(1)
            vd = self.group(1, avoid=[(vs2, 1)])
            self.emit(f"{entry.mnemonic} v{vd}, v{vs2}{', v0.t' if masked else ''}")
        elif form == "iota":
            vs2 = self.group(1)
            vd = self.group(single, avoid=[(vs2, 1)])
            self.emit(f"viota.m v{vd}, v{vs2}{', v0.t' if masked else ''}")
        elif form == "id":
            vd = self.group(single)
            self.vstart()
            self.emit(f"vid.v v{vd}{', v0.t' if masked else ''}")


def perm_cover_stream(sew, seed, group=isa.GROUP_PERM, per_segment=5):
    """Every instruction of the group (scp_perm or scp_mask) at this SEW and every LMUL."""
    writer = PermCover(seed, sew, group)
    index = 0
    for lmul in LMULS_FOR_SEW[sew]:
        batch = perm_entries(sew, group)
        writer.random.shuffle(batch)
        for first in range(0, len(batch), per_segment):
            writer.segment(index, batch[first : first + per_segment], lmul)
            index += 1
    return writer.write(), writer.results


# name, vtype, instruction, EGs of its vector sources (for a gather, swept per output EG), rate rule
PERM_RATE_FORMS = [
    ("vredsum", "e32, m8", "vredsum.vs v1, v8, v2", 32, "reduction"),
    ("vwredsum", "e16, m8", "vwredsum.vs v1, v8, v2", 32, "reduction"),
    ("vslideup", "e32, m8", "vslideup.vi v16, v8, 5", 32, "destination"),
    ("vslidedown", "e32, m8", "vslidedown.vx v16, v8, a1", 32, "destination"),
    ("vslide1up", "e32, m8", "vslide1up.vx v16, v8, a1", 32, "destination"),
    ("vslide1down", "e32, m8", "vslide1down.vx v16, v8, a1", 32, "destination"),
    ("vrgather.vv", "e32, m4", "vrgather.vv v16, v8, v24", 16, "gather"),
    ("vrgather.vx", "e32, m8", "vrgather.vx v16, v8, a1", 32, "destination"),
    ("vrgatherei16", "e32, m4", "vrgatherei16.vv v16, v8, v24", 16, "gather"),
    ("vrgatherei16 e8", "e8, m2", "vrgatherei16.vv v16, v8, v24", 8, "gather"),
    ("vcompress", "e32, m8", "vcompress.vm v16, v8, v3", 32, "compress"),
    ("vmv.s.x", "e32, m8", "vmv.s.x v16, a1", 0, "four"),
    ("vmand", "e8, m8", "vmand.mm v16, v3, v4", 4, "four"),
    ("vcpop", "e8, m8", "vcpop.m a5, v3", 4, "scalar"),
    ("vfirst", "e8, m8", "vfirst.m a5, v3", 4, "scalar"),
    ("vmsbf", "e8, m8", "vmsbf.m v16, v3", 4, "four"),
    ("viota", "e32, m8", "viota.m v16, v3", 4, "destination"),
    ("vid", "e32, m8", "vid.v v16", 0, "destination"),
]


def rate_forms(group):
    return [(number, form) for number, form in enumerate(PERM_RATE_FORMS) if isa.BY_MNEMONIC[form[2].split()[0]].group == group]


def perm_rate_stream(group=isa.GROUP_PERM):
    """Each form of the group alone at its largest register group, behind a barrier, for its rate on the write bus."""
    writer = CoverWriter(0, f"{group}_rate")
    writer.emit("li a1, 5")
    writer.emit("vsetvli t0, x0, e16, m4, tu, mu")
    writer.emit("vand.vi v24, v24, 15")
    for number, (_, vtype, line, _, _) in rate_forms(group):
        writer.emit("csrr a4, vxsat")
        writer.emit(f"vsetvli t0, x0, {vtype}, tu, mu")
        writer.label(f"rate_{number}")
        writer.emit(line)
        if line.split()[0] in ("vcpop.m", "vfirst.m"):
            writer.store_result("a5")
    return writer.write(), writer.results


def split_load_stream(count=24):
    """Single-register loads across a 4 KB boundary, two bursts each, so that the eight loads the LSU
    table holds keep 16 reads outstanding."""
    writer = CoverWriter(0, f"split_loads_{count}")
    writer.emit("li a6, 32")
    writer.emit("vsetvli t0, a6, e32, m1, ta, ma")
    writer.emit("csrr a4, vxsat")
    writer.emit("li t2, 4096 - 64")
    writer.emit("add a1, s0, t2")
    for index in range(count):
        if index == 0:
            writer.label("stream_start")
        writer.emit(f"vle32.v v{1 + index % 31}, (a1)")
    return writer.write()
