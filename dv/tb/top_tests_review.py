import cocotb

import program
from axi_memory import MemoryProfile
from checkers import Rates
from core import CheckFailure
from env import PERM_R, PERM_W
from top_tests import expect_traps, start
from top_tests_release import entry_at, first_write

RW = PERM_R | PERM_W

RQ_CHAIN_BOUND = 9
DOT_GROUPS = 4


def guard_regions(elf, guard_perm):
    """Region 0 holds only the guard page, regions 1 and 2 the memory on either side of it."""
    guard, after = elf.symbols["guard"], elf.symbols["after_guard"]
    return [(0, guard, guard + 4096 - 32, guard_perm), (1, 0, guard - 32, RW), (2, after, 0xFFFFFFE0, RW)]


def buffer_words(env, elf, count):
    data = env.bus_memory.read(elf.symbols["buffer"], 4 * count)
    return [int.from_bytes(data[i : i + 4], "little") for i in range(0, 4 * count, 4)]


@cocotb.test()
async def rq_chain_after_short_dot(dut):
    env = await start(dut, "rq_chain_after_short_dot")
    rates = Rates(env)
    for fillers in range(1, 9):
        elf = program.build("rq_chain_short_dot", [f"FILLERS={fillers}"])
        core = await env.run_program(elf)
        dot = entry_at(core.history, elf, "dot")
        requantize = entry_at(core.history, elf, "requantize")
        multiply = entry_at(core.history, elf, "multiply")

        # the multiply unit writes one vqdot EG per cycle
        dot_cycles = sorted(write[0] for write in dot.writes)
        if len(dot_cycles) != DOT_GROUPS:
            raise CheckFailure(f"{fillers} fillers: the dot product wrote {len(dot_cycles)} EGs, expected {DOT_GROUPS}")
        dot_span = dot_cycles[-1] - dot_cycles[0] + 1
        distance = first_write(requantize) - first_write(dot)
        env.measure(f"{fillers} fillers, requantize first EG after the vqdot's first EG", distance)
        env.log.info("%d fillers: vqdot EGs at %s, requantize at %s, vmul at %s", fillers, dot_cycles,
                     sorted(write[0] for write in requantize.writes), sorted(write[0] for write in multiply.writes))
        rates.add(f"{fillers} fillers, requantize after vqdot", distance, RQ_CHAIN_BOUND, most=True, note=" cycles")
        rates.add(f"{fillers} fillers, cycles for the vqdot's {DOT_GROUPS} EGs", dot_span, DOT_GROUPS, most=True, note=" cycles")
        await env.reset()
    rates.check()


async def csr_write_behind(dut, name, variant, guard_perm):
    env = await start(dut, name, profile="lat40")
    elf = program.build("csr_write_behind_decode", [f"VARIANT={variant}"])
    core = await env.run_program(elf, regions=guard_regions(elf, guard_perm))
    return env, core, elf


@cocotb.test()
async def csr_write_behind_decode_region(dut):
    env, core, elf = await csr_write_behind(dut, "csr_write_behind_decode_region", 0, RW)

    # the older load uses the open region, the younger one the closed region
    expect_traps(env, elf, [("younger_load", 5, elf.symbols["guard"], 0)])
    older = entry_at(core.history, elf, "older_load")
    close = entry_at(core.history, elf, "close_region")
    env.log.info("older load accepted at %d and answered at %d, region write accepted at %d and answered at %d",
                 older.accepted, older.responded, close.accepted, close.responded)
    if close.accepted >= older.responded:
        raise CheckFailure("the region write was accepted after the older load had been answered, so the case was not reached")


@cocotb.test()
async def csr_write_behind_decode_discarded(dut):
    env, core, elf = await csr_write_behind(dut, "csr_write_behind_decode_discarded", 1, 0)
    expect_traps(env, elf, [("older_load", 5, elf.symbols["guard"], 0)])
    _, vxrm_in_handler = buffer_words(env, elf, 2)
    write = elf.symbols["rounding_write"]
    if not any(entry.pc == write for entry in core.discarded):
        raise CheckFailure("the vxrm write was not accepted ahead of the load's trap, so the case was not reached")
    if vxrm_in_handler != 1:
        raise CheckFailure(f"handler read vxrm {vxrm_in_handler}, expected 1, so the discarded vxrm write took effect")


@cocotb.test()
async def csr_write_behind_decode_vxsat(dut):
    env, core, elf = await csr_write_behind(dut, "csr_write_behind_decode_vxsat", 2, RW)
    expect_traps(env, elf, [])
    vxsat, _ = buffer_words(env, elf, 2)
    if vxsat != 1:
        raise CheckFailure(f"vxsat read {vxsat} behind a saturating vsadd.vv, expected 1")
    add = entry_at(core.history, elf, "saturating_add")
    read = entry_at(core.history, elf, "vxsat_read")
    divide_end = max(write[0] for write in entry_at(core.history, elf, "divide").writes)
    last_add_write = max(write[0] for write in add.writes)
    env.log.info("vsadd accepted at %d, EGs written %d to %d, divide written until %d, vxsat read accepted at %d and answered at %d",
                 add.accepted, first_write(add), last_add_write, divide_end, read.accepted, read.responded)
    if read.accepted >= last_add_write:
        raise CheckFailure("the vxsat read was accepted after the vsadd.vv had finished, so the case was not reached")


@cocotb.test()
async def vfirst_vl_zero_and_vmv_x_s(dut):
    env = await start(dut, "vfirst_vl_zero_and_vmv_x_s")
    elf = program.build("vl_zero_scalar")
    core = await env.run_program(elf)

    # vill out of reset makes the add illegal rather than an instruction with no element
    word = int.from_bytes(env.bus_memory.read(elf.symbols["reset_vadd"], 4), "little")
    expect_traps(env, elf, [("reset_vadd", 2, word, 0)])

    first, move = buffer_words(env, elf, 2)
    element = env.bus_memory.read(elf.symbols["pattern"] + 5 * 128, 1)[0]
    expected_move = (element - 0x100 if element & 0x80 else element) & 0xFFFFFFFF
    failures = []
    if first != 0xFFFFFFFF:
        failures.append(f"vfirst.m at vl 0 returned {first:#x}, expected 0xffffffff")
    if move != expected_move:
        failures.append(f"vmv.x.s at vl 0 returned {move:#x}, expected element 0 {expected_move:#x}")
    if failures:
        raise CheckFailure("; ".join(failures))
    env.log.info("vfirst.m %#x, vmv.x.s %#x at vl 0", first, move)


@cocotb.test()
async def decode_answer_behind_decode_register(dut):
    env = await start(dut, "decode_answer_behind_decode_register")
    env.axi.apply_profile(MemoryProfile(latency=20))
    elf = program.build("decode_answer_order", ["VARIANT=0"])
    core = await env.run_program(elf)

    # the core checks every response against the model in program order, so a vsetvli answered ahead of
    # the add fails there; this only checks that the add was held out of a full window meanwhile
    load = entry_at(core.history, elf, "busy_load")
    older = entry_at(core.history, elf, "older")
    probe = entry_at(core.history, elf, "probe")
    last_load_write = max((write[0] for write in load.writes), default=0)
    env.log.info("strided load written until %d, add first written at %d and answered at %d, vsetvli accepted at %d and answered at %d",
                 last_load_write, first_write(older), older.responded, probe.accepted, probe.responded)
    if probe.accepted >= last_load_write:
        raise CheckFailure(f"the vsetvli was accepted at cycle {probe.accepted}, after the strided load had finished, so the window was not full")
    if first_write(older) <= last_load_write:
        raise CheckFailure("the add wrote before the strided load had finished, so it never waited in the decode register")


@cocotb.test()
async def decode_answer_discarded_by_trap(dut):
    env = await start(dut, "decode_answer_discarded_by_trap", profile="lat40")
    elf = program.build("decode_answer_order", ["VARIANT=1"])
    core = await env.run_program(elf)
    expect_traps(env, elf, [("dot", 25, 0, 200)])

    dot = entry_at(core.history, elf, "dot")
    younger = [entry for entry in core.discarded if entry.pc == elf.symbols["younger_vset"]]
    if not younger or younger[0].accepted + 2 > dot.responded:
        raise CheckFailure("the vsetvli behind the dot product was not decoded before the trap, so the case was not reached")

    # e32 m8 with AVL 256, as the dot product ran
    vl, vtype = buffer_words(env, elf, 2)
    if (vl, vtype) != (256, 0x13):
        raise CheckFailure(f"handler read vl {vl} and vtype {vtype:#x}, expected 256 and 0x13, so the discarded vsetvli took effect")
    env.log.info("vsetvli accepted at %d, dot product answered with its trap at %d, handler read vl %d and vtype %#x",
                 younger[0].accepted, dot.responded, vl, vtype)
