import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiARSink,
    AxiAWBus,
    AxiAWSink,
    AxiBBus,
    AxiBSource,
    AxiBTransaction,
    AxiRBus,
    AxiRSource,
    AxiRTransaction,
    AxiWBus,
    AxiWSink,
)

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
BEAT_BYTES = 32


@dataclass
class MemoryProfile:
    latency: int = 0
    jitter: int = 0
    reorder: bool = True
    ar_pause: float = 0.0
    r_pause: float = 0.0
    aw_pause: float = 0.0
    w_pause: float = 0.0
    b_pause: float = 0.0
    aw_waits_w: float = 0.0
    # a due burst waits at most this long before it is taken ahead of the random pick (0: no bound)
    max_wait: int = 0
    # chance per R beat of switching to another open burst, and how many bursts may be open at once
    interleave: float = 0.0
    open_bursts: int = 4
    # read a burst's data at its AR handshake and write a burst's data at its B response, the ends of
    # the window the interface allows, so that a load sent ahead of an older store's B reads stale bytes
    stale_reads: bool = False


PROFILES = {
    "fast": MemoryProfile(),
    "lat40": MemoryProfile(latency=40, jitter=4),
    "lat100": MemoryProfile(latency=100, jitter=8),
    "busy": MemoryProfile(latency=12, jitter=10, ar_pause=0.3, r_pause=0.3, aw_pause=0.3, w_pause=0.3, b_pause=0.3),
    "busy40": MemoryProfile(latency=40, jitter=6, ar_pause=0.2, r_pause=0.2, aw_pause=0.2, w_pause=0.25, b_pause=0.2),
    "busy0": MemoryProfile(latency=0, jitter=3, ar_pause=0.3, r_pause=0.3, aw_pause=0.3, w_pause=0.3, b_pause=0.3),
    "busy100": MemoryProfile(latency=100, jitter=20, ar_pause=0.2, r_pause=0.2, aw_pause=0.2, w_pause=0.2, b_pause=0.2),
    "steady40": MemoryProfile(latency=40),
    "bounded40": MemoryProfile(latency=40, max_wait=16),
    "fixed40": MemoryProfile(latency=40, reorder=False),
    "ordered": MemoryProfile(latency=10, reorder=False),
    "aw_after_w": MemoryProfile(latency=4, aw_waits_w=1.0),
    "aw_after_w_some": MemoryProfile(latency=12, jitter=8, aw_waits_w=0.5, aw_pause=0.2, w_pause=0.3, b_pause=0.2),
    "interleave40": MemoryProfile(latency=40, jitter=12, interleave=0.5),
    "interleave_slow": MemoryProfile(latency=30, jitter=60, interleave=0.3, open_bursts=8, r_pause=0.1, b_pause=0.5),
    "interleave_stale": MemoryProfile(latency=6, jitter=10, interleave=0.7, stale_reads=True, ar_pause=0.2, r_pause=0.2, aw_pause=0.2,
                                      w_pause=0.3, b_pause=0.3),
}


def pause_pattern(rng, probability):
    while True:
        yield rng.random() < probability


class GatedAwSink(AxiAWSink):
    """AW sink whose AWREADY can be held low by a gate, besides the usual pause."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.gate = None

    def full(self):
        # the sink calls full() once after every edge it samples, before it drives AWREADY, so the
        # gate sees the handshake of that edge and never lets a second burst through on a stale decision
        handshake = str(self.valid.value) == "1" and str(self.ready.value) == "1"
        if self.gate is not None and self.gate(handshake):
            return True
        return super().full()


@dataclass
class BusError:
    cycle: int
    write: bool
    resp: int
    address: int


@dataclass
class Burst:
    ident: int
    address: int
    length: int
    size: int
    due: int
    beats: list = None


class AxiMemory:
    def __init__(self, dut, memory, cycle, profile=None, seed=1):
        self.dut = dut
        self.memory = memory
        self.cycle = cycle
        self.profile = profile or MemoryProfile()
        self.random = random.Random(seed)
        self.errors = []
        self.reads = []
        self.writes = []
        self.read_beats = 0
        self.write_beats = 0
        self.interleaved_beats = 0
        self.error_responses = []
        self.error_hook = None
        self.irq_changes = []
        self.read_bursts = {}
        self.write_addresses = deque()
        self.pairing = None
        clock, reset = dut.clk, dut.rst_n
        self.ar = AxiARSink(AxiARBus.from_prefix(dut, "axi"), clock, reset, reset_active_level=False)
        self.r = AxiRSource(AxiRBus.from_prefix(dut, "axi"), clock, reset, reset_active_level=False)
        self.aw = GatedAwSink(AxiAWBus.from_prefix(dut, "axi"), clock, reset, reset_active_level=False)
        self.w = AxiWSink(AxiWBus.from_prefix(dut, "axi"), clock, reset, reset_active_level=False)
        self.b = AxiBSource(AxiBBus.from_prefix(dut, "axi"), clock, reset, reset_active_level=False)
        self.r.queue_occupancy_limit = 2
        self.b.queue_occupancy_limit = 2
        self.gate_random = random.Random(seed ^ 0xA3)
        self.aw_accepted = 0
        self.w_seen = 0
        self.aw_waits = {}
        self.aw_wait_cycles = 0
        self.aw.gate = self._aw_gate
        self.b_holds = []
        self.held_b = []
        self.apply_profile(self.profile)
        self.pending_b = []
        self.tasks = []
        self._start()

    def _start(self):
        self.tasks = [
            cocotb.start_soon(self._read_requests()),
            cocotb.start_soon(self._read_data()),
            cocotb.start_soon(self._writes()),
            cocotb.start_soon(self._write_responses()),
            cocotb.start_soon(self._watch_w()),
            cocotb.start_soon(self._watch_responses()),
        ]

    def apply_profile(self, profile):
        self.profile = profile
        rng = random.Random(self.random.random())
        for channel, probability in (
            (self.ar, profile.ar_pause),
            (self.r, profile.r_pause),
            (self.aw, profile.aw_pause),
            (self.w, profile.w_pause),
            (self.b, profile.b_pause),
        ):
            if probability:
                channel.set_pause_generator(pause_pattern(random.Random(rng.random()), probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def inject_error(self, first, last, resp=RESP_SLVERR, on_read=True, on_write=True):
        self.errors.append((first, last, resp, on_read, on_write))

    def pair_errors(self, offset):
        """Hold the first erroring R beat and the first erroring B response until both are due, then
        send the B response offset cycles after the R beat (before it when offset is negative)."""
        self.pairing = {"offset": offset, "waiting": set(), "release": None, "done": set()}

    def _pair_ready(self, direction):
        """True once the paired error of this direction may go. The read side sets the release at a
        point where it can pick the burst at once, and other reads go on while the B response is not
        yet due, because a store's data can wait for them."""
        pairing = self.pairing
        if pairing is None or direction in pairing["done"]:
            return True
        pairing["waiting"].add(direction)
        if pairing["release"] is None and direction == "R" and "B" in pairing["waiting"]:
            offset = pairing["offset"]
            base = self.cycle() + 1
            pairing["release"] = {"R": base + max(0, -offset), "B": base + max(0, offset)}
        if pairing["release"] is None or self.cycle() < pairing["release"][direction]:
            return False
        pairing["done"].add(direction)
        return True

    def hold_b(self, first, last, cycles):
        """Hold the B response of every write burst whose AWADDR lies in [first, last] for extra cycles."""
        self.b_holds.append((first, last, cycles))

    def _aw_gate(self, handshake):
        """True while AWREADY must stay low because WVALID of the burst at the AW head has not been seen."""
        if handshake:
            self.aw_accepted += 1
        if not self.profile.aw_waits_w:
            return False
        burst = self.aw_accepted
        if burst not in self.aw_waits:
            self.aw_waits[burst] = self.gate_random.random() < self.profile.aw_waits_w
        return self.aw_waits[burst] and self.w_seen <= burst

    async def _watch_responses(self):
        """Tell the hook of each error response at its handshake, R before B in one cycle, and log
        the levels of o_irq_buserr."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.cycle()
            irq = dut.irq_buserr.value
            if irq.is_resolvable and (not self.irq_changes or self.irq_changes[-1][1] != int(irq)):
                self.irq_changes.append((cycle, int(irq)))
            if not int(dut.rst_n.value):
                self.read_bursts.clear()
                self.write_addresses.clear()
                continue
            errors = []

            # read beats
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value):
                ident = int(dut.axi_rid.value)
                bursts = self.read_bursts.get(ident)
                if not bursts:
                    raise AssertionError(f"cycle {cycle}: R beat with RID {ident} and no read burst outstanding")
                burst = bursts[0]
                resp = int(dut.axi_rresp.value)
                if resp >= RESP_SLVERR:
                    errors.append(BusError(cycle, False, resp, (burst[0] + BEAT_BYTES * burst[1]) & 0xFFFFFFFF))
                burst[1] += 1
                if int(dut.axi_rlast.value):
                    bursts.popleft()

            # write responses, in AW order
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                if not self.write_addresses:
                    raise AssertionError(f"cycle {cycle}: B response with no write burst outstanding")
                address = self.write_addresses.popleft()
                resp = int(dut.axi_bresp.value)
                if resp >= RESP_SLVERR:
                    errors.append(BusError(cycle, True, resp, address))

            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                self.read_bursts.setdefault(int(dut.axi_arid.value), deque()).append([int(dut.axi_araddr.value), 0])
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self.write_addresses.append(int(dut.axi_awaddr.value))

            for error in errors:
                self.error_responses.append(error)
                if self.error_hook is not None:
                    self.error_hook(error.write, error.resp, error.address)

    async def _watch_w(self):
        """Count the write bursts whose WVALID has been seen, accepted or not."""
        bus = self.w.bus
        started = False
        while True:
            await RisingEdge(self.dut.clk)
            burst = self.aw_accepted
            if str(self.aw.valid.value) == "1" and self.aw_waits.get(burst) and self.w_seen <= burst:
                self.aw_wait_cycles += 1
            if str(bus.wvalid.value) != "1":
                continue
            if not started:
                started = True
                self.w_seen += 1
                self.aw.wake_event.set()
            if str(bus.wready.value) == "1" and str(bus.wlast.value) == "1":
                started = False

    def _error_for(self, first, last, is_write):
        for low, high, resp, on_read, on_write in self.errors:
            if (on_write if is_write else on_read) and first <= high and last >= low:
                return resp
        return RESP_OKAY

    def _read_error(self, burst):
        step = 1 << burst.size
        last = (burst.address & ~(step - 1)) + (burst.length + 1) * step - 1
        return self._error_for(burst.address, last, is_write=False)

    def reset(self):
        """Abandon every transaction, as the interconnect does when reset with the unit."""
        for task in self.tasks:
            task.cancel()
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            channel.clear()
        self.reads.clear()
        self.pending_b.clear()
        self.read_bursts.clear()
        self.write_addresses.clear()
        self.pairing = None
        self.aw_accepted = 0
        self.w_seen = 0
        self.aw_waits.clear()
        self._start()

    def _due(self):
        jitter = self.random.randint(0, self.profile.jitter) if self.profile.jitter else 0
        return self.cycle() + self.profile.latency + jitter

    async def _read_requests(self):
        while True:
            request = await self.ar.recv()
            burst = Burst(int(request.arid), int(request.araddr), int(request.arlen), int(request.arsize), self._due())
            if self.profile.stale_reads:
                burst.beats = [self.memory.read(self._beat_address(burst, beat) & ~(BEAT_BYTES - 1), BEAT_BYTES)
                               for beat in range(burst.length + 1)]
            self.reads.append(burst)

    @staticmethod
    def _beat_address(burst, beat):
        step = 1 << burst.size
        return burst.address if beat == 0 else (burst.address & ~(step - 1)) + beat * step

    def _pick_read(self, open_ids=()):
        now = self.cycle()
        ready = [burst for burst in self.reads if burst.due <= now and burst.ident not in open_ids]
        if not ready:
            return None
        # keep order within an id, reorder across ids
        heads = {}
        for burst in self.reads:
            heads.setdefault(burst.ident, burst)
        candidates = [burst for burst in ready if heads[burst.ident] is burst]
        if self.pairing is not None and "R" not in self.pairing["done"]:
            held = [burst for burst in candidates if self._read_error(burst)]
            if held:
                if self._pair_ready("R"):
                    self.reads.remove(held[0])
                    return held[0]
                if self.pairing["release"] is not None:
                    return None
                candidates = [burst for burst in candidates if burst not in held]
        if not candidates:
            return None
        overdue = [burst for burst in candidates if self.profile.max_wait and now - burst.due >= self.profile.max_wait]
        if overdue:
            choice = min(overdue, key=lambda burst: burst.due)
        elif self.profile.reorder:
            choice = self.random.choice(candidates)
        else:
            choice = candidates[0]
        self.reads.remove(choice)
        return choice

    async def _send_beat(self, burst, beat):
        step = 1 << burst.size
        address = self._beat_address(burst, beat)
        aligned = address & ~(BEAT_BYTES - 1)
        resp = self._error_for(address, address + step - 1, is_write=False)
        data = int.from_bytes(burst.beats[beat] if burst.beats else self.memory.read(aligned, BEAT_BYTES), "little")
        self.read_beats += 1
        await self.r.send(AxiRTransaction(rid=burst.ident, rdata=data, rresp=resp, rlast=int(beat == burst.length)))

    async def _read_data(self):
        opened = []
        current = None
        while True:
            await RisingEdge(self.dut.clk)
            if not self.profile.interleave:
                burst = self._pick_read()
                if burst is None:
                    continue
                for beat in range(burst.length + 1):
                    await self._send_beat(burst, beat)
                continue

            # beats of the open bursts in random turns, each burst's own beats in order
            while len(opened) < self.profile.open_bursts:
                burst = self._pick_read({entry[0].ident for entry in opened})
                if burst is None:
                    break
                opened.append([burst, 0])
            if not opened:
                continue
            previous = current
            if current not in opened or self.random.random() < self.profile.interleave:
                current = self.random.choice(opened)
            if previous in opened and previous is not current:
                self.interleaved_beats += 1
            burst, beat = current
            current[1] += 1
            if beat == burst.length:
                opened.remove(current)
            await self._send_beat(burst, beat)

    async def _writes(self):
        while True:
            request = await self.aw.recv()
            address, length, size = int(request.awaddr), int(request.awlen), int(request.awsize)
            step = 1 << size
            resp = RESP_OKAY
            stores = []
            for beat in range(length + 1):
                data = await self.w.recv()
                beat_address = address if beat == 0 else (address & ~(step - 1)) + beat * step
                aligned = beat_address & ~(BEAT_BYTES - 1)
                strobe = int(data.wstrb)
                payload = int(data.wdata).to_bytes(BEAT_BYTES, "little")
                for lane in range(BEAT_BYTES):
                    if strobe >> lane & 1:
                        stores.append((aligned + lane, payload[lane : lane + 1]))
                if not self.profile.stale_reads:
                    for byte_address, byte in stores:
                        self.memory.write(byte_address, byte)
                    stores.clear()
                resp = resp or self._error_for(beat_address, beat_address + step - 1, is_write=True)
                self.write_beats += 1
                if int(data.wlast) != int(beat == length):
                    raise AssertionError(f"W beat {beat} of burst at {address:#x} len {length}: wlast {int(data.wlast)}")
            due = self._due()
            hold = sum(cycles for low, high, cycles in self.b_holds if low <= address <= high)
            if hold:
                # later responses queue behind a held one, because every write uses AWID 0
                due += hold
                self.held_b.append((address, due))
            self.pending_b.append((due, int(request.awid), resp, stores))

    async def _write_responses(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.pending_b and self.pending_b[0][0] <= self.cycle():
                if self.pending_b[0][2] and not self._pair_ready("B"):
                    continue
                _, ident, resp, stores = self.pending_b.pop(0)
                for byte_address, byte in stores:
                    self.memory.write(byte_address, byte)
                await self.b.send(AxiBTransaction(bid=ident, bresp=resp))
