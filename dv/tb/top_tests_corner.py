import random

import cocotb
from cocotb.triggers import RisingEdge

import program
from axi_memory import MemoryProfile
from bus_status import use_status_model
from core import CheckFailure
from env import PERM_R, PERM_W
from top_tests import expect_traps, guarded, start
from top_tests_mixed import run_mixed
from top_tests_soak import run_dense

RW = PERM_R | PERM_W

# store faults that the handler answers by opening the faulting region
LOAD_WINDOW = 0x40000
FAULT_BASE = 0x50000
FAULT_END = 0x51000
STORE_REGIONS = [(0, 0, 0x3FFE0, RW), (3, LOAD_WINDOW, 0x40FE0, RW), (4, 0, 0, 0)]


def watch_writes(env, first, end):
    """Collect every AW handshake whose burst reaches into [first, end)."""
    hits = []

    async def watch():
        dut = env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                address, length, size = int(dut.axi_awaddr.value), int(dut.axi_awlen.value), int(dut.axi_awsize.value)
                if address < end and address + (length + 1) * (1 << size) > first:
                    hits.append((env.cycle, address, length, size))

    cocotb.start_soon(watch())
    return hits


def fill(env, address, length, seed):
    data = random.Random(seed).randbytes(length)
    env.bus_memory.write(address, data)
    env.model_memory.write(address, data)


async def store_fault_reopened(env, defines):
    """Run one store that faults at element 0 behind a long strided load, with a handler that opens its
    region and skips it, and expect no write to the store's addresses."""
    elf = program.build("store_fault_reopen", defines)
    fill(env, LOAD_WINDOW, 0x1000, env.seed)
    hits = watch_writes(env, FAULT_BASE, FAULT_END)
    core = await env.run_program(elf, regions=STORE_REGIONS, max_cycles=20000)

    expect_traps(env, elf, [("trap_store", 7, FAULT_BASE, 0)])
    by_pc = {entry.pc: entry for entry in core.history}
    load, reopen = by_pc[elf.symbols["busy_load"]], by_pc[elf.symbols["reopen"]]
    last_load_write = max((write[0] for write in load.writes), default=0)
    trap_cycle = core.trap_cycles[0]

    # only a trap answered while the load still runs leaves the element engine a stale entry to reach
    if trap_cycle >= last_load_write:
        env.log.info("trap answered at cycle %d, after the strided load's last write at %d", trap_cycle, last_load_write)
    elif reopen.accepted >= last_load_write:
        raise CheckFailure(f"region 4 was opened at cycle {reopen.accepted}, after the strided load had finished, so the case was not reached")
    else:
        env.log.info("trap answered at cycle %d, region 4 opened at %d, strided load written until %d", trap_cycle, reopen.accepted, last_load_write)
    if hits:
        listing = ", ".join(f"cycle {cycle} address {address:#x} len {length} size {size}" for cycle, address, length, size in hits)
        raise CheckFailure(f"{' '.join(defines) or 'strided'} store trapped at element 0 but wrote after the handler: {listing}")
    await env.reset()


@cocotb.test()
async def store_fault_reopen_strided(dut):
    env = await start(dut, "store_fault_reopen_strided", profile="steady40")
    await store_fault_reopened(env, [])


@cocotb.test()
async def store_fault_reopen_segment(dut):
    env = await start(dut, "store_fault_reopen_segment", profile="steady40")
    await store_fault_reopened(env, ["SEGMENT"])


@cocotb.test()
async def store_fault_reopen_unit_segment(dut):
    env = await start(dut, "store_fault_reopen_unit_segment", profile="steady40")
    await store_fault_reopened(env, ["UNIT_SEGMENT"])


@cocotb.test()
async def store_fault_reopen_masked(dut):
    env = await start(dut, "store_fault_reopen_masked", profile="steady40")
    await store_fault_reopened(env, ["MASKED"])


# answers from decode behind a window held by a strided load on a 20-cycle memory
WINDOW_PROBES = 24


async def window_full_answers(dut, name, kind):
    env = await start(dut, name)
    env.axi.apply_profile(MemoryProfile(latency=20))
    elf = program.build("window_full_answers", [f"KIND={kind}"])
    core = await env.run_program(elf)

    history = core.history
    first = next(index for index, entry in enumerate(history) if entry.pc == elf.symbols["probes"])
    probes = history[first : first + WINDOW_PROBES]
    if [entry.pc for entry in probes] != list(range(elf.symbols["probes"], elf.symbols["probes_end"], 4)):
        raise CheckFailure(f"the {WINDOW_PROBES} probes were not answered in a row")
    load = next(entry for entry in history if entry.pc == elf.symbols["busy_load"])
    last_load_write = max((write[0] for write in load.writes), default=0)
    if probes[0].accepted >= last_load_write:
        raise CheckFailure(f"the first probe was accepted at cycle {probes[0].accepted}, after the strided load had finished, so the window was not full")

    # the runner fails the case on the response bound; this only logs the probes' share
    delays = [entry.rose - max(entry.accepted, history[first + index - 1].responded) for index, entry in enumerate(probes)]
    env.measure("worst probe response after acceptance", max(delays), note=f"strided load written until cycle {last_load_write}")


@cocotb.test()
async def window_full_vsetvli_avl_zero(dut):
    await window_full_answers(dut, "window_full_vsetvli_avl_zero", 0)


@cocotb.test()
async def window_full_vadd_vl_zero(dut):
    await window_full_answers(dut, "window_full_vadd_vl_zero", 1)


@cocotb.test()
async def window_full_csr_read(dut):
    await window_full_answers(dut, "window_full_csr_read", 2)


# vmv.v.v v1, v3 with vs2 = v2, a field the vector specification reserves
RESERVED_WORD = (0x17 << 26) | (1 << 25) | (2 << 20) | (3 << 15) | (1 << 7) | 0x57
WINDOW_FILLERS = 15


@cocotb.test()
async def window_full_illegal(dut):
    env = await start(dut, "window_full_illegal")
    env.axi.apply_profile(MemoryProfile(latency=20))
    elf = program.build("window_full_illegal", [f"WORD={RESERVED_WORD:#x}"])
    core = await env.run_program(elf)

    expect_traps(env, elf, [("illegal", 2, RESERVED_WORD, 0)])
    history = core.history
    index = next(index for index, entry in enumerate(history) if entry.pc == elf.symbols["illegal"])
    illegal, previous = history[index], history[index - 1]
    load = next(entry for entry in history if entry.pc == elf.symbols["busy_load"])
    last_load_write = max((write[0] for write in load.writes), default=0)
    fillers = history[index - WINDOW_FILLERS : index]
    if load.tag is None or any(entry.tag is None for entry in fillers):
        raise CheckFailure("the strided load or a mask count behind it took no window entry, so the window was not full")
    if illegal.accepted >= last_load_write:
        raise CheckFailure(f"the illegal instruction was accepted at cycle {illegal.accepted}, after the strided load had finished, so the window was not full")

    # the runner fails the case on the response bound; this only logs the delay
    delay = illegal.rose - max(illegal.accepted, previous.responded)
    env.measure(
        "illegal response after acceptance", delay,
        note=f"accepted at {illegal.accepted}, previous response taken at {previous.responded}, strided load written until cycle {last_load_write}",
    )


@cocotb.test()
async def illegal_behind_fault(dut):
    env = await start(dut, "illegal_behind_fault", profile="lat40")
    elf = program.build("illegal_behind_fault", [f"WORD={RESERVED_WORD:#x}"])
    core = await env.run_program(elf, regions=guarded(elf))

    expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], 0), ("illegal", 2, RESERVED_WORD, 0)])
    load = next(entry for entry in core.history if entry.pc == elf.symbols["trap_load"] and entry.responded is not None)
    dropped = [entry for entry in core.discarded if entry.pc == elf.symbols["illegal"]]
    if not dropped:
        raise CheckFailure("the illegal instruction was not accepted before the load trapped")
    # decode takes an instruction one cycle after it reaches an empty issue queue
    if dropped[0].accepted + 2 > load.rose:
        raise CheckFailure(f"the illegal instruction was accepted at cycle {dropped[0].accepted}, too late to be decoded before the load's trap response at {load.rose}")


# masked multiplies at SEW 8: one destination EG per cycle, so 8 more instructions of G EGs take 8 x G cycles
MASKED_RATE_FORMS = {
    0: ("masked vmul.vv e8 m4", 16),
    1: ("masked vmadd.vv e8 m4", 16),
    2: ("masked vwmacc.vv e8 m2", 16),
    3: ("masked vmul.vv e8 m8 ta ma", 32),
}
RUN_LENGTHS = {"short_run": 2, "long_run": 10}


def watch_idle(env):
    """Collect the cycle of every rise of o_idle."""
    rises = []

    async def watch():
        previous = 1
        while True:
            await RisingEdge(env.dut.clk)
            idle = int(env.dut.idle.value)
            if idle and not previous:
                rises.append(env.cycle)
            previous = idle

    cocotb.start_soon(watch())
    return rises


async def masked_rate(dut, name, form):
    env = await start(dut, name)
    rises = watch_idle(env)
    elf = program.build("mac_masked_rate", [f"FORM={form}"])
    core = await env.run_program(elf, qemu=True)

    # each run starts and ends with the unit idle, so the difference leaves 8 instructions
    spans = {}
    for label, length in RUN_LENGTHS.items():
        start_pc = elf.symbols[label]
        run = [entry for entry in core.history if entry.pc is not None and start_pc <= entry.pc < start_pc + 4 * length]
        if len(run) != length:
            raise CheckFailure(f"{label}: {len(run)} multiplies answered, expected {length}")
        accepted = run[0].accepted
        idle = next((cycle for cycle in rises if cycle > accepted), None)
        if idle is None:
            raise CheckFailure(f"{label}: o_idle did not rise after the first multiply at cycle {accepted}")
        spans[label] = idle - accepted
        env.log.info("%s: %d multiplies accepted at %s, idle at %d", label, length, [entry.accepted - accepted for entry in run], idle - accepted)

    figure, groups = MASKED_RATE_FORMS[form]
    extra = spans["long_run"] - spans["short_run"]
    required = (RUN_LENGTHS["long_run"] - RUN_LENGTHS["short_run"]) * groups
    env.log.info("measure %s cycles for 8 more instructions = %d (bound %d)", figure, extra, required)
    if extra > required:
        raise CheckFailure(f"{figure} cycles for 8 more instructions {extra} against {required}")


@cocotb.test()
async def masked_rate_vmul_e8_m4(dut):
    await masked_rate(dut, "masked_rate_vmul_e8_m4", 0)


@cocotb.test()
async def masked_rate_vmadd_e8(dut):
    await masked_rate(dut, "masked_rate_vmadd_e8", 1)


@cocotb.test()
async def masked_rate_vwmacc_e8(dut):
    await masked_rate(dut, "masked_rate_vwmacc_e8", 2)


@cocotb.test()
async def masked_rate_vmul_e8_m8(dut):
    await masked_rate(dut, "masked_rate_vmul_e8_m8", 3)


# fresh soak seeds that stopped on an assertion. The memory and the response-ready pauses draw their delays
# from the name the soak ran them under, so each case starts under that name. The bus-error seed stops only
# behind the two seeds that ran before it, which leave the memory's random state where the soak had it.
@cocotb.test()
async def soak_dense_early_trap(dut):
    env = await start(dut, "soak_dense_interleave", profile="interleave40", resp_ready_pause=0.3)
    env.resp_ready_hold = (0.005, 200)
    await run_dense(env, 0x5C0A_0052, reset=True)


@cocotb.test()
async def soak_dense_buserr_early_trap(dut):
    env = await start(dut, "soak_dense_buserr", profile="interleave_stale", resp_ready_pause=0.3)
    env.resp_ready_hold = (0.005, 200)
    use_status_model(env)
    for seed in (0x5C0A_00F0, 0x5C0A_00F1, 0x5C0A_00F2):
        await run_dense(env, seed, status=True)


@cocotb.test()
async def soak_mixed_early_trap(dut):
    env = await start(dut, "soak_mixed_interleave", profile="interleave_slow", resp_ready_pause=0.3)
    await run_mixed(env, 0x5C0A_0060, length=40)
