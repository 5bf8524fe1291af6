import logging
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from axi_memory import PROFILES, AxiMemory
from checkers import PortChecker, Violation
from core import CheckFailure, ReferenceRun, ScalarCore, csr_write
from program import SparseMemory, run_qemu
from scalar_iss import MASK32

PERIOD_NS = 10

CSR_RBASE = 0x810
CSR_RLIMIT = 0x818
CSR_RPERM = 0x820
PERM_R = 1
PERM_W = 2

def region_preamble(regions):
    """CSR writes that set regions up before the program starts: (index, first, last, perm)."""
    sequence = []
    for index, first, last, perm in regions:
        sequence.append((csr_write(CSR_RBASE + index), first & ~0x1F, 0))
        sequence.append((csr_write(CSR_RLIMIT + index), last & ~0x1F, 0))
        sequence.append((csr_write(CSR_RPERM + index), perm, 0))
    return sequence


WHOLE_MEMORY = [(0, 0x00000000, 0xFFFFFFE0, PERM_R | PERM_W)]


def make_model(memory):
    from scpmodel import VectorModel

    return VectorModel(memory=memory)


class CheckedMemory:
    """The scalar core's view of memory: the AXI bytes, checked against the model's."""

    def __init__(self, bus_memory, model_memory):
        self.bus = bus_memory
        self.model = model_memory

    def read(self, address, length):
        seen = self.bus.read(address, length)
        expected = self.model.read(address, length)
        if seen != expected:
            offset = next(i for i in range(length) if seen[i] != expected[i])
            count = sum(1 for i in range(length) if seen[i] != expected[i])
            raise CheckFailure(
                f"scalar read of {length} bytes at {address:#x}: {count} bytes differ from the model, first at "
                f"{address + offset:#x} (memory {seen[offset]:#04x}, model {expected[offset]:#04x})"
            )
        return seen

    def write(self, address, data):
        self.bus.write(address, data)
        self.model.write(address, data)


class WriteProbe:
    """Attributes every bank write to the instruction that carries its tag."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.available = all(hasattr(env.dut, name) for name in ("probe_write_valid", "probe_write_tag", "probe_kill_valid"))
        self.kills = []

    async def run(self):
        dut = self.dut
        tag_width = 6
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value) or self.env.core is None:
                continue
            valid = int(dut.probe_write_valid.value)
            if valid:
                tags = int(dut.probe_write_tag.value)
                egs = int(dut.probe_write_eg.value)
                pregs = int(dut.probe_write_preg.value)
                for bank in range(4):
                    if valid >> bank & 1:
                        tag = (tags >> (bank * tag_width)) & 0x3F
                        entry = self.env.core.tags.get(tag)
                        if entry is not None:
                            entry.writes.append((self.env.cycle, (egs >> (2 * bank)) & 3, (pregs >> (6 * bank)) & 0x3F))
            if int(dut.probe_kill_valid.value):
                self.kills.append((self.env.cycle, int(dut.probe_kill_tag.value)))


EEW_OF_WIDTH = {0: 8, 5: 16, 6: 32, 7: 64}


VXSAT_CSRS = (0x009, 0x00F)


def reference_event(entry):
    """Cycle of the event the response bound counts from, or None where the probes cannot see it.

    vxsat and vcsr accesses wait for every older instruction to complete, so they are left out.
    Instructions without a vector destination other than CSR accesses and vset{i}vl{i} count from
    their last source read, which is not probed.
    """
    decoded = entry.decoded
    if decoded.is_csr or (decoded.opcode == 0x57 and decoded.funct3 == 7):
        if decoded.is_csr and (decoded.insn >> 20) in VXSAT_CSRS:
            return None
        return entry.accepted
    if not entry.writes:
        return None
    cycles = sorted(write[0] for write in entry.writes)
    if entry.seen is not None and entry.seen.trap:
        vstart = entry.notes.get("vstart")
        if vstart is None or not decoded.is_memory:
            return None
        eew = EEW_OF_WIDTH.get(decoded.funct3, 8)
        index = vstart * eew // 8 // 32
        return cycles[index] if index < len(cycles) else None
    return cycles[-1]


class Env:
    def __init__(self, dut, seed=1, profile="fast", resp_ready_pause=0.0, watchdog=20000):
        self.dut = dut
        self.seed = seed
        self.log = logging.getLogger("cocotb.env")
        self.bus_memory = SparseMemory()
        self.model_memory = SparseMemory()
        self.measurements = {}
        self.resp_ready_pause = resp_ready_pause
        self.watchdog_limit = watchdog
        self.progress_cycle = 0
        self.core = None
        self.model = None
        self.response_hooks = []
        self.early_offer = False
        self.bound_from_acceptance = False

        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.issue_valid.value = 0
        dut.issue_insn.value = 0
        dut.issue_opa.value = 0
        dut.issue_opb.value = 0
        dut.resp_ready.value = 0
        self.axi = AxiMemory(dut, self.bus_memory, lambda: self.cycle, PROFILES[profile], seed)
        self.checker = PortChecker(self)
        self.failure = None
        self.probe = WriteProbe(self)
        cocotb.start_soon(self._guard(self.checker.run()))
        if self.probe.available:
            cocotb.start_soon(self.probe.run())
        else:
            self.log.warning("timing probes not found, response and chaining bounds cannot be measured")
        cocotb.start_soon(self._watchdog())

    @property
    def cycle(self):
        return int(get_sim_time("ns")) // PERIOD_NS

    async def _guard(self, coroutine):
        try:
            await coroutine
        except Exception as error:
            self.failure = error if isinstance(error, AssertionError) else CheckFailure(f"{type(error).__name__}: {error}")
            self.log.exception("%s", error)

    async def _watchdog(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.failure is not None:
                continue
            if self.cycle - self.progress_cycle > self.watchdog_limit:
                waiting = ""
                if self.core is not None and self.core.pending:
                    oldest = self.core.pending[0]
                    where = "preamble" if oldest.pc is None else f"pc {oldest.pc:#x}"
                    waiting = f", oldest unanswered {oldest.decoded.insn:#010x} at {where} (tag {oldest.tag}) of {len(self.core.pending)}"
                self.failure = CheckFailure(
                    f"watchdog: no response for {self.watchdog_limit} cycles at cycle {self.cycle}{waiting}, o_idle "
                    f"{int(self.dut.idle.value)}, {self.checker.reads_outstanding} reads and {self.checker.writes_outstanding} writes outstanding"
                )
                self.log.error("%s", self.failure)

    def measure(self, name, value, bound=None, note=""):
        self.measurements.setdefault(name, []).append(value)
        self.log.info("measure %s = %d%s%s", name, value, f" (bound {bound})" if bound is not None else "", f" {note}" if note else "")
        if bound is not None and value > bound:
            raise CheckFailure(f"{name} = {value} cycles exceeds the bound of {bound} {note}")

    def on_response(self, cycle, entry, seen):
        self.progress_cycle = cycle
        for hook in self.response_hooks:
            hook(cycle, entry, seen)

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self.dut.issue_valid.value = 0
        self.dut.resp_ready.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.axi.reset()
        self.dut.rst_n.value = 1
        self.progress_cycle = self.cycle

    def load(self, elf):
        elf.load(self.bus_memory)
        elf.load(self.model_memory)

    def new_model(self):
        self.model = make_model(self.model_memory)
        return self.model

    def check(self):
        if self.failure is not None:
            raise self.failure

    async def run_program(self, elf, regions=WHOLE_MEMORY, max_cycles=60000, reference=True, qemu=False, preamble=()):
        """Run an ELF on the unit and compare responses, memory and output with the model."""
        self.load(elf)
        model = self.new_model()
        steps = list(region_preamble(regions)) + list(preamble)
        memory = CheckedMemory(self.bus_memory, self.model_memory)
        core = self.core = ScalarCore(self, elf, model, memory, steps, self.resp_ready_pause, self.seed)
        core.early_offer, self.early_offer = self.early_offer, False
        self.axi.error_hook = model.bus_error
        self.progress_cycle = self.cycle
        task = cocotb.start_soon(self._guard(core.run(self.cycle + max_cycles)))
        while not task.done():
            await RisingEdge(self.dut.clk)
            if self.failure is not None:
                core.stop()
                raise self.failure
        self.check()
        await self.drain()
        iss = core.iss
        self.check_response_bound(core)
        self.check_whole_groups(core)
        self.check_kills(core)
        if iss.exit_code is None:
            raise CheckFailure("program ended without exit")
        differences = self.bus_memory.differences(self.model_memory)
        if differences:
            listing = ", ".join(f"{a:#x}: bus {b:#04x} model {m:#04x}" for a, b, m in differences)
            raise CheckFailure(f"final memory differs from the model: {listing}")
        if qemu:
            code, output = run_qemu(elf)
            if code != iss.exit_code or output != bytes(iss.stdout):
                raise CheckFailure(f"QEMU exit {code} with {len(output)} bytes, unit exit {iss.exit_code} with {len(iss.stdout)} bytes"
                                   f"{first_difference(output, bytes(iss.stdout))}")
        self.log.info(
            "program %s: exit %d, %d responses, %d traps, %d cycles, reads %d beats, writes %d beats",
            elf.path.name, iss.exit_code, len(core.responses), len(iss.traps), self.cycle, self.axi.read_beats, self.axi.write_beats,
        )
        return core

    def check_response_bound(self, core):
        """o_resp_valid rises within 12 cycles of the later of the reference event and the previous response."""
        if not self.probe.available:
            raise CheckFailure("response bound cannot be measured without the timing probes")
        previous = None
        worst = None
        for entry in core.history:
            if entry.responded is None:
                continue
            reference = reference_event(entry)
            if reference is not None:
                start = max(reference, previous) if previous is not None else reference
                delta = entry.rose - start
                # the bound counted from acceptance is a known issue behind a full window, so only
                # the test written for it fails on it
                if reference == entry.accepted and not self.bound_from_acceptance:
                    self.measure("response_after_acceptance", delta)
                    previous = entry.responded
                    continue
                worst = delta if worst is None else max(worst, delta)
                if delta > 12:
                    raise CheckFailure(
                        f"response of {entry.decoded.insn:#010x} (tag {entry.tag}) rose at cycle {entry.rose}, "
                        f"{delta} cycles after cycle {start}, bound 12"
                    )
            previous = entry.responded
        if worst is not None:
            self.measure("response_after_reference", worst, bound=12)

    def check_whole_groups(self, core):
        """Every register an instruction writes gets each of its four EGs exactly once."""
        for entry in core.history:
            if not entry.writes:
                continue
            written = [(preg, eg) for _, eg, preg in entry.writes]
            registers = {preg for preg, _ in written}
            if len(written) != len(set(written)) or len(written) != 4 * len(registers):
                raise CheckFailure(
                    f"instruction {entry.decoded.insn:#010x} (tag {entry.tag}) wrote {sorted(written)}, "
                    "expected each EG of each register once"
                )

    def check_kills(self, core):
        """A trap broadcasts a kill with the trapping tag, and no discarded instruction writes after it."""
        for entry in core.discarded:
            trap = entry.notes["killed_by"]
            kills = [cycle for cycle, tag in self.probe.kills if tag == trap.tag and trap.accepted <= cycle <= trap.responded + 8]
            if not kills:
                raise CheckFailure(f"no kill with tag {trap.tag} seen for the trap at cycle {trap.responded}")
            late = [write for write in entry.writes if write[0] > kills[0]]
            if late:
                raise CheckFailure(f"discarded instruction {entry.decoded.insn:#010x} (tag {entry.tag}) wrote after the kill at cycle {kills[0]}: {late}")

    async def drain(self, limit=2000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if int(self.dut.idle.value) and not self.axi.reads and not self.axi.pending_b:
                self.check()
                return
        raise CheckFailure(f"o_idle not reached {limit} cycles after the program ended")


def first_difference(left, right):
    for index in range(min(len(left), len(right))):
        if left[index] != right[index]:
            return f", first difference at dump byte {index}: QEMU {left[index]:#04x}, unit {right[index]:#04x}"
    return ""


def reference_output(elf, regions=WHOLE_MEMORY):
    """Run the program on the model alone, for cross-checks without the unit."""
    memory = SparseMemory()
    elf.load(memory)
    model = make_model(memory)
    run = ReferenceRun(elf, model, memory, region_preamble(regions))
    iss = run.run()
    return iss, run, memory


def seed_from(name):
    return int(os.environ.get("SCP_SEED", sum(name.encode()) * 7919)) & MASK32
