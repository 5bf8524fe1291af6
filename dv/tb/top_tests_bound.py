import random

import cocotb
from cocotb.triggers import RisingEdge

import program
from axi_memory import PROFILES, MemoryProfile
from core import CheckFailure
from env import register_writer, scalar_result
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

# read latencies of the move cases, every burst answered in order that many cycles after its AR
MOVE_LATENCIES = (11, 26, 29)
# generator seeds, named by the three instructions that follow the first move
MIX_SEEDS = {
    "widening and two narrowing": 0x30E5_000B,
    "three narrowing": 0x30E5_0022,
    "add, add at m2 and narrowing": 0x30E5_0047,
    "wide source, add and narrowing": 0x30E5_0048,
    "two compares and narrowing": 0x30E5_004D,
    "two adds at m2 and narrowing": 0x30E5_005A,
    "narrowing, compare and narrowing": 0x30E5_0004,
    "two narrowing and wide source": 0x30E5_0006,
    "wide source, widening and add at m2": 0x30E5_0002,
    "two compares and add": 0x30E5_0015,
}
MOVE_RESULTS = ("t0", "t1", "t2")

# registers copied onto themselves ahead of a move case, each list leaving a free pool in which the load
# and the narrowing results meet the multiply on its write banks
RENAME_MOVES = {1: (24, 19, 23, 26, 23, 17, 7, 9, 20, 28, 3, 16, 17), 2: (7, 22, 4)}

NARROWING = ("vnsrl.wi", "vnsra.wi", "vnclipu.wi", "vnclip.wi")
WIDENING = ("vwaddu.vv", "vwadd.vv", "vwsubu.vv", "vwsub.vv")
WIDE_SOURCE = ("vwaddu.wv", "vwadd.wv", "vwsub.wv")
MIX_KINDS = ("narrowing", "widening", "wide_source", "compare", "add_m1", "add_m2")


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


def fixed_memory(latency):
    return MemoryProfile(latency=latency, reorder=False)


def source_capture(core, move, producer_label, elf):
    """Cycle in which the producer wrote EG 0 of the move's source on the write bus."""
    index = core.history.index(move)
    producer, pregs = register_writer(core.history, index, move.decoded.rs2)
    if producer is None or producer.pc != elf.symbols[producer_label]:
        where = "none" if producer is None else f"pc {producer.pc:#x}"
        raise CheckFailure(f"v{move.decoded.rs2} of the move at pc {move.pc:#x} is written by {where}, not by {producer_label}")
    cycles = [cycle for cycle, eg, preg in producer.writes if eg == 0 and preg in pregs]
    if len(cycles) != 1:
        raise CheckFailure(f"{producer_label} wrote EG 0 of v{move.decoded.rs2} at cycles {cycles}")
    return cycles[0]


def move_delay(core, move, label):
    """Delay of a scalar result as the general bound check measured it, and a line naming the move."""
    if "bound" not in move.notes:
        raise CheckFailure(f"{label}: response bound of vmv.x.s at pc {move.pc:#x} not measured ({move.notes.get('bound_unmeasured')})")
    kind, start_cycle, delay = move.notes["bound"]
    line = (f"{label}: vmv.x.s x{move.decoded.rd}, v{move.decoded.rs2} at pc {move.pc:#x} rose at {move.rose}, "
            f"{delay} cycles after {kind} at {start_cycle}")
    return delay, line


@cocotb.test()
async def move_behind_chained_narrowing(dut):
    env = await start(dut, "move_behind_chained_narrowing")
    late = []
    for state, registers in RENAME_MOVES.items():
        elf = program.build("bound_move_narrow", [f"RENAME_MOVES={','.join(map(str, registers))}"])
        for latency in MOVE_LATENCIES:
            label = f"rename state {state} latency {latency}"
            env.log.info("%s", label)
            env.axi.apply_profile(fixed_memory(latency))
            core = await env.run_program(elf, qemu=True)

            # the move and the four instructions behind it must be in the unit before the load writes
            move = entry_at(core.history, elf, "move")
            written = source_capture(core, move, "source_load", elf)
            younger = core.history[core.history.index(move) + 1 : core.history.index(move) + 5]
            waiting = [entry for entry in [move, *younger] if entry.accepted < written]
            if len(waiting) != 5:
                raise CheckFailure(f"{label}: {5 - len(waiting)} of the move and its four younger instructions were accepted "
                                   f"at or after the load wrote EG 0 of v14 at {written}")

            delay, line = move_delay(core, move, label)
            line += f", load wrote EG 0 of v14 at {written}"
            env.log.info("%s", line)
            if delay > BOUND:
                late.append(line)
            await env.reset()
    if late:
        raise CheckFailure(f"{len(late)} moves miss the bound of {BOUND}: " + "; ".join(late))


class MoveMix:
    """A case shaped like bound_move_narrow, with two or three moves among younger chained instructions
    of every kind, on one of the free-pool states."""

    def __init__(self, seed):
        self.random = random.Random(seed)
        self.name = f"bound_move_mix_{seed:08x}"
        self.state = self.random.choice(tuple(RENAME_MOVES))
        self.lines = []

    def emit(self, line):
        self.lines.append(f"  {line}")

    def case(self):
        rng = self.random
        self.emit("vsetvli t1, zero, e8, m1, ta, ma")
        for register in RENAME_MOVES[self.state]:
            self.emit(f"vmv1r.v v{register}, v{register}")
        self.emit("lw t3, 0(s5)")

        self.emit("vsetivli zero, 16, e16, m1, ta, mu")
        self.emit("vadd.vi v24, v16, 1")
        self.emit("vadd.vi v28, v18, 1")
        self.emit("vsetvli a4, zero, e16, m8, ta, mu")
        self.emit("vmul.vv v24, v16, v24")
        configs = {lmul: f"vsetivli zero, 16, e16, {lmul}, ta, mu" for lmul in ("m1", "m2")}
        base = rng.randrange(2, 16, 2)
        self.emit(configs["m1"])
        current = "m1"
        self.lines.append("source_load:")
        self.emit(f"vle32.v v{base}, (s0)")

        # the first move waits behind three chained instructions, and one or two more land among the
        # younger ones
        free = [register for register in range(1, 16) if register not in (base, base + 1)]
        written = []
        steps = [rng.choice(MIX_KINDS) for _ in range(rng.randint(4, 6))]
        moves = rng.sample(range(3, len(steps) + 1), rng.randint(1, 2))
        body = [("move", base)]
        for position, kind in enumerate(steps, 1):
            body.append((kind, None))
            if position in moves:
                body.append(("move", None))

        for number, (kind, source) in enumerate(body):
            if kind == "move":
                if source is None:
                    source = rng.choice([base, base + 1, *written])
                result = MOVE_RESULTS[sum(1 for step in body[:number] if step[0] == "move")]
                self.emit(f"vmv.x.s {result}, v{source}")
                continue
            lmul = "m2" if kind == "add_m2" else "m1"
            if lmul != current:
                self.emit(configs[lmul])
                current = lmul
            pair = kind in ("widening", "wide_source", "add_m2")
            choices = [register for register in free if not pair or (register % 2 == 0 and register + 1 in free)]
            target = rng.choice(choices)
            for register in (target, target + 1) if pair else (target,):
                free.remove(register)
            written.append(target)
            # QEMU refuses a narrow source inside the wide source group, which the specification allows
            wide = (base, base + 1) if kind == "wide_source" else (base,)
            other = rng.choice([register for register in [base + 1, *range(1, 16)] if register not in (target, target + 1, *wide)])
            if kind == "narrowing":
                self.emit(f"{rng.choice(NARROWING)} v{target}, v{base}, {rng.randrange(0, 32)}")
            elif kind == "widening":
                self.emit(f"{rng.choice(WIDENING)} v{target}, v{base}, v{other}")
            elif kind == "wide_source":
                self.emit(f"{rng.choice(WIDE_SOURCE)} v{target}, v{base}, v{other}")
            elif kind == "compare":
                self.emit(rng.choice((f"vmseq.vi v{target}, v{base}, {rng.randrange(-16, 16)}", f"vmsltu.vv v{target}, v{base}, v{other}",
                                      f"vmsne.vx v{target}, v{base}, s2", f"vmsgt.vi v{target}, v{base + 1}, {rng.randrange(-16, 16)}")))
            elif kind == "add_m1":
                self.emit(rng.choice((f"vadd.vi v{target}, v{rng.choice((base, base + 1))}, {rng.randrange(-16, 16)}",
                                      f"vsub.vv v{target}, v{base + 1}, v{base}", f"vxor.vx v{target}, v{base}, s3")))
            else:
                self.emit(f"vadd.vv v{target}, v{base}, v{rng.choice((base, target, 2 * rng.randrange(1, 8)))}")

    def write(self):
        self.case()
        text = ['#include "case.h"', "", "  .text", "  .globl _start", "_start:", "  init_vregs", "  la s0, move_source", "  la s5, buffer",
                "  li s2, 0x5a3c", "  li s3, 0x7f81", *self.lines, "  dump_and_exit", "", "  .data", "  .balign 256",
                "move_source:"]
        for _ in range(2):
            text.append("  .word " + ", ".join(f"{self.random.getrandbits(32):#010x}" for _ in range(8)))
        text += ["", "  case_data", ""]
        path = program.BUILD / "streams" / f"{self.name}.S"
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text("\n".join(text))
        return path


@cocotb.test()
async def moves_behind_chained_mixes(dut):
    env = await start(dut, "moves_behind_chained_mixes")
    late = []
    for name, seed in MIX_SEEDS.items():
        mix = MoveMix(seed)
        elf = program.build(str(mix.write()))
        for latency in MOVE_LATENCIES:
            label = f"{name} (seed {seed:#x}, rename state {mix.state}) latency {latency}"
            env.log.info("%s", label)
            env.axi.apply_profile(fixed_memory(latency))
            core = await env.run_program(elf, qemu=True)

            load = entry_at(core.history, elf, "source_load")
            first = core.history[core.history.index(load) + 1]
            written = source_capture(core, first, "source_load", elf)
            if first.accepted >= written:
                raise CheckFailure(f"{label}: the first move was accepted at {first.accepted}, after the load wrote its source at {written}")

            results = [entry for entry in core.history if entry.pc is not None and scalar_result(entry.decoded)]
            if len(results) not in (2, 3):
                raise CheckFailure(f"{label}: {len(results)} scalar results, expected two or three moves")
            delays = []
            for entry in results:
                delay, line = move_delay(core, entry, label)
                delays.append(delay)
                if delay > BOUND:
                    late.append(line)
            env.log.info("%s: move delays %s", label, delays)
            await env.reset()
    if late:
        raise CheckFailure(f"{len(late)} moves miss the bound of {BOUND}: " + "; ".join(late))
