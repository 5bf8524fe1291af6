import os
import re
from collections import Counter

import cocotb

import program
import streams
from axi_memory import RESP_DECERR, RESP_SLVERR
from bus_status import use_status_model
from core import CheckFailure
from env import WHOLE_MEMORY
from top_tests import guarded, start

from scpmodel import asm, isa

MIXED_LMULS = {"mf2": 0.5, "m1": 1, "m2": 2, "m4": 4, "m8": 8}
ZERO_POINT = 18
SHIFT_IMMEDIATES = range(-12, 0)
HOT_ACCUMULATORS = [("vor.vx", 0x7FFF0000), ("vor.vx", 0x7FF00000), ("vand.vx", 0x8000FFFF), ("vand.vx", 0x800FFFFF)]
MULTIPLY = [entry for entry in isa.ENTRIES if entry.group == isa.GROUP_MAC and entry.opcode == isa.OPCODE_OPV]
DOTS = [entry for entry in isa.ENTRIES if entry.form == "qdot"]


# 64-byte ranges of the buffer that answer reads, writes or both with an error
READ_ERRORS = (512, 575)
WRITE_ERRORS = (1536, 1599)
ERROR_RANGE = (1024, 1087)


class MixedStreamWriter(streams.FormsStreamWriter):
    """Every unit in one stream, over a small working set of registers so that most instructions
    read or supersede the groups of the few before them.

    Region faults come from accesses that reach the guard page, dot-product overflows from
    accumulators pushed to the edge of int32, and requantize saturation from shifts of 20 to 31 with
    a small zero point. The handler opens the guard page and, on every other trap, clears both trap
    enables. The stream closes the page and sets the enables again later.
    """

    LMULS = MIXED_LMULS

    def __init__(self, seed, name, custom=True, traps=True, status=False):
        super().__init__(seed, name)
        self.custom = custom
        self.traps = traps
        self.status = status
        self.recent = []

    def pick_vtype(self, lmuls, sew):
        """Draw a legal LMUL and SEW into self.lmul and self.sew, and return the LMUL name and VLMAX."""
        rng = self.random
        while True:
            lmul = rng.choice(lmuls)
            chosen = sew or rng.choice([8, 16, 32])
            if self.LMULS[lmul] * 32 >= chosen:
                break
        self.lmul, self.sew = self.LMULS[lmul], chosen
        return lmul, int(1024 * self.lmul // chosen)

    def vsetvli(self, lmuls=tuple(MIXED_LMULS), sew=None):
        rng = self.random
        lmul, vlmax = self.pick_vtype(lmuls, sew)
        avl = rng.choice([vlmax, vlmax, rng.randint(1, vlmax), rng.randint(vlmax, 2 * vlmax), 0])
        tail, mask = rng.choice(["ta", "tu"]), rng.choice(["ma", "mu"])
        self.vl = min(avl, vlmax)
        self.tail_agnostic = tail == "ta"
        self.vtype_text = f"e{self.sew}, {lmul}, {tail}, {mask}"
        self.emit(f"li t1, {avl}")
        self.emit(f"vsetvli t0, t1, {self.vtype_text}")

    def register(self, width=1, avoid=()):
        step = max(1, int(width))
        if self.recent and self.random.random() < 0.6:
            for _ in range(4):
                base = self.random.choice(self.recent[-6:]) // step * step
                span = set(range(base, base + step))
                if base and not any(span & set(range(other, other + max(1, int(size)))) for other, size in avoid):
                    self.recent.append(base)
                    return base
        base = super().register(width, avoid)
        self.recent.append(base)
        return base

    def wide_sew32(self):
        if self.sew != 32 or self.lmul < 1:
            self.vsetvli(("m1", "m2", "m4", "m8"), sew=32)

    def multiply(self):
        rng = self.random
        entry = rng.choice([e for e in MULTIPLY if self.sew < 32 and self.lmul <= 2 or e.form == "arith"])
        single = max(1, self.lmul)
        wide = max(1, 2 * self.lmul)
        sources = [self.register(single), self.register(single)]
        if entry.form == "arith":
            vd = self.register(single)
        else:
            vd = self.register(wide, avoid=[(s, single) for s in sources])
        operands = {"vd": vd, "vs2": sources[0], "vs1": sources[1], "rs1": rng.choice(streams.SCALAR_SOURCES)}
        masked = rng.random() < 0.3
        self.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))

    def dot(self):
        rng = self.random
        self.wide_sew32()
        single = int(self.lmul)
        vd = self.register(single)
        if rng.random() < 0.4:
            mnemonic, value = rng.choice(HOT_ACCUMULATORS)
            self.emit(f"li t4, {value:#x}")
            self.emit(f"{mnemonic} v{vd}, v{vd}, t4")
        operands = {"vd": vd, "vs2": self.register(single), "vs1": self.register(single), "rs1": rng.choice(streams.SCALAR_SOURCES)}
        entry = rng.choice(DOTS)
        masked = rng.random() < 0.3
        self.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))

    def requantize(self):
        rng = self.random
        self.wide_sew32()
        lmul = int(self.lmul)
        outputs = max(1, lmul // 4)
        while True:
            vs2 = self.register(lmul)
            vs1 = rng.randrange(0, 32 - lmul, lmul)
            vd = self.register(outputs)
            masked = rng.random() < 0.3
            destination = set(range(vd, vd + outputs))
            if destination & set(range(vs1, vs1 + 2 * lmul)) or (masked and vd == 0):
                continue
            if destination & set(range(vs2 + 1, vs2 + lmul)):
                continue
            break
        if rng.random() < 0.6:
            self.emit(f"vmv.v.i v{vs1 + lmul}, {rng.choice(SHIFT_IMMEDIATES)}")
        zero = ZERO_POINT if rng.random() < 0.7 else rng.choice(streams.SCALAR_SOURCES)
        self.emit(f".word {asm.vrq(vd, vs2, vs1, zero, vm=0 if masked else 1):#010x}")

    def new_mask(self):
        rng = self.random
        kind = rng.choice(["compare", "logic", "load"])
        if kind == "compare":
            self.emit(f"{rng.choice(['vmslt.vx', 'vmsgtu.vx', 'vmsne.vx'])} v0, v{self.register(max(1, self.lmul))}, t3")
        elif kind == "logic":
            self.emit(f"{rng.choice(['vmand.mm', 'vmxor.mm', 'vmornot.mm'])} v0, v{self.register(1)}, v0")
        else:
            self.emit(f"li t2, {rng.randrange(0, 4096, 32)}")
            self.emit("add t2, s1, t2")
            self.emit("vlm.v v0, (t2)")

    def control(self):
        rng = self.random
        if self.traps and rng.random() < 0.7:
            self.emit(f"li t4, {rng.choice([1, 2, 3, 3])}")
            self.emit("csrw SCP_CSR_SCPTRAP, t4")
        else:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")

    def bus_status(self):
        """A read or clear of the bus-error status, often right behind an access to an erroring range."""
        rng = self.random
        if rng.random() < 0.6:
            first, last = rng.choice([READ_ERRORS, WRITE_ERRORS, ERROR_RANGE])
            size = self.sew // 8
            register = self.register(max(1, self.lmul))
            self.emit(f"li t2, {rng.randrange(first - 64, last, size)}")
            self.emit("add t2, s1, t2")
            self.emit(f"{rng.choice(['vle', 'vse'])}{self.sew}.v v{register}, (t2)")
        access = rng.choice(["csrr t5, SCP_CSR_SCPBUSERR", "csrr t5, SCP_CSR_SCPBUSADDR", "csrrwi t5, SCP_CSR_SCPBUSERR, 1"])
        self.emit(access)

    def guarded_form(self):
        """A strided, indexed, segment or fault-only-first access moved down to reach the guard page."""
        first = len(self.lines)
        self.memory_form()
        self.lines[first:] = [re.sub(r"\bs1\b", "s3", line) for line in self.lines[first:]]

    def guarded(self):
        rng = self.random
        if rng.random() < 0.5:
            self.memory(guard=True)
        else:
            self.guarded_form()
        for _ in range(rng.randint(0, 3)):
            self.step(guarded=False)
        self.emit("csrw SCP_CSR_SCPRPERM(2), x0")

    def step(self, guarded=True):
        rng = self.random
        if guarded and rng.random() < 0.08:
            return self.vsetvli()
        steps = [
            (0.18, self.alu),
            (0.08, self.multiply),
            (0.10, lambda: self.permutation(self.producer()) if rng.random() < 0.5 else self.permutation()),
            (0.05, self.new_mask),
            (0.10, self.memory),
            (0.12, self.memory_form),
        ]
        if self.custom:
            steps += [(0.10, self.dot), (0.07, self.requantize), (0.06, self.control)]
        if self.traps and guarded:
            steps += [(0.08, self.guarded)]
        if self.status:
            steps += [(0.15, self.bus_status)]
        return self.take_step(steps)

    def take_step(self, steps):
        """Run one of the (weight, action) pairs, drawn by weight."""
        roll = self.random.random() * sum(weight for weight, _ in steps)
        for weight, action in steps:
            if roll < weight:
                return action()
            roll -= weight
        return steps[-1][1]()

    def source(self, handler):
        body = "\n".join(self.lines)
        text = '#include "case.h"\n\n  .text\n  .globl _start\n_start:\n'
        if handler:
            text += "  install_handler\n"
        text += f"  init_vregs\n  la s1, buffer\n  la s0, guard\n  addi s3, s0, -1024\n  li s2, {self.random.randint(-20, 20)}\n"
        if self.custom and handler:
            text += "  li t4, 3\n  csrw SCP_CSR_SCPTRAP, t4\n"
        text += f"{body}\n\n"
        if self.custom:
            # a scalar load waits for o_idle, so the bus-error status is read after the last erroring beat
            text += "  lw t3, 0(s1)\n"
            text += "  csrr t3, SCP_CSR_SCPBUSERR\n  csrr t3, SCP_CSR_SCPBUSADDR\n  csrr t3, SCP_CSR_SCPTRAP\n"
        text += "  dump_and_exit\n"
        if handler:
            # the handler keeps off every register the stream uses, so a resumed instruction sees its own operands
            text += "\nhandler:\n  csrr a3, vstart\n  la a4, guard\n  csrw SCP_CSR_SCPRBASE(2), a4\n  li a5, 4096 - 32\n"
            text += "  add a4, a4, a5\n  csrw SCP_CSR_SCPRLIMIT(2), a4\n  li a5, SCP_SCPRPERM_R | SCP_SCPRPERM_W\n"
            text += "  csrw SCP_CSR_SCPRPERM(2), a5\n"
            # every other trap keeps the enables, so a resumed dot product or requantize traps again at vstart
            text += "  xori a6, a6, 1\n  bnez a6, 1f\n  csrw SCP_CSR_SCPTRAP, x0\n1:\n  mret\n"
        text += "\n  case_data\n"
        return text


def mixed_stream(seed, length=40, custom=True, traps=True, status=False):
    writer = MixedStreamWriter(seed, f"mixed_{seed:08x}", custom, traps, status)
    writer.scalars()
    writer.vsetvli()
    for _ in range(length):
        writer.step()
    return writer.write(handler=traps), writer.lines


MEMORY_FORM = re.compile(r"v([ls])(s?seg\d|seg\d|s|[uo]x(?:seg\d)?ei|[uo]xei|m|e)?")


def instruction_class(line):
    """The class of one stream line for the mix counts, or None for scalar lines."""
    text = line.strip()
    if text.startswith(".word"):
        word = int(text.split()[1], 0)
        return "rq" if (word >> 12) & 7 == 1 else "dot"
    mnemonic = text.split(" ")[0]
    if mnemonic.startswith("vset"):
        return "vset"
    if mnemonic.startswith("csr"):
        return "csr"
    if mnemonic in isa.BY_MNEMONIC:
        group = isa.BY_MNEMONIC[mnemonic].group
        return {isa.GROUP_ALU: "alu", isa.GROUP_MAC: "mac", isa.GROUP_PERM: "perm", isa.GROUP_MASK: "mask"}.get(group, group)
    if mnemonic.startswith(("vl", "vs")):
        direction = "load" if mnemonic.startswith("vl") else "store"
        if "ff" in mnemonic:
            return "load_fault_first"
        if "seg" in mnemonic:
            return f"{direction}_segment"
        if "xei" in mnemonic:
            return f"{direction}_indexed"
        if re.match(r"v[ls]se\d", mnemonic):
            return f"{direction}_strided"
        return f"{direction}_unit"
    return None


def stream_mix(lines):
    return Counter(filter(None, (instruction_class(line) for line in lines)))


# bus errors on one 64-byte range of the buffer, for reads or for writes
ERROR_RANGE = (1024, 1087)


def prepare_profile(env, elf, variant, seed):
    """Set up the memory of a variant of the profiles."""
    buffer = elf.symbols["buffer"]
    if variant == "holds":
        env.axi.hold_b(buffer, buffer + 8191, 24)
    elif variant == "buserr":
        both = RESP_SLVERR if seed % 2 else RESP_DECERR
        env.axi.inject_error(buffer + READ_ERRORS[0], buffer + READ_ERRORS[1], RESP_SLVERR, on_write=False)
        env.axi.inject_error(buffer + WRITE_ERRORS[0], buffer + WRITE_ERRORS[1], RESP_DECERR, on_read=False)
        env.axi.inject_error(buffer + ERROR_RANGE[0], buffer + ERROR_RANGE[1], both)


async def run_mixed(env, seed, variant=None, custom=True, traps=True, length=40):
    """One mixed program against the model, with QEMU as well when it holds standard instructions only."""
    status = variant == "buserr"
    path, lines = mixed_stream(seed, length, custom=custom, traps=traps, status=status and custom)
    elf = program.build(str(path))
    prepare_profile(env, elf, variant, seed)
    env.log.info("stream mixed seed %#x mix %s", seed, dict(sorted(stream_mix(lines).items())))
    core = await env.run_program(elf, regions=guarded(elf) if traps else WHOLE_MEMORY, qemu=not custom and not traps)
    if status:
        env.model.check_irq()
    causes = Counter(entry.seen.cause for entry in core.history if entry.seen is not None and entry.seen.trap)
    env.log.info("stream mixed seed %#x traps %s", seed, dict(sorted(causes.items())))
    env.axi.errors.clear()
    env.axi.b_holds.clear()
    await env.reset()
    return core


# seeds of each test, the last one a program of standard instructions checked against QEMU as well
MIXED_STREAM_SEEDS = {
    "busy40": [0x3A1D_4001, 0x3A1D_4002, 0x3A1D_4003],
    "steady40": [0x3A1D_5001, 0x3A1D_5002, 0x3A1D_5003],
    "buserr": [0x3A1D_6001, 0x3A1D_6002, 0x3A1D_6003],
}


def stream_seeds(key):
    """The fixed seeds of a test, or seeds drawn from SCP_SEED when it is set."""
    seeds = MIXED_STREAM_SEEDS[key]
    if "SCP_SEED" not in os.environ:
        return seeds
    base = int(os.environ["SCP_SEED"], 0)
    return [(base * len(seeds) + index) & 0xFFFFFFFF for index in range(len(seeds))]


async def mixed_streams(dut, name, profile, variant=None):
    env = await start(dut, name, profile=profile, resp_ready_pause=0.3)
    if variant == "buserr":
        use_status_model(env)
    seeds = stream_seeds(variant or profile)
    for seed in seeds[:-1]:
        await run_mixed(env, seed, variant)
    await run_mixed(env, seeds[-1], variant, custom=False, traps=False)
    if variant == "buserr":
        kinds = Counter("B" if error.write else "R" for error in env.axi.error_responses)
        env.log.info("bus errors over the test: %s", dict(sorted(kinds.items())))
        if not kinds["R"] or not kinds["B"]:
            raise CheckFailure(f"the streams met errors {dict(kinds)}, expected both R and B errors")


@cocotb.test()
async def random_stream_mixed_busy40(dut):
    await mixed_streams(dut, "random_stream_mixed_busy40", "busy40")


@cocotb.test()
async def random_stream_mixed_steady40(dut):
    await mixed_streams(dut, "random_stream_mixed_steady40", "steady40")


@cocotb.test()
async def random_stream_mixed_buserr(dut):
    await mixed_streams(dut, "random_stream_mixed_buserr", "lat40", "buserr")
