import cocotb

import program
from core import CheckFailure
from top_tests import start
from top_tests_release import entry_at


@cocotb.test()
async def release_writer_late(dut):
    env = await start(dut, "release_writer_late")
    elf = program.build("release_writer_late")
    core = await env.run_program(elf, qemu=True)
    divide = entry_at(core.history, elf, "divide")
    add = entry_at(core.history, elf, "add")
    if not divide.writes or not add.writes:
        raise CheckFailure("the divide or the add wrote nothing on the write bus")

    divide_registers = {preg for _, _, preg in divide.writes}
    add_registers = {preg for _, _, preg in add.writes}
    divide_last = max(write[0] for write in divide.writes)
    add_first = min(write[0] for write in add.writes)
    env.log.info(
        "divide writes p%s from cycle %d to %d; add accepted at %d, writes p%s from %d",
        sorted(divide_registers), min(write[0] for write in divide.writes), divide_last,
        add.accepted, sorted(add_registers), add_first,
    )

    # the case is reached only if the add waited for the divide's own register
    if add_registers != divide_registers:
        raise CheckFailure(f"the add was given p{sorted(add_registers)}, not the divide's p{sorted(divide_registers)}")
    if add.accepted >= divide_last:
        raise CheckFailure(f"the add was accepted at cycle {add.accepted}, after the divide's last write at {divide_last}")
    if add_first <= divide_last:
        raise CheckFailure(f"the add wrote the divide's register at cycle {add_first}, before the divide's last write at {divide_last}")
