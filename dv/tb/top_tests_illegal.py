import cocotb
from cocotb.triggers import RisingEdge

import illegal_programs
import program
from axi_memory import MemoryProfile
from core import CheckFailure
from env import WHOLE_MEMORY, reference_output
from top_tests import guarded, hold_reset, start, stop_mid_run
from top_tests_corner import RESERVED_WORD
from top_tests_release import entry_at, first_write

CAUSE_ILLEGAL = 2

# vmv.v.i v1, 3 with vs2 = v4, a second reserved encoding with another tval
SECOND_WORD = (0x17 << 26) | (1 << 25) | (4 << 20) | (3 << 15) | (3 << 12) | (1 << 7) | 0x57

WORD = f"WORD={RESERVED_WORD:#x}"


def log_entries(memory, elf):
    """The handler's trap log as (pc, cause, tval, vstart)."""
    base = elf.symbols["traplog"]
    count = int.from_bytes(memory.read(base, 4), "little")
    entries = []
    for index in range(count):
        words = memory.read(base + 4 + 16 * index, 16)
        cause, tval, epc, vstart = (int.from_bytes(words[i : i + 4], "little") for i in range(0, 16, 4))
        entries.append((epc + elf.symbols["_start"], cause, tval, vstart))
    return entries


def names(elf, entries):
    labels = {address: name for name, address in elf.symbols.items() if not name.startswith("$")}
    return ", ".join(f"({labels.get(pc, hex(pc))}, cause {cause}, tval {tval:#x}, vstart {vstart})" for pc, cause, tval, vstart in entries)


def expect_model(env, elf, regions=WHOLE_MEMORY, buffer_words=0, wanted=()):
    """Compare the trap log and the first buffer words with a run of the program on the model alone, and
    check that the model traps at each label in wanted, so that the case is the one intended."""
    _, _, memory = reference_output(elf, regions)
    expected, seen = log_entries(memory, elf), log_entries(env.bus_memory, elf)
    if seen != expected:
        raise CheckFailure(f"traps {names(elf, seen)}, the model gives {names(elf, expected)}")
    missing = [label for label in wanted if not any(pc == elf.symbols[label] for pc, *_ in expected)]
    if missing:
        raise CheckFailure(f"the model takes no trap at {', '.join(missing)}, so the program does not reach the case")
    base = elf.symbols["buffer"]
    expected_words = [int.from_bytes(memory.read(base + 4 * index, 4), "little") for index in range(buffer_words)]
    seen_words = [int.from_bytes(env.bus_memory.read(base + 4 * index, 4), "little") for index in range(buffer_words)]
    if seen_words != expected_words:
        raise CheckFailure(f"handler read {[hex(word) for word in seen_words]}, the model gives {[hex(word) for word in expected_words]}")
    env.log.info("traps as the model gives: %s", names(elf, seen))


def first_accepted(core, elf, label):
    """The first acceptance of the instruction at label, answered or discarded."""
    address = elf.symbols[label]
    found = sorted((entry for entry in core.history + core.discarded if entry.pc == address), key=lambda entry: entry.accepted)
    if not found:
        raise CheckFailure(f"no instruction at {label} was accepted")
    return found[0]


# CSR accesses that wait for older responses with an illegal word right behind them
WAITING_VARIANTS = {0: "vxrm write", 1: "vstart write", 2: "vxrm write, then a write of vl"}
VXSAT_VARIANTS = {3: "vxsat read", 4: "vxsat write"}


async def behind_waiting(dut, name, variants):
    env = await start(dut, name)
    for variant, what in variants.items():
        elf = program.build("illegal_order", [WORD, f"VARIANT={variant}"])
        core = await env.run_program(elf)
        expect_model(env, elf, buffer_words=4, wanted=["illegal"])
        waiting, illegal = entry_at(core.history, elf, "waiting"), first_accepted(core, elf, "illegal")
        env.log.info("%s: accepted at %d and answered at %d, illegal word accepted at %d, decoded at %s, answered at %s",
                     what, waiting.accepted, waiting.responded, illegal.accepted, illegal.notes.get("decoded"), illegal.responded)
        if illegal.accepted >= waiting.responded:
            raise CheckFailure(f"{what}: the illegal word was accepted after the access was answered, so it never waited behind it")
        await env.reset()


@cocotb.test()
async def illegal_behind_waiting_csr_write(dut):
    await behind_waiting(dut, "illegal_behind_waiting_csr_write", WAITING_VARIANTS)


@cocotb.test()
async def illegal_behind_vxsat_access(dut):
    await behind_waiting(dut, "illegal_behind_vxsat_access", VXSAT_VARIANTS)


@cocotb.test()
async def illegal_behind_saturating_add(dut):
    env = await start(dut, "illegal_behind_saturating_add")
    elf = program.build("illegal_order", [WORD, "VARIANT=5"])
    core = await env.run_program(elf)
    expect_model(env, elf, buffer_words=4, wanted=["illegal"])

    # the handler's vxsat accesses are accepted before the add has written its last EG
    add = entry_at(core.history, elf, "saturating_add")
    illegal = entry_at(core.history, elf, "illegal")
    last_write = max(write[0] for write in add.writes)
    env.log.info("saturating add accepted at %d, written from %d to %d, illegal word answered at %d",
                 add.accepted, first_write(add), last_write, illegal.responded)
    if illegal.responded >= last_write:
        raise CheckFailure("the illegal word was answered after the saturating add had finished, so the handler never met it running")


VSTART_VARIANTS = {
    0: ("reduction at vstart 5", ["illegal"]),
    1: ("reduction behind an add that clears vstart", []),
    2: ("reserved word at vstart 5", ["illegal"]),
    3: ("reduction at vstart 8 past vl 4", ["illegal"]),
    4: ("misaligned add at vl 0", ["illegal"]),
}

# the add that clears vstart 5 waits in the decode register behind a full window
CLEARED_VARIANTS = {
    6: ("reduction behind the add", []),
    7: ("vsetivli to vl 4, then an add", []),
    8: ("reserved word behind the add", ["illegal"]),
}


@cocotb.test()
async def illegal_vstart_kept(dut):
    env = await start(dut, "illegal_vstart_kept")
    for variant, (what, wanted) in VSTART_VARIANTS.items():
        env.log.info("variant %d: %s", variant, what)
        elf = program.build("illegal_vstart", [WORD, f"VARIANT={variant}"])
        await env.run_program(elf)
        expect_model(env, elf, wanted=wanted)
        await env.reset()


@cocotb.test()
async def vstart_clear_in_decode_register(dut):
    env = await start(dut, "vstart_clear_in_decode_register")
    env.axi.apply_profile(MemoryProfile(latency=20))
    for variant, (what, wanted) in CLEARED_VARIANTS.items():
        elf = program.build("illegal_vstart", [WORD, f"VARIANT={variant}"])
        core = await env.run_program(elf)
        expect_model(env, elf, wanted=wanted)
        clearing = entry_at(core.history, elf, "clearing_add")
        younger = first_accepted(core, elf, "younger")

        # a window instruction behind the add is accepted, and an answer from decode decoded, before the add enters the window
        reached = younger.notes.get("decoded") if variant != 6 else younger.accepted
        env.log.info("%s: add accepted at %d, loaded into decode at %s, first written at %d, younger accepted at %d and decoded at %s",
                     what, clearing.accepted, clearing.notes.get("decoded"), first_write(clearing), younger.accepted, younger.notes.get("decoded"))
        if reached is None or reached >= first_write(clearing):
            raise CheckFailure(f"{what}: the younger instruction was not reached before the add entered the window, so the add never waited")
        await env.reset()


@cocotb.test()
async def illegal_at_restored_vstart(dut):
    env = await start(dut, "illegal_at_restored_vstart", profile="lat40")
    elf = program.build("illegal_vstart", [WORD, "VARIANT=5"])
    core = await env.run_program(elf, regions=guarded(elf))
    expect_model(env, elf, guarded(elf), buffer_words=1, wanted=["trap_load", "illegal_count"])
    trap = entry_at(core.history, elf, "trap_load")
    count = entry_at(core.history, elf, "illegal_count")
    env.log.info("load answered at %d, mask count accepted at %d and decoded at %s", trap.responded, count.accepted, count.notes.get("decoded"))


@cocotb.test()
async def illegal_config_kept(dut):
    env = await start(dut, "illegal_config_kept")
    env.axi.apply_profile(MemoryProfile(latency=20))
    for busy in (0, 1):
        elf = program.build("illegal_config", [f"BUSY={busy}"])
        await env.run_program(elf)
        expect_model(env, elf, buffer_words=4 * 6, wanted=["vsetvl_reserved", "write_vl", "write_vtype", "set_vlenb", "write_busaddr"])
        await env.reset()


@cocotb.test()
async def illegal_first_in_handler(dut):
    env = await start(dut, "illegal_first_in_handler", profile="lat40")
    elf = program.build("illegal_in_handler", [WORD])
    core = await env.run_program(elf, regions=guarded(elf))
    expect_model(env, elf, guarded(elf), buffer_words=3, wanted=["first_in_handler"])
    load = entry_at(core.history, elf, "trap_load")
    illegal = entry_at(core.history, elf, "first_in_handler")
    env.log.info("load trap taken at %d, illegal word sent at %d, accepted at %d, decoded at %s and answered at %d",
                 load.responded, illegal.sent, illegal.accepted, illegal.notes.get("decoded"), illegal.responded)
    if illegal.sent != load.responded + 1:
        raise CheckFailure(f"the illegal word was offered from cycle {illegal.sent + 1}, not two cycles after the trap at {load.responded}")


@cocotb.test()
async def illegal_after_vset(dut):
    env = await start(dut, "illegal_after_vset")
    for busy in (0, 1):
        elf = program.build("illegal_vset", [f"BUSY={busy}"])
        await env.run_program(elf)
        expect_model(env, elf, wanted=["widen_e32", "add_vill", "add_misaligned", "widen_m8", "add_mf2"])
        await env.reset()


# the older instruction, the cause of its trap (none for a trimming load) and what the sweep must reach:
# the word decoded before the older trap, or accepted before the older answer while decode waits for it
TRAP_KINDS = {
    0: ("load faulting at element 0", 5, "decoded"),
    1: ("strided store faulting at element 20", 7, "decoded"),
    2: ("dot product overflowing at element 200", 25, "decoded"),
    3: ("strided load faulting at element 20", 5, "decoded"),
    4: ("fault-only-first load trimming vl to 20", None, "accepted"),
    5: ("fault-only-first load faulting at element 0", 5, "accepted"),
}
FILLER_COUNTS = (0, 1, 3, 5, 6, 7)


async def behind_trap(dut, name, kind, profile="lat40"):
    """Sweep the vector instructions between an older instruction and an illegal word, and expect an older
    trap to discard the word wherever it waits."""
    env = await start(dut, name, profile=profile)
    what, cause, goal = TRAP_KINDS[kind]
    reached = []
    for fillers in FILLER_COUNTS:
        elf = program.build("illegal_behind_trap", [WORD, f"KIND={kind}", f"FILLERS={fillers}"])
        core = await env.run_program(elf, regions=guarded(elf))
        expect_model(env, elf, guarded(elf), wanted=["illegal"] + (["trap"] if cause else []))
        older = entry_at(core.history, elf, "trap")
        illegal = first_accepted(core, elf, "illegal")
        decoded = illegal.notes.get("decoded")
        env.log.info("%d fillers: %s answered at %d, illegal word accepted at %d and decoded at %s",
                     fillers, what, older.responded, illegal.accepted, decoded)
        if goal == "decoded" and decoded is not None and decoded < older.rose:
            reached.append(fillers)
        if goal == "accepted" and illegal.accepted < older.rose:
            reached.append(fillers)
        await env.reset()
    env.log.info("illegal word %s before the %s was answered with %s fillers", goal, what, reached)
    if not reached:
        raise CheckFailure(f"the illegal word was never {goal} before the {what} was answered, so no case was reached")


@cocotb.test()
async def illegal_behind_load_fault(dut):
    await behind_trap(dut, "illegal_behind_load_fault", 0)


@cocotb.test()
async def illegal_behind_store_fault(dut):
    await behind_trap(dut, "illegal_behind_store_fault", 1)


@cocotb.test()
async def illegal_behind_dot_overflow(dut):
    await behind_trap(dut, "illegal_behind_dot_overflow", 2)


@cocotb.test()
async def illegal_behind_strided_fault(dut):
    await behind_trap(dut, "illegal_behind_strided_fault", 3)


@cocotb.test()
async def illegal_behind_fault_only_first(dut):
    await behind_trap(dut, "illegal_behind_fault_only_first", 4)


@cocotb.test()
async def illegal_behind_fault_only_first_trap(dut):
    await behind_trap(dut, "illegal_behind_fault_only_first_trap", 5)


@cocotb.test()
async def illegal_pair_back_to_back(dut):
    env = await start(dut, "illegal_pair_back_to_back", resp_ready_pause=0.3)
    for divide in (0, 1):
        for lead in (0, 3, 4, 5):
            for second in (RESERVED_WORD, SECOND_WORD):
                elf = program.build("illegal_pair", [WORD, f"SECOND={second:#x}", f"DIVIDE={divide}", f"LEAD={lead}"])
                core = await env.run_program(elf)
                expect_model(env, elf, wanted=["first", "second"])
                first = first_accepted(core, elf, "first")
                dropped = [entry for entry in core.discarded if entry.notes["killed_by"] is first]
                env.log.info("divide %d, %d vsetvli ahead: first illegal accepted at %d, decoded at %s, answered at %d, %d younger discarded",
                             divide, lead, first.accepted, first.notes.get("decoded"), first.responded, len(dropped))

                # o_issue_ready falls once the word is decoded, so nothing is accepted after its decode cycle
                decoded = first.notes.get("decoded")
                late = [entry.accepted for entry in dropped if decoded is None or entry.accepted > decoded]
                if late:
                    raise CheckFailure(f"instructions accepted at {late}, after the illegal word was decoded at {decoded}")
                await env.reset()


HOLD_CYCLES = 60


async def idle_while_held(env, divide):
    """Run the illegal pair with i_resp_ready held low once the first illegal word is the oldest unanswered, and
    fail on o_idle high while the word is unanswered. Return the cycles its trap response was held and
    the cycles from its decode to its response."""
    dut = env.dut
    elf = program.build("illegal_pair", [WORD, f"DIVIDE={divide}"])
    first = elf.symbols["first"]
    held = []

    async def watch():
        hold_given = False
        while True:
            await RisingEdge(dut.clk)
            core = env.core
            if core is None or not int(dut.rst_n.value):
                continue
            unanswered = [entry for entry in core.pending if entry.pc == first]
            # the hold starts once every older response has been taken, so that the trap response is at the head
            if unanswered and core.pending[0] is unanswered[0] and not hold_given:
                core.hold_left = HOLD_CYCLES
                hold_given = True
            presented = int(dut.resp_valid.value) and int(dut.resp_trap.value) and int(dut.resp_cause.value) == CAUSE_ILLEGAL
            if presented and not int(dut.resp_ready.value):
                held.append(env.cycle)
            if int(dut.idle.value) and (presented or any(entry.accepted < env.cycle for entry in unanswered)):
                env.failure = CheckFailure(f"cycle {env.cycle}: o_idle high while an illegal word is unanswered")

    watcher = cocotb.start_soon(watch())
    core = await env.run_program(elf)
    watcher.cancel()
    expect_model(env, elf, wanted=["first", "second"])
    illegal = first_accepted(core, elf, "first")
    env.log.info("divide %d: illegal word accepted at %d, decoded at %s, response rose at %d and taken at %d, held for %d cycles",
                 divide, illegal.accepted, illegal.notes.get("decoded"), illegal.rose, illegal.responded, len(held))
    return len(held), illegal.rose - illegal.notes.get("decoded", illegal.rose)


@cocotb.test()
async def illegal_idle_while_held(dut):
    env = await start(dut, "illegal_idle_while_held", profile="lat40")
    held, _ = await idle_while_held(env, 0)
    if held < HOLD_CYCLES // 2:
        raise CheckFailure(f"the illegal trap response was held for {held} cycles only, so the case was not reached")
    await env.reset()

    # behind a scalar read of a divide, the word waits in the local queue
    _, waited = await idle_while_held(env, 1)
    if waited < 20:
        raise CheckFailure(f"the illegal word was answered {waited} cycles after its decode, so it never waited in the local queue")


RESET_POINTS = ("decoded", "local queue", "held response")


@cocotb.test()
async def illegal_reset_pending(dut):
    env = await start(dut, "illegal_reset_pending", profile="lat40")
    for point in RESET_POINTS:
        divide = int(point == "local queue")
        elf = program.build("illegal_pair", [WORD, f"DIVIDE={divide}"])
        task = cocotb.start_soon(env.run_program(elf))
        first = elf.symbols["first"]
        reached = False
        presented = 0
        for _ in range(3000):
            await RisingEdge(dut.clk)
            env.check()
            core = env.core
            entries = [entry for entry in core.pending if entry.pc == first and "decoded" in entry.notes]
            if not entries:
                continue
            if point == "decoded":
                reached = True
            elif point == "local queue":
                older = [entry for entry in core.pending if entry.pc == elf.symbols["divide_result"]]
                reached = bool(older)
                if not reached:
                    raise CheckFailure("the scalar read ahead of the illegal word was answered before it was decoded, so the local queue held nothing")
            else:
                core.hold_left = 20
                if int(dut.resp_valid.value) and int(dut.resp_trap.value) and int(dut.resp_cause.value) == CAUSE_ILLEGAL:
                    presented += 1
                reached = presented >= 3
            if reached:
                break
        if not reached or task.done():
            raise CheckFailure(f"{point}: the program did not reach the reset point")
        env.log.info("reset at cycle %d with the illegal word %s (accepted at %d, decoded at %d)",
                     env.cycle, point, entries[0].accepted, entries[0].notes["decoded"])
        stop_mid_run(env, task)
        await hold_reset(env, 3)

        # the first instruction after reset is offered in the first cycle and the program runs to its end
        dut.rst_n.value = 1
        released = env.cycle
        env.early_offer = True
        after = program.build("illegal_pair", [WORD, "DIVIDE=0"])
        core = await env.run_program(after)
        expect_model(env, after, wanted=["first", "second"])
        if core.history[0].accepted != released + 1:
            raise CheckFailure(f"{point}: first instruction after reset accepted at cycle {core.history[0].accepted}, reset released after {released}")
        await env.reset()


# fillers between the faulting load and the word, and the cycles i_resp_ready is held from the first of
# four vsetvli ahead of the load, which delays the load's commit behind their held responses
ROLLBACK_SWEEP = [(5, 0), (5, 7), (5, 8), (6, 0), (6, 8), (6, 9), (6, 10)]


@cocotb.test()
async def illegal_decoded_at_rollback(dut):
    env = await start(dut, "illegal_decoded_at_rollback", profile="lat40")
    closest = None
    flushed = 0
    for fillers, hold in ROLLBACK_SWEEP:
        elf = program.build("illegal_behind_trap", [WORD, "KIND=0", "LEAD=4", f"FILLERS={fillers}"])
        lead = elf.symbols["lead"]

        async def hold_from_lead():
            while True:
                await RisingEdge(dut.clk)
                core = env.core
                if core is not None and any(entry.pc == lead for entry in core.pending):
                    core.hold_left = hold
                    return

        holder = cocotb.start_soon(hold_from_lead())
        core = await env.run_program(elf, regions=guarded(elf))
        holder.cancel()
        expect_model(env, elf, guarded(elf), wanted=["illegal", "trap"])
        load = entry_at(core.history, elf, "trap")
        illegal = first_accepted(core, elf, "illegal")
        decoded = illegal.notes.get("decoded")
        kills = [cycle for cycle, tag in env.probe.kills if tag == load.tag and load.accepted <= cycle <= load.responded + 8]
        if not kills:
            raise CheckFailure(f"no kill seen for the load's trap at cycle {load.responded}")
        env.log.info("%d fillers, hold %d: load trap rose at %d with the kill at %d, illegal word accepted at %d and decoded at %s",
                     fillers, hold, load.rose, kills[0], illegal.accepted, decoded)
        if decoded is not None and decoded < kills[0]:
            closest = kills[0] - decoded if closest is None else min(closest, kills[0] - decoded)
        if decoded is None and illegal.accepted < kills[0]:
            flushed += 1
        await env.reset()

    # the word must be decoded in the cycle before the kill in one run, and be in the issue queue at the kill in another
    if closest is None or closest > 2 or not flushed:
        raise CheckFailure(f"closest decode {closest} cycles before the kill and {flushed} words flushed undecoded, so the kill never met the decode")


ILLEGAL_STREAM_SEEDS = [0x111E_0000 + index for index in range(1, 11)]


@cocotb.test()
async def illegal_random_stream(dut):
    env = await start(dut, "illegal_random_stream", profile="lat40", resp_ready_pause=0.3)
    illegal_traps = 0
    for seed in ILLEGAL_STREAM_SEEDS:
        elf = program.build(str(illegal_programs.illegal_stream(seed)))
        core = await env.run_program(elf, regions=guarded(elf))
        expect_model(env, elf, guarded(elf))
        traps = log_entries(env.bus_memory, elf)
        illegal = sum(1 for _, cause, _, _ in traps if cause == CAUSE_ILLEGAL)
        illegal_traps += illegal
        env.log.info("seed %#x: %d traps, %d of them illegal, %d instructions discarded", seed, len(traps), illegal, len(core.discarded))
        await env.reset()
    if not illegal_traps:
        raise CheckFailure("no illegal word trapped in any stream")


@cocotb.test()
async def move_after_trimmed_vl(dut):
    env = await start(dut, "move_after_trimmed_vl", profile="lat40")
    elf = program.build("move_after_trimmed_vl")
    core = await env.run_program(elf, regions=guarded(elf))
    expect_model(env, elf, guarded(elf))

    # the runner fails the case on the response bound; this only logs the move's read and response
    move = entry_at(core.history, elf, "move")
    trim = entry_at(core.history, elf, "trim")
    env.log.info("fault-only-first load answered at %d, vmv.x.s accepted at %d, reads %s, response rose at %d",
                 trim.responded, move.accepted, sorted(move.reads), move.rose)
    if not move.reads:
        raise CheckFailure("the vmv.x.s made no register-file read, so its response bound is not measured")



async def vxsat_behind_store(dut, case, profile):
    env = await start(dut, case, profile=profile)
    responses = []

    async def watch_b():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                responses.append(env.cycle)

    cocotb.start_soon(watch_b())
    for variant, what in enumerate(("vxsat read", "vxsat write", "vcsr read", "vxsat read after a saturating add")):
        elf = program.build("vxsat_behind_store", [f"VARIANT={variant}"])
        responses.clear()
        core = await env.run_program(elf, regions=guarded(elf))
        expect_model(env, elf, guarded(elf), buffer_words=1)
        if variant == 3 and env.bus_memory.read(elf.symbols["buffer"], 4) != bytes([1, 0, 0, 0]):
            raise CheckFailure("the add before the store did not saturate, so the read does not wait for it")

        # the runner fails the case on the response bound; this only logs the store's reads, its B responses and the access
        store = entry_at(core.history, elf, "store")
        access = entry_at(core.history, elf, "access")
        if not store.reads:
            raise CheckFailure("the strided store made no register-file read, so the access's reference event is unknown")
        last_read = max(read[0] for read in store.reads)
        env.log.info("%s: store answered at %d, reads from %d to %d, B responses after them at %s, access accepted at %d and rose at %d",
                     what, store.responded, min(read[0] for read in store.reads), last_read,
                     [cycle for cycle in responses if last_read <= cycle <= access.rose], access.accepted, access.rose)
        await env.reset()


@cocotb.test()
async def vxsat_behind_strided_store(dut):
    await vxsat_behind_store(dut, "vxsat_behind_strided_store", "busy40")


# every B response comes 40 cycles after its W beat, and the ninth transfer waits for the first B
@cocotb.test()
async def vxsat_behind_late_b(dut):
    await vxsat_behind_store(dut, "vxsat_behind_late_b", "steady40")
