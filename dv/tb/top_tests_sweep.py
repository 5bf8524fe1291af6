from collections import Counter, deque

import cocotb
from cocotb.triggers import RisingEdge

import program
import sweep_streams
from core import CheckFailure
from scalar_iss import MASK32
from top_tests import run_streams, start

BUS_BYTES = 32
CSR_VXSAT = 0x009


def region_permits(regions, arena, address, size, perm):
    """Whether one region of the episode permits every byte of the access, from the interface rules."""
    for first, last, allowed in regions:
        if not allowed & perm:
            continue
        base = (arena + first * 32) & MASK32
        limit = ((arena + last * 32) & MASK32) | 0x1F
        if base <= address and address + size - 1 <= limit:
            return True
    return False


class AccessRules:
    """Checks every AXI address and strobe against the access rules of the interface.

    Narrow reads of an episode must lie in a read-permitting region of that episode, and the bytes
    strobed on W must be exactly the bytes the model stores, as many times as it stores them.
    """

    def __init__(self, env, arena=None, episodes=()):
        self.env = env
        self.dut = env.dut
        self.arena = arena
        self.episodes = list(episodes)
        self.markers = 0
        self.stored = Counter()
        self.strobed = Counter()
        self.writes = deque()
        self.beats = deque()
        self.narrow_reads = 0
        self.narrow_writes = 0
        self.failure = None
        self.active = True
        env.response_hooks.append(self.on_response)
        original = self.original_model = env.new_model

        def new_model():
            model = original()
            store = model._store

            def recording(address, data, known):
                for offset in range(len(data)):
                    self.stored[(address + offset) & MASK32] += 1
                store(address, data, known)

            model._store = recording
            return model

        env.new_model = new_model
        cocotb.start_soon(self.run())

    def stop(self):
        self.active = False
        self.env.response_hooks.remove(self.on_response)
        self.env.new_model = self.original_model

    # the episode count follows the responses the core takes, so the sweeps that use it run without
    # response backpressure, which could hold a marker back behind the reads of the next episode
    def on_response(self, cycle, entry, seen):
        decoded = entry.decoded
        if decoded.is_csr and decoded.insn >> 20 == CSR_VXSAT and not seen.trap:
            self.markers += 1

    def fail(self, message):
        if self.failure is None:
            self.failure = CheckFailure(message)
            self.env.failure = self.failure

    def transfer(self, name, address, length, size, cycle):
        if size == 5:
            if address % BUS_BYTES:
                self.fail(f"cycle {cycle}: {name} burst at {address:#x} with full beats is not aligned to 32 bytes")
            return
        if length != 0:
            self.fail(f"cycle {cycle}: {name} narrow transfer at {address:#x} of size {1 << size} has {length + 1} beats")
        if address % (1 << size):
            self.fail(f"cycle {cycle}: {name} narrow transfer at {address:#x} is not aligned to its size {1 << size}")

    def read(self, address, length, size, cycle):
        self.transfer("AR", address, length, size, cycle)
        if size == 5 or self.arena is None:
            return
        self.narrow_reads += 1
        if self.markers % 2 == 0:
            self.fail(f"cycle {cycle}: narrow read at {address:#x} outside the accesses of an episode")
            return
        episode = self.markers // 2
        if episode >= len(self.episodes):
            self.fail(f"cycle {cycle}: narrow read at {address:#x} after the last episode")
            return
        if not region_permits(self.episodes[episode], self.arena, address, 1 << size, sweep_streams.PERM_R):
            self.fail(f"cycle {cycle}: narrow read of {1 << size} bytes at {address:#x} that no region of episode {episode} permits")

    def pair(self, cycle):
        while self.writes and self.beats:
            burst = self.writes[0]
            strobe = self.beats.popleft()
            address, length, size, beat = burst
            step = 1 << size
            beat_address = address if beat == 0 else (address & ~(step - 1)) + beat * step
            first_lane = beat_address % BUS_BYTES
            end_lane = (beat_address & ~(step - 1)) % BUS_BYTES + step
            for lane in range(BUS_BYTES):
                if strobe >> lane & 1:
                    if not first_lane <= lane < end_lane:
                        self.fail(f"cycle {cycle}: strobe on lane {lane} outside the transfer at {beat_address:#x} of size {step}")
                    self.strobed[((beat_address & ~(BUS_BYTES - 1)) + lane) & MASK32] += 1
            burst[3] += 1
            if burst[3] > length:
                self.writes.popleft()

    async def run(self):
        dut = self.dut
        while self.active:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.writes.clear()
                self.beats.clear()
                continue
            cycle = self.env.cycle
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                self.read(int(dut.axi_araddr.value), int(dut.axi_arlen.value), int(dut.axi_arsize.value), cycle)
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                address, length, size = int(dut.axi_awaddr.value), int(dut.axi_awlen.value), int(dut.axi_awsize.value)
                self.transfer("AW", address, length, size, cycle)
                self.narrow_writes += size != 5
                self.writes.append([address, length, size, 0])
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                self.beats.append(int(dut.axi_wstrb.value))
            self.pair(cycle)

    def check_strobes(self):
        if self.writes or self.beats:
            raise CheckFailure(f"{len(self.writes)} write bursts and {len(self.beats)} W beats left unpaired")
        if self.strobed != self.stored:
            extra = sorted((self.strobed - self.stored).items())
            missing = sorted((self.stored - self.strobed).items())
            raise CheckFailure(
                f"strobed bytes differ from the model's stores: {len(extra)} extra, first {[hex(a) for a, _ in extra[:4]]}, "
                f"{len(missing)} missing, first {[hex(a) for a, _ in missing[:4]]}"
            )
        self.env.log.info(
            "access rules: %d bytes strobed as the model stores them, %d narrow reads, %d narrow writes",
            sum(self.strobed.values()), self.narrow_reads, self.narrow_writes,
        )


async def region_sweep(dut, name, profile, race=False):
    env = await start(dut, name, profile=profile, resp_ready_pause=0.2 if race else 0.0)
    for seed in sweep_streams.REGION_SWEEP_SEEDS[name]:
        path, episodes = sweep_streams.region_sweep(seed, race)
        elf = program.build(str(path))
        env.log.info("region sweep seed %#x", seed)
        # regions change under accesses in flight, so only the strobes are checked beside the model
        rules = AccessRules(env) if race else AccessRules(env, elf.symbols["arena"], episodes)
        await env.run_program(elf)
        rules.check_strobes()
        rules.stop()
        await env.reset()


@cocotb.test()
async def region_sweep_fast(dut):
    await region_sweep(dut, "region_sweep_fast", "fast")


@cocotb.test()
async def region_sweep_lat40(dut):
    await region_sweep(dut, "region_sweep_lat40", "busy40")


@cocotb.test()
async def region_race_lat40(dut):
    await region_sweep(dut, "region_race_lat40", "busy40", race=True)


@cocotb.test()
async def config_sweep(dut):
    # no region preamble, so that the program reads every CSR at its reset value
    env = await start(dut, "config_sweep", resp_ready_pause=0.3)
    await run_streams(env, "config sweep", sweep_streams.CONFIG_SWEEP_SEEDS, sweep_streams.config_sweep, regions=[])


@cocotb.test()
async def custom_sweep(dut):
    env = await start(dut, "custom_sweep", profile="lat40", resp_ready_pause=0.1)
    await run_streams(env, "custom sweep", sweep_streams.CUSTOM_SWEEP_SEEDS, sweep_streams.custom_sweep)


def mac_cycles_per_group(form, sew):
    """Cycles per destination EG that the interface promises for the multiply unit."""
    if form.startswith("scp.") or sew == 8:
        return 1
    return 2 if sew == 16 else 4


@cocotb.test()
async def mac_rate(dut):
    env = await start(dut, "mac_rate")
    elf = program.build(str(sweep_streams.mac_rate_program()))
    # QEMU has no custom instructions, so the model alone checks the results
    core = await env.run_program(elf)
    by_pc = {entry.pc: entry for entry in core.history}
    failures = []
    for number, (form, sew, lmul, wide) in enumerate(sweep_streams.MAC_RATE_FORMS):
        first, second = (by_pc[elf.symbols[f"rate_{number}_{suffix}"]] for suffix in "ab")
        rate = mac_cycles_per_group(form, sew)
        groups = 4 * lmul * (2 if wide else 1)
        cycles = sorted(write[0] for write in first.writes)
        following = min(write[0] for write in second.writes)
        if len(cycles) != groups:
            failures.append(f"{form} e{sew} m{lmul} wrote {len(cycles)} EGs, expected {groups}")
            continue
        span, bound = cycles[-1] - cycles[0] + 1, (groups - 1) * rate + 1
        gap = following - cycles[-1]
        env.log.info("measure mac rate %s e%d m%d: %d EGs in %d cycles (bound %d), next write %d cycles later (bound %d), "
                     "accepted at %+d and %+d from the first write, writes %s",
                     form, sew, lmul, groups, span, bound, gap, rate, first.accepted - cycles[0], second.accepted - cycles[0],
                     [cycle - cycles[0] for cycle in cycles] + [following - cycles[0]])
        if span > bound:
            failures.append(f"{form} e{sew} m{lmul}: {groups} EGs in {span} cycles, bound {bound}")
        if gap > rate:
            failures.append(f"{form} e{sew} m{lmul}: the next multiply wrote {gap} cycles after the last EG, bound {rate}")
    if failures:
        raise CheckFailure("multiply rates: " + "; ".join(failures))


@cocotb.test()
async def decode_sweep(dut):
    env = await start(dut, "decode_sweep", profile="lat40", resp_ready_pause=0.2)
    await run_streams(env, "decode sweep", sweep_streams.DECODE_SWEEP_SEEDS, sweep_streams.decode_sweep)


# a segment load killed behind a trapping custom word takes stale element data when it is sent again
DECODE_KILL_SEGMENT = 0xEA39_0012


@cocotb.test()
async def decode_sweep_kill_segment(dut):
    env = await start(dut, "decode_sweep_kill_segment", profile="lat40", resp_ready_pause=0.2)
    await env.run_program(program.build(str(sweep_streams.decode_sweep(DECODE_KILL_SEGMENT))))
