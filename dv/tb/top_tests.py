import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import cover_streams
import program
import streams
from axi_memory import PROFILES, RESP_DECERR, RESP_SLVERR, MemoryProfile
from checkers import Rates
from core import CheckFailure
from env import WHOLE_MEMORY, Env, PERM_R, PERM_W

RW = PERM_R | PERM_W

STREAM_SEEDS = {
    "alu": [0x51A0_0001, 0x51A0_0002],
    "memory": [0x3E30_0001, 0x3E30_0002],
    "traps": [0x7A90_0001, 0x7A90_0002],
}


def guarded(elf, extra=()):
    """Every address but the guard page, which only the handler or extra regions open."""
    guard, after = elf.symbols["guard"], elf.symbols["after_guard"]
    return [(0, 0, guard - 32, RW), (1, after, 0xFFFFFFE0, RW), *extra]


def trap_log(env, elf):
    """The handler's log as (label offset, cause, tval, vstart) from the unit's memory."""
    base = elf.symbols["traplog"]
    count = int.from_bytes(env.bus_memory.read(base, 4), "little")
    entries = []
    for index in range(count):
        words = env.bus_memory.read(base + 4 + 16 * index, 16)
        cause, tval, epc, vstart = (int.from_bytes(words[i : i + 4], "little") for i in range(0, 16, 4))
        entries.append((epc + elf.symbols["_start"], cause, tval, vstart))
    return entries


def expect_traps(env, elf, expected):
    """Compare the handler's log with (label, cause, tval, vstart) tuples, where None matches anything."""
    seen = trap_log(env, elf)
    wanted = [(elf.symbols[label], cause, tval, vstart) for label, cause, tval, vstart in expected]
    if len(seen) != len(wanted):
        raise CheckFailure(f"traps {fmt(seen)}, expected {fmt(wanted)}")
    for got, want in zip(seen, wanted):
        if any(w is not None and g != w for g, w in zip(got, want)):
            raise CheckFailure(f"traps {fmt(seen)}, expected {fmt(wanted)}")
    env.log.info("traps as expected: %s", fmt(seen))


def fmt(entries):
    return ", ".join(f"(pc {e[0]:#x}, cause {e[1]}, tval {e[2] if e[2] is None else hex(e[2])}, vstart {e[3]})" for e in entries)


async def start(dut, name, profile="fast", resp_ready_pause=0.0):
    env = Env(dut, seed=sum(name.encode()), profile=profile, resp_ready_pause=resp_ready_pause)
    await env.reset()
    return env


def stop_mid_run(env, task):
    env.log.info(
        "reset at cycle %d with %d reads and %d writes outstanding",
        env.cycle, env.checker.reads_outstanding, env.checker.writes_outstanding,
    )
    env.core.stop()
    task.cancel()


async def hold_reset(env, cycles):
    """Hold reset mid-run and drop the memories and any failure seen before it."""
    dut = env.dut
    dut.rst_n.value = 0
    dut.issue_valid.value = 0
    await ClockCycles(dut.clk, cycles)
    env.axi.reset()
    env.bus_memory.pages.clear()
    env.model_memory.pages.clear()
    env.failure = None


def watch_read_beats(env):
    """Collect the cycle of every R handshake in a list that the caller may clear."""
    beats = []

    async def watch():
        while True:
            await RisingEdge(env.dut.clk)
            if int(env.dut.axi_rvalid.value) and int(env.dut.axi_rready.value):
                beats.append(env.cycle)

    cocotb.start_soon(watch())
    return beats


async def load_stream_beats(env, beats, count, lmul):
    """Run COUNT unit-stride vle32 at LMUL and return the cycles of their R beats."""
    elf = program.build(str(cover_streams.load_stream(count, lmul)))
    beats.clear()
    core = await env.run_program(elf, qemu=True)

    # the register loads of the prologue have completed before the stream starts
    first_load = next(entry for entry in core.history if entry.pc == elf.symbols["stream_start"]).accepted
    stream = [cycle for cycle in beats if cycle > first_load]
    if len(stream) != count * 4 * lmul:
        raise CheckFailure(f"{len(stream)} R beats for {count} loads of {4 * lmul} beats")
    return stream


async def run_streams(env, what, seeds, make, **options):
    """Run the program that make writes for each seed, with a reset after each."""
    for seed in seeds:
        env.log.info("%s seed %#x", what, seed)
        await env.run_program(program.build(str(make(seed))), **options)
        await env.reset()


async def load_after_reset(env, elf, guard):
    """Release reset, offer the program from the first cycle with every region disabled, and expect its
    first load to be taken at once and to fault at element 0."""
    env.dut.rst_n.value = 1
    released = env.cycle
    env.early_offer = True
    core = await env.run_program(elf, regions=[])
    first = core.history[0]
    if first.pc != elf.symbols["first_load"] or first.accepted != released + 1:
        raise CheckFailure(f"first instruction after reset at pc {first.pc:#x} accepted at cycle {first.accepted}, released after {released}")
    expect_traps(env, elf, [("first_load", 5, elf.symbols[guard], 0)])


@cocotb.test()
async def alu_smoke(dut):
    env = await start(dut, "alu_smoke")
    await env.run_program(program.build("alu_basic"), qemu=True)


@cocotb.test()
async def alu_smoke_response_backpressure(dut):
    env = await start(dut, "alu_smoke_response_backpressure", resp_ready_pause=0.6)
    await env.run_program(program.build("alu_basic"), qemu=True)
    await env.reset()
    await env.run_program(program.build("mem_basic"), qemu=True)


@cocotb.test()
async def alu_logic(dut):
    env = await start(dut, "alu_logic")
    await env.run_program(program.build("alu_logic"), qemu=True)


@cocotb.test()
async def shift_round_bits(dut):
    """Each bit below the round bit of a scaling or narrowing shift decides some element's rounding."""
    env = await start(dut, "shift_round_bits")
    await env.run_program(program.build("shift_round_bits"), qemu=True)


CHAIN_PAIRS = [f"m{lmul}{between}{head}" for head in ("", "_head") for lmul in (1, 2, 4, 8) for between in ("", "_between")]


def chain_distance(by_pc, elf, producer_label, consumer_label):
    producer = by_pc[elf.symbols[producer_label]]
    consumer = by_pc[elf.symbols[consumer_label]]
    if not producer.writes or not consumer.writes:
        raise CheckFailure(f"{consumer_label}: no writes seen on the probes")
    return min(w[0] for w in consumer.writes) - min(w[0] for w in producer.writes)


def group_size(entry):
    return max(1, len(entry.writes) // 4)


def source_groups(entry):
    """First register of each vector group an unmasked OPIVV, OPIVX, OPIVI or OPMVV instruction reads."""
    decoded = entry.decoded
    groups = {decoded.rs2}
    if decoded.funct3 in (0, 2):
        groups.add(decoded.rs1)
    return sorted(groups)


def chain_sources(history, elf, producer_label, consumer_label):
    """Acceptance, writes around the pair and the write of each source's EG0, in cycles from the producer's first write.

    Writes of one instruction are in increasing EG order, so EG0 of register r is the 4 x (r - vd)-th write of its writer.
    """
    names = {address: name for name, address in elf.symbols.items()}
    position = {entry.pc: index for index, entry in enumerate(history)}
    producer = history[position[elf.symbols[producer_label]]]
    consumer = history[position[elf.symbols[consumer_label]]]
    origin = min(w[0] for w in producer.writes)
    parts = [f"producer accepted {producer.accepted - origin:+d}", f"consumer accepted {consumer.accepted - origin:+d}"]

    # the head load, the producer, anything between and the consumer
    for entry in history[max(0, position[producer.pc] - 1) : position[consumer.pc] + 1]:
        if entry.writes:
            cycles = [w[0] - origin for w in entry.writes]
            responded = "-" if entry.responded is None else f"{entry.responded - origin:+d}"
            parts.append(f"{names.get(entry.pc, hex(entry.pc))} response {responded} writes {min(cycles):+d} to {max(cycles):+d}")
    late = []
    for register in source_groups(consumer):
        writer = next(
            (entry for entry in reversed(history[: position[consumer.pc]])
             if entry.writes and entry.decoded.opcode in (0x07, 0x57, 0x5B) and entry.decoded.rd <= register < entry.decoded.rd + group_size(entry)),
            None,
        )
        if writer is None:
            parts.append(f"v{register} not written by the program")
            continue
        writes = sorted(w[0] for w in writer.writes)
        first, last = writes[4 * (register - writer.decoded.rd)] - origin, writes[-1] - origin
        name = names.get(writer.pc, f"pc {writer.pc:#x}")
        parts.append(f"v{register} EG0 written {first:+d} (group done {last:+d}) by {name}")
        if writer is not producer and first > 0:
            late.append(f"v{register} by {name} at {first:+d}")
    return ", ".join(parts), late


def head_load_done_early(history, elf, producer_label):
    """The load just ahead of a producer finished writing before the producer's first write, so it no longer held the window head."""
    position = {entry.pc: index for index, entry in enumerate(history)}
    index = position[elf.symbols[producer_label]]
    head, producer = history[index - 1], history[index]
    if head.decoded.opcode != 0x07 or not head.writes:
        return f"no load with writes ahead of {producer_label}"
    head_last, producer_first = max(w[0] for w in head.writes), min(w[0] for w in producer.writes)
    if head_last <= producer_first:
        return f"the head load wrote its last EG at cycle {head_last}, before the producer's first write at {producer_first}"
    return None


# LMUL 8 pairs with a third group in flight (an independent instruction or the head load), which need
# 24 registers against 16 shadow slots
THREE_GROUP_PAIRS = ["m8_between", "m8_head", "m8_between_head"]


async def chain_program_timing(dut, name, pairs):
    # the window-head loads need the 40-cycle memory
    env = await start(dut, name, profile="lat40")
    elf = program.build("chain")
    core = await env.run_program(elf, qemu=True)
    by_pc = {entry.pc: entry for entry in core.history}
    failures = []
    rates = Rates(env)
    for pair, producer_label, consumer_label in pairs:
        distance = chain_distance(by_pc, elf, producer_label, consumer_label)
        sources, late = chain_sources(core.history, elf, producer_label, consumer_label)
        env.log.info("chain %s: %s", pair, sources)

        # a consumer that also waits for another source measures that source, not chaining
        if late:
            failures.append(f"chain {pair}: a second source is written after the producer's first write: {', '.join(late)}")
        if "head" in pair:
            early = head_load_done_early(core.history, elf, producer_label)
            if early:
                failures.append(f"chain {pair}: {early}, so the pair was not measured behind a load")
        env.measure(f"chain {pair}", distance)
        rates.add(pair, distance, CHAIN_BOUND, most=True, note=" cycles")
    if failures:
        raise CheckFailure("; ".join(failures))
    rates.check()


@cocotb.test()
async def alu_chain_timing(dut):
    pairs = [("m1", "chain_m1_producer", "chain_m1_consumer"), ("m1 third", "chain_m1_consumer", "chain_m1_third")]
    pairs += [(f"m{n}", f"chain_m{n}_producer", f"chain_m{n}_consumer") for n in (2, 4, 8)]
    pairs += [("narrowing", "chain_narrow_producer", "chain_narrow_consumer"), ("load", "chain_load_producer", "chain_load_consumer")]
    pairs += [(name.replace("_", " "), f"pair_{name}_producer", f"pair_{name}_consumer") for name in CHAIN_PAIRS if name not in THREE_GROUP_PAIRS]
    await chain_program_timing(dut, "alu_chain_timing", pairs)


@cocotb.test()
async def alu_chain_timing_three_groups(dut):
    pairs = [(name.replace("_", " "), f"pair_{name}_producer", f"pair_{name}_consumer") for name in THREE_GROUP_PAIRS]
    await chain_program_timing(dut, "alu_chain_timing_three_groups", pairs)


async def run_with_profile(dut, name, profile, case="mem_basic"):
    env = await start(dut, name, profile=profile)
    await env.run_program(program.build(case), qemu=True)
    env.log.info("outstanding at most %d reads, %d writes", env.checker.max_reads, env.checker.max_writes)
    return env


@cocotb.test()
async def memory_latency_0(dut):
    await run_with_profile(dut, "memory_latency_0", "fast")


@cocotb.test()
async def memory_latency_40(dut):
    await run_with_profile(dut, "memory_latency_40", "lat40")


@cocotb.test()
async def memory_latency_100(dut):
    await run_with_profile(dut, "memory_latency_100", "lat100")


@cocotb.test()
async def memory_backpressure(dut):
    await run_with_profile(dut, "memory_backpressure", "busy")


@cocotb.test()
async def memory_order_scalar(dut):
    await run_with_profile(dut, "memory_order_scalar", "busy40", case="mem_order")


@cocotb.test()
async def bus_error(dut):
    env = await start(dut, "bus_error", profile="lat40")
    elf = program.build("bus_error")
    buffer = elf.symbols["buffer"]
    env.axi.inject_error(buffer + 64, buffer + 95, RESP_SLVERR, on_write=False)
    env.axi.inject_error(buffer + 4096, buffer + 4127, RESP_DECERR, on_read=False)
    irq_seen = []

    async def watch_irq():
        while True:
            await RisingEdge(dut.clk)
            irq_seen.append(int(dut.irq_buserr.value))

    cocotb.start_soon(watch_irq())
    await env.run_program(elf)
    results = env.bus_memory.read(elf.symbols["results"], 16)
    words = [int.from_bytes(results[i : i + 4], "little") for i in range(0, 16, 4)]
    # the R error is captured first, and the B error after the clear
    expected = [1 | (RESP_SLVERR << 2), buffer + 64, 0, 1 | 2 | (RESP_DECERR << 2)]
    if words != expected:
        raise CheckFailure(f"bus-error status {[hex(w) for w in words]}, expected {[hex(w) for w in expected]}")
    if not irq_seen or not any(irq_seen) or not int(dut.irq_buserr.value):
        raise CheckFailure("o_irq_buserr did not follow the sticky error bit")
    if 0 not in irq_seen[irq_seen.index(1) :]:
        raise CheckFailure("o_irq_buserr stayed high through the clear")


@cocotb.test()
async def reset_mid_traffic(dut):
    env = await start(dut, "reset_mid_traffic", profile="lat40")
    elf = program.build("mem_basic")
    task = cocotb.start_soon(env.run_program(elf))
    await ClockCycles(dut.clk, 350)
    if task.done():
        raise CheckFailure("program ended before the reset, so the reset did not meet traffic")
    env.core.stop()
    task.cancel()
    outstanding = len(env.core.pending), env.checker.reads_outstanding, env.checker.writes_outstanding
    env.log.info("reset at cycle %d with %d instructions, %d reads and %d writes outstanding", env.cycle, *outstanding)
    if not any(outstanding) and int(dut.idle.value):
        raise CheckFailure("the unit was idle when reset was asserted, so the reset did not meet traffic")

    await hold_reset(env, 6)

    # the first instruction is offered in the first cycle after reset and taken at its end
    dut.rst_n.value = 1
    released = env.cycle
    env.early_offer = True
    core = await env.run_program(elf, qemu=True)
    first = core.history[0]
    if first.accepted != released + 1:
        raise CheckFailure(f"first instruction after reset accepted at cycle {first.accepted}, reset released after cycle {released}")


@cocotb.test()
async def release_after_readers(dut):
    env = await start(dut, "release_after_readers")
    await env.run_program(program.build("release"), qemu=True)


@cocotb.test()
async def release_store_backpressure(dut):
    env = await start(dut, "release_store_backpressure", profile="fast")
    env.axi.apply_profile(MemoryProfile(latency=4, w_pause=0.85, aw_pause=0.5, b_pause=0.5))
    await env.run_program(program.build("release"), qemu=True)


@cocotb.test()
async def release_trap_kills_reader(dut):
    env = await start(dut, "release_trap_kills_reader", profile="lat40")
    elf = program.build("release_trap")
    await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], 16)])


@cocotb.test()
async def csr_order(dut):
    env = await start(dut, "csr_order", profile="lat40")
    elf = program.build("csr_order")
    guard = elf.symbols["guard"]
    await env.run_program(elf, regions=guarded(elf, [(3, guard, guard + 4096 - 32, PERM_R)]))
    expect_traps(env, elf, [("trap_load", 5, guard, 40)])
    words = env.bus_memory.read(elf.symbols["buffer"], 16)
    vxsat_cleared, vxsat_set, vxrm_in_handler, scptrap_in_handler = (
        int.from_bytes(words[i : i + 4], "little") for i in range(0, 16, 4)
    )
    if (vxsat_cleared, vxsat_set) != (0, 1):
        raise CheckFailure(f"vxsat read {vxsat_cleared} after the clear and {vxsat_set} after saturation, expected 0 and 1")
    if (vxrm_in_handler, scptrap_in_handler) != (1, 0):
        raise CheckFailure(f"handler saw vxrm {vxrm_in_handler} and scptrap {scptrap_in_handler}, so a younger CSR write survived the trap")


@cocotb.test()
async def reduction_and_vl_zero(dut):
    env = await start(dut, "reduction_and_vl_zero")
    elf = program.build("vl_zero")
    await env.run_program(elf)


@cocotb.test()
async def trap_timing_older_load(dut):
    env = await start(dut, "trap_timing_older_load", profile="lat40")
    elf = program.build("trap_timing")
    await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [("dot_trap", 25, 0, None), ("load_trap", 5, elf.symbols["guard"], 24)])
    if len(env.measurements.get("handler_accept", [])) < 2:
        raise CheckFailure("handler acceptance was not measured for every trap")


async def trap_element(dut, name, defines, expected, profile="lat40"):
    env = await start(dut, name, profile=profile)
    elf = program.build("trap_element", defines)
    await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, expected(elf))
    return env


@cocotb.test()
async def trap_first_element(dut):
    await trap_element(dut, "trap_first_element", ["FAULT_INDEX=0"], lambda elf: [("trap_load", 5, elf.symbols["guard"], 0)])


@cocotb.test()
async def trap_last_element(dut):
    await trap_element(dut, "trap_last_element", ["FAULT_INDEX=63"], lambda elf: [("trap_load", 5, elf.symbols["guard"], 63)])


@cocotb.test()
async def trap_resume_mid_group(dut):
    await trap_element(dut, "trap_resume_mid_group", ["FAULT_INDEX=13", "RESUME"], lambda elf: [("trap_load", 5, elf.symbols["guard"], 13)])


@cocotb.test()
async def trap_store_mid_group(dut):
    await trap_element(dut, "trap_store_mid_group", ["FAULT_INDEX=13", "STORE", "RESUME"], lambda elf: [("trap_load", 7, elf.symbols["guard"], 13)], profile="busy")


@cocotb.test()
async def trap_consumer_shadowed(dut):
    env = await start(dut, "trap_consumer_shadowed")
    elf = program.build("trap_consumer_dot")
    core = await env.run_program(elf)
    expect_traps(env, elf, [("trap_dot", 25, 0, 255)])
    trap_cycle = core.trap_cycles[0]
    shadowed = [entry for entry in core.discarded if any(write[0] < trap_cycle for write in entry.writes)]
    if not shadowed:
        raise CheckFailure("no younger instruction wrote a shadow copy before the trap, so the case was not reached")
    env.log.info("%d discarded instructions had written shadow copies", len(shadowed))


@cocotb.test()
async def trap_misaligned_masked(dut):
    env = await start(dut, "trap_misaligned_masked", profile="busy")
    elf = program.build("trap_misaligned")
    await env.run_program(elf)
    base = elf.symbols["buffer"] + 2
    expect_traps(
        env,
        elf,
        [
            ("load_masked", 4, base + 20, 5),
            ("store_masked", 6, base + 20, 5),
            ("load_unmasked", 4, base, 0),
            ("load_half", 4, base + 3, 0),
        ],
    )


@cocotb.test()
async def slots_full_widening(dut):
    env = await start(dut, "slots_full_widening")
    elf = program.build("slots_full")
    core = await env.run_program(elf, qemu=True)
    widening = next(entry for entry in core.history if entry.pc == elf.symbols["widening"])
    env.log.info("widening accepted at cycle %d, first write at %s", widening.accepted, min((w[0] for w in widening.writes), default=None))


@cocotb.test()
async def custom_legality(dut):
    env = await start(dut, "custom_legality")
    elf = program.build("custom_legality")
    await env.run_program(elf)
    expected = [
        ("illegal_rq_overlap", 2, None, None),
        ("illegal_dot_masked", 2, None, None),
        ("illegal_rq_masked", 2, None, None),
        ("illegal_dot_sew", 2, None, None),
        ("illegal_custom_funct3_2", 2, None, None),
        ("illegal_custom_funct3_7", 2, None, None),
    ]
    expect_traps(env, elf, expected)


@cocotb.test()
async def dot_overflow_trap(dut):
    env = await start(dut, "dot_overflow_trap")
    elf = program.build("dot_overflow")
    await env.run_program(elf)
    expect_traps(env, elf, [("dot_first", 25, 0, 0), ("dot_last", 25, 0, 31)])


@cocotb.test()
async def requantize_saturation_trap(dut):
    env = await start(dut, "requantize_saturation_trap")
    elf = program.build("rq_saturation")
    await env.run_program(elf)
    expect_traps(env, elf, [("rq_first", 24, 0, 0), ("rq_last", 24, 0, 31)])


async def random_streams(dut, name, kind, profile, resp_ready_pause, qemu):
    env = await start(dut, name, profile=profile, resp_ready_pause=resp_ready_pause)
    maker = {"alu": streams.alu_stream, "memory": streams.memory_stream, "traps": streams.trap_stream}[kind]
    for seed in STREAM_SEEDS[kind]:
        elf = program.build(str(maker(seed)))
        env.log.info("stream %s seed %#x", kind, seed)
        regions = guarded(elf) if kind == "traps" else WHOLE_MEMORY
        await env.run_program(elf, regions=regions, qemu=qemu)
        await env.reset()


@cocotb.test()
async def random_stream_alu(dut):
    await random_streams(dut, "random_stream_alu", "alu", "fast", 0.2, qemu=True)


@cocotb.test()
async def random_stream_memory(dut):
    await random_streams(dut, "random_stream_memory", "memory", "busy40", 0.3, qemu=True)


@cocotb.test()
async def random_stream_traps(dut):
    await random_streams(dut, "random_stream_traps", "traps", "lat40", 0.2, qemu=False)


ALU_COVER_SEEDS = cover_streams.ALU_COVER_SEEDS
LSU_COVER_SEEDS = cover_streams.LSU_COVER_SEEDS
CHAIN_SEEDS = cover_streams.CHAIN_SEEDS
CHAIN_BOUND = 3


def read_words(env, address, count):
    data = env.bus_memory.read(address, 4 * count)
    return [int.from_bytes(data[i : i + 4], "little") for i in range(0, 4 * count, 4)]


def expect_words(env, elf, symbol, expected, what):
    seen = read_words(env, elf.symbols[symbol], len(expected))
    if seen != expected:
        raise CheckFailure(f"{what}: read {[hex(w) for w in seen]}, expected {[hex(w) for w in expected]}")


async def cover_run(dut, unit, stream, seeds, sew):
    """The cover program of one unit at this SEW, against the model and QEMU."""
    env = await start(dut, f"{unit}_cover_e{sew}", resp_ready_pause=0.1)
    path, _ = stream(sew, seeds[sew])
    await env.run_program(program.build(str(path)), qemu=True)


async def alu_cover(dut, sew):
    await cover_run(dut, "alu", cover_streams.alu_cover_stream, ALU_COVER_SEEDS, sew)


@cocotb.test()
async def alu_cover_e8(dut):
    await alu_cover(dut, 8)


@cocotb.test()
async def alu_cover_e16(dut):
    await alu_cover(dut, 16)


@cocotb.test()
async def alu_cover_e32(dut):
    await alu_cover(dut, 32)


@cocotb.test()
async def alu_cover_mixed(dut):
    env = await start(dut, "alu_cover_mixed", resp_ready_pause=0.2)
    for seed in cover_streams.ALU_MIXED_SEEDS:
        path, _ = cover_streams.alu_mixed_stream(seed)
        await env.run_program(program.build(str(path)), qemu=True)
        await env.reset()


@cocotb.test()
async def response_bound_window_full(dut):
    env = await start(dut, "response_bound_window_full")
    elf = program.build("window_full")
    core = await env.run_program(elf, qemu=True)

    # each probe waits in the issue queue behind a divide and fifteen adds
    failures = []
    for label in ("probe", "probe_read", "probe_write"):
        index = next(i for i, entry in enumerate(core.history) if entry.pc == elf.symbols[label])
        entry, previous = core.history[index], core.history[index - 1]
        delta = entry.rose - max(entry.accepted, previous.responded)
        try:
            env.measure(f"response of {label} after acceptance behind a full window", delta, bound=12)
        except CheckFailure as error:
            failures.append(str(error))
    if failures:
        raise CheckFailure("; ".join(failures))


@cocotb.test()
async def vxsat_order(dut):
    env = await start(dut, "vxsat_order", profile="lat40")
    elf = program.build("vxsat_order")
    await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], 0)])
    # clear after m8 saturation, vcsr after saturation with vxrm 2, vcsr write, vxrm, masked off,
    # tail only, swap, read after the swap, handler read with a discarded saturation, rerun
    expected = [0, 5, 0, 3, 0, 0, 1, 0, 0, 1]
    expect_words(env, elf, "buffer", expected, "vxsat sequence")


async def lsu_cover(dut, profile):
    env = await start(dut, f"lsu_cover_{profile}", profile=profile, resp_ready_pause=0.2)
    path, _ = cover_streams.lsu_cover_stream(LSU_COVER_SEEDS[profile])
    await env.run_program(program.build(str(path)), qemu=True)
    env.log.info("outstanding at most %d reads, %d writes", env.checker.max_reads, env.checker.max_writes)


@cocotb.test()
async def lsu_cover_latency_0(dut):
    await lsu_cover(dut, "busy0")


@cocotb.test()
async def lsu_cover_latency_40(dut):
    await lsu_cover(dut, "busy40")


@cocotb.test()
async def lsu_cover_latency_100(dut):
    await lsu_cover(dut, "busy100")


@cocotb.test()
async def memory_same_bytes(dut):
    env = await start(dut, "memory_same_bytes", profile="busy100")
    await env.run_program(program.build("mem_same_bytes"), qemu=True)
    await env.reset()
    env.axi.apply_profile(PROFILES["busy0"])
    await env.run_program(program.build("mem_same_bytes"), qemu=True)


@cocotb.test()
async def lsu_fault_only_first(dut):
    env = await start(dut, "lsu_fault_only_first", profile="busy40")
    elf = program.build("lsu_fault")
    await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [("ff_trap", 5, elf.symbols["guard"], 0)])
    # trimmed at 10, trimmed at 37, full after the handler, masked-off faults ignored
    expect_words(env, elf, "buffer", [10, 37, 16, 24], "vl after fault-only-first loads")


@cocotb.test()
async def bus_error_data(dut):
    env = await start(dut, "bus_error_data", profile="ordered")
    elf = program.build("bus_error_data")
    guard, buffer = elf.symbols["guard"], elf.symbols["buffer"]
    env.axi.inject_error(guard + 64, guard + 95, RESP_DECERR, on_write=False)
    env.axi.inject_error(guard + 160, guard + 191, RESP_SLVERR, on_write=False)
    env.axi.inject_error(guard + 1024, guard + 1055, RESP_SLVERR, on_write=False)
    env.axi.inject_error(buffer + 2048, buffer + 2079, RESP_SLVERR, on_read=False)
    irq = []

    async def watch_irq():
        while True:
            await RisingEdge(dut.clk)
            level = int(dut.irq_buserr.value)
            if not irq or irq[-1] != level:
                irq.append(level)

    cocotb.start_soon(watch_irq())
    await env.run_program(elf)
    decerr_read = 1 | (RESP_DECERR << 2)
    slverr_write = 1 | 2 | (RESP_SLVERR << 2)
    expected = [decerr_read, guard + 64, decerr_read, guard + 64, decerr_read, 0, guard + 64, slverr_write, buffer + 2048]
    expect_words(env, elf, "results", expected, "scpbuserr and scpbusaddr")
    if irq != [0, 1, 0, 1]:
        raise CheckFailure(f"o_irq_buserr went through levels {irq}, expected low, high, low after the clear, high")


@cocotb.test()
async def slots_full_load(dut):
    env = await start(dut, "slots_full_load", profile="lat40")
    elf = program.build("slots_full_load")
    core = await env.run_program(elf, qemu=True)
    load = next(entry for entry in core.history if entry.pc == elf.symbols["load8"])
    divide = next(entry for entry in core.history if entry.pc == elf.symbols["divide"])
    if len({preg for _, _, preg in load.writes}) != 8:
        raise CheckFailure(f"the eight-register load wrote {len(load.writes)} EGs, expected 32")
    first_write = min(w[0] for w in load.writes)

    # no slot is free before the first divide has written its last EG
    if first_write <= max(w[0] for w in divide.writes):
        raise CheckFailure(f"the eight-register load wrote at cycle {first_write}, before the divide that frees its slots finished")
    env.log.info("eight-register load accepted at cycle %d, first write at %d", load.accepted, first_write)


@cocotb.test()
async def reset_then_load(dut):
    env = await start(dut, "reset_then_load", profile="busy100")
    path, _ = cover_streams.lsu_cover_stream(LSU_COVER_SEEDS["busy100"])
    task = cocotb.start_soon(env.run_program(program.build(str(path))))
    for _ in range(3000):
        await RisingEdge(dut.clk)
        if env.checker.reads_outstanding >= 2 and (env.checker.writes_outstanding or env.cycle > 1500):
            break
    if task.done() or not env.checker.reads_outstanding:
        raise CheckFailure("no read burst was outstanding when reset was asserted")
    stop_mid_run(env, task)
    await hold_reset(env, 5)

    # the load is offered in the first cycle after reset, with every region still disabled
    await load_after_reset(env, program.build("reset_load"), "guard")


@cocotb.test()
async def load_stream_rate(dut):
    env = await start(dut, "load_stream_rate", profile="steady40")
    beats = watch_read_beats(env)
    failures = []
    for lmul, count in ((8, 8), (4, 16)):
        stream = await load_stream_beats(env, beats, count, lmul)
        span = stream[-1] - stream[0] + 1
        rate = len(stream) / span
        gaps = sorted(((later - earlier, earlier) for earlier, later in zip(stream, stream[1:])), reverse=True)
        env.log.info("m%d stream: longest gaps between R beats %s (cycles, from cycle)", lmul, gaps[:4])
        env.log.info(
            "measure unit-stride vle32 m%d stream at latency 40: %d beats in %d cycles, %.3f beats per cycle (target 1.0)",
            lmul, len(stream), span, rate,
        )
        if rate < 1.0:
            failures.append(f"m{lmul} {rate:.3f}")
        await env.reset()
    if failures:
        raise CheckFailure(f"unit-stride load stream below one beat per cycle: {', '.join(failures)}")


@cocotb.test()
async def chain_random(dut):
    env = await start(dut, "chain_random")
    worst = {}
    flaws = []
    runs = [(seed, "fast", cover_streams.chain_stream) for seed in CHAIN_SEEDS]
    runs += [(seed, "lat40", streams.chain_head_stream) for seed in streams.CHAIN_HEAD_SEEDS]

    # load producers also behind the 40-cycle memory, kept apart in the figures
    runs += [(CHAIN_SEEDS[0], "lat40", cover_streams.chain_stream)]
    for seed, profile, maker in runs:
        env.axi.apply_profile(PROFILES[profile])
        path, pairs = maker(seed)
        elf = program.build(str(path))
        core = await env.run_program(elf, qemu=True)
        by_pc = {entry.pc: entry for entry in core.history}
        for name, producer_label, consumer_label in pairs:
            if profile == "lat40" and maker is cover_streams.chain_stream:
                if not name.startswith("load"):
                    continue
                name = f"{name} at latency 40"
            distance = chain_distance(by_pc, elf, producer_label, consumer_label)
            sources, late = chain_sources(core.history, elf, producer_label, consumer_label)
            if late:
                flaws.append(f"{name} (seed {seed:#x}, {consumer_label}): a second source is written after the producer's first write: {', '.join(late)}")
            early = head_load_done_early(core.history, elf, producer_label) if "behind load" in name else None
            if early:
                flaws.append(f"{name} (seed {seed:#x}, {consumer_label}): {early}, so the pair was not measured behind a load")
            if distance > CHAIN_BOUND:
                env.log.info("chain %s, seed %#x, %d cycles: %s", name, seed, distance, sources)
            if distance > worst.get(name, (-1,))[0]:
                worst[name] = (distance, seed, consumer_label)
        await env.reset()
    rates = Rates(env)
    for name, (distance, seed, label) in sorted(worst.items()):
        env.log.info("measure chain %s: worst %d cycles (seed %#x, %s), bound %d", name, distance, seed, label, CHAIN_BOUND)
        rates.add(name, distance, CHAIN_BOUND, most=True, note=f" cycles (seed {seed:#x}, {label})")
    if flaws:
        raise CheckFailure("; ".join(flaws))
    rates.check()


@cocotb.test()
async def axi_aw_after_w(dut):
    env = await start(dut, "axi_aw_after_w", profile="aw_after_w")
    env.watchdog_limit = 3000
    elf = program.build("aw_after_w")
    for profile in ("aw_after_w", "aw_after_w_some"):
        env.axi.apply_profile(PROFILES[profile])
        wait_cycles = env.axi.aw_wait_cycles
        await env.run_program(elf, qemu=True)
        bursts = env.axi.aw_accepted
        waited = sum(1 for burst, waits in env.axi.aw_waits.items() if waits and burst < bursts)
        env.log.info(
            "profile %s: %d AW bursts, %d of them held for WVALID, AWVALID waited %d cycles",
            profile, bursts, waited, env.axi.aw_wait_cycles - wait_cycles,
        )
        if not waited or waited == bursts and profile == "aw_after_w_some":
            raise CheckFailure(f"profile {profile}: {waited} of {bursts} AW bursts waited for WVALID")
        await env.reset()


@cocotb.test()
async def store_b_delay_tag_wrap(dut):
    env = await start(dut, "store_b_delay_tag_wrap")
    env.watchdog_limit = 3000
    elf = program.build("store_b_delay")
    buffer = elf.symbols["buffer"]
    env.axi.hold_b(buffer, buffer + 127, 400)
    responses = []

    async def watch_b():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                responses.append(env.cycle)

    cocotb.start_soon(watch_b())
    core = await env.run_program(elf)
    expect_traps(env, elf, [("illegal", 2, None, None)])

    # v3 reads back what v1 stored
    dump = elf.symbols["dump"]
    stored, loaded = env.bus_memory.read(dump + 1 * 128, 128), env.bus_memory.read(dump + 3 * 128, 128)
    if loaded != stored:
        first = next(i for i in range(128) if loaded[i] != stored[i])
        raise CheckFailure(f"v3 differs from the stored v1 from byte {first} ({loaded[first]:#04x}, stored {stored[first]:#04x})")

    # the overlapping load met the held B with the tags wrapped past the store
    by_pc = {entry.pc: entry for entry in core.history}
    store, load = by_pc[elf.symbols["held_store"]], by_pc[elf.symbols["overlap_load"]]
    distance = (load.tag - store.tag) % 64
    env.log.info("store tag %d, load tag %d, load accepted at cycle %d, first B at cycle %s", store.tag, load.tag, load.accepted, responses[:1])
    if not responses or load.accepted >= responses[0] or distance <= 32:
        raise CheckFailure(f"case not reached: load accepted at cycle {load.accepted}, B at {responses[:1]}, tag distance {distance}")
