import cocotb
from cocotb.triggers import RisingEdge

import program
from axi_memory import PROFILES
from core import CheckFailure
from top_tests import expect_traps, guarded, start
from top_tests_release import entry_at

BOUND = 12
TRIMMED_VL = 12
B_HOLD = 100
PROFILES_RUN = ("lat40", "busy40")

# where each scalar result takes its source
SCALAR_RESULTS = ("move", "count", "first")
SCALAR_SOURCES = ("idle", "load", "chain_m2", "chain_m4", "chain_m8")

# each store runs alone, and again behind two stores that hold every write burst that may be outstanding
STORES = ("unit", "strided", "indexed", "segment", "masked")
STORE_PLACES = ("direct", "full")
SATURATING = ("add", "multiply", "requantize")
VXSAT_ACCESSES = ("vxsat_read", "vxsat_write", "vcsr_read", "vcsr_write")
VXRM_ACCESSES = ("vxrm_read", "vxrm_write")


def response_delay(core, entry, after_older=False):
    """Cycles from the later of the reference event and the previous response to the rise of the
    response. The reference event is the last source read or acceptance, and for a vxsat or vcsr access
    the last register-file access of every older instruction."""
    index = core.history.index(entry)
    start = max([entry.accepted, core.history[index - 1].responded, *(read[0] for read in entry.reads)])
    if after_older:
        start = max([start, *(event[0] for older in core.history[:index] for event in older.writes + older.reads)])
    return entry.rose - start


def watch_writes(env):
    """The cycles of every last W beat and every B response, in lists the caller may clear."""
    handshakes = {"w": [], "b": []}

    async def watch():
        dut = env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value) and int(dut.axi_wlast.value):
                handshakes["w"].append(env.cycle)
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                handshakes["b"].append(env.cycle)

    cocotb.start_soon(watch())
    return handshakes


@cocotb.test()
async def scalar_results_behind_trim(dut):
    env = await start(dut, "scalar_results_behind_trim")
    elf = program.build("bound_scalar")
    for profile in PROFILES_RUN:
        env.axi.apply_profile(PROFILES[profile])
        core = await env.run_program(elf, regions=guarded(elf))
        expect_traps(env, elf, [])

        for result in SCALAR_RESULTS:
            for source in SCALAR_SOURCES:
                label = f"{source}_{result}"
                entry = entry_at(core.history, elf, label)
                trim = entry_at(core.history, elf, f"trim_{label}")
                if entry.notes["vl"] != TRIMMED_VL or core.history.index(entry) - core.history.index(trim) > 2:
                    raise CheckFailure(f"{profile} {label}: vl {entry.notes['vl']} in the model, so the case is not behind a trimmed vl")

                # the general check has filed a late response already, so only a result it could not
                # measure fails here
                if "bound" not in entry.notes:
                    raise CheckFailure(f"{profile} {label}: response bound not measured ({entry.notes.get('bound_unmeasured')})")
                kind, start_cycle, delay = entry.notes["bound"]
                env.log.info("%s %s: trim answered %d, accepted %d, reads %s, %s from %d, rose %d, %d cycles", profile, label,
                             trim.responded, entry.accepted, sorted(read[0] for read in entry.reads), kind, start_cycle, entry.rose, delay)
        await env.reset()


@cocotb.test()
async def vxsat_behind_held_stores(dut):
    env = await start(dut, "vxsat_behind_held_stores")
    elf = program.build("bound_vxsat", ["STORES=1"])
    buffer = elf.symbols["buffer"]
    handshakes = watch_writes(env)
    for profile in PROFILES_RUN:
        env.axi.apply_profile(PROFILES[profile])
        env.axi.hold_b(buffer, buffer + 8191, B_HOLD)
        for cycles in handshakes.values():
            cycles.clear()
        core = await env.run_program(elf, regions=guarded(elf))
        expect_traps(env, elf, [])

        for access_kind in VXSAT_ACCESSES + VXRM_ACCESSES:
            for place in STORE_PLACES:
                for store_kind in STORES:
                    label = f"{store_kind}_{place}_{access_kind}"
                    store = entry_at(core.history, elf, f"before_{label}")
                    access = entry_at(core.history, elf, label)
                    if not store.reads:
                        raise CheckFailure(f"{profile} {label}: the store made no register-file read, so the reference event is unknown")

                    # the next instruction waits for o_idle, so every write in between is the store's
                    following = core.history[core.history.index(access) + 1].accepted
                    last_read = max(read[0] for read in store.reads)
                    last_w, last_b = (max((cycle for cycle in cycles if store.accepted < cycle < following), default=0) for cycles in handshakes.values())
                    if last_b <= max(last_read, access.accepted) + BOUND:
                        raise CheckFailure(f"{profile} {label}: last B response at {last_b}, too soon after the store's last read at {last_read}")
                    env.log.info("%s %s: store reads %d to %d, last W %d, last B %d, access accepted %d, rose %d, %d cycles",
                                 profile, label, min(read[0] for read in store.reads), last_read, last_w, last_b, access.accepted,
                                 access.rose, response_delay(core, access, access_kind in VXSAT_ACCESSES))
        env.axi.b_holds.clear()
        await env.reset()


@cocotb.test()
async def vxsat_behind_load_and_saturation(dut):
    env = await start(dut, "vxsat_behind_load_and_saturation")
    elf = program.build("bound_vxsat", ["STORES=0"])
    for profile in PROFILES_RUN:
        env.axi.apply_profile(PROFILES[profile])
        core = await env.run_program(elf, regions=guarded(elf))
        expect_traps(env, elf, [])

        for access_kind in VXSAT_ACCESSES:
            for older_kind in ("load", *SATURATING):
                label = f"{older_kind}_{access_kind}"
                older = entry_at(core.history, elf, f"before_{label}")
                access = entry_at(core.history, elf, label)
                last_write = max((write[0] for write in older.writes), default=None)
                if last_write is None or last_write <= access.accepted:
                    raise CheckFailure(f"{profile} {label}: the older instruction wrote its last EG at {last_write}, "
                                       f"before the access was accepted at {access.accepted}")

                # every access returns the old flag, which the model must show set by the saturation
                if older_kind in SATURATING and not access.expected.data & 1:
                    raise CheckFailure(f"{profile} {label}: the model returns {access.expected.data:#x}, so nothing saturated")
                env.log.info("%s %s: older last EG %d, access accepted %d, returned %#x, rose %d, %d cycles", profile, label,
                             last_write, access.accepted, access.seen.data, access.rose, response_delay(core, access, True))
        await env.reset()


def span(entry):
    cycles = [write[0] for write in entry.writes]
    return min(cycles), max(cycles)


async def accesses_behind_moves(dut, name, places, defines):
    """A vxsat or vcsr access behind a vmv.x.s that waits for its source, at every place and with the add
    saturating or not."""
    env = await start(dut, name)
    elf = program.build("bound_move_vxsat", defines)
    for profile in PROFILES_RUN:
        env.axi.apply_profile(PROFILES[profile])
        core = await env.run_program(elf, regions=guarded(elf))
        expect_traps(env, elf, [])

        for access_kind in VXSAT_ACCESSES:
            for place in places:
                for saturate in (0, 1):
                    label = f"{place}_{saturate}_{access_kind}"
                    move = entry_at(core.history, elf, f"move_{label}")
                    access = entry_at(core.history, elf, label)
                    older = {kind: entry_at(core.history, elf, f"{kind}_{label}") for kind in ("load", "multiply", "add")}
                    if not all(entry.writes for entry in older.values()):
                        raise CheckFailure(f"{profile} {label}: the load, multiply or add wrote nothing on the probes")

                    # the general check has filed a late response already, so only a response it could not
                    # measure fails here
                    for entry, role in ((move, "move"), (access, "access")):
                        if "bound" not in entry.notes:
                            raise CheckFailure(f"{profile} {label}: {role} response bound not measured ({entry.notes.get('bound_unmeasured')})")
                    move_kind, move_start, move_delay = move.notes["bound"]
                    if move_start <= move.accepted + BOUND:
                        raise CheckFailure(f"{profile} {label}: the move was accepted at {move.accepted} and its source came at {move_start}, so it did not wait")
                    multiply_first, multiply_last = span(older["multiply"])
                    if multiply_last <= span(older["load"])[0] + BOUND or multiply_first >= span(older["add"])[1]:
                        raise CheckFailure(f"{profile} {label}: the multiply wrote from {multiply_first} to {multiply_last}, apart from the chain on the load")
                    if bool(access.expected.data & 1) != bool(saturate):
                        raise CheckFailure(f"{profile} {label}: the model returns {access.expected.data:#x}, "
                                           f"so the add {'did not saturate' if saturate else 'saturated'}")

                    older_last = max(event[0] for entry in core.history[: core.history.index(access)] for event in entry.writes + entry.reads)
                    if older_last <= access.accepted + BOUND:
                        raise CheckFailure(f"{profile} {label}: the older instructions made their last access at {older_last}, "
                                           f"too soon after the access was accepted at {access.accepted}")
                    env.log.info(
                        "%s %s: move accepted %d, %s %d, rose %d, %d cycles; access accepted %d, older last access %d "
                        "(load %d to %d, multiply %d to %d, add %d to %d), returned %#x, rose %d, %d cycles",
                        profile, label, move.accepted, move_kind, move_start, move.rose, move_delay, access.accepted, older_last,
                        *span(older["load"]), multiply_first, multiply_last, *span(older["add"]), access.seen.data, access.rose,
                        access.notes["bound"][2],
                    )
        await env.reset()


@cocotb.test()
async def vxsat_behind_late_move(dut):
    await accesses_behind_moves(dut, "vxsat_behind_late_move", ("behind", "ahead"), ["TAIL=0"])


@cocotb.test()
async def vxsat_behind_move_of_multiply(dut):
    await accesses_behind_moves(dut, "vxsat_behind_move_of_multiply", ("tail",), ["TAIL=1"])
