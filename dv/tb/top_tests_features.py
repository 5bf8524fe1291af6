import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import cover_streams
import kill_programs
import program
import streams
import sweep_streams
from axi_memory import RESP_DECERR, RESP_SLVERR, MemoryProfile
from bus_status import SETTLE
from checkers import Rates
from core import CheckFailure
from env import PERM_R, PERM_W, WHOLE_MEMORY
from top_tests import CHAIN_BOUND, LSU_COVER_SEEDS, STREAM_SEEDS, chain_distance, expect_traps, guarded, hold_reset, start, stop_mid_run, watch_read_beats
from top_tests_kill import RANDOM_EPISODES, RANDOM_LATENCIES, RANDOM_SEEDS, KillRunner
from top_tests_mixed import MIXED_STREAM_SEEDS, run_mixed
from top_tests_sweep import DECODE_KILL_SEGMENT

CSR_SCPBUSERR = 0x801
STATUS_ERR = 1
EG_BYTES = 32
REGISTER_BYTES = 128
EG_MASK = (1 << 8 * EG_BYTES) - 1
TAG_WIDTH = 6
RW = PERM_R | PERM_W

# the ready inputs that the rule on output valids names, and every output that leaves from a register
READY_INPUTS = ("resp_ready", "axi_arready", "axi_awready", "axi_wready")
REGISTERED_OUTPUTS = (
    "resp_valid",
    "axi_arvalid", "axi_arid", "axi_araddr", "axi_arlen", "axi_arsize", "axi_arburst",
    "axi_rready",
    "axi_awvalid", "axi_awid", "axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst",
    "axi_wvalid", "axi_wdata", "axi_wstrb", "axi_wlast",
    "axi_bready",
)
AXI_INPUTS = (
    "axi_arready", "axi_rvalid", "axi_rid", "axi_rdata", "axi_rresp", "axi_rlast",
    "axi_awready", "axi_wready", "axi_bvalid", "axi_bid", "axi_bresp",
)
EVERY_OUTPUT = REGISTERED_OUTPUTS + ("issue_ready", "resp_trap", "resp_cause", "resp_data", "irq_buserr", "idle")


def entry_at(history, elf, label):
    """The last accepted instruction at label."""
    found = [entry for entry in history if entry.pc == elf.symbols[label]]
    if not found:
        raise CheckFailure(f"no instruction at {label} was accepted")
    return found[-1]


def watch_irq(env):
    """Levels of o_irq_buserr outside reset, one element per change."""
    levels = []

    async def watch():
        while True:
            await RisingEdge(env.dut.clk)
            if not int(env.dut.rst_n.value):
                continue
            level = int(env.dut.irq_buserr.value)
            if not levels or levels[-1] != level:
                levels.append(level)

    cocotb.start_soon(watch())
    return levels


def collapse(levels):
    return [level for index, level in enumerate(levels) if index == 0 or levels[index - 1] != level]


async def load_stream_lat100(dut, name, reorder):
    """Unit-stride streams at LMUL 4 and 8 on a memory 100 cycles away. The 16 read IDs of 8 beats
    hold 128 beats in flight, which must cover that latency at one beat per cycle."""
    env = await start(dut, name)
    env.axi.apply_profile(MemoryProfile(latency=100, reorder=reorder))
    beats = watch_read_beats(env)
    rates = Rates(env)
    for lmul, count in ((4, 24), (8, 12)):
        elf = program.build(str(cover_streams.load_stream(count, lmul)))
        beats.clear()
        core = await env.run_program(elf, qemu=True)
        first_load = next(entry for entry in core.history if entry.pc == elf.symbols["stream_start"]).accepted
        stream = [cycle for cycle in beats if cycle > first_load]
        if len(stream) != count * 4 * lmul:
            raise CheckFailure(f"{len(stream)} R beats for {count} loads of {4 * lmul} beats")
        span = stream[-1] - stream[0] + 1
        rate = len(stream) / span
        gaps = sorted(((later - earlier, earlier - first_load) for earlier, later in zip(stream, stream[1:])), reverse=True)
        env.log.info("m%d stream: longest gaps between R beats %s (cycles, from the first load)", lmul, gaps[:4])
        env.log.info(
            "measure unit-stride vle32 m%d stream at latency 100%s: %d beats in %d cycles, %.3f beats per cycle "
            "(target 1.0), at most %d reads outstanding",
            lmul, " with reordering" if reorder else "", len(stream), span, rate, env.checker.max_reads,
        )
        rates.add(f"m{lmul} beats per cycle", rate, 1.0)
        await env.reset()
    rates.check()


@cocotb.test()
async def load_stream_rate_lat100(dut):
    await load_stream_lat100(dut, "load_stream_rate_lat100", reorder=False)


@cocotb.test()
async def load_stream_rate_lat100_reordering(dut):
    await load_stream_lat100(dut, "load_stream_rate_lat100_reordering", reorder=True)


@cocotb.test()
async def bus_status_write_forms(dut):
    env = await start(dut, "bus_status_write_forms", profile="lat40")
    irq = watch_irq(env)
    elf = program.build("bus_status_forms")
    buffer = elf.symbols["buffer"]
    env.axi.inject_error(buffer, buffer + 31, RESP_SLVERR, on_write=False)
    env.axi.inject_error(buffer + 1024, buffer + 1055, RESP_DECERR, on_write=False)
    core = await env.run_program(elf)

    # every response matched the model, and these reads show that each step was reached
    reached = {
        "status_set": True,
        "status_kept": True,
        "status_cleared_by_set": False,
        "status_sticky": True,
        "status_cleared_by_seti": False,
        "status_cleared_by_cleari": False,
        "status_cleared_by_clear": False,
        "status_left": True,
    }
    for label, err in reached.items():
        if bool(entry_at(core.history, elf, label).expected.data & STATUS_ERR) != err:
            raise CheckFailure(f"{label}: the model holds ERR {int(not err)}, so the step was not reached")

    # o_irq_buserr follows ERR as the model holds it before each access of scpbuserr
    model_levels = [0] + [
        entry.expected.data & STATUS_ERR for entry in core.history if entry.decoded.is_csr and entry.decoded.insn >> 20 == CSR_SCPBUSERR
    ]
    if collapse(irq) != collapse(model_levels):
        raise CheckFailure(f"o_irq_buserr went through {collapse(irq)}, ERR through {collapse(model_levels)}")
    if not int(dut.irq_buserr.value):
        raise CheckFailure("o_irq_buserr low at the end with ERR set")


@cocotb.test()
async def reset_with_bus_error_set(dut):
    env = await start(dut, "reset_with_bus_error_set", profile="lat40")
    elf = program.build("bus_status_reset")
    buffer = elf.symbols["buffer"]
    env.axi.inject_error(buffer, buffer + 31, RESP_SLVERR, on_write=False)
    task = cocotb.start_soon(env.run_program(elf))

    # reset once the traffic loads run with ERR set
    traffic = elf.symbols["traffic"]
    for _ in range(4000):
        await RisingEdge(dut.clk)
        core = env.core
        started = core is not None and any(entry.pc == traffic for entry in core.history)
        if started and int(dut.irq_buserr.value) and env.checker.reads_outstanding >= 2:
            break
    else:
        raise CheckFailure("the traffic loads never ran with o_irq_buserr high and two reads outstanding")
    if task.done():
        raise CheckFailure("program ended before the reset")
    before = env.model
    if not (before.scpbuserr & STATUS_ERR and before.scptrap == 3 and before.vxrm == 3 and before.vxsat == 1):
        raise CheckFailure(
            f"state before the reset: scpbuserr {before.scpbuserr:#x}, scptrap {before.scptrap}, vxrm {before.vxrm}, vxsat {before.vxsat}"
        )
    stop_mid_run(env, task)
    await hold_reset(env, 3)
    if int(dut.irq_buserr.value):
        raise CheckFailure("o_irq_buserr high after the reset")

    # a fresh model holds the reset values, and the first read is offered in the first cycle after reset
    dut.rst_n.value = 1
    released = env.cycle
    env.early_offer = True
    reader = program.build("reset_csr_read")
    core = await env.run_program(reader, regions=[])
    first = core.history[0]
    if first.pc != reader.symbols["first_read"] or first.accepted != released + 1:
        raise CheckFailure(f"first read after reset at pc {first.pc:#x} accepted at cycle {first.accepted}, released after {released}")
    if len(core.responses) != 13:
        raise CheckFailure(f"{len(core.responses)} responses after the reset, expected the 13 CSR reads")


@cocotb.test()
async def bus_error_discarded_load(dut):
    env = await start(dut, "bus_error_discarded_load", profile="fast")
    elf = program.build("bus_error_discarded")
    buffer = elf.symbols["buffer"]
    env.axi.inject_error(buffer, buffer + 31, RESP_SLVERR, on_write=False)
    core = await env.run_program(elf)
    expect_traps(env, elf, [("trap_dot", 25, 0, 255)])

    trap_cycle = core.trap_cycles[0]
    dot = entry_at(core.history, elf, "trap_dot")
    env.log.info(
        "dot product accepted at cycle %d and written from %d to %d, errors at %s, trap response at %d",
        dot.accepted, min(w[0] for w in dot.writes), max(w[0] for w in dot.writes),
        [(error.cycle, hex(error.address)) for error in env.axi.error_responses], trap_cycle,
    )
    if not any(entry.pc == elf.symbols["discarded_load"] for entry in core.discarded):
        raise CheckFailure("the load behind the dot product was not discarded by its trap")
    early = [error for error in env.axi.error_responses if error.address == buffer and error.cycle < trap_cycle]
    if not early:
        raise CheckFailure("the discarded load had no erroring beat before the trap, so the case was not reached")

    # the handler's read must see the error, which the model captured at its handshake
    status = entry_at(core.history, elf, "handler_status")
    if early[0].cycle + SETTLE > status.accepted:
        raise CheckFailure(f"error at cycle {early[0].cycle} too close to the status read accepted at {status.accepted}")
    if not status.seen.data & STATUS_ERR:
        raise CheckFailure(f"handler read scpbuserr {status.seen.data:#x}, the error of the discarded load was lost")
    env.log.info("error of the discarded load at cycle %d, trap response at %d", early[0].cycle, trap_cycle)


@cocotb.test()
async def port_rules_traps(dut):
    env = await start(dut, "port_rules_traps", profile="busy", resp_ready_pause=0.5)
    flips = {"cycles": 0, "changed": []}
    counts = {"held_trap": 0, "idle": 0}
    failures = []

    # invert inputs in the middle of a cycle and put them back before the edge: first the ready
    # inputs, then every AXI input, which the unit registers before it acts on it
    async def flip(signals, watched):
        before = [str(signal.value) for _, signal in watched]
        levels = [signal.value for signal in signals]
        for signal, level in zip(signals, levels):
            width = len(signal)
            signal.value = int(level) ^ ((1 << width) - 1) if level.is_resolvable else 0
        await Timer(1, unit="ns")
        after = [str(signal.value) for _, signal in watched]
        for signal, level in zip(signals, levels):
            signal.value = level
        await Timer(1, unit="ns")
        return [name for (name, _), old, new in zip(watched, before, after) if old != new]

    async def flip_inputs():
        registered = [(name, getattr(dut, name)) for name in REGISTERED_OUTPUTS]
        every_output = [(name, getattr(dut, name)) for name in EVERY_OUTPUT]
        readies = [getattr(dut, name) for name in READY_INPUTS]
        axi_inputs = [getattr(dut, name) for name in AXI_INPUTS]
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value) or env.core is None:
                continue
            changed = await flip(readies, registered)
            changed += await flip(axi_inputs, every_output)
            flips["cycles"] += 1
            if changed:
                flips["changed"].append((env.cycle, changed))

    async def watch_edges():
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value) or env.core is None:
                continue
            idle = int(dut.idle.value)
            counts["idle"] += idle
            if idle and int(dut.probe_write_valid.value):
                failures.append(f"cycle {env.cycle}: register-file write with o_idle high")
            if int(dut.resp_valid.value) and int(dut.resp_trap.value):
                if int(dut.issue_ready.value):
                    failures.append(f"cycle {env.cycle}: o_issue_ready high while a trap response is presented")
                if not int(dut.resp_ready.value):
                    counts["held_trap"] += 1

    cocotb.start_soon(flip_inputs())
    cocotb.start_soon(watch_edges())
    traps = 0
    for seed in STREAM_SEEDS["traps"]:
        elf = program.build(str(streams.trap_stream(seed)))
        core = await env.run_program(elf, regions=guarded(elf))
        traps += len(core.trap_cycles)
        await env.reset()

    # faulting accesses and custom traps, each handler waiting for o_idle at its first scalar store
    elf = program.build("lsu_fault_forms")
    symbols = elf.symbols
    regions = [(0, symbols["_start"] & ~0xFFF, symbols["guard"] - 32, RW), (1, symbols["after_guard"], 0xFFFFFFE0, RW)]
    core = await env.run_program(elf, regions=regions)
    traps += len(core.trap_cycles)
    await env.reset()
    core = await env.run_program(program.build(str(sweep_streams.custom_sweep(sweep_streams.CUSTOM_SWEEP_SEEDS[0]))))
    traps += len(core.trap_cycles)
    await env.reset()
    await env.run_program(program.build("mem_basic"), qemu=True)

    env.log.info(
        "%d cycles with the inputs inverted, %d traps, %d cycles of a held trap response, %d idle cycles",
        flips["cycles"], traps, counts["held_trap"], counts["idle"],
    )
    if flips["changed"]:
        cycle, names = flips["changed"][0]
        failures.append(f"{len(flips['changed'])} cycles in which outputs followed an input, first at cycle {cycle}: {', '.join(names)}")
    if not traps or not counts["held_trap"]:
        failures.append(f"{traps} traps and {counts['held_trap']} cycles of a held trap response, so the rule was not reached")
    if failures:
        raise CheckFailure("; ".join(failures[:4]))


@cocotb.test()
async def vill_whole_register(dut):
    env = await start(dut, "vill_whole_register", profile="lat40", resp_ready_pause=0.2)
    elf = program.build("vill_whole_register")
    core = await env.run_program(elf)
    expect_traps(env, elf, [("illegal_add", 2, None, 5), ("illegal_load", 2, None, 7)])
    moves = [entry for entry in core.history if entry.decoded.opcode == 0x57 and entry.writes]
    if not moves:
        raise CheckFailure("no whole-register move wrote a register while vill was set")


class WriteLog:
    """Compares every register-file write of every instruction that is not discarded with the model's
    registers after that instruction, as a commit log of vector writes is compared.

    An instruction that writes G registers writes vd to vd + G - 1, so each physical register it writes
    must match one of those registers of the model in each EG it wrote, on the bytes the model knows.
    """

    def __init__(self, env):
        self.env = env
        dut = env.dut
        if not all(hasattr(dut, name) for name in ("probe_write_valid", "probe_write_tag", "probe_write_data")):
            raise CheckFailure("the write-bus data probe is missing, so register writes cannot be compared")
        self.instructions = 0
        self.groups = 0
        env.response_hooks.append(self.snapshot)
        cocotb.start_soon(self.run())

    def snapshot(self, cycle, entry, seen):
        model = self.env.model
        entry.notes["model_registers"] = (bytes(model.vreg), bytes(model.known))

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            core = self.env.core
            if not int(dut.rst_n.value) or core is None:
                continue
            valid = int(dut.probe_write_valid.value)
            if not valid:
                continue
            tags = int(dut.probe_write_tag.value)
            egs = int(dut.probe_write_eg.value)
            pregs = int(dut.probe_write_preg.value)
            data, unknown = self.read_data(dut.probe_write_data.value)
            for bank in range(4):
                if not valid >> bank & 1:
                    continue
                entry = core.tags.get((tags >> (bank * TAG_WIDTH)) & 0x3F)
                if entry is not None:
                    shift = 8 * EG_BYTES * bank
                    write = ((egs >> (2 * bank)) & 3, (pregs >> (6 * bank)) & 0x3F, (data >> shift) & EG_MASK, (unknown >> shift) & EG_MASK)
                    entry.notes.setdefault("write_data", []).append(write)

    @staticmethod
    def read_data(value):
        """The write data and a mask of its unknown bits, which only a netlist in Icarus shows."""
        if value.is_resolvable:
            return int(value), 0
        text = str(value)
        data = int("".join(bit if bit in "01" else "0" for bit in text), 2)
        unknown = int("".join("0" if bit in "01" else "1" for bit in text), 2)
        return data, unknown

    @staticmethod
    def differs(data, registers, known, register, eg, unknown=0):
        """Index of the first byte of the EG that the model knows and that differs from data or is
        unknown in it, or None."""
        offset = register * REGISTER_BYTES + eg * EG_BYTES
        written = data.to_bytes(EG_BYTES, "little")
        unresolved = unknown.to_bytes(EG_BYTES, "little")
        for index in range(EG_BYTES):
            if known[offset + index] and (unresolved[index] or written[index] != registers[offset + index]):
                return index
        return None

    def check(self, core):
        for entry in core.history:
            writes = entry.notes.get("write_data")
            if not writes:
                continue
            if "model_registers" not in entry.notes:
                raise CheckFailure(f"{entry.decoded.insn:#010x} (tag {entry.tag}) wrote registers but has no model state")
            registers, known = entry.notes["model_registers"]
            physical = {}
            for eg, preg, data, unknown in writes:
                physical.setdefault(preg, {})[eg] = (data, unknown)
            group = list(range(entry.decoded.rd, entry.decoded.rd + len(physical)))
            candidates = {
                preg: [r for r in group if all(self.differs(data, registers, known, r, eg, unknown) is None for eg, (data, unknown) in values.items())]
                for preg, values in physical.items()
            }
            if not self.match(list(physical), candidates, set()):
                raise CheckFailure(self.describe(entry, physical, group, registers, known))
            self.instructions += 1
            self.groups += len(physical)

    def match(self, pregs, candidates, taken):
        if not pregs:
            return True
        for register in candidates[pregs[0]]:
            if register not in taken and self.match(pregs[1:], candidates, taken | {register}):
                return True
        return False

    def describe(self, entry, physical, group, registers, known):
        where = "preamble" if entry.pc is None else f"pc {entry.pc:#x}"
        lines = [f"register writes of {entry.decoded.insn:#010x} at {where} (tag {entry.tag}) differ from the model"]
        for position, (preg, values) in enumerate(physical.items()):
            register = group[position]
            for eg, (data, unknown) in sorted(values.items()):
                index = self.differs(data, registers, known, register, eg, unknown)
                if index is not None:
                    expected = registers[register * REGISTER_BYTES + eg * EG_BYTES + index]
                    seen = data.to_bytes(EG_BYTES, "little")[index]
                    shown = "X" if unknown.to_bytes(EG_BYTES, "little")[index] else f"{seen:#04x}"
                    lines.append(f"p{preg} as v{register} EG {eg} byte {index}: written {shown}, model {expected:#04x}")
                    break
        return "; ".join(lines[:5])


async def write_log_run(env, log, elf, **options):
    core = await env.run_program(elf, **options)
    before = log.instructions
    log.check(core)
    env.log.info("write log %s: %d instructions compared", elf.path.name, log.instructions - before)
    if log.instructions == before:
        raise CheckFailure(f"{elf.path.name}: no register write was compared")
    return core


@cocotb.test()
async def write_log_alu(dut):
    env = await start(dut, "write_log_alu", resp_ready_pause=0.2)
    log = WriteLog(env)
    for seed in cover_streams.ALU_MIXED_SEEDS:
        path, _ = cover_streams.alu_mixed_stream(seed)
        await write_log_run(env, log, program.build(str(path)), qemu=True)
        await env.reset()
    env.log.info("write log: %d instructions, %d registers compared", log.instructions, log.groups)


@cocotb.test()
async def write_log_mac_perm(dut):
    env = await start(dut, "write_log_mac_perm", resp_ready_pause=0.1)
    log = WriteLog(env)
    for sew in (8, 16, 32):
        path, _ = streams.mac_cover_stream(sew, streams.MAC_COVER_SEEDS[sew])
        await write_log_run(env, log, program.build(str(path)), qemu=True)
        await env.reset()
    for sew, group in ((8, "perm"), (16, "perm"), (32, "perm"), (8, "mask")):
        seeds = cover_streams.PERM_COVER_SEEDS if group == "perm" else cover_streams.MASK_COVER_SEEDS
        path, _ = cover_streams.perm_cover_stream(sew, seeds[sew], group)
        await write_log_run(env, log, program.build(str(path)), qemu=True)
        await env.reset()
    env.log.info("write log: %d instructions, %d registers compared", log.instructions, log.groups)


@cocotb.test()
async def write_log_memory(dut):
    env = await start(dut, "write_log_memory", profile="busy40", resp_ready_pause=0.2)
    log = WriteLog(env)
    path, _ = cover_streams.lsu_cover_stream(LSU_COVER_SEEDS["busy40"])
    await write_log_run(env, log, program.build(str(path)), qemu=True)
    await env.reset()
    for seed in streams.FORMS_FULL_STREAM_SEEDS:
        await write_log_run(env, log, program.build(str(streams.memory_forms_full_stream(seed))), regions=WHOLE_MEMORY, qemu=True)
        await env.reset()
    for seed in STREAM_SEEDS["traps"]:
        elf = program.build(str(streams.trap_stream(seed)))
        await write_log_run(env, log, elf, regions=guarded(elf))
        await env.reset()
    env.log.info("write log: %d instructions, %d registers compared", log.instructions, log.groups)


@cocotb.test()
async def write_log_custom_mixed(dut):
    env = await start(dut, "write_log_custom_mixed", profile="busy40", resp_ready_pause=0.3)
    log = WriteLog(env)
    for seed in sweep_streams.CUSTOM_SWEEP_SEEDS:
        await write_log_run(env, log, program.build(str(sweep_streams.custom_sweep(seed))))
        await env.reset()

    # the mixed programs are checked as run_mixed runs them, with the write log added
    seeds = MIXED_STREAM_SEEDS["busy40"]
    before = log.instructions
    for seed in seeds[:-1]:
        log.check(await run_mixed(env, seed))
    log.check(await run_mixed(env, seeds[-1], custom=False, traps=False))
    if log.instructions == before:
        raise CheckFailure("no register write of the mixed programs was compared")
    env.log.info("write log: %d instructions, %d registers compared", log.instructions, log.groups)


class StoreOrder:
    """Single-transfer stores must reach AW in element order, segment by segment, as the model
    stores their elements. Unit-stride stores without segments use full-beat bursts and are left out."""

    def __init__(self, env):
        self.env = env
        self.expected = []
        self.seen = []
        original = self.original_model = env.new_model

        def new_model():
            model = original()
            step, store = model.step, model._store
            current = {"narrow": False}

            def stepping(insn, opa=0, opb=0):
                current["narrow"] = narrow_store(insn)
                return step(insn, opa, opb)

            def recording(address, data, known):
                if current["narrow"]:
                    self.expected.append((address & 0xFFFFFFFF, len(data)))
                store(address, data, known)

            model.step, model._store = stepping, recording
            return model

        env.new_model = new_model
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value) and int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                size = int(dut.axi_awsize.value)
                if size != 5:
                    self.seen.append((int(dut.axi_awaddr.value), 1 << size))

    def check(self, name):
        expected, seen = self.expected, self.seen
        if not expected:
            raise CheckFailure(f"{name}: the model stored no element of a strided, indexed or segment store")
        if seen != expected:
            index = next((i for i, pair in enumerate(zip(seen, expected)) if pair[0] != pair[1]), min(len(seen), len(expected)))
            raise CheckFailure(
                f"{name}: single-transfer writes differ from the model's element order at transfer {index} of "
                f"{len(expected)}: AW {[(hex(a), n) for a, n in seen[index:index + 3]]}, "
                f"model {[(hex(a), n) for a, n in expected[index:index + 3]]}"
            )
        self.env.log.info("%s: %d single-transfer writes in element order", name, len(seen))
        self.expected, self.seen = [], []


def narrow_store(insn):
    """A store that moves one element per transfer: strided, indexed, or unit-stride with segments."""
    if insn & 0x7F != 0x27 or (insn >> 12) & 7 not in (0, 5, 6, 7):
        return False
    mop, nf, sumop = (insn >> 26) & 3, insn >> 29, (insn >> 20) & 31
    return mop != 0 or (nf > 0 and sumop == 0)


@cocotb.test()
async def store_element_order(dut):
    env = await start(dut, "store_element_order", profile="busy40", resp_ready_pause=0.2)
    order = StoreOrder(env)
    for kind in ("strided", "indexed", "segment"):
        path, _ = cover_streams.lsu_forms_stream(kind, cover_streams.LSU_FORM_SEEDS[kind])
        await env.run_program(program.build(str(path)), qemu=True)
        order.check(kind)
        await env.reset()
    for seed in streams.FORMS_FULL_STREAM_SEEDS:
        await env.run_program(program.build(str(streams.memory_forms_full_stream(seed))), qemu=True)
        order.check(f"memory forms {seed:#x}")
        await env.reset()

    # stores that fault part way write their elements below the fault in order
    elf = program.build("lsu_fault_forms")
    symbols = elf.symbols
    regions = [(0, symbols["_start"] & ~0xFFF, symbols["guard"] - 32, RW), (1, symbols["after_guard"], 0xFFFFFFE0, RW)]
    await env.run_program(elf, regions=regions)
    order.check("lsu_fault_forms")


@cocotb.test()
async def write_log_kill(dut):
    env = await start(dut, "write_log_kill")
    log = WriteLog(env)
    runner = KillRunner(env, seed=sum(b"write_log_kill"))
    groups = [("kill_ahead_random_a", "late", False, False), ("kill_ahead_reuse_random", "reuse", True, False),
              ("kill_ahead_random_forms", "early", False, True)]
    trapped = 0
    for name, handler, middle, forms in groups:
        for seed in RANDOM_SEEDS[name][:2]:
            rng = random.Random(seed)
            points = [kill_programs.random_episode(rng, middle, forms) for _ in range(RANDOM_EPISODES)]
            latency = rng.choice(RANDOM_LATENCIES)
            runner.reads.random.seed(seed)
            runner.reads.chance, runner.reads.spread = rng.choice([(0.0, 0), (0.2, 30), (0.4, 80)])
            outcomes = await runner.run(f"kill_{seed:08x}", points, latency, handler=handler)
            trapped += sum(outcome.trapped for outcome in outcomes)
            before = log.instructions
            log.check(env.core)
            env.log.info("write log kill_%08x: %d instructions compared", seed, log.instructions - before)
    if not trapped:
        raise CheckFailure("no episode trapped, so no kill was reached")
    env.log.info("write log: %d instructions, %d registers compared, %d episodes trapped", log.instructions, log.groups, trapped)


@cocotb.test()
async def response_without_execution(dut):
    env = await start(dut, "response_without_execution")
    env.axi.apply_profile(MemoryProfile(latency=100))
    beats = watch_read_beats(env)
    responses_b = []

    async def watch_b():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                responses_b.append(env.cycle)

    cocotb.start_soon(watch_b())
    elf = program.build("response_early")
    core = await env.run_program(elf)
    failures = []

    # accesses inside one region answer once their address check has passed
    for label in ("early_load", "early_strided", "early_indexed"):
        entry = entry_at(core.history, elf, label)
        first_beat = min(cycle for cycle in beats if cycle > entry.accepted)
        env.log.info("%s: accepted at %d, response rose at %d, first R beat at %d", label, entry.accepted, entry.rose, first_beat)
        if entry.rose >= first_beat:
            failures.append(f"{label} answered at cycle {entry.rose}, after its first R beat at {first_beat}")
    store = entry_at(core.history, elf, "early_store")
    first_b = min(cycle for cycle in responses_b if cycle > store.accepted)
    env.log.info("early_store: accepted at %d, response rose at %d, B at %d", store.accepted, store.rose, first_b)
    if store.rose >= first_b:
        failures.append(f"early_store answered at cycle {store.rose}, after its B response at {first_b}")

    # instructions that cannot trap answer before they finish, a requantize with its trap enabled after
    for label, early in (("early_divide", True), ("early_dot", True), ("early_requantize", True), ("late_requantize", False)):
        entry = entry_at(core.history, elf, label)
        last = max(write[0] for write in entry.writes)
        env.log.info("%s: accepted at %d, response rose at %d, last EG written at %d", label, entry.accepted, entry.rose, last)
        if early and entry.rose >= last:
            failures.append(f"{label} answered at cycle {entry.rose}, not before its last EG at {last}")
        if not early and entry.rose <= last:
            failures.append(f"{label} answered at cycle {entry.rose}, not after its last EG at {last}")
    if failures:
        raise CheckFailure("; ".join(failures))


@cocotb.test()
async def slots_full_widening_waits(dut):
    # two divides at LMUL 8 hold all 16 slots, so the widening add that needs 8 can only take the
    # registers the divide supersedes, once the divide has read its last sources
    env = await start(dut, "slots_full_widening_waits")
    elf = program.build("slots_full")
    core = await env.run_program(elf, qemu=True)
    divide = entry_at(core.history, elf, "divide")
    remainder = entry_at(core.history, elf, "remainder")
    widening = entry_at(core.history, elf, "widening")
    divide_writes = sorted(write[0] for write in divide.writes)
    first = min(write[0] for write in widening.writes)
    env.log.info(
        "divide writes %d to %d, remainder writes %d to %d, widening accepted at %d and writes from %d",
        divide_writes[0], divide_writes[-1], min(w[0] for w in remainder.writes), max(w[0] for w in remainder.writes),
        widening.accepted, first,
    )
    if len({preg for _, _, preg in widening.writes}) != 8:
        raise CheckFailure(f"the widening add wrote {len(widening.writes)} EGs, expected 32")
    if first <= divide_writes[-2]:
        raise CheckFailure(f"the widening add wrote at cycle {first}, before the divide's last reads, so the slots were not all held")


@cocotb.test()
async def write_log_sweeps(dut):
    env = await start(dut, "write_log_sweeps", profile="lat40", resp_ready_pause=0.2)
    log = WriteLog(env)
    for seed in sweep_streams.DECODE_SWEEP_SEEDS + [DECODE_KILL_SEGMENT]:
        await write_log_run(env, log, program.build(str(sweep_streams.decode_sweep(seed))))
        await env.reset()
    await write_log_run(env, log, program.build(str(sweep_streams.config_sweep(sweep_streams.CONFIG_SWEEP_SEEDS[0]))), regions=[])
    await env.reset()
    path, _ = sweep_streams.region_sweep(sweep_streams.REGION_SWEEP_SEEDS["region_sweep_fast"][0])
    await write_log_run(env, log, program.build(str(path)))
    env.log.info("write log: %d instructions, %d registers compared", log.instructions, log.groups)


CHAIN_UNIT_PAIRS = ("mul", "dot", "rq", "slide", "gather", "id", "iota", "mask")


@cocotb.test()
async def alu_chain_timing_units(dut):
    # a dependent ALU instruction behind a producer on each other unit, each pair alone in the unit
    env = await start(dut, "alu_chain_timing_units")
    elf = program.build("chain_units")
    core = await env.run_program(elf)
    by_pc = {entry.pc: entry for entry in core.history}
    failures = []
    for pair in CHAIN_UNIT_PAIRS:
        distance = chain_distance(by_pc, elf, f"{pair}_producer", f"{pair}_consumer")
        try:
            env.measure(f"chain {pair}", distance, bound=3)
        except CheckFailure as error:
            failures.append(str(error))
    if failures:
        raise CheckFailure("; ".join(failures))


@cocotb.test()
async def alu_chain_timing_move(dut):
    # the pairs of alu_chain_timing_units and an ALU pair, each with a vmv.x.s that the ALU select puts
    # ahead of chained heads, swept so that it becomes issuable in the cycle of the consumer's first step
    env = await start(dut, "alu_chain_timing_move")
    log = WriteLog(env)
    path, blocks = sweep_streams.chain_move_program()
    elf = program.build(str(path))
    core = await write_log_run(env, log, elf)
    by_pc = {entry.pc: entry for entry in core.history}
    failures = []
    worst = {}
    coinciding = {}
    for unit, position in blocks:
        prefix = f"move_{unit}_{position}"
        distance = chain_distance(by_pc, elf, f"{prefix}_producer", f"{prefix}_consumer")
        producer, consumer, move = (by_pc[elf.symbols[f"{prefix}_{role}"]] for role in ("producer", "consumer", "move"))
        origin = min(write[0] for write in producer.writes)
        if not move.reads:
            failures.append(f"{prefix}: no register-file read of the vmv.x.s was seen")
            continue
        if consumer.notes["decoded"] >= origin:
            failures.append(f"{prefix}: consumer decoded at {consumer.notes['decoded'] - origin:+d}, after the producer's first EG")

        # a head is complete in the cycle after its read grant, and a chained head can go with an EG of
        # its own unit's write buffer in c0 and with one captured from another unit in c1
        move_ready = min(read[0] for read in move.reads) + 1 - origin
        consumer_ready = 0 if unit == "alu" else 1
        coinciding.setdefault(unit, [])
        if move_ready == consumer_ready:
            coinciding[unit].append(position)
        env.log.info(
            "chain %s move %s: consumer decoded %+d, move decoded %+d, move issuable %+d, consumer first step %+d%s, "
            "move response %d after its read, distance %d",
            unit, position, consumer.notes["decoded"] - origin, move.notes["decoded"] - origin, move_ready, consumer_ready,
            " (coincide)" if move_ready == consumer_ready else "", move.rose - max(read[0] for read in move.reads), distance,
        )
        env.measure(f"chain {unit} move {position}", distance)
        if unit not in worst or distance > worst[unit][0]:
            worst[unit] = (distance, position)

    for unit, positions in coinciding.items():
        env.log.info(
            "chain %s: move issuable with the consumer's first step at %d of %d positions (%s), worst distance %d (%s)",
            unit, len(positions), len(sweep_streams.CHAIN_MOVE_POSITIONS), ", ".join(positions) or "none", *worst[unit],
        )
        if not positions:
            failures.append(f"{unit}: the move never became issuable in the cycle of the consumer's first step")
    if failures:
        raise CheckFailure("; ".join(failures))
    rates = Rates(env)
    for unit, (distance, position) in worst.items():
        rates.add(unit, distance, CHAIN_BOUND, most=True, note=f" cycles ({position})")
    rates.check()
