import cocotb

import program
from top_tests import expect_traps, start
from top_tests_mac import require

FAULT_INDEX = 45


@cocotb.test()
async def netlist_smoke(dut):
    require("GROUP_MAC", "scp_mac")
    require("GROUP_RQ", "scp_rq")
    env = await start(dut, "netlist_smoke")
    elf = program.build("netlist_smoke", [f"FAULT_INDEX={FAULT_INDEX}"])
    await env.run_program(elf)
    expect_traps(env, elf, [("requantize", 24, 0, FAULT_INDEX)])
