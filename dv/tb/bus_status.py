from axi_memory import BusError
from core import CheckFailure
from env import make_model

from scpmodel.model import Response

CSR_SCPBUSERR = 0x801
CSR_SCPBUSADDR = 0x802
OPCODE_SYSTEM = 0x73
ERR = 1

# The interface specification bounds neither the cycles from an error's handshake to its capture nor
# the cycle in which a CSR access reads the status, so an error handshaken less than this many cycles
# before an access is accepted may land on either side of it. check_irq() holds the unit to the bound.
SETTLE = 8


def status_access(insn):
    number = insn >> 20
    funct3 = (insn >> 12) & 7
    return insn & 0x7F == OPCODE_SYSTEM and funct3 not in (0, 4) and number in (CSR_SCPBUSERR, CSR_SCPBUSADDR)


def clears_status(insn):
    funct3 = (insn >> 12) & 7
    source = (insn >> 15) & 31
    return insn >> 20 == CSR_SCPBUSERR and (funct3 in (1, 5) or source != 0)


def capture(state, error):
    if state[0] & ERR:
        return state
    return (ERR | int(error.write) << 1 | (error.resp & 3) << 2, error.address)


class BusStatusModel:
    """The reference model with its bus-error status kept as the set of values the specification allows.

    Errors arrive at their handshakes. Each status access takes the errors handshaken at least SETTLE
    cycles before its acceptance as certain, and those handshaken from then until its response rose as
    landing on either side of it, in handshake order. Where the allowed values differ and
    o_irq_buserr shows no change around the access, the level of ERR it shows picks among them, and
    otherwise the response must be one of them and narrows the set.
    """

    def __init__(self, env):
        self.model = make_model(env.model_memory)
        self.env = env
        self.events = []
        self.branches = {(0, 0, 0)}
        self.start = env.cycle
        self.clears = []
        self.open = None
        self.exact = 0
        self.picked = 0
        self.narrowed = 0

    def __getattr__(self, name):
        return getattr(self.model, name)

    def bus_error(self, write, resp, address):
        self.events.append(BusError(self.env.cycle, write, resp, address))

    def irq_level(self, cycle):
        level = 0
        for changed, value in self.env.axi.irq_changes:
            if changed > cycle:
                break
            level = value
        return level

    def irq_steady(self, first, last):
        """The level of o_irq_buserr if it holds from first through last, else None."""
        level = self.irq_level(first)
        changes = [value for changed, value in self.env.axi.irq_changes[1:] if first < changed <= last]
        return None if changes else level

    def step(self, insn, opa=0, opb=0):
        if not status_access(insn):
            return self.model.step(insn, opa, opb)
        core = self.env.core
        entry = core.history[len(core.responses)]
        if entry.decoded.insn != insn:
            raise CheckFailure(f"status access {insn:#010x} stepped for {entry.decoded.insn:#010x}")
        first, last = entry.accepted - SETTLE, entry.rose
        if clears_status(insn):
            self.clears.append((entry.accepted, entry.rose))

        outcomes = []
        for error_bits, address, index in self.branches:
            state = (error_bits, address)
            while index < len(self.events) and self.events[index].cycle < first:
                state = capture(state, self.events[index])
                index += 1
            end = index
            while end < len(self.events) and self.events[end].cycle < last:
                end += 1
            partial = state
            for split in range(index, end + 1):
                if split > index:
                    partial = capture(partial, self.events[split - 1])
                self.model.scpbuserr, self.model.scpbusaddr = partial
                response = self.model.step(insn, opa, opb)
                after = (self.model.scpbuserr, self.model.scpbusaddr)
                branch = (*state, index) if after == partial else (*after, split)
                outcomes.append((response, partial[0] & ERR, branch))

        # ERR read in the access is the level o_irq_buserr holds around it
        level = self.irq_steady(entry.accepted - 2, entry.rose + 1)
        if level is not None and len({response for response, _, _ in outcomes}) > 1:
            matching = [outcome for outcome in outcomes if outcome[1] == level]
            if not matching:
                raise CheckFailure(
                    f"status access {insn:#010x} accepted at cycle {entry.accepted}: o_irq_buserr held {level}, "
                    f"but every allowed status has ERR {1 - level}"
                )
            outcomes = matching
            self.picked += 1

        responses = {response for response, _, _ in outcomes}
        if len(responses) == 1:
            self.exact += 1
            self.branches = {branch for _, _, branch in outcomes}
            return responses.pop()
        kinds = {(response.trap, response.cause) for response in responses}
        if len(kinds) > 1:
            raise CheckFailure(f"status access {insn:#010x}: allowed responses differ in more than data: {responses}")
        self.open = (entry, outcomes)
        trap, cause = kinds.pop()
        return Response(trap, cause, 0, False)

    def on_response(self, cycle, entry, seen):
        if self.open is None or self.open[0] is not entry:
            return
        outcomes = self.open[1]
        self.open = None
        allowed = sorted({response.data for response, _, _ in outcomes})
        kept = {branch for response, _, branch in outcomes if response.data == seen.data}
        if not kept:
            raise CheckFailure(
                f"cycle {cycle}: status access {entry.decoded.insn:#010x} accepted at cycle {entry.accepted} read "
                f"{seen.data:#x}, allowed {', '.join(hex(value) for value in allowed)}"
            )
        self.narrowed += 1
        self.branches = kept

    def check_irq(self):
        """o_irq_buserr rises within SETTLE cycles of an error handshaken while it is low, and falls
        only while a write of scpbuserr is between its acceptance and its response."""
        end = self.env.cycle
        changes = [(cycle, level) for cycle, level in self.env.axi.irq_changes[1:] if self.start < cycle <= end]
        for position, error in enumerate(self.events):
            if self.irq_level(error.cycle):
                continue
            rises = [cycle for cycle, level in changes if level and error.cycle < cycle]
            if not rises or rises[0] > error.cycle + SETTLE:
                kind = "B" if error.write else "R"
                raise CheckFailure(
                    f"{kind} error at {error.address:#x} handshaken at cycle {error.cycle} with o_irq_buserr low: "
                    f"no rise within {SETTLE} cycles"
                )
            # the rise is timed from the first error since o_irq_buserr last changed
            settled = max([cycle for cycle, _ in changes if cycle <= error.cycle], default=self.start)
            if not any(settled <= other.cycle for other in self.events[:position]):
                self.env.measure("bus_error_irq_rise", rises[0] - error.cycle)
        for cycle, level in changes:
            if not level and not any(accepted <= cycle <= rose + 2 for accepted, rose in self.clears):
                raise CheckFailure(f"o_irq_buserr fell at cycle {cycle} with no write of scpbuserr in flight")
        self.env.log.info(
            "bus status: %d errors, %d accesses exact, %d of them by the o_irq_buserr level, %d checked against "
            "a set of allowed values", len(self.events), self.exact, self.picked, self.narrowed,
        )


def use_status_model(env):
    """Give every later program of env the status-tracking model."""

    def new_model():
        env.model = BusStatusModel(env)
        return env.model

    env.new_model = new_model
    env.response_hooks.append(lambda cycle, entry, seen: env.model.on_response(cycle, entry, seen))
