import cocotb
from cocotb.triggers import RisingEdge

import cover_streams
import program
import streams
from axi_memory import PROFILES, RESP_DECERR, RESP_SLVERR
from checkers import Rates
from core import CheckFailure
from env import PERM_R, PERM_W, WHOLE_MEMORY
from top_tests import (expect_traps, expect_words, hold_reset, load_stream_beats, run_streams, start, stop_mid_run,
                       watch_read_beats)

RW = PERM_R | PERM_W


async def forms_cover(dut, name, kind, profile):
    env = await start(dut, name, profile=profile, resp_ready_pause=0.2)
    path, _ = cover_streams.lsu_forms_stream(kind, cover_streams.LSU_FORM_SEEDS[kind])
    await env.run_program(program.build(str(path)), qemu=True)
    env.log.info("outstanding at most %d reads, %d writes", env.checker.max_reads, env.checker.max_writes)


@cocotb.test()
async def lsu_strided(dut):
    await forms_cover(dut, "lsu_strided", "strided", "busy40")


@cocotb.test()
async def lsu_indexed(dut):
    await forms_cover(dut, "lsu_indexed", "indexed", "busy")


@cocotb.test()
async def lsu_segment(dut):
    await forms_cover(dut, "lsu_segment", "segment", "busy0")


@cocotb.test()
async def lsu_fault_forms(dut):
    env = await start(dut, "lsu_fault_forms", profile="lat40")
    elf = program.build("lsu_fault_forms")
    symbols = elf.symbols
    guard, after, buffer = symbols["guard"], symbols["after_guard"], symbols["buffer"]

    regions = [(0, symbols["_start"] & ~0xFFF, guard - 32, RW), (1, after, 0xFFFFFFE0, RW)]
    await env.run_program(elf, regions=regions)
    expect_traps(
        env,
        elf,
        [
            ("strided_first", 5, guard, 0),
            ("strided_last", 5, guard, 15),
            ("strided_store", 7, after - 4, 2),
            ("segment_mid", 5, guard, 3),
            ("segment_store_mid", 7, guard, 5),
            ("indexed_misaligned", 4, buffer + 86, 5),
            ("indexed_store", 7, guard + 4, 6),
            ("indexed_segment", 5, guard, 3),
            ("indexed_first", 5, guard, 0),
            ("indexed_last", 7, guard, 7),
            ("segment_first", 7, guard, 0),
            ("segment_last", 5, guard, 7),
            ("strided_misaligned_base", 4, buffer + 2, 0),
            ("strided_misaligned_stride", 4, buffer + 6, 1),
            ("strided_store_misaligned", 6, buffer + 3, 1),
            ("ff_segment_first", 5, guard, 0),
        ],
    )

    # vl after segment loads trimmed at segment 5 and 4, and after the trap at segment 0
    expect_words(env, elf, "buffer", [5, 4, 16], "vl after fault-only-first segment loads")


# (label, tval, vstart) of every trap, for the unit-stride and strided build and for the indexed and
# segment build
ADDRESS_RANGE_FAULTS = {
    "": [
        ("unit_mid", 0, 4),
        ("unit_last", 0, 7),
        ("unit_e16", 0, 3),
        ("whole_mid", 0, 64),
        ("mask_last", 0, 3),
        ("strided_up_mid", 0x10, 4),
        ("strided_up_last", 0x4, 7),
        ("strided_up_masked", 0x50, 5),
        ("strided_segment_first", 0, 0),
        ("strided_far", 0x100, 4),
        ("strided_down_mid", 0xF0000000, 5),
        ("strided_down_last", 0xF0000000, 7),
        ("strided_most_negative", 0xF0000000, 1),
        ("strided_misaligned_past", 0x2, 1),
    ],
    "INDEXED_SEGMENT": [
        ("indexed_first", 0x100, 0),
        ("indexed_mid", 0x120, 4),
        ("indexed_last", 0x1FC, 7),
        ("indexed_zero_extend", 0, 3),
        ("segment_first", 0, 0),
        ("segment_mid", 0, 4),
        ("segment_last", 0, 7),
        ("ff_segment_first", 0, 0),
    ],
}


# vl after the three fault-only-first loads of the indexed and segment build
ADDRESS_RANGE_FF_VL = [4, 8, 1]

# the faulting elements wrap into these byte ranges, and no element of the programs lies in them
WRAP_WINDOWS = [(0, 0x200), (0xF0000000, 0xF0000200)]


def in_wrap_window(first, last):
    return any(first < end and last >= start for start, end in WRAP_WINDOWS)


def address_range_traps(part, store):
    """Expected (label, cause, tval, vstart) of one build of lsu_address_range."""
    expected = []
    for label, tval, vstart in ADDRESS_RANGE_FAULTS[part]:
        if store and label.startswith("ff_"):
            continue
        if label.endswith("misaligned_past"):
            cause = 6 if store else 4
        else:
            cause = 7 if store else 5
        expected.append((label, cause, tval, vstart))
    return expected


def address_range_defines(part, store):
    return tuple(name for name in (part, "STORES" if store else "") if name)


async def address_range(dut, name, store):
    env = await start(dut, name, profile="busy40", resp_ready_pause=0.2)

    async def watch_addresses():
        while True:
            await RisingEdge(dut.clk)
            for channel in ("ar", "aw"):
                if int(getattr(dut, f"axi_{channel}valid").value) and int(getattr(dut, f"axi_{channel}ready").value):
                    address = int(getattr(dut, f"axi_{channel}addr").value)
                    step = 1 << int(getattr(dut, f"axi_{channel}size").value)
                    first = address & ~(step - 1)
                    last = first + (int(getattr(dut, f"axi_{channel}len").value) + 1) * step - 1
                    if in_wrap_window(first, last) and env.failure is None:
                        env.failure = CheckFailure(
                            f"{channel.upper()} {first:#x}..{last:#x} at cycle {env.cycle} reaches the wrapped address of a faulting element"
                        )

    cocotb.start_soon(watch_addresses())
    for part in ADDRESS_RANGE_FAULTS:
        elf = program.build("lsu_address_range", address_range_defines(part, store))
        await env.run_program(elf)
        expect_traps(env, elf, address_range_traps(part, store))
        if not store and part:
            expect_words(env, elf, "buffer", ADDRESS_RANGE_FF_VL, "vl after fault-only-first loads at the top of the address space")
        await env.reset()


@cocotb.test()
async def lsu_address_range_load(dut):
    await address_range(dut, "lsu_address_range_load", store=False)


@cocotb.test()
async def lsu_address_range_store(dut):
    await address_range(dut, "lsu_address_range_store", store=True)


@cocotb.test()
async def lsu_legality(dut):
    env = await start(dut, "lsu_legality")
    elf = program.build("lsu_legality")
    await env.run_program(elf)

    # each illegal access traps with its word as tval, and the legal one after it runs
    labels = sorted((name for name in elf.symbols if name.startswith("illegal_")), key=elf.symbols.get)
    words = {label: int.from_bytes(env.bus_memory.read(elf.symbols[label], 4), "little") for label in labels}
    expect_traps(env, elf, [(label, 2, words[label], 0) for label in labels])


@cocotb.test()
async def lsu_bus_error_strided(dut):
    env = await start(dut, "lsu_bus_error_strided", profile="lat40")
    elf = program.build("lsu_bus_error_strided")
    buffer = elf.symbols["buffer"]
    env.axi.inject_error(buffer + 128, buffer + 131, RESP_SLVERR, on_read=False)
    env.axi.inject_error(buffer + 4261, buffer + 4261, RESP_DECERR, on_read=False)
    env.axi.inject_error(buffer + 4251, buffer + 4251, RESP_SLVERR, on_read=False)
    env.axi.inject_error(buffer + 192, buffer + 195, RESP_SLVERR, on_write=False)
    await env.run_program(elf)
    slverr_write = 1 | 2 | (RESP_SLVERR << 2)
    decerr_write = 1 | 2 | (RESP_DECERR << 2)
    slverr_read = 1 | (RESP_SLVERR << 2)
    expected = [slverr_write, buffer + 128, decerr_write, buffer + 4261, slverr_read, buffer + 192]
    expect_words(env, elf, "results", expected, "scpbuserr and scpbusaddr after strided stores and a strided load")
    if not int(dut.irq_buserr.value):
        raise CheckFailure("o_irq_buserr is low while scpbuserr.ERR is set")


async def reset_under_forms(dut, name, traffic, first_program, defines=()):
    """Reset with one form's traffic outstanding, then another form's access right behind the vsetivli."""
    env = await start(dut, name, profile="busy100")
    path, _ = cover_streams.lsu_forms_stream(traffic, cover_streams.LSU_FORM_SEEDS[traffic])
    task = cocotb.start_soon(env.run_program(program.build(str(path))))
    for _ in range(4000):
        await RisingEdge(dut.clk)
        if env.checker.reads_outstanding >= 4:
            break
    if task.done() or not env.checker.reads_outstanding:
        raise CheckFailure("no read was outstanding when reset was asserted")
    stop_mid_run(env, task)
    await hold_reset(env, 5)

    # every region disabled, so the first access faults at element 0 and the handler opens memory
    elf = program.build(first_program, defines)
    dut.rst_n.value = 1
    released = env.cycle
    env.early_offer = True
    core = await env.run_program(elf, regions=[])
    access = elf.symbols.get("first_access", elf.symbols.get("first_load"))
    accepted = []
    for entry in core.history:
        accepted.append(entry.accepted)
        if entry.pc == access:
            break
    if accepted != list(range(released + 1, released + 1 + len(accepted))):
        raise CheckFailure(f"first instructions after reset accepted at cycles {accepted}, released after {released}")
    return env, elf


@cocotb.test()
async def lsu_reset_strided(dut):
    env, elf = await reset_under_forms(dut, "lsu_reset_strided", "indexed", "lsu_reset_strided")
    expect_traps(env, elf, [("first_load", 5, elf.symbols["guard"], 0)])


@cocotb.test()
async def lsu_reset_indexed(dut):
    env, elf = await reset_under_forms(dut, "lsu_reset_indexed", "strided", "lsu_reset_forms", ("INDEXED",))
    expect_traps(env, elf, [("first_access", 5, elf.symbols["guard"] + 12, 0)])


@cocotb.test()
async def lsu_reset_segment(dut):
    env, elf = await reset_under_forms(dut, "lsu_reset_segment", "segment", "lsu_reset_forms")
    expect_traps(env, elf, [("first_access", 5, elf.symbols["guard"], 0)])


async def reads_outstanding(dut, name, stream, what):
    env = await start(dut, name, profile="steady40")
    await env.run_program(program.build(str(stream())), qemu=True)
    env.log.info("outstanding at most %d reads", env.checker.max_reads)
    if env.checker.max_reads != 16:
        raise CheckFailure(f"at most {env.checker.max_reads} reads were outstanding during {what} at latency 40, expected 16")


@cocotb.test()
async def lsu_reads_outstanding(dut):
    await reads_outstanding(dut, "lsu_reads_outstanding", cover_streams.strided_load_stream, "strided loads")


@cocotb.test()
async def lsu_reads_outstanding_split(dut):
    await reads_outstanding(dut, "lsu_reads_outstanding_split", cover_streams.split_load_stream, "loads split at 4 KB")


@cocotb.test()
async def load_stream_rate_target(dut):
    env = await start(dut, "load_stream_rate_target", profile="steady40")
    beats = watch_read_beats(env)
    failures = []
    for lmul, count in ((4, 16), (8, 8)):
        stream = await load_stream_beats(env, beats, count, lmul)
        rate = len(stream) / (stream[-1] - stream[0] + 1)
        env.log.info("measure unit-stride vle32 m%d stream at latency 40: %.3f beats per cycle (target 1.0)", lmul, rate)
        if rate < 1.0:
            failures.append(f"m{lmul} {rate:.3f}")
        await env.reset()
    if failures:
        raise CheckFailure(f"unit-stride load stream below one beat per cycle: {', '.join(failures)}")


async def load_stream_bounded(dut, name, lmul, count):
    env = await start(dut, name, profile="bounded40")
    beats = watch_read_beats(env)
    order = []

    async def watch_bursts():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                order.append(("AR", int(dut.axi_arid.value)))
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rlast.value):
                order.append(("R", int(dut.axi_rid.value)))

    cocotb.start_soon(watch_bursts())
    elf = program.build(str(cover_streams.load_stream(count, lmul)))
    core = await env.run_program(elf, qemu=True)
    first_load = next(entry for entry in core.history if entry.pc == elf.symbols["stream_start"]).accepted
    stream = [cycle for cycle in beats if cycle > first_load]
    if len(stream) != count * 4 * lmul:
        raise CheckFailure(f"{len(stream)} R beats for {count} loads of {4 * lmul} beats")

    # a burst counts as reordered when it ends ahead of an older burst that is still outstanding
    outstanding, reordered, bursts = [], 0, 0
    for channel, ident in order:
        if channel == "AR":
            outstanding.append(ident)
        else:
            bursts += 1
            reordered += outstanding.index(ident) > 0
            outstanding.remove(ident)
    env.log.info("m%d stream: %d of %d read bursts answered ahead of an older one", lmul, reordered, bursts)
    span = stream[-1] - stream[0] + 1
    rate = len(stream) / span
    gaps = sorted(((later - earlier, earlier - first_load) for earlier, later in zip(stream, stream[1:])), reverse=True)
    env.log.info("m%d stream: longest gaps between R beats %s (cycles, from cycle after the first load)", lmul, gaps[:4])
    env.log.info(
        "measure unit-stride vle32 m%d stream at latency 40 with bounded wait: %d beats in %d cycles, %.3f beats per cycle (target 1.0)",
        lmul, len(stream), span, rate,
    )
    if rate < 1.0:
        raise CheckFailure(f"unit-stride load stream at LMUL {lmul}: {rate:.3f} beats per cycle, target 1.0")


# a burst due for 16 cycles is taken ahead of the random pick, the oldest first (bounded40)
@cocotb.test()
async def load_stream_rate_bounded_m4(dut):
    await load_stream_bounded(dut, "load_stream_rate_bounded_m4", 4, 16)


@cocotb.test()
async def load_stream_rate_bounded_m8(dut):
    await load_stream_bounded(dut, "load_stream_rate_bounded_m8", 8, 8)


@cocotb.test()
async def lsu_element_rate(dut):
    env = await start(dut, "lsu_element_rate", profile="fast")
    beats = watch_read_beats(env)
    rates = Rates(env)
    for profile, latency in (("fast", 0), ("steady40", 40)):
        env.axi.apply_profile(PROFILES[profile])
        for form, defines in (("strided", ()), ("indexed", ("INDEXED",))):
            elf = program.build("lsu_element_rate", defines)
            beats.clear()
            core = await env.run_program(elf, qemu=True)
            first_load = next(entry for entry in core.history if entry.pc == elf.symbols["stream_start"]).accepted
            stream = [cycle for cycle in beats if cycle > first_load]

            # three loads of 256 elements, one single-transfer read each
            if len(stream) != 3 * 256:
                raise CheckFailure(f"{len(stream)} R beats for three {form} loads of 256 elements")
            rate = len(stream) / (stream[-1] - stream[0] + 1)
            gaps = sorted(((later - earlier, index) for index, (earlier, later) in enumerate(zip(stream, stream[1:]))), reverse=True)
            env.log.info("%s at latency %d: longest gaps between R beats %s", form, latency, [(gap, index + 1) for gap, index in gaps[:6]])
            env.log.info("measure %s loads at e32 m8, latency %d: %.3f elements per cycle (target 1.0 at latency 0)", form, latency, rate)
            if latency == 0:
                rates.add(f"{form} elements per cycle", rate, 1.0)
            await env.reset()
    rates.check()


@cocotb.test()
async def random_stream_memory_forms(dut):
    env = await start(dut, "random_stream_memory_forms", profile="busy40", resp_ready_pause=0.3)
    await run_streams(env, "stream memory forms", streams.FORMS_STREAM_SEEDS, streams.memory_forms_stream,
                      regions=WHOLE_MEMORY, qemu=True)


@cocotb.test()
async def random_stream_memory_forms_full(dut):
    env = await start(dut, "random_stream_memory_forms_full", profile="busy40", resp_ready_pause=0.3)
    await run_streams(env, "stream memory forms", streams.FORMS_FULL_STREAM_SEEDS, streams.memory_forms_full_stream,
                      regions=WHOLE_MEMORY, qemu=True)
