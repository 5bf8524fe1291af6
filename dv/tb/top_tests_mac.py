import re
from functools import partial

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import program
import streams
from axi_memory import PROFILES
from checkers import Rates
from core import CheckFailure
from program import CASES, run_qemu
from env import WHOLE_MEMORY
from top_tests import cover_run, expect_traps, guarded, read_words, run_streams, start
from top_tests_mixed import DOTS, MIXED_LMULS, MULTIPLY, MixedStreamWriter
from top_tests_release import entry_at, first_write

from scpmodel import asm

DUMP_REGISTERS = 32 * 128


def response_delay(history, entry, reference):
    """Cycles from the later of the reference event and the previous response to the response rising."""
    index = history.index(entry)
    previous = history[index - 1].responded if index else None
    return entry.rose - (reference if previous is None else max(reference, previous))


def in_flight(core, entry):
    """Instructions accepted and not yet answered when the response of entry rose."""
    everyone = core.history + core.discarded
    return sum(1 for other in everyone if other.accepted <= entry.rose and (other.responded is None or other.responded >= entry.rose))


# standard multiply instructions

async def mac_cover(dut, sew):
    await cover_run(dut, "mac", streams.mac_cover_stream, streams.MAC_COVER_SEEDS, sew)


@cocotb.test()
async def mac_cover_e8(dut):
    await mac_cover(dut, 8)


@cocotb.test()
async def mac_cover_e16(dut):
    await mac_cover(dut, 16)


@cocotb.test()
async def mac_cover_e32(dut):
    await mac_cover(dut, 32)


@cocotb.test()
async def mac_vsmul_most_negative(dut):
    env = await start(dut, "mac_vsmul_most_negative")
    elf = program.build("mac_vsmul")
    await env.run_program(elf, qemu=True)

    # vv, masked vv, vx and masked vx saturate, and the masked case with the value on inactive elements only does not
    expected = [1, 1, 1, 1, 0] * 3
    seen = read_words(env, elf.symbols["buffer"], len(expected))
    if seen != expected:
        raise CheckFailure(f"vxsat after vsmul of the most negative value at e8, e16, e32: {seen}, expected {expected}")


@cocotb.test()
async def random_stream_mac(dut):
    env = await start(dut, "random_stream_mac", profile="lat40", resp_ready_pause=0.2)
    await run_streams(env, "stream mac", streams.MAC_STREAM_SEEDS, streams.mac_stream, qemu=True)


# multiply-adds chained on one accumulator group

ACCUMULATE = [entry for entry in MULTIPLY if entry.mnemonic.startswith(("vmacc", "vnmsac", "vmadd", "vnmsub", "vwmacc"))]
ACCUMULATE_FUNCT6 = {0x29, 0x2B, 0x2D, 0x2F, 0x3C, 0x3D, 0x3E, 0x3F}
MULTIPLY_FUNCT6 = set(range(0x24, 0x30)) | set(range(0x38, 0x40))
CORNER_VALUES = {8: [0x80, 0x7F, 0xFF, 0x01, 0x00], 16: [0x8000, 0x7FFF, 0xFFFF, 0x0001, 0x0000],
                 32: [0x80000000, 0x7FFFFFFF, 0xFFFFFFFF, 1, 0]}
AVL_REGISTERS = ["s7", "s8", "s9", "s10", "s11"]
HOT_ACCUMULATORS = {"t5": ("vor.vx", 0x7FFF0000), "t6": ("vand.vx", 0x8000FFFF)}
MAC_CHAIN_SEEDS = [0x3AC0_0201, 0x3AC0_0202]
MAC_CHAIN_CUSTOM_SEEDS = [0x3AC0_0203, 0x3AC0_0204]


class ChainedMacWriter(MixedStreamWriter):
    """Runs of multiply-adds into one group, widening ones up to LMUL 4, dot products and requantizes,
    with ALU instructions between, over registers loaded from random data with corner values.

    No scalar instruction stands between vector instructions, because the core holds each scalar
    instruction until every older vector instruction has answered, and that would let each
    multiply-add finish before the next one reads its accumulator. AVLs and accumulator edges are set
    in scalar registers at the start, and vstart is written with csrwi.
    """

    def __init__(self, seed, name, custom=True):
        super().__init__(seed, name, custom=custom, traps=custom)
        rng = self.random
        width = rng.choice([8, 16, 32])
        data = bytearray()
        while len(data) < 4096:
            value = rng.choice(CORNER_VALUES[width]) if rng.random() < 0.3 else rng.getrandbits(width)
            data += value.to_bytes(width // 8, "little")
        self.data = bytes(data)

    def scalars(self):
        super().scalars()
        self.avls = {}
        for register in AVL_REGISTERS:
            self.avls[register] = self.random.choice([0, 1, 3, 17, 31, 40, 64, 100, 127, 200, 255, 256, 300, 1000])
            self.emit(f"li {register}, {self.avls[register]}")
        for register, (_, value) in HOT_ACCUMULATORS.items():
            self.emit(f"li {register}, {value:#x}")

    def vsetvli(self, lmuls=tuple(MIXED_LMULS), sew=None):
        rng = self.random
        lmul, vlmax = self.pick_vtype(lmuls, sew)
        source = rng.choice(["x0", "x0"] + AVL_REGISTERS)
        self.vl = min(vlmax, vlmax if source == "x0" else self.avls[source])
        tail, mask = rng.choice(["ta", "tu"]), rng.choice(["ma", "mu"])
        self.tail_agnostic = tail == "ta"
        self.vtype_text = f"e{self.sew}, {lmul}, {tail}, {mask}"
        self.emit(f"vsetvli t0, {source}, {self.vtype_text}")

    def mid_group_vstart(self):
        if self.vl > 1 and self.random.random() < 0.12:
            self.emit(f"csrwi vstart, {self.random.randint(1, min(31, self.vl - 1))}")

    def operands(self, entry, vd, first, second):
        named = {"vd": vd, "vs2": first, "vs1": second, "rs1": self.random.choice(streams.SCALAR_SOURCES)}
        return [named[name] for name in entry.syntax]

    def multiply(self, entry=None, vd=None):
        rng = self.random
        widening = self.sew < 32 and self.lmul <= 4
        entry = entry or rng.choice([e for e in MULTIPLY if widening or e.form == "arith"])
        single = max(1, int(self.lmul))
        wide = max(1, int(2 * self.lmul))
        if entry.form == "arith":
            vd = vd if vd is not None else self.register(single)
            avoid = []
        else:
            vd = vd if vd is not None else self.register(wide)
            avoid = [(vd, wide)]

        # a source read twice takes one read port for both operands
        first = self.register(single, avoid=avoid)
        second = first if rng.random() < 0.2 else self.register(single, avoid=avoid)
        self.mid_group_vstart()
        self.emit(asm.text(entry.mnemonic, *self.operands(entry, vd, first, second), vm=0 if rng.random() < 0.3 else 1))
        return vd

    def accumulate_run(self):
        rng = self.random
        widening = self.sew < 32 and self.lmul <= 4
        choices = [e for e in ACCUMULATE if widening or e.form == "arith"]
        entry = rng.choice(choices)
        vd = None
        for _ in range(rng.randint(2, 5)):
            if rng.random() < 0.3:
                entry = rng.choice([e for e in choices if e.form == entry.form])
            vd = self.multiply(entry, vd)

    def dot_run(self):
        rng = self.random
        self.wide_sew32()
        single = int(self.lmul)
        vd = self.register(single)
        if rng.random() < 0.4:
            register = rng.choice(list(HOT_ACCUMULATORS))
            self.emit(f"{HOT_ACCUMULATORS[register][0]} v{vd}, v{vd}, {register}")
        for _ in range(rng.randint(1, 4)):
            first = self.register(single)
            second = first if rng.random() < 0.2 else self.register(single)
            entry = rng.choice(DOTS)
            self.mid_group_vstart()
            self.emit(asm.text(entry.mnemonic, *self.operands(entry, vd, first, second), vm=0 if rng.random() < 0.3 else 1))
        if rng.random() < 0.5:
            self.requantize()

    def control(self):
        rng = self.random
        if rng.random() < 0.7:
            self.emit(f"csrwi SCP_CSR_SCPTRAP, {rng.choice([1, 2, 3, 3])}")
        else:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")

    def new_mask(self):
        rng = self.random
        if rng.random() < 0.6:
            source = self.register(max(1, int(self.lmul)))
            self.emit(f"{rng.choice(['vmslt.vx', 'vmsgtu.vx', 'vmsne.vx'])} v0, v{source}, x{rng.choice(streams.SCALAR_SOURCES)}")
        else:
            self.emit(f"{rng.choice(['vmand.mm', 'vmxor.mm', 'vmornot.mm'])} v0, v{self.register(1)}, v0")

    def step(self, guarded=False):
        rng = self.random
        if rng.random() < 0.08:
            return self.vsetvli()
        steps = [(0.15, self.alu), (0.25, self.multiply), (0.2, self.accumulate_run), (0.04, self.new_mask)]
        if self.custom:
            steps += [(0.16, self.dot_run), (0.08, self.requantize), (0.06, self.control)]
        else:
            steps += [(0.05, lambda: self.emit(f"csrwi vxrm, {rng.randrange(4)}"))]
        return self.take_step(steps)

    def source(self, handler):
        text = super().source(handler)
        load = ["  vsetvli t0, x0, e8, m8, ta, ma", "  la a0, mac_data"]
        for group in range(0, 32, 8):
            load += [f"  vl8re8.v v{group}, (a0)", "  addi a0, a0, 1024"]
        text = text.replace("  init_vregs\n", "\n".join(load) + "\n", 1)
        data = ["  .data", "  .balign 64", "mac_data:"]
        data += [f"  .byte {', '.join(f'{b:#04x}' for b in self.data[i : i + 32])}" for i in range(0, len(self.data), 32)]
        return text + "\n".join(data) + "\n"


def mac_chain_stream(seed, length=50, custom=True):
    writer = ChainedMacWriter(seed, f"mac_chain_{seed:08x}", custom)
    writer.scalars()
    writer.vsetvli()
    for _ in range(length):
        writer.step()
    return writer.write(handler=custom)


def chained_accumulates(history):
    """Multiply-adds accepted while the multiply before them into the same group was still writing it."""
    count = 0
    for index, entry in enumerate(history):
        if not entry.writes or entry.decoded.opcode != 0x57 or entry.decoded.funct3 not in (2, 6):
            continue
        if entry.decoded.insn >> 26 not in MULTIPLY_FUNCT6:
            continue
        last = max(write[0] for write in entry.writes)
        vd = entry.decoded.insn >> 7 & 0x1F
        for later in history[index + 1 : index + 6]:
            word = later.decoded.insn
            if later.decoded.opcode == 0x57 and word >> 7 & 0x1F == vd and word >> 26 in ACCUMULATE_FUNCT6 and later.accepted < last:
                count += 1
    return count


@cocotb.test()
async def random_stream_mac_chained(dut):
    env = await start(dut, "random_stream_mac_chained", profile="lat40", resp_ready_pause=0.2)
    chained = 0
    for seed in MAC_CHAIN_SEEDS + MAC_CHAIN_CUSTOM_SEEDS:
        custom = seed in MAC_CHAIN_CUSTOM_SEEDS
        elf = program.build(str(mac_chain_stream(seed, custom=custom)))
        core = await env.run_program(elf, regions=guarded(elf) if custom else WHOLE_MEMORY, qemu=not custom)
        count = chained_accumulates(core.history)
        env.log.info("stream mac chain seed %#x: %d multiply-adds accepted while their accumulator was being written", seed, count)
        chained += count
        await env.reset()
    if chained < 20:
        raise CheckFailure(f"only {chained} multiply-adds met an accumulator still being written, so the chains were not reached")


# dot products

def dot_reference(source, registers):
    """Run the dot products of a program on a register file with NumPy, with the vtype rules of the program."""
    regs = np.frombuffer(registers, dtype=np.uint8).copy()
    scalars = {}
    vl = vstart = 0
    tail_agnostic = mask_agnostic = True
    for line in source.splitlines():
        line = line.split("#")[0].strip()
        if match := re.fullmatch(r"li (\w+), (\S+)", line):
            scalars[match[1]] = int(match[2], 0) & 0xFFFFFFFF
        elif match := re.fullmatch(r"vsetvli t0, t1, e32, m(\d), (t[au]), (m[au])", line):
            vl = min(scalars["t1"], 32 * int(match[1]))
            tail_agnostic, mask_agnostic = match[2] == "ta", match[3] == "ma"
        elif match := re.fullmatch(r"vmv\.v\.x v(\d+), (\w+)", line):
            words = regs.view(np.uint32)
            words[32 * int(match[1]) : 32 * int(match[1]) + vl] = scalars[match[2]]
        elif match := re.fullmatch(r"csrw vstart, (\w+)", line):
            vstart = scalars[match[1]]
        elif match := re.fullmatch(r"SCP_VQDOT(US|U|)_(VV|VX)\((\d+), (\d+), (\w+), ([01])\)", line):
            kind, form, vd, vs2, source_register, vm = match[1], match[2], int(match[3]), int(match[4]), match[5], int(match[6])
            a = regs[128 * vs2 : 128 * vs2 + 4 * vl].reshape(vl, 4)
            if form == "VV":
                b = regs[128 * int(source_register) : 128 * int(source_register) + 4 * vl].reshape(vl, 4)
            else:
                b = np.tile(np.frombuffer(scalars[source_register].to_bytes(4, "little"), np.uint8), (vl, 1))
            a = a.view(np.int8) if kind in ("", "US") else a
            b = b.view(np.int8) if kind == "" else b
            products = (a.astype(np.int64) * b.astype(np.int64)).sum(axis=1)
            words = regs.view(np.int32)
            total = words[32 * vd : 32 * vd + vl].astype(np.int64) + products
            wrapped = ((total + (1 << 31)) % (1 << 32) - (1 << 31)).astype(np.int32)
            active = [vm or (regs[i // 8] >> (i % 8)) & 1 for i in range(vl)]
            for index in range(vstart, vl):
                if active[index]:
                    words[32 * vd + index] = wrapped[index]
                elif mask_agnostic:
                    words[32 * vd + index] = -1
            if tail_agnostic:
                words[32 * vd + vl : 32 * vd + 64] = -1
            vstart = 0
        elif line.startswith(("SCP_", "v")):
            raise CheckFailure(f"the NumPy reference cannot run '{line}'")
    return regs.tobytes()


def initial_registers(env, elf):
    """The registers as init_vregs leaves them: four overlapping 1 KB windows of the pattern."""
    pattern = env.model_memory.read(elf.symbols["pattern"], 1536)
    return b"".join(pattern[128 * group : 128 * group + 1024] for group in range(4))


@cocotb.test()
async def dot_numpy(dut):
    env = await start(dut, "dot_numpy")
    elf = program.build("dot_numpy")
    await env.run_program(elf)
    body = (CASES / "dot_numpy.S").read_text().split("init_vregs", 1)[1].split("dump_and_exit", 1)[0]
    expected = dot_reference(body, initial_registers(env, elf))
    seen = env.bus_memory.read(elf.symbols["dump"], DUMP_REGISTERS)
    if seen != expected:
        offset = next(i for i in range(DUMP_REGISTERS) if seen[i] != expected[i])
        register, element = divmod(offset, 128)
        raise CheckFailure(f"v{register} element {element // 4} differs from NumPy: {seen[offset & ~3 : (offset & ~3) + 4].hex()}, "
                           f"expected {expected[offset & ~3 : (offset & ~3) + 4].hex()}")


@cocotb.test()
async def random_stream_dot(dut):
    env = await start(dut, "random_stream_dot", profile="lat40", resp_ready_pause=0.2)
    await run_streams(env, "stream dot", streams.DOT_STREAM_SEEDS, streams.dot_stream)


@cocotb.test()
async def random_stream_rq(dut):
    env = await start(dut, "random_stream_rq", profile="lat40", resp_ready_pause=0.2)
    await run_streams(env, "stream requantize", streams.RQ_STREAM_SEEDS, partial(streams.dot_stream, requantize=True))


@cocotb.test()
async def dot_bounded_response(dut):
    env = await start(dut, "dot_bounded_response", profile="lat40")
    elf = program.build("dot_bound")
    core = await env.run_program(elf)
    expect_traps(env, elf, [("after_halfword_splat", 25, 0, 0), ("after_prestart_splat", 25, 0, 0), ("after_merge", 25, 0, 0)])

    # a dot product whose accumulator cannot overflow is answered before its last EG, any other one after it
    failures = []
    for label, bounded in (("bounded_first", True), ("bounded_last", True), ("bounded_limit", True), ("bounded_tail", True), ("unbounded_limit", False)):
        dot = entry_at(core.history, elf, label)
        last = max(write[0] for write in dot.writes)
        env.log.info("%s: response rose at %d, last EG written at %d", label, dot.rose, last)
        if (dot.rose < last) != bounded:
            failures.append(f"{label} answered at {dot.rose}, last EG at {last}")
    if failures:
        raise CheckFailure("; ".join(failures))


async def dot_trap(dut, name, defines, fault):
    env = await start(dut, name, profile="lat40")
    elf = program.build("dot_trap", defines)
    core = await env.run_program(elf)
    expect_traps(env, elf, [("dot", 25, 0, fault)])

    # the EG with the first offending element bounds the trap response
    dot = entry_at(core.history, elf, "dot")
    writes = sorted(write[0] for write in dot.writes)
    env.measure(f"dot trap at element {fault}, response after the offending EG", response_delay(core.history, dot, writes[fault // 8]), bound=12)
    return env, core


@cocotb.test()
async def dot_trap_first_element(dut):
    await dot_trap(dut, "dot_trap_first_element", ["FAULT_INDEX=0"], 0)


@cocotb.test()
async def dot_trap_last_element(dut):
    await dot_trap(dut, "dot_trap_last_element", ["FAULT_INDEX=255"], 255)


@cocotb.test()
async def dot_trap_resume_mid_group(dut):
    await dot_trap(dut, "dot_trap_resume_mid_group", ["FAULT_INDEX=13"], 13)


@cocotb.test()
async def dot_trap_masked_inactive(dut):
    # element 5 overflows first but is masked off, so the trap is at element 77
    await dot_trap(dut, "dot_trap_masked_inactive", ["FAULT_INDEX=77", "INACTIVE_INDEX=5", "MASKED"], 77)


@cocotb.test()
async def dot_response_full_window(dut):
    env = await start(dut, "dot_response_full_window")
    elf = program.build("dot_response")
    core = await env.run_program(elf)
    expect_traps(env, elf, [("dot_trap", 25, 0, 255)])
    failures = []
    for label in ("dot_clear", "dot_trap"):
        dot = entry_at(core.history, elf, label)
        count = in_flight(core, dot)
        delay = response_delay(core.history, dot, max(write[0] for write in dot.writes))
        env.log.info("%s: %d instructions in flight when the response rose", label, count)
        if count < 16:
            failures.append(f"{label}: only {count} instructions in flight, so the window was not full")
        try:
            env.measure(f"{label} response after its last EG", delay, bound=12)
        except CheckFailure as error:
            failures.append(str(error))
    if failures:
        raise CheckFailure("; ".join(failures))


@cocotb.test()
async def dot_chain_timing(dut):
    env = await start(dut, "dot_chain_timing", profile="lat40")
    elf = program.build("dot_chain")
    core = await env.run_program(elf)
    failures = []
    for producer_label, consumer_label in (("load_producer", "dot_after_load"), ("alu_producer", "dot_after_alu")):
        producer = entry_at(core.history, elf, producer_label)
        consumer = entry_at(core.history, elf, consumer_label)
        env.measure(f"{consumer_label}, first EG after the producer's first", first_write(consumer) - first_write(producer))
        if first_write(consumer) >= max(write[0] for write in producer.writes):
            failures.append(f"{consumer_label} wrote its first EG after {producer_label} had finished, so it did not chain by EG")

    # four dot products of 16 EGs on one accumulator group, one EG per cycle
    start_pc = elf.symbols["back_to_back"]
    cycles = sorted(write[0] for entry in core.history if entry.pc is not None and start_pc <= entry.pc < start_pc + 16 for write in entry.writes)
    if len(cycles) != 64:
        failures.append(f"the back-to-back dot products wrote {len(cycles)} EGs, expected 64")
    else:
        span = cycles[-1] - cycles[0] + 1
        try:
            env.measure("four back-to-back vqdot at LMUL 4, cycles for 64 EGs", span, bound=64)
        except CheckFailure as error:
            failures.append(str(error))
    if failures:
        raise CheckFailure("; ".join(failures))


# fused requantize

@cocotb.test()
async def rq_unfused_qemu(dut):
    env = await start(dut, "rq_unfused_qemu")
    fused = program.build("rq_unfused")
    core = await env.run_program(fused)

    # the outputs and vxsat of each case come first in the output, ahead of the register dump
    code, output = run_qemu(program.build("rq_unfused", ["UNFUSED"]))
    seen = bytes(core.iss.stdout[:1300])
    if code != 0 or output[:1300] != seen:
        offset = next((i for i in range(1300) if i >= len(output) or output[i] != seen[i]), None)
        raise CheckFailure(f"fused requantize differs from the unfused sequence on QEMU (exit {code}) at result byte {offset}")


async def rq_trap(dut, name, defines, fault):
    env = await start(dut, name, profile="lat40")
    elf = program.build("rq_trap", defines)
    core = await env.run_program(elf)
    expect_traps(env, elf, [("requantize", 24, 0, fault)])
    requantize = entry_at(core.history, elf, "requantize")
    writes = sorted(write[0] for write in requantize.writes)
    env.measure(f"requantize trap at element {fault}, response after the offending EG", response_delay(core.history, requantize, writes[fault // 32]), bound=12)
    return env, core, elf


@cocotb.test()
async def rq_trap_first_element(dut):
    await rq_trap(dut, "rq_trap_first_element", ["LMUL=4", "FAULT_INDEX=0"], 0)


@cocotb.test()
async def rq_trap_last_element(dut):
    await rq_trap(dut, "rq_trap_last_element", ["LMUL=4", "FAULT_INDEX=127"], 127)


@cocotb.test()
async def rq_trap_resume_mid_group(dut):
    await rq_trap(dut, "rq_trap_resume_mid_group", ["LMUL=4", "FAULT_INDEX=45"], 45)


@cocotb.test()
async def rq_trap_consumer_shadowed(dut):
    env, core, elf = await rq_trap(dut, "rq_trap_consumer_shadowed", ["LMUL=8", "FAULT_INDEX=255", "CONSUMER"], 255)
    trap_cycle = core.trap_cycles[0]
    shadowed = [entry for entry in core.discarded if any(write[0] < trap_cycle for write in entry.writes)]
    if not shadowed:
        raise CheckFailure("no younger instruction wrote a shadow copy before the trap, so the case was not reached")
    env.log.info("%d discarded instructions had written shadow copies", len(shadowed))


@cocotb.test()
async def rq_legality(dut):
    env = await start(dut, "rq_legality")
    elf = program.build("rq_legality")
    await env.run_program(elf)
    labels = sorted((address, name) for name, address in elf.symbols.items() if name.startswith("illegal_"))
    expect_traps(env, elf, [(name, 2, None, None) for _, name in labels])


@cocotb.test()
async def rq_chain_timing(dut):
    env = await start(dut, "rq_chain_timing")
    elf = program.build("rq_chain")
    core = await env.run_program(elf)
    dot = entry_at(core.history, elf, "dot")
    requantize = entry_at(core.history, elf, "requantize")
    env.measure("requantize first EG after the feeding vqdot's first EG", first_write(requantize) - first_write(dot), bound=9)


# the convolution loop

def check_generated(name):
    text, inputs = streams.conv_source(*streams.CONV_PROGRAMS[name])
    for file, expected in ((f"{name}.S", text), (streams.CONV_INCLUDE, streams.conv_include())):
        if (CASES / file).read_text() != expected:
            raise CheckFailure(f"dv/tests/cases/{file} is not what dv/tb/streams.py generates; run python3 dv/tb/streams.py")
    return inputs


def onnx_qlinear_matmul(inputs):
    """onnxruntime's QLinearMatMul of the loop's inputs with per-channel weight scales."""
    import onnxruntime
    from onnx import TensorProto, helper, numpy_helper

    # onnxruntime has no uint8 x int8 kernel, so uint8 activations go in as int8 with zero point -128
    activations = inputs.activations
    zero_point = 0
    if activations.dtype == np.uint8:
        activations = (activations.astype(np.int16) - 128).astype(np.int8)
        zero_point = -128
    outputs = inputs.weights.shape[1]
    types = {np.dtype(np.int8): TensorProto.INT8, np.dtype(np.uint8): TensorProto.UINT8}
    constants = [
        numpy_helper.from_array(np.array(inputs.a_scale, np.float32), "a_scale"),
        numpy_helper.from_array(np.array(zero_point, activations.dtype), "a_zero_point"),
        numpy_helper.from_array(inputs.weights, "b"),
        numpy_helper.from_array(inputs.b_scale, "b_scale"),
        numpy_helper.from_array(np.zeros(outputs, np.int8), "b_zero_point"),
        numpy_helper.from_array(np.array(inputs.y_scale, np.float32), "y_scale"),
        numpy_helper.from_array(np.array(inputs.y_zero_point, np.int8), "y_zero_point"),
    ]
    names = ["a", "a_scale", "a_zero_point", "b", "b_scale", "b_zero_point", "y_scale", "y_zero_point"]
    node = helper.make_node("QLinearMatMul", names, ["y"])
    graph = helper.make_graph(
        [node],
        "requantize",
        [helper.make_tensor_value_info("a", types[activations.dtype], list(activations.shape))],
        [helper.make_tensor_value_info("y", TensorProto.INT8, [activations.shape[0], outputs])],
        constants,
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    session = onnxruntime.InferenceSession(model.SerializeToString(), providers=["CPUExecutionProvider"])
    return session.run(None, {"a": activations})[0]


@cocotb.test()
async def rq_accuracy_onnx(dut):
    env = await start(dut, "rq_accuracy_onnx")
    inputs = check_generated("rq_accuracy")
    elf = program.build("rq_accuracy")
    await env.run_program(elf)
    count = streams.CONV_PIXELS * streams.CONV_OUTPUTS
    seen = np.frombuffer(env.bus_memory.read(elf.symbols["outputs"], count), np.int8).reshape(streams.CONV_PIXELS, -1)
    expected = onnx_qlinear_matmul(inputs)
    error = np.abs(seen.astype(np.int32) - expected.astype(np.int32))
    for pixel, channel in zip(*np.nonzero(error > 1)):
        env.log.info("miss at pixel %d channel %d: unit %d, onnxruntime %d", pixel, channel, seen[pixel, channel], expected[pixel, channel])
    share = float(np.mean(error <= 1))
    env.log.info("measure requantize within one LSB of onnxruntime: %.4f of %d outputs (%d exact)", share, count, int(np.sum(error == 0)))
    if share < 0.999:
        raise CheckFailure(f"{share:.4f} of outputs within one LSB of onnxruntime, target 0.999")


# shortest path from the acceptance of a dot product to its first register-file write
CONV_ISSUE_LATENCY = 8


def conv_timeline(env, core, elf, reads, beats):
    """Log the loop's instructions in cycles from the loop start, and count the MAC's idle cycles by cause."""
    first = entry_at(core.history, elf, "loop_start").accepted
    loop = [entry for entry in core.history if entry.pc is not None and elf.symbols["loop_start"] <= entry.pc < elf.symbols["loop_end"]]
    for entry in core.history:
        if entry.pc is not None and entry.pc < elf.symbols["loop_start"]:
            cycles = [w[0] - first for w in entry.writes] or [None]
            responded = "-" if entry.responded is None else entry.responded - first
            env.log.info("conv prologue %#010x: accepted %d, response %s, EGs written %s to %s", entry.decoded.insn, entry.accepted - first, responded, cycles[0], cycles[-1])
    buffers = {}
    previous_end = None
    idle = {"weights": 0, "scalar core": 0, "issue": 0, "other": 0}
    for entry in loop:
        decoded = entry.decoded
        offered, accepted = entry.sent - first, entry.accepted - first
        responded = "-" if entry.responded is None else entry.responded - first
        if not entry.writes:
            env.log.info("conv %#010x: offered %d, accepted %d, response %s, nothing written", decoded.insn, offered, accepted, responded)
            continue
        start, end = min(w[0] for w in entry.writes) - first, max(w[0] for w in entry.writes) - first
        if decoded.opcode == 0x07:
            buffers[decoded.rd] = entry
            bursts = [(cycle, ident) for cycle, address, ident in reads if entry.opa <= address < entry.opa + 512 and cycle >= entry.accepted][:2]
            returned = [
                next((beat for beat, rid in beats if rid == ident and beat > cycle), None)
                for cycle, ident in bursts
            ]
            returned = [None if beat is None else beat - first for beat in returned]
            env.log.info(
                "conv load v%d: accepted %d, response %s, AR at %s, first R beats at %s, EGs written %d to %d",
                decoded.rd, accepted, responded, [cycle - first for cycle, _ in bursts], returned, start, end,
            )
        elif decoded.opcode == 0x5B and decoded.funct3 != 1:
            load = buffers.get(decoded.rs2)
            weight_end = max(w[0] for w in load.writes) - first if load is not None and load.writes else None
            gap = 0 if previous_end is None else start - previous_end - 1

            # A dot product that reached the issue port too late to start on time was held either by the
            # scalar core, which sends nothing past a scalar instruction until every older response is
            # in, or by the issue port itself.
            late = accepted + CONV_ISSUE_LATENCY >= start - 1
            if weight_end is not None and weight_end >= start - 3:
                cause = "weights"
            elif late and previous_end is not None and offered > previous_end - CONV_ISSUE_LATENCY:
                cause = "scalar core"
            elif late:
                cause = "issue"
            else:
                cause = "other"
            if gap > 0:
                idle[cause] += gap
            env.log.info(
                "conv vqdot v%d: offered %d, accepted %d, response %s, EGs written %d to %d, MAC idle %d before it (%s), its weights written by %s",
                decoded.rs2, offered, accepted, responded, start, end, gap, cause if gap > 0 else "-", weight_end,
            )
            previous_end = end
        else:
            env.log.info("conv %#010x: offered %d, accepted %d, response %s, EGs written %d to %d", decoded.insn, offered, accepted, responded, start, end)
    env.log.info("conv MAC idle between dot products by cause: %s", ", ".join(f"{cause} {cycles}" for cause, cycles in idle.items()))
    loop_beats = [cycle for cycle, _ in beats if cycle >= first]
    if loop_beats:
        span = loop_beats[-1] - loop_beats[0] + 1
        env.log.info("conv R channel: %d beats in %d cycles from the first loop beat at %d", len(loop_beats), span, loop_beats[0] - first)


MEMORY_SETTINGS = {
    "fixed40": "in-order memory",
    "steady40": "reordering memory",
    "bounded40": "reordering memory with bounded wait",
}


def conv_lost_cycles(env, core, elf, first, last_store):
    """Split the cycles of the loop that the MAC spends on no dot-product EG."""
    start, end = elf.symbols["loop_start"], elf.symbols["loop_end"]
    dots = [entry for entry in core.history if entry.pc is not None and start <= entry.pc < end and entry.decoded.opcode == 0x5B and entry.decoded.funct3 != 1]
    spans = [(min(w[0] for w in entry.writes), max(w[0] for w in entry.writes)) for entry in dots]
    between = sum(later[0] - earlier[1] - 1 for earlier, later in zip(spans, spans[1:]))
    inside = sum(last - begin + 1 - len(entry.writes) for (begin, last), entry in zip(spans, dots))
    lost = {"before the first write": spans[0][0] - first, "between dot products": between, "inside dot products": inside, "after the last write": last_store - spans[-1][1]}
    env.log.info("measure conv lost cycles: %s", ", ".join(f"{where} {cycles}" for where, cycles in lost.items()))
    return lost


def requantize_reference(accumulators, inputs):
    """The five steps of scp.vrq at vxrm 0 (round to nearest, ties up) on int64 arrays."""
    multipliers = np.array(inputs.multipliers, np.int64)
    shifts = np.array(inputs.shifts, np.int64) & 31
    product = np.minimum((accumulators * multipliers + (1 << 30)) >> 31, (1 << 31) - 1)
    rounding = np.where(shifts > 0, np.left_shift(1, np.maximum(shifts - 1, 0)), 0)
    shifted = (product + rounding) >> shifts
    offset = np.clip(shifted + inputs.y_zero_point, -(1 << 31), (1 << 31) - 1)
    return np.clip(np.clip(offset, -(1 << 15), (1 << 15) - 1), -128, 127).astype(np.int8)


def check_conv_results(env, elf, inputs):
    """Outputs against NumPy and onnxruntime, and the accumulators left in the register dump against NumPy."""
    accumulators = inputs.activations.astype(np.int64) @ inputs.weights.astype(np.int64)
    count = streams.CONV_PIXELS * streams.CONV_OUTPUTS
    seen = np.frombuffer(env.bus_memory.read(elf.symbols["outputs"], count), np.int8).reshape(streams.CONV_PIXELS, -1)
    expected = requantize_reference(accumulators, inputs)
    failures = []
    if not np.array_equal(seen, expected):
        pixel, channel = (int(axis[0]) for axis in np.nonzero(seen != expected))
        failures.append(f"{int(np.sum(seen != expected))} outputs differ from NumPy, first pixel {pixel} channel {channel}: "
                        f"{seen[pixel, channel]}, expected {expected[pixel, channel]}")

    # the in-place requantize overwrites the first register of each group, so elements 32 to 127 remain
    dump = np.frombuffer(env.bus_memory.read(elf.symbols["dump"], DUMP_REGISTERS), np.int32)
    for pixel in (streams.CONV_PIXELS - 2, streams.CONV_PIXELS - 1):
        group = streams.CONV_ACCUMULATORS[pixel % 2]
        left = dump[32 * (group + 1) : 32 * (group + 4)]
        if not np.array_equal(left, accumulators[pixel, 32:]):
            channel = 32 + int(np.nonzero(left != accumulators[pixel, 32:])[0][0])
            failures.append(f"accumulator of pixel {pixel} channel {channel} in v{group + channel // 32}: {left[channel - 32]}, "
                            f"NumPy {accumulators[pixel, channel]}")

    onnx = onnx_qlinear_matmul(inputs)
    error = np.abs(seen.astype(np.int32) - onnx.astype(np.int32))
    for pixel, channel in zip(*np.nonzero(error > 1)):
        env.log.info("miss at pixel %d channel %d: unit %d, onnxruntime %d", pixel, channel, seen[pixel, channel], onnx[pixel, channel])
    share = float(np.mean(error <= 1))
    env.log.info("conv outputs within one LSB of onnxruntime: %.4f of %d (%d exact)", share, count, int(np.sum(error == 0)))
    if share < 0.999:
        failures.append(f"{share:.4f} of outputs within one LSB of onnxruntime, target 0.999")
    if failures:
        raise CheckFailure("; ".join(failures))


async def conv_throughput_run(dut, name, traps, profile, source="conv_loop"):
    env = await start(dut, name, profile=profile)
    inputs = check_generated(source)
    responses = []
    reads = []
    beats = []

    async def watch_bus():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                responses.append(env.cycle)
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                reads.append((env.cycle, int(dut.axi_araddr.value), int(dut.axi_arid.value)))
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value):
                beats.append((env.cycle, int(dut.axi_rid.value)))

    cocotb.start_soon(watch_bus())
    macs = streams.CONV_PIXELS * streams.CONV_CHANNELS * streams.CONV_OUTPUTS
    elf = program.build(source, ["TRAPS"] if traps else [])
    core = await env.run_program(elf)
    conv_timeline(env, core, elf, reads, beats)

    # the loop stores one 4-beat burst per pixel, ahead of the register dump
    first = entry_at(core.history, elf, "loop_start").accepted
    stores = [cycle for cycle in responses if cycle > first]
    if len(stores) < streams.CONV_PIXELS:
        raise CheckFailure(f"{len(stores)} B responses after the loop started, expected at least {streams.CONV_PIXELS}")
    if source != "conv_loop":
        conv_lost_cycles(env, core, elf, first, stores[streams.CONV_PIXELS - 1])
        check_conv_results(env, elf, inputs)
    cycles = stores[streams.CONV_PIXELS - 1] - first + 1
    use = macs / (32 * cycles)
    setting = f"trap enables {'set' if traps else 'clear'}, {MEMORY_SETTINGS[profile]}"
    env.log.info("measure convolution loop with %s: %d cycles, MAC use %.3f (target 0.85)", setting, cycles, use)
    rates = Rates(env)
    rates.add("MAC use", use, 0.85, note=f" with {setting} ({cycles} cycles)")
    rates.check()


# the memory answers 40 cycles after each AR, either in order (fixed40) or picking at random among
# the bursts that are due, in order within an ID (steady40)
@cocotb.test()
async def conv_throughput(dut):
    await conv_throughput_run(dut, "conv_throughput", traps=False, profile="fixed40")


@cocotb.test()
async def conv_throughput_traps(dut):
    await conv_throughput_run(dut, "conv_throughput_traps", traps=True, profile="fixed40")


@cocotb.test()
async def conv_throughput_reordering(dut):
    await conv_throughput_run(dut, "conv_throughput_reordering", traps=False, profile="steady40")


@cocotb.test()
async def conv_throughput_traps_reordering(dut):
    await conv_throughput_run(dut, "conv_throughput_traps_reordering", traps=True, profile="steady40")


# the loop as firmware schedules it, with each pixel's requantize and store inside the next pixel, on
# the in-order memory, on one that takes a burst due for 16 cycles ahead of the random pick (bounded40)
# and on the reordering memory without that bound (steady40)
@cocotb.test()
async def conv_pipelined(dut):
    await conv_throughput_run(dut, "conv_pipelined", traps=False, profile="fixed40", source="conv_loop_pipelined")


@cocotb.test()
async def conv_pipelined_traps(dut):
    await conv_throughput_run(dut, "conv_pipelined_traps", traps=True, profile="fixed40", source="conv_loop_pipelined")


@cocotb.test()
async def conv_pipelined_bounded(dut):
    await conv_throughput_run(dut, "conv_pipelined_bounded", traps=False, profile="bounded40", source="conv_loop_pipelined")


@cocotb.test()
async def conv_pipelined_traps_bounded(dut):
    await conv_throughput_run(dut, "conv_pipelined_traps_bounded", traps=True, profile="bounded40", source="conv_loop_pipelined")


@cocotb.test()
async def conv_pipelined_reordering(dut):
    await conv_throughput_run(dut, "conv_pipelined_reordering", traps=False, profile="steady40", source="conv_loop_pipelined")


@cocotb.test()
async def conv_pipelined_traps_reordering(dut):
    await conv_throughput_run(dut, "conv_pipelined_traps_reordering", traps=True, profile="steady40", source="conv_loop_pipelined")
