import random

from cover_streams import data_lines
from program import BUILD

from scpmodel import asm, isa

ARENA_BYTES = 16384
GRANULES = ARENA_BYTES // 32
REGION_COUNT = 8
PERM_R = 1
PERM_W = 2

# v0 holds the mask, v24 to v27 the indices, and loads and stores use v1 to v23
DATA_REGISTERS = range(1, 24)
INDEX_REGISTER = 24
INDEX_TABLE_BYTES = 512
FAULT_LOG_ENTRIES = 128

LMUL_OF = {0.25: "mf4", 0.5: "mf2", 1: "m1", 2: "m2", 4: "m4", 8: "m8"}


class SweepWriter:
    def __init__(self, seed, name):
        self.random = random.Random(seed)
        self.name = name
        self.lines = []
        self.data = []
        self.log_entries = FAULT_LOG_ENTRIES

    def emit(self, *lines):
        self.lines.extend(f"  {line}" for line in lines)

    def label(self, name):
        self.lines.append(f"{name}:")

    def handler(self):
        """Log cause, tval, vstart and the offset of the trapping instruction, then skip it."""
        return [
            "handler:",
            "  csrr t6, vstart",
            "  csrr t3, mcause",
            "  csrr t4, mtval",
            "  csrr t5, mepc",
            "  la t2, faults",
            "  lw t1, 0(t2)",
            "  addi t0, t1, 1",
            "  sw t0, 0(t2)",
            "  slli t1, t1, 4",
            "  add t2, t2, t1",
            "  sw t3, 4(t2)",
            "  sw t4, 8(t2)",
            "  la t0, _start",
            "  sub t5, t5, t0",
            "  sw t5, 12(t2)",
            "  sw t6, 16(t2)",
            "  skip_trapped",
            "  mret",
        ]

    def source(self, prologue=()):
        text = ['#include "case.h"', "", "  .text", "  .globl _start", "_start:", "  install_handler", "  init_vregs"]
        text += [f"  {line}" for line in prologue]
        text += self.lines
        text += ["", "  dump_and_exit", ""]
        text += self.handler()
        text += ["", "  .data"]
        for label, data in self.data:
            text += data_lines(label, data)
        text += ["  .balign 64", "faults:", f"  .space {4 + 16 * self.log_entries}", "", "  case_data", ""]
        return "\n".join(text)

    def write(self, prologue=()):
        directory = BUILD / "streams"
        directory.mkdir(parents=True, exist_ok=True)
        path = directory / f"{self.name}.S"
        path.write_text(self.source(prologue))
        return path


# region checks

REGION_SWEEP_SEEDS = {"region_sweep_fast": [0x2E61_0001], "region_sweep_lat40": [0x2E61_0003], "region_race_lat40": [0x2E61_0005]}


class RegionSweep(SweepWriter):
    """Episodes of eight random regions over an arena, each followed by random loads and stores at its edges."""

    def __init__(self, seed, race=False):
        super().__init__(seed, f"region_{'race' if race else 'sweep'}_{seed:08x}")
        self.race = race
        self.episodes = []
        self.data.append(("arena_pad", bytes(4096 - 64)))
        self.data.append(("arena", bytes(self.random.getrandbits(8) for _ in range(ARENA_BYTES))))
        self.loaded = []
        self.saved = 0

    def region_set(self):
        """Eight (first granule, last granule, perm) triples: a partition of spans, overlaps and empty regions."""
        rng = self.random
        cuts = sorted(rng.sample(range(1, GRANULES), rng.randint(2, 5)))
        spans = list(zip([0] + cuts, [c - 1 for c in cuts] + [GRANULES - 1]))
        regions = []
        for first, last in spans:
            if rng.random() < 0.2:
                continue
            regions.append((first, last, rng.choice([PERM_R, PERM_W, PERM_R | PERM_W, PERM_R | PERM_W])))
        while len(regions) < REGION_COUNT:
            roll = rng.random()
            first = rng.randrange(GRANULES)
            last = min(GRANULES - 1, first + rng.randint(0, 40))
            if roll < 0.35:
                regions.append((first, last, rng.choice([PERM_R, PERM_W])))
            elif roll < 0.55:
                # base above limit permits nothing
                regions.append((last + rng.randint(1, 8), first, PERM_R | PERM_W))
            elif roll < 0.75:
                regions.append((first, last, 0))
            else:
                regions.append((0, -1, 0))
        regions = regions[:REGION_COUNT]
        rng.shuffle(regions)
        return regions

    def configure(self, regions):
        rng = self.random
        for index, (first, last, perm) in enumerate(regions):
            # the low bits of base and limit and the upper bits of perm read 0
            self.emit(f"li t0, {first * 32 + rng.randrange(32)}", "add t0, s1, t0", f"csrw SCP_CSR_SCPRBASE({index}), t0")
            self.emit(f"li t0, {last * 32 + rng.randrange(32)}", "add t0, s1, t0", f"csrw SCP_CSR_SCPRLIMIT({index}), t0")
            self.emit(f"li t0, {perm | rng.getrandbits(8) << 2}", f"csrw SCP_CSR_SCPRPERM({index}), t0")

    def region_change(self):
        """A new permission or limit for one region, right behind accesses that may still be in flight."""
        rng = self.random
        index = rng.randrange(REGION_COUNT)
        if rng.random() < 0.7:
            self.emit(f"li t0, {rng.randrange(4)}", f"csrw SCP_CSR_SCPRPERM({index}), t0")
        else:
            self.emit(f"li t0, {rng.randrange(GRANULES) * 32}", "add t0, s1, t0", f"csrw SCP_CSR_SCPRLIMIT({index}), t0")

    def open_memory(self):
        self.emit("csrw SCP_CSR_SCPRBASE(0), x0", "li t0, -32", "csrw SCP_CSR_SCPRLIMIT(0), t0", "li t0, 3", "csrw SCP_CSR_SCPRPERM(0), t0")

    def save_loaded(self):
        """Store every register the last episode loaded, so that no load result is lost to a later one."""
        for register in sorted(set(self.loaded)):
            self.emit(f"vs1r.v v{register}, (s2)", "addi s2, s2, 128")
            self.saved += 1
        self.loaded = []

    def tables(self, episode):
        """The index EEW of the episode, its index table and a mask, loaded by whole-register loads that ignore vtype."""
        rng = self.random
        eew = self.index_eew = rng.choice([8, 16, 32])
        values = []
        for _ in range(INDEX_TABLE_BYTES * 8 // eew):
            roll = rng.random()
            if eew == 8:
                value = rng.randrange(0, 256, 4)
            elif roll < 0.75:
                value = rng.randrange(0, min(1 << eew, ARENA_BYTES), 4)
            elif roll < 0.9:
                value = rng.randrange(0, 1 << eew)
            else:
                value = (1 << eew) - rng.randrange(1, 256) if eew == 32 else rng.randrange(0, 1 << eew, 2)
            if rng.random() < 0.03:
                value ^= 1
            values.append(value & ((1 << eew) - 1))
        self.data.append((f"index_{episode}", b"".join(v.to_bytes(eew // 8, "little") for v in values)))
        density = rng.choice([0.3, 0.7, 0.9])
        mask = bytes(sum(1 << bit for bit in range(8) if rng.random() < density) for _ in range(128))
        self.data.append((f"mask_{episode}", mask))
        self.emit(f"la t0, index_{episode}", f"vl4re{eew}.v v{INDEX_REGISTER}, (t0)")
        self.emit(f"la t0, mask_{episode}", "vl1re8.v v0, (t0)")

    def vtype(self, emul_limit=8, data_eew=None):
        """A vsetvli for a random SEW and LMUL, keeping the EMUL of data_eew inside 1/8 to emul_limit."""
        rng = self.random
        while True:
            sew = rng.choice([8, 16, 32])
            lmul = rng.choice([0.25, 0.5, 1, 1, 2, 4, 8])
            if lmul * 32 < sew:
                continue
            if data_eew is not None and not 0.125 <= data_eew / sew * lmul <= emul_limit:
                continue
            break
        vlmax = int(1024 * lmul) // sew
        roll = rng.random()
        avl = vlmax if roll < 0.4 else rng.randint(1, vlmax) if roll < 0.95 else 0
        policy = f"{rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}"
        self.emit(f"li t1, {avl}", f"vsetvli t0, t1, e{sew}, {LMUL_OF[lmul]}, {policy}")
        return sew, lmul

    def group(self, registers):
        """A group of registers aligned to its size inside v1 to v23."""
        step = max(1, registers)
        choices = [r for r in DATA_REGISTERS if r % step == 0 and r + registers - 1 <= 23]
        return self.random.choice(choices)

    def base(self, regions, span, store):
        """An address inside a region that permits the access, near the edge of a region, or near the ends of the arena."""
        rng = self.random
        wanted = PERM_W if store else PERM_R
        inside = [(first, last) for first, last, perm in regions if perm & wanted and 0 <= first <= last < GRANULES]
        if inside and rng.random() < 0.4:
            first, last = rng.choice(inside)
            return first * 32 + rng.randrange(0, max(1, (last - first + 1) * 32 - min(span, 256)))
        edges = [0, GRANULES]
        for first, last, _ in regions:
            if 0 <= first < GRANULES:
                edges.append(first)
            if 0 <= last < GRANULES:
                edges.append(last + 1)
        edge = rng.choice(edges) * 32
        offset = edge - rng.randint(0, max(32, span))
        return max(-512, min(ARENA_BYTES + 256, offset))

    def access(self, regions):
        rng = self.random
        kind = rng.choice(["unit", "unit", "strided", "indexed", "segment", "fault_first", "whole", "mask"])
        store = rng.random() < 0.45 and kind != "fault_first"
        masked = rng.random() < 0.3 and kind not in ("whole", "mask")
        eew = rng.choice([8, 16, 32])
        vm = 0 if masked else 1
        second = None
        if kind == "whole":
            count = rng.choice([1, 2, 4, 8])
            register = self.group(count)
            mnemonic = f"vs{count}r.v" if store else f"vl{count}re{eew}.v"
            span = count * 128
            registers = count
        else:
            if kind == "indexed":
                index_eew = self.index_eew
                sew, lmul = self.vtype(emul_limit=4, data_eew=index_eew)
                nf = rng.choice([1, 1, 2]) if lmul <= 4 else 1
                segment = f"seg{nf}" if nf > 1 else ""
                letter = rng.choice(["u", "o"])
                mnemonic = f"v{'s' if store else 'l'}{letter}x{segment}ei{index_eew}.v"
                second = INDEX_REGISTER
                registers = nf * max(1, int(lmul))
                span = 4096
            elif kind == "mask":
                sew, lmul = self.vtype()
                mnemonic = "vsm.v" if store else "vlm.v"
                registers = 1
                span = 128
            else:
                sew, lmul = self.vtype(data_eew=eew)
                emul = max(1, int(eew / sew * lmul))
                vlmax = int(1024 * lmul) // sew
                nf = 1
                if (kind == "segment" or kind == "strided" and rng.random() < 0.3) and emul <= 4:
                    nf = rng.randint(2, 8 // emul)
                segment = f"seg{nf}" if nf > 1 else ""
                registers = nf * emul
                span = vlmax * nf * eew // 8
                if kind == "strided":
                    size = eew // 8
                    stride = rng.choice([size, 2 * size, -size, 0, 3 * size, 96, -32, 4 * size * nf, size + 1])
                    self.emit(f"li s4, {stride}")
                    mnemonic = f"v{'s' if store else 'l'}s{segment}e{eew}.v"
                    second = 20
                    span = abs(stride) * vlmax + nf * size
                elif kind == "fault_first":
                    mnemonic = f"vl{segment}e{eew}ff.v"
                elif kind == "segment":
                    mnemonic = f"v{'s' if store else 'l'}{segment}e{eew}.v"
                else:
                    mnemonic = f"v{'s' if store else 'l'}e{eew}.v"
            register = self.group(registers)
        offset = self.base(regions, span, store)
        if rng.random() < 0.9 and kind not in ("mask",):
            offset -= offset % (eew // 8)
        self.emit(f"li a1, {offset}", "add a1, s1, a1")
        if rng.random() < 0.12:
            self.emit(f"li t0, {rng.randint(1, 40)}", "csrw vstart, t0")
        self.emit(asm.mem_text(mnemonic, register, 11, second, vm=vm))
        if not store:
            self.loaded.extend(range(register, register + registers))

    def episode(self, index, accesses):
        self.emit("", f"# episode {index}")
        self.open_memory()
        self.save_loaded()
        self.tables(index)
        self.emit("csrr s9, vxsat")
        regions = self.region_set()
        self.episodes.append(regions)
        self.configure(regions)
        for _ in range(accesses):
            self.access(regions)
            if self.race and self.random.random() < 0.4:
                self.region_change()
        self.emit("csrr s9, vxsat")

    def build(self, episodes=6, accesses=9):
        for index in range(episodes):
            self.episode(index, accesses)
        self.emit("", "# registers of the last episode, then the whole memory for the dump")
        self.open_memory()
        self.save_loaded()
        self.data.append(("saved", bytes(128 * (self.saved + 1))))
        path = self.write(prologue=["la s1, arena", "la s2, saved"])
        return path, self.episodes


def region_sweep(seed, race=False):
    return RegionSweep(seed, race).build()


# vtype, vl and the CSRs

CONFIG_SWEEP_SEEDS = [0xC5F6_0001, 0xC5F6_0002, 0xC5F6_0003]

CSR_FORMS = ("csrrw", "csrrs", "csrrc", "csrrwi", "csrrsi", "csrrci")
CSRS = [0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22, 0x800, 0x801, 0x802] + list(range(0x810, 0x828))
READ_ONLY = (0xC20, 0xC21, 0xC22, 0x802)

# a5 takes results, a6 carries AVL and CSR sources, a7 the vtype of vsetvl
RESULT, SOURCE, VTYPE = 15, 16, 17

# instructions that depend on vtype, and whole-register moves, which do not
VTYPE_USERS = [
    "vadd.vv v1, v2, v3",
    "vid.v v4",
    "vmv.x.s a5, v5",
    "vsll.vi v6, v7, 3",
    "vredsum.vs v8, v9, v10",
    "vcpop.m a5, v11",
    "vmv1r.v v12, v13",
    "vmv2r.v v14, v16",
]


class ConfigSweep(SweepWriter):
    """Random vset{i}vl{i} over the whole vtype field, CSR accesses of every form, and the reads that show their effect."""

    def __init__(self, seed):
        super().__init__(seed, f"config_sweep_{seed:08x}")

    def vtype_value(self, bits):
        rng = self.random
        roll = rng.random()
        sew = rng.choice([0, 1, 2]) if roll < 0.75 else rng.randrange(8)
        lmul = rng.choice([0, 1, 2, 3, 6, 7]) if rng.random() < 0.8 else rng.randrange(8)
        value = lmul | sew << 3 | rng.getrandbits(2) << 6
        if rng.random() < 0.1:
            value |= 1 << rng.randrange(8, bits)
        return value

    def avl(self):
        rng = self.random
        return rng.choice([0, 1, rng.randint(2, 300), 32, 64, 128, 256, 512, 1024, 1025, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF])

    def vset(self):
        rng = self.random
        rd = rng.choice([0, RESULT, RESULT])
        roll = rng.random()
        if roll < 0.45:
            rs1 = rng.choice([0, SOURCE, SOURCE])
            self.emit(f"li x{SOURCE}, {self.avl()}")
            word = asm.vsetvli(rd, rs1, self.vtype_value(11))
        elif roll < 0.7:
            word = asm.vsetivli(rd, rng.randrange(32), self.vtype_value(10))
        elif roll < 0.92:
            rs1 = rng.choice([0, SOURCE, SOURCE])
            value = self.vtype_value(31)
            if rng.random() < 0.1:
                value |= 1 << 31
            self.emit(f"li x{SOURCE}, {self.avl()}", f"li x{VTYPE}, {value}")
            word = asm.vsetvl(rd, rs1, VTYPE)
        else:
            # vsetvl with bits 29 to 25 set is illegal
            word = asm.vsetvl(rd, SOURCE, VTYPE) | rng.randrange(1, 32) << 25
        self.emit(f".word {word:#010x}")

    def csr(self):
        rng = self.random
        number = rng.choice(CSRS + [0x008, 0x00A, 0x00F, 0x800, 0xC20, 0xC21] * 2)
        form = rng.choice(CSR_FORMS)
        rd = rng.choice([0, RESULT])
        if form.endswith("i"):
            source = rng.choice([0, rng.randrange(32)])
        else:
            source = rng.choice([0, SOURCE, SOURCE])
            if source:
                value = rng.getrandbits(32) if rng.random() < 0.5 else rng.getrandbits(rng.randint(1, 11))
                self.emit(f"li x{SOURCE}, {value}")
        # region 0 keeps the memory open for the register dump
        if 0x810 <= number < 0x828 and number & 7 == 0 and (source or form == "csrrw"):
            number += rng.randint(1, 7)
        self.emit(f".word {asm.csr(form, rd, number, source):#010x}")

    def step(self):
        rng = self.random
        roll = rng.random()
        if roll < 0.3:
            self.vset()
            self.emit("csrr a5, vl", "csrr a5, vtype")
        elif roll < 0.6:
            self.csr()
        elif roll < 0.9:
            self.emit(rng.choice(VTYPE_USERS))
        else:
            self.emit(f"li a5, {rng.randrange(1, 1100)}", "csrw vstart, a5")
        if rng.random() < 0.25:
            self.emit("csrr a5, vstart")

    def build(self, steps=220):
        # reset values of every CSR, then the memory opened for the case macros
        for number in CSRS:
            self.emit(f"csrr a5, {number:#x}")
        self.emit("csrw SCP_CSR_SCPRBASE(0), x0", "li t0, -32", "csrw SCP_CSR_SCPRLIMIT(0), t0", "li t0, 3", "csrw SCP_CSR_SCPRPERM(0), t0")
        self.emit("init_vregs", "csrwi vstart, 0")
        for _ in range(steps):
            self.step()
        return self.write()

    def source(self, prologue=()):
        text = super().source(prologue)
        return text.replace("  install_handler\n  init_vregs\n", "  install_handler\n", 1)


def config_sweep(seed):
    return ConfigSweep(seed).build()


# custom instructions under every policy

CUSTOM_SWEEP_SEEDS = [0xD07C_0001, 0xD07C_0002]
TABLE_WORDS = 2048
DOT_FORMS = ["scp.vqdot.vv", "scp.vqdot.vx", "scp.vqdotus.vv", "scp.vqdotus.vx", "scp.vqdotu.vv", "scp.vqdotu.vx"]


class CustomSweep(SweepWriter):
    """scp.vqdot* and scp.vrq at every LMUL with random vl, vstart, mask, policies, vxrm and trap enables.

    Accumulators sit near the ends of int32 and shifts are small, so overflows and saturations fall in
    the body, the prestart, the tail and on inactive elements. The handler clears both trap enables and
    resumes from vstart.
    """

    def __init__(self, seed):
        super().__init__(seed, f"custom_sweep_{seed:08x}")
        rng = self.random
        accumulators = []
        for _ in range(TABLE_WORDS):
            roll = rng.random()
            if roll < 0.04:
                value = (1 << 31) - rng.randint(1, 60000)
            elif roll < 0.08:
                value = -(1 << 31) + rng.randint(0, 60000)
            elif roll < 0.5:
                value = rng.randint(-(1 << 20), 1 << 20)
            else:
                value = rng.randint(-(1 << 31), (1 << 31) - 1)
            accumulators.append(value)
        multipliers = [rng.choice([-(1 << 31), (1 << 31) - 1, rng.randint(-(1 << 31), (1 << 31) - 1)]) if rng.random() < 0.1
                       else rng.randint(1 << 28, 1 << 30) for _ in range(TABLE_WORDS)]
        shifts = [rng.choice([0, 1, 2, 5, 8, 12, 16, 20, 24, 31]) | rng.getrandbits(27) << 5 * (rng.random() < 0.2)
                  for _ in range(TABLE_WORDS)]
        self.data.append(("accumulators", words(accumulators)))
        self.data.append(("multipliers", words(multipliers)))
        self.data.append(("shifts", words(shifts)))
        self.data.append(("operands", bytes(rng.getrandbits(8) for _ in range(4 * TABLE_WORDS))))
        self.data.append(("masks", bytes(rng.getrandbits(8) & rng.getrandbits(8) | rng.getrandbits(8) for _ in range(1024))))
        self.results = 0

    def reload(self, register, count, table):
        offset = self.random.randrange(0, TABLE_WORDS - 32 * count + 1) * 4
        self.emit(f"la t0, {table}", f"li t1, {offset}", "add t0, t0, t1", f"vl{count}re32.v v{register}, (t0)")

    def save(self, register, count):
        self.emit(f"vs{count}r.v v{register}, (s2)", f"addi s2, s2, {128 * count}")
        self.results += count

    def configure(self, lmul):
        rng = self.random
        vlmax = 32 * lmul
        roll = rng.random()
        avl = vlmax if roll < 0.45 else rng.randint(1, vlmax) if roll < 0.93 else 0
        self.emit(f"li t1, {avl}", f"vsetvli t0, t1, e32, m{lmul}, {rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}")
        self.emit(f"csrwi vxrm, {rng.randrange(4)}", f"csrwi SCP_CSR_SCPTRAP, {rng.choice([0, 1, 2, 3, 3])}")
        if rng.random() < 0.3:
            self.emit("la t0, masks", f"li t1, {rng.randrange(0, 1024 - 128, 32)}", "add t0, t0, t1", "vl1re8.v v0, (t0)")
        return avl

    def vstart(self, avl):
        if self.random.random() < 0.3:
            self.emit(f"li t0, {self.random.randint(1, max(1, avl + 2))}", "csrw vstart, t0")

    def groups(self, lmul, count):
        """count distinct groups of lmul registers, none of them holding v0."""
        return self.random.sample([r for r in range(lmul, 32, lmul) if r + lmul <= 32], count)

    def dot(self, lmul):
        rng = self.random
        avl = self.configure(lmul)
        mnemonic = rng.choice(DOT_FORMS)
        vd, vs2, vs1 = self.groups(lmul, 3)
        # the sources may overlap the accumulators and each other
        if rng.random() < 0.15:
            vs2 = vd
        if rng.random() < 0.15:
            vs1 = vs2
        self.reload(vs2, lmul, "operands")
        if vs1 != vs2:
            self.reload(vs1, lmul, "operands")
        if vd not in (vs1, vs2):
            self.reload(vd, lmul, "accumulators")
        self.emit(f"li s4, {rng.getrandbits(32)}")
        masked = rng.random() < 0.35
        operands = {"vd": vd, "vs2": vs2, "vs1": vs1, "rs1": 20}
        self.vstart(avl)
        syntax = ("vd", "vs2", "vs1") if mnemonic.endswith(".vv") else ("vd", "vs2", "rs1")
        self.emit(asm.text(mnemonic, *[operands[name] for name in syntax], vm=0 if masked else 1))
        self.save(vd, lmul)

    def requantize(self, lmul):
        rng = self.random
        avl = self.configure(lmul)
        outputs = max(1, lmul // 4)
        while True:
            vs2, vs1 = self.groups(lmul, 2)
            if vs1 + 2 * lmul > 32 or vs2 in range(vs1 + lmul, vs1 + 2 * lmul):
                continue
            candidates = [r for r in range(outputs, 32, outputs)
                          if not set(range(r, r + outputs)) & set(range(vs1, vs1 + 2 * lmul))
                          and (r == vs2 or not set(range(r, r + outputs)) & set(range(vs2, vs2 + lmul)))]
            if candidates:
                break
        vd = vs2 if rng.random() < 0.3 else rng.choice(candidates)
        self.reload(vs1, lmul, "multipliers")
        self.reload(vs1 + lmul, lmul, "shifts")
        self.reload(vs2, lmul, "accumulators")
        self.emit(f"li s4, {rng.choice([0, 3, -7, 100, -128, 127, 1 << 20, -(1 << 31), (1 << 31) - 1])}")
        masked = rng.random() < 0.35
        self.vstart(avl)
        self.emit(f".word {asm.vrq(vd, vs2, vs1, 20, vm=0 if masked else 1):#010x}")
        self.save(vd, outputs)

    def build(self, count=40):
        rng = self.random
        for index in range(count):
            lmul = rng.choice([1, 2, 4, 8])
            self.emit("", f"# step {index}")
            if rng.random() < 0.55:
                self.dot(lmul)
            else:
                self.requantize(lmul)
            if rng.random() < 0.3:
                self.emit("csrr a5, vxsat")
        self.data.append(("saved", bytes(128 * (self.results + 1))))
        return self.write(prologue=["la s2, saved"])

    def handler(self):
        lines = super().handler()
        return lines[:-2] + ["  csrw SCP_CSR_SCPTRAP, x0", "  mret"]


def words(values):
    return b"".join((value & 0xFFFFFFFF).to_bytes(4, "little") for value in values)


def custom_sweep(seed):
    return CustomSweep(seed).build()


# multiply rates

# form, SEW of the sources, LMUL, whether the destination is twice as wide
MAC_RATE_FORMS = [
    (form, sew, lmul, False)
    for form in ("vmul.vv", "vmulh.vx", "vmulhsu.vv", "vmacc.vv", "vnmsub.vx", "vsmul.vv")
    for sew in (8, 16, 32)
    for lmul in (2, 8)
] + [
    (form, sew, lmul, True)
    for form in ("vwmul.vv", "vwmulsu.vx", "vwmaccu.vv", "vwmacc.vx", "vwmaccsu.vv", "vwmaccus.vx")
    for sew in (8, 16)
    for lmul in (1, 4)
] + [("scp.vqdot.vv", 32, lmul, False) for lmul in (1, 8)] + [("scp.vqdotus.vx", 32, 4, False)]


def mac_rate_program():
    """Each form twice in a row on separate registers at vl = VLMAX, behind a vxsat read that empties the unit."""
    writer = SweepWriter(0, "mac_rate")
    for number, (form, sew, lmul, wide) in enumerate(MAC_RATE_FORMS):
        destination = 2 * lmul if wide else lmul
        first, second = (8, 0) if destination == 8 else (8, 8 + destination) if destination < 8 else (0, 8)
        writer.emit("", "csrr a5, vxsat", f"vsetvli t0, x0, e{sew}, m{lmul}, ta, ma", "li s4, 0x5a3c9617")
        for suffix, vd in (("a", first), ("b", second)):
            writer.label(f"rate_{number}_{suffix}")
            second_source = 20 if form.endswith(".vx") else 24
            if form.startswith("scp."):
                writer.emit(asm.text(form, vd, 16, second_source))
            elif form.startswith(("vmacc", "vnmsub", "vwmacc")):
                writer.emit(f"{form} v{vd}, {'x' if second_source == 20 else 'v'}{second_source}, v16")
            else:
                writer.emit(f"{form} v{vd}, v16, {'x' if second_source == 20 else 'v'}{second_source}")
    return writer.write()


# chained pairs with a competing vmv.x.s

# unit, producer vtype, producer, consumer vtype where it differs, consumer
CHAIN_MOVE_PAIRS = [
    ("alu", "e32, m4, ta, ma", "vadd.vv v8, v16, v24", None, "vadd.vv v12, v8, v20"),
    ("mul", "e8, m4, ta, ma", "vmul.vv v8, v16, v24", None, "vadd.vv v12, v8, v20"),
    ("dot", "e32, m4, ta, ma", "SCP_VQDOT_VV(8, 16, 24, 1)", None, "vadd.vv v12, v8, v20"),
    ("rq", "e32, m4, ta, ma", "SCP_VRQ(4, 8, 16, s4, 1)", "e8, m1, ta, ma", "vxor.vv v5, v4, v6"),
    ("slide", "e32, m4, ta, ma", "vslidedown.vi v8, v16, 3", None, "vadd.vv v12, v8, v20"),
    ("gather", "e16, m2, tu, mu", "vrgather.vi v8, v16, 5", None, "vsub.vv v12, v8, v20"),
    ("id", "e32, m4, ta, ma", "vid.v v8", None, "vadd.vv v12, v8, v20"),
    ("iota", "e8, m2, ta, ma", "viota.m v8, v3", None, "vadd.vv v12, v8, v20"),
    ("mask", "e8, m1, ta, ma", "vmand.mm v1, v2, v3", None, "vadd.vv v5, v1, v6"),
]
CHAIN_MOVE_FILLERS = 10
CHAIN_MOVE_POSITIONS = ["ahead", "between"] + [f"after{count}" for count in range(CHAIN_MOVE_FILLERS + 1)]


def chain_move_program():
    """Each pair behind a vxsat read that empties the unit, with a vmv.x.s of v31 ahead of the producer,
    between producer and consumer, or behind the consumer after 0 to CHAIN_MOVE_FILLERS vsetvli.

    v31 is written only by the register loads at the start, so the move never waits for a source. A
    vsetvli that keeps vtype and vl is answered at decode and delays the move by one issue cycle."""
    writer = SweepWriter(0, "chain_move")
    writer.emit("li s4, -3")
    blocks = []
    for unit, producer_vtype, producer, consumer_vtype, consumer in CHAIN_MOVE_PAIRS:
        for position in CHAIN_MOVE_POSITIONS:
            prefix = f"move_{unit}_{position}"
            writer.emit("", "csrr a4, vxsat", f"vsetvli t0, x0, {producer_vtype}")
            if position == "ahead":
                writer.label(f"{prefix}_move")
                writer.emit("vmv.x.s a5, v31")
            writer.label(f"{prefix}_producer")
            writer.emit(producer)
            if consumer_vtype:
                writer.emit(f"vsetvli t0, x0, {consumer_vtype}")
            if position == "between":
                writer.label(f"{prefix}_move")
                writer.emit("vmv.x.s a5, v31")
            writer.label(f"{prefix}_consumer")
            writer.emit(consumer)
            if position.startswith("after"):
                fillers = int(position[len("after"):])
                writer.emit(*[f"vsetvli x0, x0, {consumer_vtype or producer_vtype}"] * fillers)
                writer.label(f"{prefix}_move")
                writer.emit("vmv.x.s a5, v31")
            blocks.append((unit, position))
    return writer.write(), blocks


# decode of random words

DECODE_SWEEP_SEEDS = [0xDEC0_0001, 0xDEC0_0002]

# divides and full gathers take hundreds of cycles at a large LMUL, and other tests cover them
SLOW_WORDS = {(isa.OPMVV, f) for f in range(0b100000, 0b100100)} | {(isa.OPMVX, f) for f in range(0b100000, 0b100100)}
SLOW_WORDS |= {(isa.OPIVV, 0b001100), (isa.OPIVV, 0b001110)}
DECODE_ARENA = 4096


class DecodeSweep(SweepWriter):
    """Random words in the vector opcodes, half of them built from the instruction table with random
    registers and half with random fields, under random vtype, vl and vstart."""

    def __init__(self, seed):
        super().__init__(seed, f"decode_sweep_{seed:08x}")
        self.log_entries = 400
        self.data.append(("arena", bytes(self.random.getrandbits(8) for _ in range(DECODE_ARENA))))

    def register(self):
        rng = self.random
        return rng.choice([0, 8, 16, 24, 4, 12, 2, 6]) if rng.random() < 0.6 else rng.randrange(32)

    def slow(self, word):
        opcode, funct3, funct6 = word & 0x7F, word >> 12 & 7, word >> 26
        return opcode == isa.OPCODE_OPV and (funct3, funct6) in SLOW_WORDS

    def table_word(self):
        rng = self.random
        entry = rng.choice([e for e in isa.ENTRIES if e.opcode == isa.OPCODE_OPV])
        operands = []
        for name in entry.syntax:
            if name in ("rs1", "rd"):
                operands.append(rng.randrange(8, 28))
            elif name == "imm":
                operands.append(rng.randrange(32))
            else:
                operands.append(self.register())
        return asm.encode(entry.mnemonic, *operands, vm=rng.getrandbits(1))

    def memory_word(self):
        rng = self.random
        store = rng.random() < 0.4
        word = isa.OPCODE_STORE if store else isa.OPCODE_LOAD
        word |= self.register() << 7
        word |= rng.choice([0, 5, 6, 0, 5, 6, 7, 1, 2, 3, 4]) << 12
        word |= rng.randrange(8, 28) << 15
        mop = rng.randrange(4)
        field2 = rng.choice([0, 0, 8, 11, 16, rng.randrange(32)]) if mop == 0 else self.register() if mop & 1 else rng.randrange(8, 28)
        word |= field2 << 20
        word |= rng.getrandbits(1) << 25 | mop << 26
        word |= (rng.random() < 0.08) << 28
        word |= rng.choice([0, 0, 0, 1, 2, 3, 7, rng.randrange(8)]) << 29
        return word

    def custom_word(self):
        rng = self.random
        if rng.random() < 0.5:
            return asm.vrq(self.register(), self.register(), self.register(), rng.randrange(8, 28), rng.getrandbits(1)) | (
                (rng.random() < 0.1) << 26)
        funct3 = rng.choice([0, 4, 0, 4, rng.randrange(8)])
        funct6 = rng.choice([0, 1, 2, 0, 1, 2, rng.randrange(64)])
        return (isa.OPCODE_CUSTOM2 | self.register() << 7 | funct3 << 12 | self.register() << 15 | self.register() << 20
                | rng.getrandbits(1) << 25 | funct6 << 26)

    def random_word(self):
        rng = self.random
        word = isa.OPCODE_OPV | rng.getrandbits(25) << 7
        if word >> 12 & 7 == 7 and rng.random() < 0.7:
            word &= ~(7 << 12)
        return word

    def word(self):
        rng = self.random
        while True:
            roll = rng.random()
            if roll < 0.45:
                word = self.table_word()
            elif roll < 0.65:
                word = self.memory_word()
            elif roll < 0.8:
                word = self.custom_word()
            else:
                word = self.random_word()
            if not self.slow(word):
                return word

    def scalars(self):
        rng = self.random
        # s1 (x9) keeps the arena address, which a word may have overwritten
        self.emit("la s1, arena")
        for register in [r for r in range(8, 28) if r != 9]:
            offset = rng.randrange(0, DECODE_ARENA, 4) if rng.random() < 0.8 else rng.randrange(0, DECODE_ARENA)
            self.emit(f"li x{register}, {offset}", f"add x{register}, x{register}, s1")

    def build(self, count=260):
        rng = self.random
        # region 0 covers only the arena while the words run
        self.emit("la t0, arena", "csrw SCP_CSR_SCPRBASE(0), t0", f"li t1, {DECODE_ARENA - 32}",
                  "add t0, t0, t1", "csrw SCP_CSR_SCPRLIMIT(0), t0")
        self.scalars()
        for index in range(count):
            if index % 20 == 0:
                sew = rng.choice([8, 16, 32])
                lmul = rng.choice([l for l in ("mf4", "mf2", "m1", "m2", "m4", "m8") if {"mf4": 0.25, "mf2": 0.5}.get(l, 1) * 32 >= sew])
                self.emit(f"li t1, {rng.choice([0, 1, 17, 64, 1024])}",
                          f"vsetvli t0, t1, e{sew}, {lmul}, {rng.choice(['ta', 'tu'])}, {rng.choice(['ma', 'mu'])}")
                self.emit(f"csrwi vxrm, {rng.randrange(4)}", f"csrwi SCP_CSR_SCPTRAP, {rng.randrange(4)}")
            if rng.random() < 0.08:
                self.emit(f"li t0, {rng.randrange(1, 80)}", "csrw vstart, t0")
            self.emit(f".word {self.word():#010x}")
            if index % 40 == 39:
                self.scalars()
        self.emit("csrw SCP_CSR_SCPRBASE(0), x0", "li t0, -32", "csrw SCP_CSR_SCPRLIMIT(0), t0")
        return self.write()


def decode_sweep(seed):
    return DecodeSweep(seed).build()
