import random
from dataclasses import dataclass, field as dataclass_field

import cocotb
from cocotb.triggers import RisingEdge

from scalar_iss import MASK32, ExitProgram, Rv32Iss, VectorInsn, goes_to_unit
from scpmodel.isa import CAUSE_ILLEGAL

SCALAR_BURST = 64
TAGS = 64


@dataclass(frozen=True)
class Response:
    trap: bool
    cause: int
    data: int
    known: bool = True

    def matches(self, seen):
        if self.trap != seen.trap or self.cause != seen.cause:
            return False
        return not self.known or self.data == seen.data

    def __str__(self):
        if self.trap:
            return f"trap cause {self.cause} tval {self.data:#010x}"
        return f"clear data {self.data:#010x}"


def normalize(result):
    """Accept the model's response as an object with fields, a dict or a tuple."""
    if isinstance(result, Response):
        return result
    if hasattr(result, "trap"):
        trap, cause, data = result.trap, result.cause, result.data
        known = getattr(result, "known", True)
    elif isinstance(result, dict):
        trap, cause, data, known = result["trap"], result.get("cause", 0), result.get("data", 0), result.get("known", True)
    else:
        trap, cause, data = result[:3]
        known = True
    return Response(bool(trap), int(cause), int(data) & MASK32, bool(known))


@dataclass
class InFlight:
    pc: int
    decoded: VectorInsn
    opa: int
    opb: int
    sent: int = 0
    accepted: int = 0
    responded: int = None
    rose: int = None
    tag: int = None
    expected: Response = None
    seen: Response = None
    writes: list = dataclass_field(default_factory=list)
    reads: list = dataclass_field(default_factory=list)
    notes: dict = dataclass_field(default_factory=dict)


def model_vstart(model):
    for name in ("vstart",):
        value = getattr(model, name, None)
        if value is None and hasattr(model, "state"):
            value = getattr(model.state, name, None)
        if value is not None:
            return int(value)
    return None


def csr_write(number, rs1=1):
    """csrrw x0, number, x1 with the value carried in opa."""
    return (number << 20) | (rs1 << 15) | (1 << 12) | 0x73


class CheckFailure(AssertionError):
    pass


class ReferenceRun:
    """Run a program with the model answering every unit instruction directly."""

    def __init__(self, elf, model, memory, preamble=(), limit=200000):
        self.iss = Rv32Iss(memory, elf.entry)
        self.model = model
        self.preamble = list(preamble)
        self.limit = limit
        self.responses = []

    def run(self):
        for insn, opa, opb in self.preamble:
            response = normalize(self.model.step(insn, opa, opb))
            if response.trap:
                raise CheckFailure(f"preamble {insn:#010x} trapped: {response}")
        iss = self.iss
        try:
            for _ in range(self.limit):
                insn = iss.fetch()
                if not goes_to_unit(insn):
                    iss.execute(insn)
                    continue
                decoded = VectorInsn(insn)
                opa, opb = decoded.operands(iss.x)
                response = normalize(self.model.step(insn, opa, opb))
                self.responses.append((iss.pc, insn, response))
                if response.trap:
                    iss.take_trap(response.cause, response.data, iss.pc)
                else:
                    if decoded.writes_rd:
                        iss.set_x(decoded.rd, response.data)
                    iss.pc += 4
            raise CheckFailure(f"program did not exit within {self.limit} instructions")
        except ExitProgram:
            return iss


class ScalarCore:
    """Scalar instructions take no time, and unit instructions go out one per cycle."""

    def __init__(self, env, elf, model, memory, preamble=(), resp_ready_pause=0.0, seed=0):
        self.env = env
        self.dut = env.dut
        self.iss = Rv32Iss(memory, elf.entry)
        self.model = model
        self.preamble = list(preamble)
        self.pending = []
        self.offer = None
        self.withdraw = False
        self.done = False
        self.random = random.Random(seed)
        self.resp_ready_pause = resp_ready_pause
        # (chance per cycle, longest hold) of holding i_resp_ready low for a stretch of cycles
        self.resp_ready_hold = getattr(env, "resp_ready_hold", None)
        self.hold_left = 0
        self.responses = []
        self.trap_cycles = []
        self.handler_wait = None
        self.stopped = False
        self.next_tag = 0
        self.tags = {}
        # Window tags are given in decode order to instructions that are not answered from decode, so
        # where the decode probe exists each instruction takes its tag when it is decoded.
        self.decode_probe = hasattr(self.dut, "probe_dec_valid")
        self.undecoded = []
        self.history = []
        self.discarded = []
        self.early_offer = False
        self.response_rise = None

    def _drive_offer(self):
        dut = self.dut
        if self.offer is None:
            dut.issue_valid.value = 0
            return
        dut.issue_valid.value = 1
        dut.issue_insn.value = self.offer.decoded.insn
        dut.issue_opa.value = self.offer.opa
        dut.issue_opb.value = self.offer.opb

    def _pending_rd(self):
        return {entry.decoded.rd for entry in self.pending if entry.decoded.writes_rd}

    def _next_offer(self, cycle, idle):
        if self.preamble:
            insn, opa, opb = self.preamble[0]
            return InFlight(pc=None, decoded=VectorInsn(insn), opa=opa & MASK32, opb=opb & MASK32, sent=cycle)
        iss = self.iss
        for _ in range(SCALAR_BURST):
            insn = iss.fetch()
            if goes_to_unit(insn):
                decoded = VectorInsn(insn)
                if decoded.uses & self._pending_rd():
                    return None
                opa, opb = decoded.operands(iss.x)
                return InFlight(pc=iss.pc, decoded=decoded, opa=opa, opb=opb, sent=cycle)
            if self.pending:
                return None
            if iss.is_memory_access(insn) and not idle:
                return None
            try:
                iss.execute(insn)
            except ExitProgram:
                self.done = True
                return None
        return None

    def _accept(self, cycle):
        entry = self.offer
        entry.accepted = cycle
        if self.decode_probe:
            self.undecoded.append(entry)
        else:
            self._give_tag(entry)
        self.history.append(entry)
        self.pending.append(entry)
        self.offer = None
        if entry.pc is None:
            self.preamble.pop(0)
        else:
            self.iss.pc += 4
        if self.handler_wait is not None:
            trap_cycle = self.handler_wait
            # the bound holds only when the handler offers its first instruction two cycles after the trap
            if entry.sent == trap_cycle + 1:
                self.env.measure("handler_accept", cycle - trap_cycle, bound=8, note=f"{entry.decoded.insn:#010x}")
            self.handler_wait = None

    def _give_tag(self, entry):
        entry.tag = self.next_tag
        self.next_tag = (self.next_tag + 1) % TAGS
        self.tags[entry.tag] = entry

    def _decode(self, cycle):
        if not int(self.dut.probe_dec_valid.value):
            return
        if not self.undecoded:
            raise CheckFailure(f"cycle {cycle}: an instruction was decoded with none accepted and undecoded")
        entry = self.undecoded.pop(0)
        if not int(self.dut.probe_dec_local.value):
            self._give_tag(entry)

    def _respond(self, cycle, seen):
        if not self.pending:
            raise CheckFailure(f"cycle {cycle}: response {seen} with no instruction outstanding")
        entry = self.pending.pop(0)
        entry.notes["vstart_before"] = model_vstart(self.model)
        entry.notes["vl"] = getattr(self.model, "vl", None)
        expected = normalize(self.model.step(entry.decoded.insn, entry.opa, entry.opb))
        entry.expected = expected
        entry.seen = seen
        if expected.trap:
            entry.notes["vstart"] = model_vstart(self.model)
            entry.notes["sew"] = getattr(self.model, "sew", None)
            entry.notes["lmul8"] = getattr(self.model, "lmul8", None)
        entry.responded = cycle
        where = "preamble" if entry.pc is None else f"pc {entry.pc:#x}"
        self.responses.append((cycle, entry, seen))
        self.env.log.debug("cycle %d: %s insn %#010x -> %s", cycle, where, entry.decoded.insn, seen)
        if not expected.matches(seen):
            raise CheckFailure(
                f"cycle {cycle}: {where} insn {entry.decoded.insn:#010x} opa {entry.opa:#x} opb {entry.opb:#x}: "
                f"expected {expected}, seen {seen}"
            )
        self.env.on_response(cycle, entry, seen)
        if not seen.trap:
            if entry.decoded.writes_rd:
                self.iss.set_x(entry.decoded.rd, seen.data)
            return
        if entry.pc is None:
            raise CheckFailure(f"preamble instruction {entry.decoded.insn:#010x} trapped: {seen}")
        discarded = len(self.pending) + (self.offer is not None)
        if entry.tag is None:
            # an illegal instruction is answered from decode, and nothing younger may reach the window
            if seen.cause != CAUSE_ILLEGAL:
                raise CheckFailure(f"cycle {cycle}: cause {seen.cause} of {entry.decoded.insn:#010x}, which was answered from decode")
            tagged = [younger for younger in self.pending if younger.tag is not None]
            if tagged:
                raise CheckFailure(f"cycle {cycle}: {tagged[0].decoded.insn:#010x} entered the window behind the illegal {entry.decoded.insn:#010x}")
        else:
            self.next_tag = (entry.tag + 1) % TAGS
        for younger in self.pending:
            self.history.remove(younger)
            self.discarded.append(younger)
            younger.notes["killed_by"] = entry
        self.pending.clear()
        self.undecoded.clear()
        self.offer = None
        self.withdraw = True
        self.trap_cycles.append(cycle)
        self.env.log.info("cycle %d: trap at pc %#x %s, %d younger discarded", cycle, entry.pc, seen, discarded)
        self.iss.take_trap(seen.cause, seen.data, entry.pc)
        self.handler_wait = cycle

    async def run(self, max_cycles):
        dut = self.dut
        resp_ready = 0
        dut.resp_ready.value = 0
        if self.early_offer:
            # offer the first instruction in the first cycle after reset
            self.offer = self._next_offer(self.env.cycle, 0)
            self._drive_offer()
        else:
            dut.issue_valid.value = 0
        while not self.done:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            if self.stopped:
                dut.issue_valid.value = 0
                return
            if not dut.rst_n.value:
                continue
            issue_ready = int(dut.issue_ready.value)
            resp_valid = int(dut.resp_valid.value)
            if int(dut.idle.value) and self.pending:
                raise CheckFailure(f"cycle {cycle}: o_idle high with {len(self.pending)} instructions awaiting a response")
            if self.decode_probe:
                self._decode(cycle)
            if self.offer is not None and issue_ready:
                self._accept(cycle)
            if resp_valid and self.response_rise is None:
                self.response_rise = cycle
            if resp_valid and resp_ready:
                if self.pending:
                    self.pending[0].rose = self.response_rise
                self.response_rise = None
                seen = Response(bool(dut.resp_trap.value), int(dut.resp_cause.value), int(dut.resp_data.value))
                self._respond(cycle, seen)

            if self.withdraw:
                self.withdraw = False
            elif self.offer is None:
                self.offer = self._next_offer(cycle, int(dut.idle.value))
            self._drive_offer()

            if self.hold_left:
                self.hold_left -= 1
                resp_ready = 0
            else:
                resp_ready = int(self.random.random() >= self.resp_ready_pause)
                if self.resp_ready_hold and self.random.random() < self.resp_ready_hold[0]:
                    self.hold_left = self.random.randint(1, self.resp_ready_hold[1])
                    resp_ready = 0
            dut.resp_ready.value = resp_ready

            if cycle > max_cycles:
                raise CheckFailure(f"program still running after {max_cycles} cycles at pc {self.iss.pc:#x}")
        dut.issue_valid.value = 0
        dut.resp_ready.value = 1
        return self.iss

    def stop(self):
        self.stopped = True
