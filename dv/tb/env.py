import json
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


class TimingProbe:
    """Attributes every bank write and every granted register-file read to the instruction that carries its tag."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.available = all(hasattr(env.dut, name) for name in ("probe_write_valid", "probe_write_tag", "probe_kill_valid"))
        self.reads_available = hasattr(env.dut, "probe_read_valid")
        self.read_ports = len(env.dut.probe_read_valid.value) if self.reads_available else 0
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
            if self.reads_available:
                self.note_reads()

    def note_reads(self):
        dut = self.dut
        valid = int(dut.probe_read_valid.value)
        if not valid:
            return
        tags = int(dut.probe_read_tag.value)
        egs = int(dut.probe_read_eg.value)
        pregs = int(dut.probe_read_preg.value)
        cycle = self.env.cycle
        for port in range(self.read_ports):
            if valid >> port & 1:
                entry = self.env.core.tags.get(tags >> (6 * port) & 0x3F)
                # a read in the cycle an instruction is accepted cannot be that instruction's own
                if entry is not None and entry.accepted < cycle:
                    entry.reads.append((cycle, port, pregs >> (6 * port) & 0x3F, egs >> (2 * port) & 3))


EEW_OF_WIDTH = {0: 8, 5: 16, 6: 32, 7: 64}

OPCODE_LOAD = 0x07
OPCODE_STORE = 0x27
CAUSE_ILLEGAL = 2
CAUSE_RQ_SATURATION = 24
CAUSE_DOT_OVERFLOW = 25
VXSAT_CSRS = (0x009, 0x00F)
EG_BYTES = 32
LUMOP_WHOLE = 0b01000

FUNCT6_WHOLE_MOVE = 0x27
FUNCT6_WXUNARY = 0x10

BOUND_MEASURES = {
    "destination": "response_after_reference",
    "element trap": "response_after_element_trap",
    "source read": "response_after_source_read",
    "no source read": "response_after_acceptance_without_read",
    "scalar read": "response_after_scalar_source_read",
    "scalar capture": "response_after_scalar_source_write",
    "scalar without read": "response_after_acceptance_scalar_without_read",
    "no element": "response_after_acceptance_no_element",
    "illegal": "response_after_illegal",
    "vxsat": "response_after_vxsat_access",
    "acceptance": "response_after_acceptance",
}

# rows of the timing bounds table of the specification, the classes a late response is filed under
TABLE_ROWS = {
    "destination": "vector destination",
    "element trap": "element trap",
    "source read": "vector sources",
    "no source read": "vector sources",
    "scalar read": "vector sources",
    "scalar capture": "vector sources",
    "scalar without read": "vector sources",
    "acceptance": "csr or vset",
    "illegal": "illegal",
    "no element": "no element",
    "vxsat": "vxsat or vcsr",
}

# classes whose reference event is a register-file read, or is counted from one
READ_CLASSES = ("source read", "no source read", "scalar read", "scalar capture", "scalar without read", "vxsat")


def group_writes(entry, element, eew, registers, fields=1):
    """Cycles the write of the EG that holds element may have, the latest over the fields, or an
    empty list and the reason where no probe shows it.

    With one register per field every field holds the element in the same EG, so the write is picked by
    its EG number. A longer group is ordered by the first write of each register, which holds only when
    the writes are credited in EG order, so that order is checked first. The fields of a segment may be
    written field by field or register by register, and a unit may leave out registers before the old
    vstart or past the trap, so every placement the writes allow gives a candidate.
    """
    group_eg = element * eew // 8 // EG_BYTES
    register, eg = divmod(group_eg, 4)
    writes = sorted(entry.writes)
    written = list(dict.fromkeys(preg for _, _, preg in writes))
    if registers == 1:
        chosen = [cycle for cycle, written_eg, _ in writes if written_eg == eg]
        if register or len(chosen) < fields:
            return [], "EG holding the element not written"
        return [max(chosen)], None

    order = [(preg, written_eg) for _, written_eg, preg in writes]
    if order != [(written[position // 4], position % 4) for position in range(len(order))]:
        raise CheckFailure(
            f"instruction {entry.decoded.insn:#010x} (tag {entry.tag}) wrote {order} out of EG order, so the EG "
            f"of its first offending element cannot be picked"
        )
    total = registers * fields
    if len(written) == total:
        offsets = {0}
    elif fields == 1:
        old_start = entry.notes.get("vstart_before") or 0
        offsets = {0, old_start * eew // 8 // EG_BYTES // 4, total - len(written)}
    else:
        return [], "segment fields not all written"
    layouts = [lambda field: field * registers + register]
    if fields > 1:
        layouts.append(lambda field: register * fields + field)
    candidates = set()
    for layout in layouts:
        for offset in offsets:
            positions = [layout(field) - offset for field in range(fields)]
            if all(0 <= position < len(written) for position in positions):
                candidates.add(max(writes[4 * position + eg][0] for position in positions))
    if not candidates:
        return [], "EG holding the element not written"
    return sorted(candidates), None


def element_trap_event(entry):
    """The write of the EG that holds the first offending element of a load, dot product or requantize."""
    decoded, cause, notes = entry.decoded, entry.seen.cause, entry.notes
    vstart, sew, lmul8 = notes.get("vstart"), notes.get("sew"), notes.get("lmul8")
    if vstart is None or sew is None or lmul8 is None:
        return [], "trap element or vtype unknown"
    fields = 1
    if cause == CAUSE_DOT_OVERFLOW:
        eew, registers = 32, max(1, lmul8 // 8)
    elif cause == CAUSE_RQ_SATURATION:
        eew, registers = 8, max(1, lmul8 // 32)
    elif decoded.opcode == OPCODE_LOAD:
        mop = decoded.insn >> 26 & 3
        eew = sew if mop in (1, 3) else EEW_OF_WIDTH.get(decoded.funct3)
        if eew is None:
            return [], "element width unknown"
        if mop == 0 and decoded.rs2 == LUMOP_WHOLE:
            registers = (decoded.insn >> 29) + 1
        else:
            registers = max(1, eew * lmul8 // (sew * 8))
            fields = (decoded.insn >> 29) + 1
    else:
        return [], "trap of an unexpected kind"
    return group_writes(entry, vstart, eew, registers, fields)


def last_read(entry):
    """The last granted read with the instruction's tag, or its acceptance if it made none."""
    if entry.reads:
        return "source read", [max(read[0] for read in entry.reads)], None
    return "no source read", [entry.accepted], None


def scalar_result(decoded):
    """vmv.x.s, vcpop.m and vfirst.m, the instructions with vector sources and a scalar destination."""
    return decoded.opcode == 0x57 and decoded.funct3 == 2 and decoded.insn >> 26 == FUNCT6_WXUNARY and decoded.rs1 in (0, 0x10, 0x11)


def scalar_sources(entry):
    """(vector register, EGs) of every source a scalar result depends on: EG 0 of vs2 for vmv.x.s, and
    the EGs of vs2 and of a v0 mask that hold bits 0 to vl - 1 for vcpop.m and vfirst.m."""
    decoded = entry.decoded
    if decoded.rs1 == 0:
        return [(decoded.rs2, [0])]
    egs = list(range(((entry.notes.get("vl") or 1) - 1) // (EG_BYTES * 8) + 1))
    sources = [(decoded.rs2, egs)]
    if not decoded.insn >> 25 & 1:
        sources.append((0, egs))
    return sources


def register_holders(producer, pregs, position):
    """The physical registers that may hold register position of the group that producer wrote.

    The group is in register order when every register's EGs are credited in turn, and otherwise any of
    them may hold it. A segment load in register order may still have been written register by register
    rather than field by field, so both placements stay."""
    if len(pregs) == 1:
        return pregs
    order = [(preg, eg) for _, eg, preg in sorted(producer.writes)]
    if order != [(pregs[step // 4], step % 4) for step in range(len(order))]:
        return pregs
    decoded = producer.decoded
    fields = (decoded.insn >> 29) + 1
    whole = (decoded.insn >> 26 & 3) == 0 and decoded.rs2 == LUMOP_WHOLE
    if decoded.opcode == OPCODE_LOAD and fields > 1 and not whole and len(pregs) % fields == 0:
        field, register = divmod(position, len(pregs) // fields)
        return sorted({pregs[position], pregs[register * fields + field]})
    return [pregs[position]]


def register_writer(history, index, register):
    """The nearest instruction before history[index] whose written group covers register, with the
    physical registers that may hold it, or None where no instruction of the program wrote it.

    The group of an instruction runs from vd over as many registers as it wrote. An instruction that
    wrote nothing took no register, so an older one still holds the source."""
    for producer in reversed(history[:index]):
        if not producer.writes:
            continue
        pregs = list(dict.fromkeys(preg for _, _, preg in sorted(producer.writes)))
        position = register - producer.decoded.rd
        if 0 <= position < len(pregs):
            return producer, register_holders(producer, pregs, position)
    return None, []


def scalar_source_event(history, index):
    """Class and candidate cycles of the reference event of a scalar result: the last access of its source
    EGs, each either a granted read or the write of that EG by its producer where the result took it off
    the write bus. A source with no producer in the program, or written before the result was accepted
    and never read, counts from acceptance."""
    entry = history[index]
    last_read = max((read[0] for read in entry.reads), default=None)
    read_egs = {(preg, eg) for _, _, preg, eg in entry.reads}
    earliest = latest = last_read
    for register, egs in scalar_sources(entry):
        producer, pregs = register_writer(history, index, register)
        if producer is None:
            continue
        for eg in egs:
            options = []
            for preg in pregs:
                if (preg, eg) in read_egs:
                    options.append(last_read)
                    continue
                written = [cycle for cycle, written_eg, written_preg in producer.writes if (written_preg, written_eg) == (preg, eg)]
                if not written:
                    return "scalar capture", [], f"EG {eg} of v{register} not written by its producer"
                options.append(max(written[0], entry.accepted))
            earliest = min(options) if earliest is None else max(earliest, min(options))
            latest = max(options) if latest is None else max(latest, max(options))
    if latest is None or (last_read is None and latest == entry.accepted):
        return "scalar without read", [entry.accepted], None
    kind = "scalar read" if latest == last_read else "scalar capture"
    return kind, sorted({earliest, latest}), None


def updates_no_element(entry):
    """vl is 0 or vstart is at vl, for an instruction that follows vl."""
    decoded, notes = entry.decoded, entry.notes
    if notes.get("vl") is None or notes.get("vstart_before") is None:
        return False
    if decoded.is_memory and (decoded.insn >> 26 & 3) == 0 and decoded.rs2 == LUMOP_WHOLE:
        return False
    funct6 = decoded.insn >> 26
    if decoded.opcode == 0x57 and decoded.funct3 == 3 and funct6 == FUNCT6_WHOLE_MOVE:
        return False
    if decoded.opcode == 0x57 and decoded.funct3 == 2 and funct6 == FUNCT6_WXUNARY and decoded.rs1 == 0:
        return False
    return notes["vl"] == 0 or notes["vstart_before"] >= notes["vl"]


def late_record(entry, row, delay):
    """A late response as the case runner reads it, filed under its row of the timing bounds table."""
    where = "preamble" if entry.pc is None else f"pc {entry.pc:#x}"
    return {"class": row, "delay": delay, "instruction": f"{entry.decoded.insn:#010x}", "where": where, "rose": entry.rose}


def reference_event(history, index, older_access):
    """Class and candidate cycles of the event the response bound counts from, or a class, no cycle
    and the reason where no probe shows it. older_access is the last register-file write or read of
    every older instruction."""
    entry = history[index]
    decoded, seen = entry.decoded, entry.seen
    trap = seen is not None and seen.trap
    if trap and seen.cause == CAUSE_ILLEGAL:
        return "illegal", [entry.accepted], None
    if decoded.is_csr and (decoded.insn >> 20) in VXSAT_CSRS:
        return "vxsat", [max(entry.accepted, older_access or 0)], None
    if decoded.is_csr or (decoded.opcode == 0x57 and decoded.funct3 == 7):
        return "acceptance", [entry.accepted], None
    if not trap and updates_no_element(entry):
        return "no element", [entry.accepted], None
    if decoded.opcode == OPCODE_STORE:
        return last_read(entry)
    if scalar_result(decoded):
        return scalar_source_event(history, index)
    if trap:
        candidates, reason = element_trap_event(entry)
        # a load that wrote nothing before its fault is left with its source reads, as a store
        if not candidates and decoded.opcode == OPCODE_LOAD and not entry.writes:
            return last_read(entry)
        return "element trap", candidates, reason
    if entry.writes:
        return "destination", [max(write[0] for write in entry.writes)], None
    if decoded.is_memory:
        return last_read(entry)
    return "destination", [], "no EG written"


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
        self.bound_misses = os.environ.get("SCP_BOUND_MISSES")
        self.bound_unmeasured = os.environ.get("SCP_BOUND_UNMEASURED")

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
        self.probe = TimingProbe(self)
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
        self.check_response_bound(core)
        self.log.info(
            "program %s: exit %d, %d responses, %d traps, %d cycles, reads %d beats, writes %d beats",
            elf.path.name, iss.exit_code, len(core.responses), len(iss.traps), self.cycle, self.axi.read_beats, self.axi.write_beats,
        )
        return core

    def check_response_bound(self, core):
        """o_resp_valid rises within 12 cycles of the later of the reference event and the previous response.

        Where the probes leave several candidates for the reference event, the response must meet or
        miss the bound from all of them, and is left undecided otherwise."""
        if not self.probe.available:
            raise CheckFailure("response bound cannot be measured without the timing probes")
        previous = None
        older_access = None
        worst = {}
        failures = []
        late = {}
        records = []
        unmeasured = {}
        for index, entry in enumerate(core.history):
            if entry.responded is None:
                continue
            kind, candidates, reason = reference_event(core.history, index, older_access)
            accesses = [write[0] for write in entry.writes] + [read[0] for read in entry.reads]
            if accesses:
                older_access = max(accesses) if older_access is None else max(older_access, *accesses)
            if kind in READ_CLASSES and not self.probe.reads_available:
                candidates, reason = [], "register-file read probe absent"
            starts = [max(candidate, previous) if previous is not None else candidate for candidate in candidates]
            deltas = [entry.rose - start for start in starts]
            if deltas and min(deltas) <= 12 < max(deltas):
                reason = f"undecided between EG writes at {candidates}"
                deltas = []
            previous_taken, previous = previous, entry.responded
            if not deltas:
                entry.notes["bound_unmeasured"] = reason
                unmeasured.setdefault(reason, []).append(entry)
                continue
            delta = max(deltas)
            entry.notes["bound"] = (kind, max(starts), delta)
            worst[kind] = delta if kind not in worst else max(worst[kind], delta)
            if delta > 12:
                late.setdefault(kind, []).append(delta)
                where = "preamble" if entry.pc is None else f"pc {entry.pc:#x}"
                row = "store element trap" if entry.decoded.opcode == OPCODE_STORE and entry.seen is not None and entry.seen.trap else TABLE_ROWS[kind]
                records.append(late_record(entry, row, delta))
                failures.append(
                    f"{entry.decoded.insn:#010x} at {where} (tag {entry.tag}, {entry.seen}) rose at cycle {entry.rose}, "
                    f"{delta} cycles after cycle {max(starts)} ({kind} at {max(candidates)}, previous taken at {previous_taken})"
                )
        for kind, delta in worst.items():
            self.measure(BOUND_MEASURES[kind], delta)
        if unmeasured:
            listing = "; ".join(
                f"{len(entries)} for {reason} ({', '.join(sorted({f'{entry.decoded.insn:#010x}' for entry in entries})[:4])})"
                for reason, entries in unmeasured.items()
            )
            message = f"response bound not measured for {sum(map(len, unmeasured.values()))} responses: {listing}"
            self.log.warning("%s", message)
            # the netlist runner prints these in its closing lines
            if self.bound_unmeasured:
                with open(self.bound_unmeasured, "a") as notes:
                    notes.write(message + "\n")
        if not failures:
            return
        classes = ", ".join(f"{len(deltas)} {kind} up to {max(deltas)}" for kind, deltas in late.items())
        self.file_misses(f"{len(failures)} responses miss the bound of 12 ({classes}): " + "; ".join(failures[:6]), records)

    def file_misses(self, message, records):
        """Hand late responses to the case runner, or fail at once without its file."""
        if not self.bound_misses:
            raise CheckFailure(message)
        # the case runner fails the case on this file after the test ends, so the checks of the test
        # behind the program still run
        self.log.error("response bound: %s", message)
        with open(self.bound_misses, "a") as misses:
            for record in records:
                misses.write(json.dumps(record) + "\n")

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
            if trap.tag is None:
                # a trap answered from decode sends no kill, because nothing younger was handed on
                if entry.writes:
                    raise CheckFailure(f"discarded instruction {entry.decoded.insn:#010x} wrote behind the illegal {trap.decoded.insn:#010x}: {entry.writes}")
                continue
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
