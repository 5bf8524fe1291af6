import dataclasses
import os
import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

import program
import soak_streams
import top_tests_kill
from axi_memory import PROFILES, RESP_DECERR, RESP_SLVERR, AxiMemory, MemoryProfile
from bus_status import use_status_model
from core import CheckFailure, fault_only_first
from env import OPCODE_STORE, VXSAT_CSRS, scalar_result
from top_tests import guarded, hold_reset, start
from top_tests_mixed import run_mixed, stream_mix

# fixed seeds of each test, replaced by SCP_SOAK_COUNT seeds from SCP_SOAK_SEED when that is set, and
# SCP_SOAK_LENGTH sets the steps of each program
SOAK_SEEDS = {
    "soak_dense_interleave": [0x50A1_0001, 0x50A1_0002],
    "soak_dense_buserr": [0x50A2_0001, 0x50A2_0002],
    "soak_mixed_interleave": [0x50A3_0001, 0x50A3_0002],
    "soak_kill_interleave": [0x6310_0012],
}


# seeds of soak_bound_waits on each memory profile
SOAK5_SEEDS = {
    "lat40": [0x5E51_000B, 0x5E51_002B, 0x5E51_0050],
    "busy40": [0x5E52_0054, 0x5E52_0036, 0x5E52_0029],
    "lat100": [0x5E53_001D, 0x5E53_0036],
}


# memories of soak_scalar_write_banks, one to each seed by the seed's low two bits. fixed11 answers
# every read burst 11 cycles after its AR, in order.
SOAK6_PROFILES = {
    "fixed11": MemoryProfile(latency=11, reorder=False),
    "fixed40": PROFILES["fixed40"],
    "lat40": PROFILES["lat40"],
    "busy40": PROFILES["busy40"],
}
# seeds of soak_scalar_write_banks, two on each memory. The first two put a vmv.x.s beside three or four
# narrowing instructions chained to an EMUL 2 load, behind a vmacc.vv or vsmul.vv at LMUL 8.
SOAK6_SEEDS = (
    0x5E6A_020F,
    0x5E6A_1056,
    0x5E6A_011C,
    0x5E6A_1040,
    0x5E6A_0101,
    0x5E6A_10BD,
    0x5E6A_200A,
    0x5E6A_2047,
)


def soak_length(default):
    return int(os.environ.get("SCP_SOAK_LENGTH", default))


def soak_seeds(name):
    if "SCP_SOAK_SEED" not in os.environ:
        return SOAK_SEEDS[name]
    base = int(os.environ["SCP_SOAK_SEED"], 0)
    count = int(os.environ.get("SCP_SOAK_COUNT", "1"))
    return [(base + index) & 0xFFFFFFFF for index in range(count)]


def bound_seeds():
    """SOAK5_SEEDS, or SCP_SOAK_COUNT seeds from SCP_SOAK_SEED on every profile when that is set."""
    if "SCP_SOAK_SEED" not in os.environ:
        return SOAK5_SEEDS
    base = int(os.environ["SCP_SOAK_SEED"], 0)
    count = int(os.environ.get("SCP_SOAK_COUNT", "1"))
    return {profile: [(base + index) & 0xFFFFFFFF for index in range(count)] for profile in SOAK5_SEEDS}


def bound_reach(core):
    """Clear responses of fault-only-first loads that trimmed vl, of scalar results, and of vxsat or vcsr
    accesses within four instructions of an older store."""
    reached = Counter()
    history = core.history
    for index, entry in enumerate(history):
        decoded = entry.decoded
        if entry.seen is None or entry.seen.trap:
            continue
        if fault_only_first(decoded):
            later = next((younger for younger in history[index + 1 :] if younger.notes.get("vl") is not None), None)
            if later is not None and entry.notes.get("vl") is not None and later.notes["vl"] < entry.notes["vl"]:
                reached["trimming loads"] += 1
        elif scalar_result(decoded):
            reached["scalar results"] += 1
        elif decoded.is_csr and decoded.insn >> 20 in VXSAT_CSRS:
            if any(older.decoded.opcode == OPCODE_STORE for older in history[max(0, index - 4) : index]):
                reached["vxsat or vcsr behind a store"] += 1
    return reached


async def cut_by_reset(env, elf, seed):
    """Start the program and reset the unit after a random number of cycles, unless it has ended by then.
    The program then runs again from the first cycle after the reset."""
    rng = random.Random(seed)
    cycles = rng.randint(100, 1500)
    task = cocotb.start_soon(env.run_program(elf, regions=guarded(elf)))
    await ClockCycles(env.dut.clk, cycles)
    env.check()
    if task.done():
        task.result()
        env.log.info("soak seed %#x ended before the reset at %d cycles", seed, cycles)
        await env.reset()
        return
    env.core.stop()
    task.cancel()
    outstanding = len(env.core.pending), env.checker.reads_outstanding, env.checker.writes_outstanding
    env.log.info("soak seed %#x reset after %d cycles with %d instructions, %d reads and %d writes outstanding", seed, cycles,
                 *outstanding)
    await hold_reset(env, rng.randint(1, 6))
    env.dut.rst_n.value = 1
    env.early_offer = True


async def run_dense(env, seed, status=False, reset=False, length=None):
    path, lines = soak_streams.dense_stream(seed, length or soak_length(60), status)
    elf = program.build(str(path))
    env.log.info("soak seed %#x mix %s", seed, dict(sorted(stream_mix(lines).items())))
    if reset:
        await cut_by_reset(env, elf, seed)
    if status:
        arena = elf.symbols["arena"]
        both = RESP_SLVERR if seed % 2 else RESP_DECERR
        env.axi.inject_error(arena + soak_streams.READ_ERRORS[0], arena + soak_streams.READ_ERRORS[1], RESP_SLVERR, on_write=False)
        env.axi.inject_error(arena + soak_streams.WRITE_ERRORS[0], arena + soak_streams.WRITE_ERRORS[1], RESP_DECERR, on_read=False)
        env.axi.inject_error(arena + soak_streams.BOTH_ERRORS[0], arena + soak_streams.BOTH_ERRORS[1], both)
        env.axi.b_holds[:] = [(arena + soak_streams.HELD_WRITES[0], arena + soak_streams.HELD_WRITES[1], 60)]
    core = await env.run_program(elf, regions=guarded(elf))
    if status:
        env.model.check_irq()
        env.axi.errors.clear()
        env.axi.b_holds.clear()
    causes = Counter(entry.seen.cause for entry in core.history if entry.seen is not None and entry.seen.trap)
    env.log.info("soak seed %#x traps %s, %d discarded, %d R beats interleaved", seed, dict(sorted(causes.items())),
                 len(core.discarded), env.axi.interleaved_beats)
    await env.reset()
    return core


def check_reached(env, cores, depth=4):
    """The streams must have met interleaved R beats and traps that discard depth or more younger instructions."""
    discarded = sum(len(core.discarded) for core in cores)
    deepest = max((Counter(id(entry.notes["killed_by"]) for entry in core.discarded).most_common(1) or [(0, 0)])[0][1]
                  for core in cores)
    env.log.info("over the test: %d R beats interleaved, %d instructions discarded, at most %d by one trap",
                 env.axi.interleaved_beats, discarded, deepest)
    if not env.axi.interleaved_beats:
        raise CheckFailure("the memory interleaved no R beats of different bursts")
    if deepest < depth:
        raise CheckFailure(f"no trap discarded more than {deepest} younger instructions")


async def dense_streams(dut, name, profile, status=False, reset=False):
    env = await start(dut, name, profile=profile, resp_ready_pause=0.3)
    env.resp_ready_hold = (0.005, 200)
    if status:
        use_status_model(env)
    cores = [await run_dense(env, seed, status=status, reset=reset) for seed in soak_seeds(name)]
    check_reached(env, cores)
    if status:
        kinds = Counter("B" if error.write else "R" for error in env.axi.error_responses)
        env.log.info("bus errors over the test: %s", dict(sorted(kinds.items())))
        if not kinds["R"] or not kinds["B"]:
            raise CheckFailure(f"the streams met errors {dict(kinds)}, expected both R and B errors")


@cocotb.test()
async def soak_dense_interleave(dut):
    await dense_streams(dut, "soak_dense_interleave", "interleave40", reset=True)


@cocotb.test()
async def soak_dense_buserr(dut):
    await dense_streams(dut, "soak_dense_buserr", "interleave_stale", status=True)


@cocotb.test()
async def soak_mixed_interleave(dut):
    env = await start(dut, "soak_mixed_interleave", profile="interleave_slow", resp_ready_pause=0.3)
    cores = []
    for seed in soak_seeds("soak_mixed_interleave"):
        env.log.info("soak seed %#x", seed)
        cores.append(await run_mixed(env, seed, length=soak_length(40)))
    check_reached(env, cores, depth=1)


@cocotb.test()
async def soak_bound_waits(dut):
    env = await start(dut, "soak_bound_waits", resp_ready_pause=0.3)
    env.resp_ready_hold = (0.005, 200)
    reached = Counter()
    for profile, seeds in bound_seeds().items():
        env.axi.apply_profile(PROFILES[profile])
        for seed in seeds:
            path, lines = soak_streams.bound_stream(seed, soak_length(60))
            elf = program.build(str(path))
            env.log.info("soak seed %#x on %s, mix %s", seed, profile, dict(sorted(stream_mix(lines).items())))
            core = await env.run_program(elf, regions=guarded(elf))
            found = bound_reach(core)
            env.log.info("soak seed %#x reached %s", seed, dict(found))
            reached.update(found)
            await env.reset()
    env.log.info("over the test: %s", dict(reached))
    missing = [what for what in ("trimming loads", "scalar results", "vxsat or vcsr behind a store") if not reached[what]]
    if missing:
        raise CheckFailure(f"the streams answered no {', no '.join(missing)}")


def interleave_kill_memory():
    """The kill programs set a memory profile of their own for each program, which gets the interleaving here."""
    plain = AxiMemory.apply_profile
    memories = []

    def interleaved(memory, profile):
        memories.append(memory)
        plain(memory, dataclasses.replace(profile, interleave=0.5, open_bursts=6, stale_reads=True))

    AxiMemory.apply_profile = interleaved
    return memories


@cocotb.test()
async def soak_kill_interleave(dut):
    memories = interleave_kill_memory()
    top_tests_kill.RANDOM_SEEDS["soak_kill_interleave"] = soak_seeds("soak_kill_interleave")
    await top_tests_kill.kill_random(dut, "soak_kill_interleave", handler="early", forms=True)
    if not memories[-1].interleaved_beats:
        raise CheckFailure("the memory interleaved no R beats of different bursts")


# dense seed 0x7fb20002 at 150 steps, shrunk to the instructions that the assertion needs
@cocotb.test()
async def soak_alu_write_hold(dut):
    env = await start(dut, "soak_alu_write_hold")
    await env.run_program(program.build("alu_write_hold"))


# a kill program with the late handler on the interleaving memory, on which the unit stops answering. The
# memory draws its delays from the name the program ran under in the soak, so that name is kept.
@cocotb.test()
async def soak_kill_late_hang(dut):
    interleave_kill_memory()
    top_tests_kill.RANDOM_SEEDS["kill_late_interleave"] = [0x7FBE_0010]
    await top_tests_kill.kill_random(dut, "kill_late_interleave")


# a vsse32.v from vstart 4 at stride 0 into the closed guard page, so the fault is at element 4 and the
# store reads no source. The soak ran it under soak_dense_buserr, whose name sets the memory delays.
@cocotb.test()
async def soak_dense_buserr_late_store(dut):
    env = await start(dut, "soak_dense_buserr", profile="interleave_stale", resp_ready_pause=0.3)
    env.resp_ready_hold = (0.005, 200)
    use_status_model(env)
    await run_dense(env, 0x5C0A_0081, status=True)


# a masked vsse32.v at stride 12 into the closed guard page whose first active element, element 32,
# faults. The program has 150 steps and is reset once after 443 cycles, as in the soak.
@cocotb.test()
async def soak_dense_late_masked_store(dut):
    env = await start(dut, "soak_dense_interleave", profile="interleave40", resp_ready_pause=0.3)
    env.resp_ready_hold = (0.005, 200)
    await run_dense(env, 0x5D3E_0507, reset=True, length=150)


# a masked vsoxseg2ei16.v with no active element, half of whose offsets fall in the closed guard page
@cocotb.test()
async def soak_mixed_late_clear_store(dut):
    env = await start(dut, "soak_mixed_interleave", profile="interleave_slow", resp_ready_pause=0.3)
    await run_mixed(env, 0x5D3E_0813, length=150)


def scalar_soak_seeds():
    """SOAK6_SEEDS, or SCP_SOAK_COUNT seeds from SCP_SOAK_SEED when that is set."""
    if "SCP_SOAK_SEED" not in os.environ:
        return SOAK6_SEEDS
    base = int(os.environ["SCP_SOAK_SEED"], 0)
    count = int(os.environ.get("SCP_SOAK_COUNT", "1"))
    return tuple((base + index) & 0xFFFFFFFF for index in range(count))


def scalar_reach(core):
    """Scalar results counted from a source EG taken off the write bus, and those whose reference event
    fell while an older instruction that writes eight registers was still writing."""
    reached = Counter()
    history = core.history
    for index, entry in enumerate(history):
        if not scalar_result(entry.decoded) or "bound" not in entry.notes:
            continue
        kind, start, _ = entry.notes["bound"]
        reached["scalar results"] += 1
        if kind == "scalar capture":
            reached["taken off the write bus"] += 1
        if any(len({write[2] for write in older.writes}) >= 8 and max(write[0] for write in older.writes) > start
               for older in history[max(0, index - 24) : index]):
            reached["behind eight-register writes"] += 1
    return reached


def late_scalar_results(core):
    """(pc, instruction, delay, class) of every scalar result that the bound check found late."""
    return [
        (entry.pc, entry.decoded.insn, entry.notes["bound"][2], entry.notes["bound"][0])
        for entry in core.history
        if scalar_result(entry.decoded) and "bound" in entry.notes and entry.notes["bound"][2] > 12
    ]


@cocotb.test()
async def soak_scalar_write_banks(dut):
    env = await start(dut, "soak_scalar_write_banks")
    reached = Counter()
    names = list(SOAK6_PROFILES)
    for seed in scalar_soak_seeds():
        # the memory and the response backpressure draw from the seed, so a seed runs alike in any list
        profile = names[seed % len(names)]
        env.seed = seed
        env.axi.random = random.Random(seed)
        env.axi.gate_random = random.Random(seed ^ 0xA3)
        env.axi.apply_profile(SOAK6_PROFILES[profile])
        env.resp_ready_pause = 0.0 if profile.startswith("fixed") else 0.3

        path, lines = soak_streams.scalar_stream(seed, soak_length(24))
        elf = program.build(str(path))
        env.log.info("soak seed %#x on %s, mix %s", seed, profile, dict(sorted(stream_mix(lines).items())))
        core = await env.run_program(elf, regions=guarded(elf))
        found = scalar_reach(core)
        late = ", ".join(f"{insn:#010x} at pc {pc:#x} {delay} ({kind})" for pc, insn, delay, kind in late_scalar_results(core))
        worst = max((entry.notes["bound"][2] for entry in core.history if scalar_result(entry.decoded) and "bound" in entry.notes), default=None)
        env.log.info("soak seed %#x on %s reached %s, worst scalar result %s, late: %s", seed, profile, dict(found), worst, late or "none")
        reached.update(found)
        await env.reset()
    env.log.info("over the test: %s", dict(reached))
    missing = [what for what in ("taken off the write bus", "behind eight-register writes") if not reached[what]]
    if missing:
        raise CheckFailure(f"the streams answered no scalar result {', none '.join(missing)}")
