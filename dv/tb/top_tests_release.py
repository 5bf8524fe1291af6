import cocotb
from cocotb.triggers import RisingEdge

import program
from axi_memory import PROFILES, RESP_SLVERR
from core import CheckFailure
from top_tests import expect_traps, guarded, hold_reset, load_after_reset, read_words, start, stop_mid_run


def entry_at(entries, elf, label):
    address = elf.symbols[label]
    found = [entry for entry in entries if entry.pc == address]
    if not found:
        raise CheckFailure(f"no instruction at {label} was accepted")
    return found[0]


def first_write(entry):
    if not entry.writes:
        raise CheckFailure(f"instruction {entry.decoded.insn:#010x} at pc {entry.pc:#x} wrote nothing on the probes")
    return min(write[0] for write in entry.writes)


def kill_cycle(env, trap):
    kills = [cycle for cycle, tag in env.probe.kills if tag == trap.tag and trap.accepted <= cycle <= trap.responded + 8]
    if not kills:
        raise CheckFailure(f"no kill seen for the trap at cycle {trap.responded}")
    return kills[0]


@cocotb.test()
async def release_ff_tail(dut):
    env = await start(dut, "release_ff_tail", profile="lat40")
    elf = program.build("release_ff_tail")
    core = await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [])
    trimmed = read_words(env, elf.symbols["buffer"], 1)[0]
    if trimmed != 16:
        raise CheckFailure(f"vle32ff.v left vl {trimmed}, expected 16")

    # the case needs the tail copy to be pending when the allocations arrive
    load = entry_at(core.history, elf, "trim_load")
    allocate = entry_at(core.history, elf, "allocate")
    env.log.info("trimming load writes from cycle %d to %d, first allocation accepted at %d",
                 first_write(load), max(w[0] for w in load.writes), allocate.accepted)
    if allocate.accepted >= max(w[0] for w in load.writes):
        raise CheckFailure("the allocation was accepted after the trimming load had written its tail, so the case was not reached")


@cocotb.test()
async def release_resume_prestart(dut):
    env = await start(dut, "release_resume_prestart", profile="lat40")
    elf = program.build("release_resume_prestart")
    core = await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], 16)])

    # the resumed load reuses a tag that a killed instruction held
    killed = [entry for entry in core.discarded if entry.pc == elf.symbols["trap_load"] + 4]
    resumed = [entry for entry in core.history if entry.pc == elf.symbols["trap_load"]]
    if not killed or len(resumed) != 2:
        raise CheckFailure("the second load was not killed, or the first did not run again")
    killed_tags = sorted(entry.tag for entry in core.discarded if entry.tag is not None)
    env.log.info("trapping load tag %d, killed tags %s, resumed load tag %d", resumed[0].tag, killed_tags, resumed[1].tag)
    if resumed[1].tag not in killed_tags:
        raise CheckFailure(f"resumed load has tag {resumed[1].tag}, which no killed instruction held, so tags were not reused")


@cocotb.test()
async def release_long_divide(dut):
    env = await start(dut, "release_long_divide")
    elf = program.build("release_long_divide")
    core = await env.run_program(elf, qemu=True)
    divide = entry_at(core.history, elf, "divide")
    third = entry_at(core.history, elf, "third")

    # a stated limitation: the wait is logged, and only a generous bound is enforced
    wait = first_write(third) - third.accepted
    env.log.info("divide writes from cycle %d to %d", first_write(divide), max(w[0] for w in divide.writes))
    env.measure("third add, acceptance to first write behind the m8 divide", wait, bound=4000)


@cocotb.test()
async def release_rollback_same_cycle(dut):
    env = await start(dut, "release_rollback_same_cycle")
    deltas = {}

    async def run(fault):
        elf = program.build("release_rollback", [f"FAULT_INDEX={fault}"])
        core = await env.run_program(elf, regions=guarded(elf))
        expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], fault)])
        writer = entry_at(core.history, elf, "writer")
        trap = entry_at(core.history, elf, "trap_load")
        deltas[fault] = kill_cycle(env, trap) - max(write[0] for write in writer.writes)
        env.log.info("fault at element %d: divide writes at %s, kill %d cycles after the last",
                     fault, sorted(w[0] for w in writer.writes), deltas[fault])
        await env.reset()
        return deltas[fault]

    # The load finds its fault one beat of eight elements per cycle, so the fault index sets the kill
    # cycle. Two runs give the slope, and the others aim at the cycles around the divide's last write.
    low, high = await run(8), await run(248)
    slope = (high - low) / 240
    for target in (-1, 0, 1, 2, 3):
        if slope <= 0:
            break
        fault = round(8 + (target - low) / slope)
        if 0 <= fault <= 255 and fault not in deltas:
            await run(fault)
    reached = set(deltas.values())
    if not {0, 1, 2} <= reached:
        raise CheckFailure(f"kills fell at {sorted(reached)} cycles from the divide's last write, so the release cycle was not met")


@cocotb.test()
async def slots_full_divide_load100(dut):
    env = await start(dut, "slots_full_divide_load100", profile="lat100")
    elf = program.build("slots_full_divide_load100")
    core = await env.run_program(elf, qemu=True)
    for holder, widening in (("divide", "widening_divide"), ("load", "widening_load")):
        first = entry_at(core.history, elf, holder)
        waiting = entry_at(core.history, elf, widening)
        env.log.info("%s: widening accepted at cycle %d, first write at %d; %s writes from %d to %d",
                     widening, waiting.accepted, first_write(waiting), holder, first_write(first), max(w[0] for w in first.writes))
        if waiting.accepted >= max(w[0] for w in first.writes):
            raise CheckFailure(f"{widening} was accepted after {holder} had finished, so the slots were not all held")
        if len({preg for _, _, preg in waiting.writes}) != 8:
            raise CheckFailure(f"{widening} wrote {len(waiting.writes)} EGs, expected 32 in eight registers")


@cocotb.test()
async def kill_reallocate_earliest(dut):
    env = await start(dut, "kill_reallocate_earliest", profile="lat40")

    # the fault index sets how far the killed adder has got, early and late in its group
    for fault in (48, 224):
        elf = program.build("kill_reallocate", [f"FAULT_INDEX={fault}"])
        core = await env.run_program(elf, regions=guarded(elf))
        expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], None)])
        trap = entry_at(core.history, elf, "trap_load")
        killed = entry_at(core.discarded, elf, "killed")
        first_handler = entry_at(core.history, elf, "handler")
        kill = kill_cycle(env, trap)
        before = sum(1 for write in killed.writes if write[0] < kill)
        env.log.info(
            "fault at element %d: trap taken at cycle %d, kill at %d, killed adder wrote %d EGs before it and %d in its cycle; "
            "handler load accepted at %d, first write at %d",
            fault, trap.responded, kill, before, sum(1 for w in killed.writes if w[0] == kill), first_handler.accepted, first_write(first_handler),
        )
        if not 0 < before < 32:
            raise CheckFailure(f"the killed adder had written {before} EGs at the kill, so the case was not reached")
        await env.reset()


@cocotb.test()
async def release_kill_pointer(dut):
    env = await start(dut, "release_kill_pointer", profile="lat100")

    # (program, memory profile, vstart after the trap, entries behind the trap, fresh groups, whether the
    # group given an old register must have been accepted ahead of the reader's first write)
    m2_fresh = ("fresh_load", "fresh_index", "fresh_product", "fresh_second_load", "fresh_second_index", "fresh_third_index",
                "fresh_second_product", "fresh_third_load", "fresh_fourth_index")
    programs = [
        ("release_kill_pointer", "lat100", 254, 5, ("fresh_load", "fresh_index"), True),
        ("release_kill_pointer", "lat40", 254, 5, ("fresh_load", "fresh_index"), True),
        ("release_kill_pointer_m2", "lat100", 63, 6, m2_fresh, False),
    ]
    for name, profile, vstart, behind, fresh_labels, early in programs:
        env.axi.apply_profile(PROFILES[profile])
        elf = program.build(name)
        core = await env.run_program(elf)

        # the dot product traps at its last element with the entries behind it in the window
        trap = entry_at(core.history, elf, "trap_dot")
        if trap.seen is None or not trap.seen.trap or trap.seen.cause != 25 or trap.notes.get("vstart") != vstart:
            raise CheckFailure(f"{name}: the dot product answered {trap.seen} with vstart {trap.notes.get('vstart')}, "
                               f"expected cause 25 at element {vstart}")
        killed = [entry for entry in core.discarded if entry.notes["killed_by"] is trap]
        if len(killed) < behind:
            raise CheckFailure(f"{name}: {len(killed)} instructions were discarded by the trap, expected the {behind} behind it")

        # the case is reached when a fresh group takes an old register of the source while the reader still waits
        old_registers = {preg for _, _, preg in entry_at(core.history, elf, "old_value").writes}
        reader = entry_at(core.history, elf, "reader")
        reader_first = first_write(reader)
        reused = []
        for label in fresh_labels:
            fresh = entry_at(core.history, elf, label)
            registers = {preg for _, _, preg in fresh.writes}
            env.log.info("%s at %s: %s (tag %d) accepted at cycle %d, writes p%s from cycle %d", name, profile, label, fresh.tag, fresh.accepted,
                         sorted(registers), first_write(fresh))
            if old_registers & registers and (fresh.accepted < reader_first or not early):
                reused.append(label)
        env.log.info("%s at %s: trap tag %d taken at cycle %d, reader tag %d writes from cycle %d, old source in p%s",
                     name, profile, trap.tag, trap.responded, reader.tag, reader_first, sorted(old_registers))
        if not reused:
            raise CheckFailure(f"{name}: no fresh group{' accepted ahead of the reader' if early else ''} was given an old register "
                               "of the reader's source, so the case was not reached")
        await env.reset()


@cocotb.test()
async def reset_release_pending(dut):
    env = await start(dut, "reset_release_pending", profile="lat100")
    elf = program.build("release_reset_pending")
    task = cocotb.start_soon(env.run_program(elf))

    # reset a few cycles after the overwrite has answered and written all 32 EGs, while the load has written nothing
    overwrite = None
    for _ in range(3000):
        await RisingEdge(dut.clk)
        env.check()
        if overwrite is None:
            found = [entry for entry in env.core.history if entry.pc == elf.symbols["overwrite"]]
            overwrite = found[0] if found and found[0].responded is not None and len(found[0].writes) == 32 else None
        elif env.cycle >= max(overwrite.responded, max(w[0] for w in overwrite.writes)) + 4:
            break
    if overwrite is None or task.done():
        raise CheckFailure("the overwrite had not answered and written its group when the program ended, so the case was not reached")
    load = entry_at(env.core.history, elf, "pending_load")
    if load.writes:
        raise CheckFailure(f"the load wrote from cycle {first_write(load)}, before the reset at {env.cycle}, so no register was pending")
    env.log.info("load accepted at cycle %d, overwrite answered at %d and wrote from %d to %d, reset at %d with %d reads outstanding",
                 load.accepted, overwrite.responded, first_write(overwrite), max(w[0] for w in overwrite.writes), env.cycle,
                 env.checker.reads_outstanding)
    stop_mid_run(env, task)
    await hold_reset(env, 3)

    # a load in the first cycle after reset, then every register given out again
    await load_after_reset(env, program.build("release_reset_after"), "after_guard")


@cocotb.test()
async def release_bus_error_pending(dut):
    env = await start(dut, "release_bus_error_pending", profile="lat100")
    elf = program.build("release_bus_error")
    errored = elf.symbols["after_guard"] + 64
    env.axi.inject_error(errored, errored + 31, RESP_SLVERR, on_write=False)
    core = await env.run_program(elf)
    status, address = read_words(env, elf.symbols["buffer"], 2)
    if (status, address) != (1 | RESP_SLVERR << 2, errored):
        raise CheckFailure(f"scpbuserr {status:#x} and scpbusaddr {address:#x}, expected {1 | RESP_SLVERR << 2:#x} and {errored:#x}")

    # the load's superseded registers drain through the erroring beat and are given out again
    load = entry_at(core.history, elf, "pending_load")
    overwrite = entry_at(core.history, elf, "overwrite")
    registers = {preg for _, _, preg in load.writes}
    later = core.history[core.history.index(overwrite) + 1 :]
    takers = [entry for entry in later if registers & {preg for _, _, preg in entry.writes}]
    env.log.info("load writes p%s from cycle %d to %d, overwrite answered at %d", sorted(registers), first_write(load),
                 max(w[0] for w in load.writes), overwrite.responded)
    if overwrite.responded >= first_write(load):
        raise CheckFailure("the overwrite was answered after the load's first write, so its registers never waited in the pending state")
    if not takers:
        raise CheckFailure(f"no writer after the overwrite was given the load's registers p{sorted(registers)}")
