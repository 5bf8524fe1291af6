import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

import program
from axi_memory import MemoryProfile
from core import CheckFailure
import kill_programs
from kill_programs import LATE_STRIDE, Episode, Load, write_program
from top_tests import expect_traps, guarded, start
from top_tests_release import kill_cycle

CAUSES = {"dot": 25, "rq": 24, "load": 5, "strided": 5}


class HeldReads(list):
    """The memory's queue of read bursts, which adds cycles to a burst as it is queued.

    rules holds (first, last, cycles) for bursts whose ARADDR lies in [first, last]. With a chance
    above zero, any other burst is also held for 1 to spread cycles, drawn from the seed.
    """

    def __init__(self, seed=1):
        super().__init__()
        self.rules = []
        self.chance = 0.0
        self.spread = 0
        self.random = random.Random(seed)

    def append(self, burst):
        extra = sum(cycles for first, last, cycles in self.rules if first <= burst.address <= last)
        if not extra and self.chance and self.random.random() < self.chance:
            extra = self.random.randint(1, self.spread)
        burst.due += extra
        super().append(burst)


class BusWatch:
    """AR handshakes as (cycle, id, address) and R handshakes as (cycle, id, last)."""

    def __init__(self, env):
        self.env = env
        self.ar = []
        self.r = []
        cocotb.start_soon(self._watch())

    def clear(self):
        self.ar.clear()
        self.r.clear()

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                self.ar.append((self.env.cycle, int(dut.axi_arid.value), int(dut.axi_araddr.value)))
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value):
                self.r.append((self.env.cycle, int(dut.axi_rid.value), int(dut.axi_rlast.value)))


@dataclass
class LoadLife:
    """Port events of one load up to a cycle, counted from its acceptance."""

    ar: int = None
    first_beat: int = None
    last_beat: int = None
    first_write: int = None
    last_write: int = None

    def text(self):
        parts = [f"{name.replace('_', ' ')} {value:+d}" for name, value in self.__dict__.items() if value is not None]
        return ", ".join(parts) or "nothing"


def load_life(watch, entry, address, until):
    """The first AR at address, the R beats of its burst and the register writes of a load, up to cycle until."""
    life = LoadLife()
    requests = [(cycle, ident) for cycle, ident, araddr in watch.ar if araddr == address and entry.accepted <= cycle <= until]
    if requests:
        request, ident = requests[0]
        life.ar = request - entry.accepted
        beats = []
        for cycle, rid, last in watch.r:
            if rid == ident and request < cycle <= until:
                beats.append(cycle)
                if last:
                    break
        if beats:
            life.first_beat, life.last_beat = beats[0] - entry.accepted, beats[-1] - entry.accepted
    writes = sorted(write[0] for write in entry.writes if write[0] <= until)
    if writes:
        life.first_write, life.last_write = writes[0] - entry.accepted, writes[-1] - entry.accepted
    return life


def check_responses_own(core):
    """The core pairs each response with its oldest unanswered instruction and checks it against the
    model. A response of a discarded instruction that is still presented when the handler arrives
    would be paired with a handler instruction, so each must rise only after its instruction was accepted."""
    for entry in core.history:
        if entry.rose is not None and entry.rose <= entry.accepted:
            raise CheckFailure(f"a response rose at cycle {entry.rose}, before {entry.decoded.insn:#010x} (tag {entry.tag}) "
                               f"was accepted at {entry.accepted}, so it belonged to a discarded instruction")


@dataclass
class Outcome:
    """Per episode: the kill offsets of the killed younger loads from their acceptance, or the lives of
    the younger loads of an episode that did not trap."""

    trapped: bool
    offsets: dict = field(default_factory=dict)
    lives: dict = field(default_factory=dict)
    late_first_write: int = None
    late_last_beat: int = None
    accepted: dict = field(default_factory=dict)
    reuse_ahead: bool = False
    reused: set = field(default_factory=set)


class KillRunner:
    def __init__(self, env, seed):
        self.env = env
        self.reads = HeldReads(seed)
        env.axi.reads = self.reads
        self.watch = BusWatch(env)

    def burst_end(self, address, after):
        """Cycle of the last R beat of the first burst at address requested after a cycle."""
        requests = [(cycle, ident) for cycle, ident, araddr in self.watch.ar if araddr == address and cycle > after]
        if not requests:
            return None
        request, ident = requests[0]
        return next((cycle for cycle, rid, last in self.watch.r if rid == ident and cycle > request and last), None)

    async def run(self, name, episodes, latency, expected_traps=None, reorder=True, handler="late"):
        """Run one program of episodes and return an Outcome per episode."""
        env = self.env
        env.axi.apply_profile(MemoryProfile(latency=latency, reorder=reorder))
        elf = program.build(str(write_program(name, episodes, handler)))
        symbols = elf.symbols
        late = symbols["late_area"]
        self.reads.rules[:] = [(late + LATE_STRIDE * index, late + LATE_STRIDE * index + 255, episode.hold)
                               for index, episode in enumerate(episodes)]
        self.watch.clear()
        core = await env.run_program(elf, regions=guarded(elf))
        if expected_traps is not None:
            expect_traps(env, elf, [(f"trap_{index}", CAUSES[episodes[index].kind], 0 if episodes[index].kind in ("dot", "rq") else None, fault)
                                    for index, fault in expected_traps])
        check_responses_own(core)

        outcomes = []
        for index, episode in enumerate(episodes):
            trap = [entry for entry in core.history if entry.pc == symbols[f"trap_{index}"]][0]
            killed = {entry.pc: entry for entry in core.discarded if entry.notes["killed_by"] is trap}
            outcome = Outcome(trap.seen.trap)
            if outcome.trapped:
                kill = kill_cycle(env, trap)
                until = kill
                arrival = self.burst_end(symbols["late_area"] + LATE_STRIDE * index, trap.accepted - 8)
                if arrival is not None:
                    outcome.late_last_beat = arrival - kill
            for number, load in enumerate(episode.young):
                label = f"young_{index}_{number}"
                address = (symbols["young_area"] + load.offset) & ~31
                if outcome.trapped:
                    entry = killed.get(symbols[label])
                    if entry is None:
                        continue
                    outcome.offsets[number] = kill - entry.accepted
                else:
                    entry = [entry for entry in core.history if entry.pc == symbols[label]][0]
                    until = env.cycle
                outcome.lives[number] = load_life(self.watch, entry, address, until)
            if outcome.trapped and handler == "reuse":
                reuse_outcome(core, symbols, index, trap, kill, outcome)
            if not outcome.trapped:
                late_load = [entry for entry in core.history if entry.pc == symbols[f"late_{index}"]][0]
                first = [entry for entry in core.history if entry.pc == symbols[f"young_{index}_0"]][0]
                if late_load.writes:
                    outcome.late_first_write = min(write[0] for write in late_load.writes) - first.accepted
                for number in range(len(episode.young)):
                    young = [entry for entry in core.history if entry.pc == symbols[f"young_{index}_{number}"]][0]
                    outcome.accepted[number] = young.accepted - first.accepted
            outcomes.append(outcome)
        await env.reset()
        return outcomes


REUSE_LABELS = ["reuse_load_0", "reuse_load_1", "reuse_load_2", "reuse_add"]


def reuse_outcome(core, symbols, index, trap, kill, outcome):
    """Whether a load of the handler after this trap was written before the late load, and which registers
    that the killed instructions had written before the kill the handler wrote again."""
    handler = {}
    for label in REUSE_LABELS:
        later = [entry for entry in core.history if entry.pc == symbols[label] and entry.accepted > trap.responded]
        if later:
            handler[label] = later[0]
    late = [entry for entry in core.history if entry.pc == symbols[f"late_{index}"] and entry.accepted < trap.accepted]
    late_first = min((write[0] for write in late[0].writes), default=None) if late else None
    for label in REUSE_LABELS[:3]:
        entry = handler.get(label)
        if entry is not None and entry.writes and late_first is not None and min(write[0] for write in entry.writes) < late_first:
            outcome.reuse_ahead = True
    killed = {write[2] for entry in core.discarded if entry.notes["killed_by"] is trap for write in entry.writes if write[0] < kill}
    outcome.reused = killed & {write[2] for entry in handler.values() for write in entry.writes}


def describe(episode, outcome):
    where = "after" if episode.late_after else "before"
    head = f"{episode.kind} fault {episode.fault}, {len(episode.fillers)} fillers, {episode.delay} multiplies, hold {episode.hold}, late load {where} the trap"
    if not outcome.trapped:
        late = "never written" if outcome.late_first_write is None else f"first written {outcome.late_first_write:+d}"
        return f"{head}: no trap, late load {late}; " + "; ".join(f"young {n} {life.text()}" for n, life in outcome.lives.items())
    parts = [f"young {n} kill {offset:+d} after {outcome.lives[n].text()}" for n, offset in outcome.offsets.items()]
    if outcome.late_last_beat is not None:
        parts.append(f"late burst ends {outcome.late_last_beat:+d} from the kill")
    if outcome.reuse_ahead:
        parts.append("handler load written ahead of the late load")
    if outcome.reused:
        parts.append(f"handler wrote killed registers {sorted(outcome.reused)}")
    return f"{head}: " + ("; ".join(parts) or "kill before any younger load was accepted")


# sweep episodes: an m8 dot product that overflows in EG group, a late 4-beat load and three younger
# 8-beat loads at e32 m8 with EEW 8 into v24, v26 and v28
SWEEP_LATENCY = 20
SWEEP_HOLD = 60
HOLD_LATENCY = 4


def fault_in_group(group):
    """An element of EG group of the m8 dot product, at a different place in each EG."""
    return 8 * group + (5 * group) % 8


def sweep_fillers(count):
    """Instructions that each delay the younger loads by a cycle."""
    # A load behind seven or more instructions answered from decode is not accepted in the last three
    # cycles before the kill, so the fillers after the first take window entries.
    if not count:
        return []
    return ["vsetvli x0, s11, e32, m1, ta, ma"] + ["vadd.vi v1, v1, 0"] * (count - 1)


def sweep_episode(group, fillers=0, delay=0, hold=SWEEP_HOLD, late_after=False):
    return Episode(
        kind="dot",
        fault=None if group is None else fault_in_group(group),
        late=Load(32, 32, 1, 30, 0),
        late_after=late_after,
        hold=hold,
        delay=delay,
        fillers=sweep_fillers(fillers),
        young=[Load(8, 32, 8, 24 + 2 * number, 256 * number) for number in range(3)],
    )


async def kill_sweep(dut, name, points, target, handler="late", per_program=13, hold=SWEEP_HOLD):
    """Run the sweep episodes in programs, then aim further episodes at the offsets of the first younger
    load in target(reference lives) that were missed. Returns the outcomes of the episodes that trapped."""
    env = await start(dut, name)
    runner = KillRunner(env, seed=sum(name.encode()))
    reference_episode = sweep_episode(None, hold=hold)
    reference = (await runner.run(f"{name}_reference", [reference_episode], SWEEP_LATENCY, []))[0]
    env.log.info("reference: %s", describe(reference_episode, reference))
    lives = reference.lives
    if lives[2].last_write is None or reference.late_first_write is None or reference.late_first_write <= lives[2].last_write + reference.accepted[2]:
        raise CheckFailure("the younger loads did not drain ahead of the late load, so the case was not reached")

    reached = {number: set() for number in range(3)}
    runs = {}
    trapped = []

    async def run_points(points, part):
        expected = [(index, point.fault) for index, point in enumerate(points)]
        outcomes = await runner.run(f"{name}_{part}", points, SWEEP_LATENCY, expected, handler=handler)
        trapped.extend(outcomes)
        for point, outcome in zip(points, outcomes):
            env.log.info("%s", describe(point, outcome))
            for number, offset in outcome.offsets.items():
                reached[number].add(offset)
            runs[(point.fault // 8, len(point.fillers), point.delay)] = outcome.offsets.get(0)

    for part, first in enumerate(range(0, len(points), per_program)):
        await run_points(points[first : first + per_program], part)

    # the kill moves one cycle per EG of the dot product, so a missed offset is aimed at from the nearest run
    first, last = target(lives)
    missing = [offset for offset in range(first, last + 1) if offset not in reached[0]]
    aimed = []
    for offset in missing:
        aims = sorted((abs(seen - offset), group + offset - seen, fillers, delay) for (group, fillers, delay), seen in runs.items() if seen is not None)
        aims = [(group, fillers, delay) for _, group, fillers, delay in aims if 0 <= group < 32 and (group, fillers, delay) not in runs]
        if aims:
            group, fillers, delay = aims[0]
            aimed.append(sweep_episode(group, fillers, delay, hold))
    if aimed:
        await run_points(aimed[:per_program], "aimed")

    for number in range(3):
        offsets = sorted(reached[number])
        env.log.info("young %d: %d distinct kill offsets from %+d to %+d after acceptance, life without a trap %s", number,
                     len(offsets), offsets[0], offsets[-1], lives[number].text())
    missing = [offset for offset in range(first, last + 1) if offset not in reached[0]]
    if missing:
        raise CheckFailure(f"no kill landed {missing} cycles after the first younger load was accepted, so part of its life was not reached")
    env.measure(f"{name} episodes", len(runs))
    return env, trapped


@cocotb.test()
async def kill_ahead_sweep_issue(dut):
    # from the third cycle after the first younger load is accepted to 15 cycles after its AR
    points = [sweep_episode(0, fillers) for fillers in range(8, 0, -1)]
    points += [sweep_episode(group) for group in range(18)]
    await kill_sweep(dut, "kill_ahead_sweep_issue", points, lambda lives: (3, lives[0].ar + 15))


@cocotb.test()
async def kill_ahead_sweep_burst(dut):
    # from there to the first drain write of the first younger load, with the handler writing new
    # registers a few cycles after the kill
    points = [sweep_episode(group) for group in range(14, 32)]
    await kill_sweep(dut, "kill_ahead_sweep_burst", points, lambda lives: (lives[0].ar + 16, lives[0].first_write), handler="early")


@cocotb.test()
async def kill_ahead_sweep_drain(dut):
    # through the first younger load's drain and 8 cycles after it, one multiply ahead of the dot
    # product moving the trap later
    points = [sweep_episode(group, delay=1) for group in range(12, 32)]
    await kill_sweep(dut, "kill_ahead_sweep_drain", points, lambda lives: (lives[0].first_write - 1, lives[0].last_write + 8))


@cocotb.test()
async def kill_ahead_sweep_drain_late(dut):
    # from there to the last drain write of the third younger load, with two or three multiplies and
    # the handler writing new registers a few cycles after the kill
    points = [sweep_episode(group, delay=2) for group in range(14, 32)]
    points += [sweep_episode(group, delay=3) for group in range(17, 21)]
    await kill_sweep(dut, "kill_ahead_sweep_drain_late", points, lambda lives: (lives[0].last_write + 9, lives[2].last_write + 3), handler="early")


# The reuse handler loads new data at once in the shape of the killed loads, so that the table entries,
# reorder slots and registers they gave back are taken again while the late load, held longer here,
# still waits.
REUSE_HOLD = 120


def check_reuse(env, name, outcomes, registers):
    ahead = sum(outcome.reuse_ahead for outcome in outcomes)
    reused = sum(bool(outcome.reused) for outcome in outcomes)
    env.log.info("%s: %d of %d kills with a handler load written ahead of the late load, %d with registers of the killed loads written again",
                 name, ahead, len(outcomes), reused)
    if not ahead:
        raise CheckFailure("no handler load was written ahead of the late load, so the freed entries were not drained out of order")
    if registers and not reused:
        raise CheckFailure("the handler wrote no register that a killed load had written, so the freed registers were not reused")


@cocotb.test()
async def kill_ahead_reuse_issue(dut):
    # from the third cycle after the first younger load is accepted to its first drain write
    points = [sweep_episode(0, fillers, hold=REUSE_HOLD) for fillers in range(8, 0, -1)]
    points += [sweep_episode(group, hold=REUSE_HOLD) for group in range(31)]
    env, outcomes = await kill_sweep(dut, "kill_ahead_reuse_issue", points, lambda lives: (3, lives[0].first_write), handler="reuse",
                                     hold=REUSE_HOLD)
    check_reuse(env, "kill_ahead_reuse_issue", outcomes, registers=False)


@cocotb.test()
async def kill_ahead_reuse_drain(dut):
    # from there to 3 cycles after the last drain write of the third younger load
    points = [sweep_episode(group, delay=1, hold=REUSE_HOLD) for group in range(12, 32)]
    points += [sweep_episode(group, delay=2, hold=REUSE_HOLD) for group in range(14, 32)]
    points += [sweep_episode(group, delay=3, hold=REUSE_HOLD) for group in range(17, 21)]
    env, outcomes = await kill_sweep(dut, "kill_ahead_reuse_drain", points, lambda lives: (lives[0].first_write - 1, lives[2].last_write + 3),
                                     handler="reuse", hold=REUSE_HOLD)
    check_reuse(env, "kill_ahead_reuse_drain", outcomes, registers=True)


# random programs: each seed names one program of RANDOM_EPISODES episodes on its own memory
RANDOM_SEEDS = {name: [base + number for number in range(6)] for name, base in (
    ("kill_ahead_random_a", 0x4B1A_0001),
    ("kill_ahead_random_b", 0x4B1B_0001),
    ("kill_ahead_random_c", 0x4B1C_0001),
    ("kill_ahead_random_d", 0x4B1D_0001),
    ("kill_ahead_reuse_random", 0x4B1E_0001),
)}
# younger segment and strided loads among the killed ones: KILL_NARROW_OWNER is a program in which a
# killed narrow load writes a register it no longer owns
KILL_NARROW_OWNER = 0x5CDE_0014
RANDOM_SEEDS["kill_ahead_random_forms"] = [KILL_NARROW_OWNER] + [0x5CDE_0001 + number for number in range(5)]
RANDOM_EPISODES = 5
RANDOM_LATENCIES = [0, 4, 8, 12, 20, 40]


async def kill_random(dut, name, handler="late", middle=False, forms=False):
    env = await start(dut, name)
    runner = KillRunner(env, seed=sum(name.encode()))
    episodes = trapped = drained_killed = 0
    reached = set()
    outcomes_trapped = []
    for seed in RANDOM_SEEDS[name]:
        rng = random.Random(seed)
        points = [kill_programs.random_episode(rng, middle, forms) for _ in range(RANDOM_EPISODES)]
        latency = rng.choice(RANDOM_LATENCIES)
        runner.reads.random.seed(seed)
        runner.reads.chance, runner.reads.spread = rng.choice([(0.0, 0), (0.2, 30), (0.4, 80)])
        env.log.info("program kill_%08x: latency %d, %d%% of other bursts held up to %d cycles", seed, latency,
                     int(100 * runner.reads.chance), runner.reads.spread)
        outcomes = await runner.run(f"kill_{seed:08x}", points, latency, handler=handler)
        for point, outcome in zip(points, outcomes):
            env.log.info("kill_%08x: %s", seed, describe(point, outcome))
            episodes += 1
            trapped += outcome.trapped
            if outcome.trapped:
                outcomes_trapped.append(outcome)
            for number, offset in outcome.offsets.items():
                reached.add(offset)
                if outcome.lives[number].first_write is not None:
                    drained_killed += 1
    env.log.info("%d episodes, %d trapped, %d younger loads killed after their first write, kill offsets %+d to %+d (%d distinct)",
                 episodes, trapped, drained_killed, min(reached), max(reached), len(reached))
    if not drained_killed:
        raise CheckFailure("no younger load was killed after it had started to write, so the case was not reached")
    if handler == "reuse":
        check_reuse(env, name, outcomes_trapped, registers=True)


@cocotb.test()
async def kill_ahead_random_a(dut):
    await kill_random(dut, "kill_ahead_random_a")


@cocotb.test()
async def kill_ahead_random_b(dut):
    await kill_random(dut, "kill_ahead_random_b")


@cocotb.test()
async def kill_ahead_random_c(dut):
    await kill_random(dut, "kill_ahead_random_c", handler="early")


@cocotb.test()
async def kill_ahead_random_d(dut):
    await kill_random(dut, "kill_ahead_random_d", handler="early")


@cocotb.test()
async def kill_ahead_reuse_random(dut):
    # random episodes with loads between the late load and the trap, and the reuse handler
    await kill_random(dut, "kill_ahead_reuse_random", handler="reuse", middle=True)


@cocotb.test()
async def kill_ahead_random_forms(dut):
    await kill_random(dut, "kill_ahead_random_forms", handler="early", forms=True)


@cocotb.test()
async def kill_narrow_reissue(dut):
    env = await start(dut, "kill_narrow_reissue", profile="lat40", resp_ready_pause=0.2)
    elf = program.build("kill_narrow_reissue")
    await env.run_program(elf)
    expect_traps(env, elf, [("older", 2, None, 0)])


@cocotb.test()
async def kill_narrow_outside(dut):
    env = await start(dut, "kill_narrow_outside", profile="lat40", resp_ready_pause=0.2)
    elf = program.build("kill_narrow_outside")
    await env.run_program(elf)
    expect_traps(env, elf, [("scalar", 2, None, None), ("older", 2, None, 0), ("young", 5, 1400, 0)])


@cocotb.test()
async def kill_ahead_sweep_hold(dut):
    # The kill lands in the younger loads' drains while the late burst is held a cycle longer in each
    # episode, the late load alternately older and younger than the dot product. The memory takes due
    # bursts oldest first, so the hold alone moves the late burst.
    env = await start(dut, "kill_ahead_sweep_hold")
    runner = KillRunner(env, seed=sum(b"kill_ahead_sweep_hold"))
    points = [sweep_episode(28, hold=hold, late_after=bool(hold % 2)) for hold in range(36)]
    # the younger bursts move the late burst's end in steps of about eight cycles around the kill, so
    # a few earlier kills fill the step across it
    points += [sweep_episode(group, hold=hold, late_after=bool(hold % 2)) for hold in (12, 13, 14) for group in range(24, 28)]
    reached = set()
    for first in range(0, len(points), 12):
        part = points[first : first + 12]
        expected = [(index, point.fault) for index, point in enumerate(part)]
        outcomes = await runner.run(f"kill_ahead_sweep_hold_{first // 12}", part, HOLD_LATENCY, expected, reorder=False)
        for point, outcome in zip(part, outcomes):
            env.log.info("%s", describe(point, outcome))
            if outcome.late_last_beat is not None:
                reached.add(outcome.late_last_beat)
    env.log.info("late burst ends from %+d to %+d cycles from the kill, %d distinct: %s", min(reached), max(reached), len(reached), sorted(reached))
    # the R channel carries the younger bursts around the kill, so not every offset can be reached
    if 0 not in reached or min(reached) > -8 or max(reached) < 8:
        raise CheckFailure(f"the late burst ended {sorted(reached)} cycles from the kill, so the cycles around it were not reached")
