import cocotb

import program
from axi_memory import RESP_DECERR, RESP_SLVERR
from bus_status import SETTLE, use_status_model
from core import CheckFailure
from top_tests import expect_words, start

# B handshake minus R handshake asked of the memory, in cycles
PAIR_OFFSETS = range(-3, 4)


def expected_status(errors):
    """The first error by handshake, the R error where both come in one cycle."""
    first = min(errors, key=lambda error: (error.cycle, error.write))
    return [1 | int(first.write) << 1 | first.resp << 2, first.address, 0]


@cocotb.test()
async def bus_error_read_write_close(dut):
    env = await start(dut, "bus_error_read_write_close", profile="fast")
    use_status_model(env)
    elf = program.build("bus_error_close")
    buffer = elf.symbols["buffer"]
    seen_offsets = set()
    undecided = 0
    for offset in PAIR_OFFSETS:
        env.axi.errors.clear()
        env.axi.inject_error(buffer + 1024, buffer + 1055, RESP_SLVERR, on_write=False)
        env.axi.inject_error(buffer + 2048, buffer + 2079, RESP_DECERR, on_read=False)
        env.axi.pair_errors(offset)
        first_error = len(env.axi.error_responses)
        start_cycle = env.cycle
        await env.run_program(elf)
        env.model.check_irq()
        undecided += env.model.picked + env.model.narrowed

        errors = env.axi.error_responses[first_error:]
        kinds = sorted("B" if error.write else "R" for error in errors)
        if kinds != ["B", "R"]:
            raise CheckFailure(f"offset {offset}: errors {kinds}, expected one R and one B error")
        read = next(error for error in errors if not error.write)
        write = next(error for error in errors if error.write)
        seen_offsets.add(write.cycle - read.cycle)
        env.log.info("offset %d: R error at cycle %d, B error at cycle %d", offset, read.cycle, write.cycle)
        expect_words(env, elf, "results", expected_status(errors), f"status with the B error {write.cycle - read.cycle} cycles after the R error")

        levels = [level for cycle, level in env.axi.irq_changes[1:] if cycle > start_cycle]
        if levels != [1, 0]:
            raise CheckFailure(f"offset {offset}: o_irq_buserr went through {levels}, expected one rise and the fall at the clear")
        rise = next(cycle for cycle, level in env.axi.irq_changes[1:] if cycle > start_cycle and level)
        if not min(read.cycle, write.cycle) < rise <= min(read.cycle, write.cycle) + SETTLE:
            raise CheckFailure(f"offset {offset}: o_irq_buserr rose at cycle {rise}, errors at {read.cycle} and {write.cycle}")
        await env.reset()

    if not undecided:
        raise CheckFailure("no status read met an error in flight")
    signs = {(delta > 0) - (delta < 0) for delta in seen_offsets}
    if signs != {-1, 0, 1}:
        raise CheckFailure(f"B minus R handshake cycles {sorted(seen_offsets)} do not cover both orders and one cycle")
