import json
import os

from cocotb.triggers import RisingEdge

MAX_READS = 16
MAX_WRITES = 8
MAX_BEATS = 8
BURST_INCR = 1


class Violation(AssertionError):
    pass


class RateMiss(AssertionError):
    pass


class Rates:
    """Rate and chaining figures of a test against their targets.

    check() goes last in the test, once every data check has passed. It writes every figure to the file
    that SCP_RATE_FIGURES names, one JSON object a line, and raises RateMiss on the figures that miss,
    so the case runner can hold a listed case to the figures of its known issue."""

    def __init__(self, env):
        self.env = env
        self.figures = []

    def add(self, name, value, target, most=False, digits=3, note=""):
        """A figure that must reach target, or with most stay at or below it."""
        missed = value > target if most else value < target
        self.figures.append({"figure": name, "value": round(value, digits), "target": target, "most": most, "missed": missed, "note": note})
        return missed

    def check(self):
        self.env.check()
        path = os.environ.get("SCP_RATE_FIGURES")
        if path:
            with open(path, "a") as file:
                for figure in self.figures:
                    file.write(json.dumps(figure) + "\n")
        misses = [figure for figure in self.figures if figure["missed"]]
        if misses:
            raise RateMiss("; ".join(f"{figure['figure']} {figure['value']} against {figure['target']}{figure['note']}" for figure in misses))


def _sample(dut, names):
    return tuple(int(getattr(dut, name).value) for name in names)


class Channel:
    """Valid must stay high and the payload must hold until ready."""

    def __init__(self, dut, name, valid, ready, payload):
        self.dut = dut
        self.name = name
        self.valid = valid
        self.ready = ready
        self.payload = payload
        self.held = None

    def step(self, cycle):
        dut = self.dut
        valid = int(getattr(dut, self.valid).value)
        ready = int(getattr(dut, self.ready).value)
        payload = _sample(dut, self.payload) if valid else None
        if self.held is not None:
            if not valid:
                raise Violation(f"cycle {cycle}: {self.name} valid dropped before ready")
            if payload != self.held:
                raise Violation(f"cycle {cycle}: {self.name} payload changed while waiting for ready")
        self.held = payload if valid and not ready else None
        return valid and ready, payload

    def clear(self):
        self.held = None


class PortChecker:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut
        self.ar = Channel(dut, "AR", "axi_arvalid", "axi_arready", ["axi_arid", "axi_araddr", "axi_arlen", "axi_arsize", "axi_arburst"])
        self.aw = Channel(dut, "AW", "axi_awvalid", "axi_awready", ["axi_awid", "axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst"])
        self.w = Channel(dut, "W", "axi_wvalid", "axi_wready", ["axi_wdata", "axi_wstrb", "axi_wlast"])
        self.response = Channel(dut, "response", "resp_valid", "resp_ready", ["resp_trap", "resp_cause", "resp_data"])
        self.issue = Channel(dut, "issue", "issue_valid", "issue_ready", ["issue_insn", "issue_opa", "issue_opb"])
        self.reads_outstanding = 0
        self.read_ids = set()
        self.writes_outstanding = 0
        self.write_bursts = []
        self.write_beats = 0
        self.early_w_bursts = []
        self.reset_cycles = 0
        self.trap_cycle = None
        self.max_reads = 0
        self.max_writes = 0
        self.violations = []

    def _fail(self, message):
        self.violations.append(message)
        raise Violation(message)

    def _burst(self, cycle, name, payload):
        ident, address, length, size, burst = payload
        if burst != BURST_INCR:
            self._fail(f"cycle {cycle}: {name} burst type {burst}, expected INCR")
        if length + 1 > MAX_BEATS:
            self._fail(f"cycle {cycle}: {name} length {length + 1} beats exceeds {MAX_BEATS}")
        if size > 5:
            self._fail(f"cycle {cycle}: {name} size {size} wider than the bus")
        step = 1 << size
        last = (address & ~(step - 1)) + (length + 1) * step - 1
        if address >> 12 != last >> 12:
            self._fail(f"cycle {cycle}: {name} burst {address:#x}..{last:#x} crosses a 4 KB boundary")

    def _in_reset(self, cycle):
        dut = self.dut
        self.reset_cycles += 1
        for channel in (self.ar, self.aw, self.w, self.response, self.issue):
            channel.clear()
        self.reads_outstanding = 0
        self.read_ids = set()
        self.writes_outstanding = 0
        self.write_bursts.clear()
        self.write_beats = 0
        self.early_w_bursts.clear()
        self.trap_cycle = None
        # outputs are gated by reset itself, and idle and the interrupt settle after the first edge
        for name in ("axi_arvalid", "axi_awvalid", "axi_wvalid", "axi_rready", "axi_bready", "issue_ready", "resp_valid"):
            if int(getattr(dut, name).value):
                self._fail(f"cycle {cycle}: {name} high during reset")
        if self.reset_cycles >= 2 and (not int(dut.idle.value) or int(dut.irq_buserr.value)):
            self._fail(f"cycle {cycle}: o_idle low or o_irq_buserr high after a reset edge")

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            # values sampled at time zero precede the first evaluation of the design
            if cycle == 0:
                continue
            if not int(dut.rst_n.value):
                self._in_reset(cycle)
                continue
            self.reset_cycles = 0
            self.step(cycle)

    def step(self, cycle):
        dut = self.dut
        if not int(dut.axi_rready.value) or not int(dut.axi_bready.value):
            self._fail(f"cycle {cycle}: RREADY or BREADY low outside reset")
        if int(dut.idle.value):
            busy = [name for name in ("axi_arvalid", "axi_awvalid", "axi_wvalid", "resp_valid") if int(getattr(dut, name).value)]
            if busy or self.reads_outstanding or self.writes_outstanding:
                self._fail(
                    f"cycle {cycle}: o_idle high with {', '.join(busy) or 'no valid'} and "
                    f"{self.reads_outstanding} reads, {self.writes_outstanding} writes outstanding"
                )
        # a last beat retires its ID before an address of the same cycle is counted
        if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rlast.value):
            self.read_ids.discard(int(dut.axi_rid.value))
            self.reads_outstanding -= 1
            if self.reads_outstanding < 0:
                self._fail(f"cycle {cycle}: R last beat with no read outstanding")
        fired, payload = self.ar.step(cycle)
        if fired:
            self._burst(cycle, "AR", payload)
            if payload[0] in self.read_ids:
                self._fail(f"cycle {cycle}: ARID {payload[0]} reused while a read with it is outstanding")
            self.read_ids.add(payload[0])
            self.reads_outstanding += 1
            self.max_reads = max(self.max_reads, self.reads_outstanding)
            if self.reads_outstanding > MAX_READS:
                self._fail(f"cycle {cycle}: {self.reads_outstanding} reads outstanding")

        fired, payload = self.aw.step(cycle)
        if fired:
            self._burst(cycle, "AW", payload)
            if payload[0] != 0:
                self._fail(f"cycle {cycle}: AWID {payload[0]}, writes must use ID 0")
            # a burst whose W beats all went ahead of its AW is matched here
            if self.early_w_bursts:
                beats = self.early_w_bursts.pop(0)
                if beats != payload[2] + 1:
                    self._fail(f"cycle {cycle}: AW of {payload[2] + 1} beats after a W burst of {beats} beats")
            else:
                self.write_bursts.append(payload[2] + 1)
            self.writes_outstanding += 1
            self.max_writes = max(self.max_writes, self.writes_outstanding)
            if self.writes_outstanding > MAX_WRITES:
                self._fail(f"cycle {cycle}: {self.writes_outstanding} writes outstanding")
        fired, payload = self.w.step(cycle)
        if fired:
            self.write_beats += 1
            if payload[2]:
                if self.write_bursts and self.write_beats != self.write_bursts[0]:
                    self._fail(f"cycle {cycle}: WLAST on beat {self.write_beats} of a {self.write_bursts[0]}-beat burst")
                if self.write_bursts:
                    self.write_bursts.pop(0)
                else:
                    self.early_w_bursts.append(self.write_beats)
                self.write_beats = 0
            elif self.write_bursts and self.write_beats >= self.write_bursts[0]:
                self._fail(f"cycle {cycle}: no WLAST on beat {self.write_beats} of a {self.write_bursts[0]}-beat burst")
        if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
            self.writes_outstanding -= 1
            if self.writes_outstanding < 0:
                self._fail(f"cycle {cycle}: B response with no write outstanding")

        # the core withdraws its offer in the cycle after a trap response
        if self.trap_cycle is not None and cycle == self.trap_cycle + 1:
            self.issue.clear()
        else:
            self.issue.step(cycle)
        response_fired, payload = self.response.step(cycle)

        if self.trap_cycle is not None and cycle == self.trap_cycle + 1 and int(dut.issue_ready.value):
            self._fail(f"cycle {cycle}: o_issue_ready high in the cycle after a trap response")
        if response_fired and payload[0]:
            if int(dut.issue_ready.value):
                self._fail(f"cycle {cycle}: o_issue_ready high during a trap response")
            self.trap_cycle = cycle
