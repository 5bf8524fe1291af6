import random
from dataclasses import dataclass, field as dataclass_field

import cocotb
from cocotb.triggers import RisingEdge

from scalar_iss import MASK32, ExitProgram, Rv32Iss, VectorInsn, goes_to_unit

SCALAR_BURST = 64
TAGS = 64

OPCODE_OPV = 0x57
OPCODE_LOAD = 0x07
OPCODE_STORE = 0x27
FUNCT3_OPMVV = 2
FUNCT3_OPIVI = 3
FUNCT3_CONFIG = 7
FUNCT6_WHOLE_MOVE = 0x27
FUNCT6_WXUNARY = 0x10
LUMOP_WHOLE = 0b01000
LUMOP_MASK = 0b01011
LUMOP_FAULT_FIRST = 0b10000
EEW_OF_WIDTH = {0: 8, 5: 16, 6: 32, 7: 64}
VLEN = 1024
CAUSE_ILLEGAL = 2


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


def architectural(model):
    """The object that holds vtype, vl and vstart, in the model or in a wrapper around it."""
    for candidate in (model, getattr(model, "model", None), getattr(model, "state", None)):
        if candidate is not None and all(hasattr(candidate, name) for name in ("vtype", "vl", "vstart")):
            return candidate
    raise CheckFailure(f"{type(model).__name__} shows no vtype, vl and vstart")


def fault_only_first(decoded):
    insn = decoded.insn
    return decoded.opcode == OPCODE_LOAD and (insn >> 26) & 3 == 0 and decoded.rs2 == LUMOP_FAULT_FIRST


@dataclass
class WindowEntry:
    """A window entry seen on the rename port and not yet matched to an instruction."""

    tag: int
    accepted: int
    writes: list = dataclass_field(default_factory=list)
    reads: list = dataclass_field(default_factory=list)


class DecodeRule:
    """Which instructions decode answers without a window entry, in program order.

    It keeps its own vtype, vl and vstart. Legality and the effect of vset{i}vl{i} and CSR writes come
    from a second instance of the reference model with an empty memory, loaded with that state before
    each instruction, so nothing is shared with the model that checks the responses. An illegal
    instruction is answered from decode as well, and a trap sets the rule from the model again.
    """

    def __init__(self):
        from scpmodel import VectorModel

        self.scratch = VectorModel()
        self.vtype, self.vl, self.vstart = 0, 0, 0
        self.waiting = None

    def follow(self, model):
        state = architectural(model)
        self.vtype, self.vl, self.vstart = int(state.vtype), int(state.vl), int(state.vstart)
        self.waiting = None

    def answered_at_decode(self, entry):
        decoded = entry.decoded
        scratch = self.scratch
        scratch.reset()
        scratch.vtype, scratch.vl, scratch.vstart = self.vtype, self.vl, self.vstart
        vl, vstart = self.vl, self.vstart
        sew = 8 if scratch.vill else scratch.sew
        response = normalize(scratch.step(decoded.insn, entry.opa, entry.opb))

        if response.trap and response.cause == CAUSE_ILLEGAL:
            return True
        if decoded.is_csr or (decoded.opcode == OPCODE_OPV and decoded.funct3 == FUNCT3_CONFIG):
            self.vtype, self.vl, self.vstart = scratch.vtype, scratch.vl, scratch.vstart
            return True

        # every other instruction leaves vstart at 0, since a trap sets the rule from the model again
        self.vstart = 0
        at_decode = self._updates_nothing(decoded, vl, vstart, sew)
        if not at_decode and fault_only_first(decoded):
            self.waiting = entry
        return at_decode

    @staticmethod
    def _updates_nothing(decoded, vl, vstart, sew):
        insn, opcode, funct3 = decoded.insn, decoded.opcode, decoded.funct3
        funct6 = insn >> 26

        # vmv.x.s returns element 0 whatever vl and vstart are
        if opcode == OPCODE_OPV and funct3 == FUNCT3_OPMVV and funct6 == FUNCT6_WXUNARY and decoded.rs1 == 0:
            return False

        # whole-register forms ignore vl and count their own elements
        registers = (insn >> 29) + 1
        if decoded.is_memory and funct6 & 3 == 0 and decoded.rs2 == LUMOP_WHOLE:
            if opcode == OPCODE_STORE:
                return vstart >= registers * VLEN // 8
            return vstart >= registers * VLEN // EEW_OF_WIDTH.get(funct3, 8)
        if decoded.is_memory and funct6 & 3 == 0 and decoded.rs2 == LUMOP_MASK:
            elements = (vl + 7) // 8
            return elements == 0 or vstart >= elements
        if opcode == OPCODE_OPV and funct3 == FUNCT3_OPIVI and funct6 == FUNCT6_WHOLE_MOVE:
            return vstart >= (decoded.rs1 + 1) * VLEN // sew

        return vl == 0 or vstart >= vl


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
        # Window tags number the instructions that decode does not answer, in program order. With the
        # decode probe each instruction takes its tag when it is decoded, and the decode rule is checked
        # against it. With only the rename probe of the netlist, each window entry takes the tag that the
        # sequencer gave it and goes to the next instruction that the decode rule puts in the window.
        self.decode_probe = hasattr(self.dut, "probe_dec_valid")
        self.rename_probe = hasattr(self.dut, "probe_ren_valid")
        self.rule = DecodeRule() if self.rename_probe else None
        if self.rule:
            self.rule.follow(model)
        self.entered = []
        self.unmatched = []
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
        if self.rename_probe:
            self.unmatched.append(entry)
        if self.decode_probe:
            self.undecoded.append(entry)
        elif not self.rename_probe:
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
        entry.notes["decoded"] = cycle
        entry.notes["decoded_local"] = bool(int(self.dut.probe_dec_local.value))
        if not entry.notes["decoded_local"]:
            self._give_tag(entry)

    def _rename(self, cycle):
        if int(self.dut.probe_ren_valid.value):
            window = WindowEntry(tag=int(self.dut.probe_ren_tag.value), accepted=cycle)
            if not self.decode_probe:
                self.tags[window.tag] = window
            self.entered.append(window)
        self._match()

    def _match(self):
        while self.unmatched:
            entry = self.unmatched[0]
            if self.decode_probe and "decoded_local" not in entry.notes:
                return
            if "at_decode" not in entry.notes:
                # a fault-only-first load sets vl only at its response
                if self.rule.waiting is not None:
                    return
                entry.notes["at_decode"] = self.rule.answered_at_decode(entry)
            where = "preamble" if entry.pc is None else f"pc {entry.pc:#x}"
            if self.decode_probe and entry.notes["at_decode"] != entry.notes["decoded_local"]:
                raise CheckFailure(
                    f"{where} insn {entry.decoded.insn:#010x}: the decode rule says "
                    f"{'answered at decode' if entry.notes['at_decode'] else 'window entry'}, the decode probe the opposite"
                )
            if not entry.notes["at_decode"]:
                if not self.entered:
                    return
                window = self.entered.pop(0)
                if self.decode_probe:
                    if window.tag != entry.tag:
                        raise CheckFailure(
                            f"{where} insn {entry.decoded.insn:#010x} took tag {entry.tag} at decode and window tag "
                            f"{window.tag} at cycle {window.accepted}"
                        )
                else:
                    entry.tag = window.tag
                    entry.writes[:0] = window.writes
                    entry.reads[:0] = window.reads
                    self.tags[window.tag] = entry
            self.unmatched.pop(0)

    def _respond(self, cycle, seen):
        if not self.pending:
            raise CheckFailure(f"cycle {cycle}: response {seen} with no instruction outstanding")
        entry = self.pending.pop(0)
        if self.rename_probe:
            self._match()
            if entry in self.unmatched:
                raise CheckFailure(
                    f"cycle {cycle}: insn {entry.decoded.insn:#010x} was answered, but the decode rule put it in the "
                    f"window and no window entry was left for it"
                )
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
            if self.rename_probe and self.rule.waiting is entry:
                self.rule.follow(self.model)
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
        if self.rename_probe:
            self.unmatched.clear()
            self.entered.clear()
            self.rule.follow(self.model)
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
            if self.rename_probe:
                self._rename(cycle)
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
        if self.entered:
            raise CheckFailure(f"window entries with tags {[window.tag for window in self.entered]} matched no instruction")
        return self.iss

    def stop(self):
        self.stopped = True
