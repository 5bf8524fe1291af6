import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import program
from core import CheckFailure
from env import PERIOD_NS
from top_tests import expect_traps, start
from top_tests_features import WriteLog, write_log_run

FAULT_INDEX = 45
CYCLES_AFTER_RESET = 64

INPUTS = (
    "issue_valid", "issue_insn", "issue_opa", "issue_opb", "resp_ready", "axi_arready", "axi_rvalid", "axi_rid",
    "axi_rdata", "axi_rresp", "axi_rlast", "axi_awready", "axi_wready", "axi_bvalid", "axi_bid", "axi_bresp",
)
HANDSHAKE_READY = ("resp_ready", "axi_arready", "axi_awready", "axi_wready")

# outputs gated by reset itself, so they are low before the first edge as well
GATED_IN_RESET = ("issue_ready", "resp_valid", "axi_arvalid", "axi_rready", "axi_awvalid", "axi_wvalid", "axi_bready")
SETTLED_IN_RESET = {"idle": 1, "irq_buserr": 0}

# with every input idle nothing may start, so each level is known
AFTER_RESET = {
    "issue_ready": 1, "resp_valid": 0, "axi_arvalid": 0, "axi_rready": 1, "axi_awvalid": 0, "axi_wvalid": 0,
    "axi_bready": 1, "idle": 1, "irq_buserr": 0,
}


@cocotb.test()
async def netlist_reset(dut):
    errors = []

    def expect(cycle, levels):
        for name, level in levels.items():
            value = str(getattr(dut, name).value)
            if value not in ("0", "1"):
                errors.append(f"cycle {cycle}: {name} is {value}")
            elif int(value) != level:
                errors.append(f"cycle {cycle}: {name} is {value}, expected {level}")

    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0

    # reset held for exactly one rising edge, the shortest the unit takes
    await Timer(1, "ns")
    expect(0, dict.fromkeys(GATED_IN_RESET, 0))
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False))
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    expect(1, {**dict.fromkeys(GATED_IN_RESET, 0), **SETTLED_IN_RESET})
    await FallingEdge(dut.clk)
    expect(1, {**dict.fromkeys(GATED_IN_RESET, 0), **SETTLED_IN_RESET})

    dut.rst_n.value = 1
    await Timer(1, "ns")
    expect(1, AFTER_RESET)
    for name in HANDSHAKE_READY:
        getattr(dut, name).value = 1
    for cycle in range(2, CYCLES_AFTER_RESET + 2):
        await FallingEdge(dut.clk)
        expect(cycle, AFTER_RESET)

    if errors:
        raise CheckFailure(f"{len(errors)} unknown or wrong control outputs: {'; '.join(errors[:20])}")
    dut._log.info("every control output known in reset and for %d cycles after it", CYCLES_AFTER_RESET)


@cocotb.test()
async def netlist_smoke(dut):
    env = await start(dut, "netlist_smoke")
    log = WriteLog(env)
    elf = program.build("netlist_smoke", [f"FAULT_INDEX={FAULT_INDEX}"])
    await write_log_run(env, log, elf)
    expect_traps(env, elf, [("requantize", 24, 0, FAULT_INDEX)])
