import cocotb

import program
from core import CheckFailure
from program import run_qemu
from scpmodel import asm, requantize
from top_tests import expect_traps, start
from top_tests_mac import response_delay
from top_tests_release import entry_at

# operands of rq_in_place.S
ONE_HALF = 0x40000000
SHIFT = 4
ZERO_POINT = 3
VXRM = 2

# layout of the dump that dump_and_exit writes
DUMP_VL = 32 * 128
DUMP_VXSAT = DUMP_VL + 8


def word_at(elf, label):
    address = elf.symbols[label]
    for base, image in elf.segments:
        if base <= address < base + len(image):
            return int.from_bytes(image[address - base : address - base + 4], "little")
    raise CheckFailure(f"{label} lies outside the program image")


def expect_illegal_labels(env, elf, count):
    """Every instruction at an illegal_ label traps with cause 2 and its own word as tval, and no other
    instruction traps."""
    labels = sorted((address, name) for name, address in elf.symbols.items() if name.startswith("illegal_"))
    if len(labels) != count:
        raise CheckFailure(f"{len(labels)} illegal_ labels in {elf.path.name}, expected {count}")
    expect_traps(env, elf, [(name, 2, word_at(elf, name), 0) for _, name in labels])


def words(data, offset, count):
    return [int.from_bytes(data[offset + 4 * k : offset + 4 * k + 4], "little") for k in range(count)]


# scp.vrq with vd on the lowest part of vs2

async def rq_in_place_trap(dut, lmul, fault):
    env = await start(dut, f"rq_in_place_trap_m{lmul}", profile="lat40")
    elf = program.build("rq_in_place", [f"LMUL={lmul}", f"FAULT_INDEX={fault}"])
    core = await env.run_program(elf)
    expect_traps(env, elf, [("requantize", 24, 0, fault)])

    trapping = entry_at(core.history, elf, "requantize")
    writes = sorted(write[0] for write in trapping.writes)
    delay = response_delay(core.history, trapping, writes[fault // 32])
    env.measure(f"in-place requantize trap at element {fault}, response after the offending EG", delay, bound=12)
    trap_cycle = core.trap_cycles[0]
    if not any(write[0] < trap_cycle for entry in core.discarded for write in entry.writes):
        raise CheckFailure("no younger instruction wrote a shadow copy before the trap, so the case was not reached")

    count = 32 * lmul
    accumulators = env.bus_memory.read(elf.symbols["accumulators"], 4 * count)
    outputs = bytes(
        requantize(value, ONE_HALF, SHIFT, ZERO_POINT, VXRM)[0] for value in words(accumulators, 0, count)
    )

    # handler snapshot
    snapshot = env.bus_memory.read(elf.symbols["snapshot"], 1024 + 256 + 12)
    if snapshot[:fault] != outputs[:fault]:
        raise CheckFailure(f"after the trap, v8 below element {fault} differs from the requantized accumulators")
    if snapshot[fault : 4 * count] != accumulators[fault:]:
        raise CheckFailure(f"after the trap, the accumulator group from byte {fault} on is not the original one")
    if snapshot[1024:1280] != env.bus_memory.read(elf.symbols["pattern"] + 4 * 128, 256):
        raise CheckFailure("after the trap, v4 and v5 hold the discarded vadd.vv result")
    vtype, vl, vxsat = words(snapshot, 1280, 3)
    wanted = (asm.vtype(32, f"m{lmul}", False, False), count, 0)
    if (vtype, vl, vxsat) != wanted:
        raise CheckFailure(f"after the trap vtype {vtype:#x}, vl {vl}, vxsat {vxsat}, expected {wanted[0]:#x}, {wanted[1]}, 0")

    # resumed from vstart with the trap enable clear
    dump = env.bus_memory.read(elf.symbols["dump"], DUMP_VXSAT + 4)
    if dump[8 * 128 : 8 * 128 + count] != outputs:
        first = next(i for i in range(count) if dump[8 * 128 + i] != outputs[i])
        raise CheckFailure(f"after the resume, output element {first} is {dump[8 * 128 + first]:#04x}, expected {outputs[first]:#04x}")
    if words(dump, DUMP_VXSAT, 1) != [1]:
        raise CheckFailure("vxsat is clear after the resumed saturation")
    env.log.info("trap at element %d with %d discarded instructions, resumed to %d outputs", fault, len(core.discarded), count)


@cocotb.test()
async def rq_in_place_trap_m2(dut):
    await rq_in_place_trap(dut, 2, 29)


@cocotb.test()
async def rq_in_place_trap_m4(dut):
    await rq_in_place_trap(dut, 4, 27)


@cocotb.test()
async def rq_in_place_trap_m8(dut):
    await rq_in_place_trap(dut, 8, 58)


@cocotb.test()
async def rq_in_place_saturate(dut):
    env = await start(dut, "rq_in_place_saturate")
    core = await env.run_program(program.build("rq_in_place_saturate"))

    # three output blocks, then a vxsat word per block
    code, output = run_qemu(program.build("rq_in_place_saturate", ["UNFUSED"]))
    seen = bytes(core.iss.stdout[:780])
    if code != 0 or output[:780] != seen:
        offset = next((i for i in range(780) if i >= len(output) or output[i] != seen[i]), None)
        raise CheckFailure(f"in-place requantize differs from the unfused sequence on QEMU (exit {code}) at result byte {offset}")
    if words(seen, 768, 3) != [1, 1, 1]:
        raise CheckFailure(f"vxsat after the three requantizes is {words(seen, 768, 3)}, expected a saturation in each")


@cocotb.test()
async def rq_in_place_legality(dut):
    env = await start(dut, "rq_in_place_legality")
    elf = program.build("rq_in_place_legality")
    await env.run_program(elf)
    expect_illegal_labels(env, elf, 5)


# narrowing instructions with vd on the lowest part of vs2, and above it

async def narrow_overlap_low(dut, sew):
    env = await start(dut, f"narrow_overlap_low_e{sew}", resp_ready_pause=0.1 if sew == 16 else 0.0)
    elf = program.build("narrow_overlap", [f"SEW={sew}"])
    await env.run_program(elf, qemu=True)
    expect_traps(env, elf, [])


@cocotb.test()
async def narrow_overlap_low_e8(dut):
    await narrow_overlap_low(dut, 8)


@cocotb.test()
async def narrow_overlap_low_e16(dut):
    await narrow_overlap_low(dut, 16)


@cocotb.test()
async def narrow_overlap_high(dut):
    env = await start(dut, "narrow_overlap_high")
    elf = program.build("narrow_overlap_illegal")
    await env.run_program(elf)
    expect_illegal_labels(env, elf, 84)
