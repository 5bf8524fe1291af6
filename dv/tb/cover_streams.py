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

    def case(self, kind, lmul, between, depth=2):
        rng = self.random
        sew = rng.choice([8, 16, 32])
        number = len(self.cases)
        name = f"{kind} m{lmul}{' between' if between else ''}{' three-deep' if depth == 3 else ''}"
        self.emit("")
        self.emit(f"# {name}")
        self.barrier()
        self.emit(f"vsetvli t0, x0, e{sew}, m{lmul}, ta, ma")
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
