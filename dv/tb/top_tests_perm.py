import cocotb

import cover_streams
import program
import streams
from core import CheckFailure
from env import WHOLE_MEMORY
from top_tests import expect_traps, guarded, start


async def perm_cover(dut, sew):
    env = await start(dut, f"perm_cover_e{sew}", resp_ready_pause=0.1)
    path, _ = cover_streams.perm_cover_stream(sew, cover_streams.PERM_COVER_SEEDS[sew], "perm")
    await env.run_program(program.build(str(path)), qemu=True)


@cocotb.test()
async def perm_cover_e8(dut):
    await perm_cover(dut, 8)


@cocotb.test()
async def perm_cover_e16(dut):
    await perm_cover(dut, 16)


@cocotb.test()
async def perm_cover_e32(dut):
    await perm_cover(dut, 32)


@cocotb.test()
async def mask_cover(dut):
    env = await start(dut, "mask_cover", resp_ready_pause=0.1)
    for sew in (8, 16, 32):
        path, _ = cover_streams.perm_cover_stream(sew, cover_streams.MASK_COVER_SEEDS[sew], "mask")
        await env.run_program(program.build(str(path)), qemu=True)
        await env.reset()


async def legality(dut, name, builds):
    env = await start(dut, name)
    for defines in builds:
        elf = program.build("perm_legality", defines)
        await env.run_program(elf)

        # every illegal case traps with its own word as tval and leaves vstart as it was
        labels = sorted((label for label in elf.symbols if label.startswith("illegal_")), key=elf.symbols.get)
        expected = []
        for label in labels:
            word = int.from_bytes(env.bus_memory.read(elf.symbols[label], 4), "little")
            expected.append((label, 2, word, 5 if label.endswith("_vstart") else 0))
        expect_traps(env, elf, expected)
        await env.reset()


@cocotb.test()
async def perm_legality(dut):
    await legality(dut, "perm_legality", ((), ("VSTART_RULE",)))


@cocotb.test()
async def mask_legality(dut):
    await legality(dut, "mask_legality", (("MASK_RULES",),))


def log_chains(env, elf, core):
    """Chaining behind an ALU instruction or a load is logged, since no bound is stated for it."""
    order = {id(entry): index for index, entry in enumerate(core.history)}
    for label in sorted(name for name in elf.symbols if name.startswith("chain_")):
        consumer = next(entry for entry in core.history if entry.pc == elf.symbols[label])
        producer = core.history[order[id(consumer)] - 1]
        if not producer.writes:
            raise CheckFailure(f"{label}: the producer wrote nothing on the probes")
        # a reduction writes its tail EGs before it has read a source, so EG 0 is the one that counts
        first_eg = [w[0] for w in consumer.writes if w[1] == 0]
        end = min(first_eg) if first_eg else consumer.rose
        env.log.info("measure %s: EG 0 written %d cycles after the producer's first EG write", label, end - min(w[0] for w in producer.writes))


@cocotb.test()
async def perm_chain(dut):
    env = await start(dut, "perm_chain", profile="lat40")
    elf = program.build("perm_chain")
    core = await env.run_program(elf, regions=guarded(elf))
    expect_traps(env, elf, [("trap_load", 5, elf.symbols["guard"], 250)])

    # the reduction behind the trapping load was taken before the trap and discarded by it
    load = next(entry for entry in core.history if entry.pc == elf.symbols["trap_load"] and entry.seen.trap)
    reduction = [entry for entry in core.discarded if entry.pc == elf.symbols["reduce_in_flight"]]
    if not reduction or reduction[0].accepted >= load.responded:
        raise CheckFailure("the reduction behind the trapping load was not in flight when the load trapped")
    env.log.info("discarded reduction wrote %d EGs before the trap", len([w for w in reduction[0].writes if w[0] < load.responded]))
    log_chains(env, elf, core)


@cocotb.test()
async def mask_chain(dut):
    env = await start(dut, "mask_chain", profile="lat40")
    elf = program.build("perm_chain", ["MASK_ONLY"])
    core = await env.run_program(elf, regions=guarded(elf), qemu=True)
    log_chains(env, elf, core)


def rate_bound(rule, sew, lmul, sources):
    """Most cycles from the first to the last write of a form at vl = VLMAX, with no older instruction."""
    groups = 4 * lmul
    if rule == "destination":
        return groups
    if rule == "gather":
        return groups * (sources + (1 if sew == 8 else 0))
    if rule == "compress":
        return sources + 4 + groups
    if rule == "reduction":
        return 3 + sources + 8
    return 4


async def rate(dut, name, group):
    env = await start(dut, name)
    path, _ = cover_streams.perm_rate_stream(group)
    elf = program.build(str(path))
    core = await env.run_program(elf, qemu=True)
    order = {entry.pc: index for index, entry in enumerate(core.history)}
    failures = []

    # each form waits in decode behind a vxsat read, so its latency counts from the vsetvli response
    for number, (form, vtype, _, sources, rule) in cover_streams.rate_forms(group):
        index = order[elf.symbols[f"rate_{number}"]]
        entry, released = core.history[index], core.history[index - 1].responded
        writes = sorted(entry.writes)
        if rule == "scalar":
            env.log.info("measure %s rate %s (%s): response after %d cycles, %d source EGs", group, form, vtype, entry.rose - released, sources)
            continue
        sew, lmul = (int(field.strip()[1:]) for field in vtype.split(","))
        span = writes[-1][0] - writes[0][0] + 1
        bound = rate_bound(rule, sew, lmul, sources)
        env.log.info(
            "measure %s rate %s (%s): first write after %d cycles, %d EGs written in %d cycles (bound %d)",
            group, form, vtype, writes[0][0] - released, len(writes), span, bound,
        )
        if span > bound:
            failures.append(f"{form} {span} cycles, bound {bound}")

        # reductions and vmv.s.x write EGs 1 to 3 in three cycles and EG 0 last
        if rule == "reduction" or form == "vmv.s.x":
            if [eg for _, eg, _ in writes] != [1, 2, 3, 0] or writes[2][0] - writes[0][0] > 2:
                failures.append(f"{form} wrote EGs {[(cycle - released, eg) for cycle, eg, _ in writes]}")
    if failures:
        raise CheckFailure("rates: " + "; ".join(failures))


@cocotb.test()
async def perm_rate(dut):
    await rate(dut, "perm_rate", "perm")


@cocotb.test()
async def mask_rate(dut):
    await rate(dut, "mask_rate", "mask")


async def perm_streams(dut, name, seeds, maker, profile, qemu, regions=None):
    env = await start(dut, name, profile=profile, resp_ready_pause=0.2)
    for seed in seeds:
        elf = program.build(str(maker(seed)))
        env.log.info("stream %s seed %#x", name, seed)
        await env.run_program(elf, regions=regions(elf) if regions else WHOLE_MEMORY, qemu=qemu)
        await env.reset()


@cocotb.test()
async def random_stream_perm(dut):
    await perm_streams(dut, "random_stream_perm", streams.PERM_STREAM_SEEDS, streams.perm_stream, "busy40", qemu=True)


@cocotb.test()
async def random_stream_mask(dut):
    await perm_streams(dut, "random_stream_mask", streams.MASK_STREAM_SEEDS, streams.mask_stream, "busy40", qemu=True)


@cocotb.test()
async def random_stream_perm_traps(dut):
    await perm_streams(dut, "random_stream_perm_traps", streams.PERM_TRAP_SEEDS, streams.perm_trap_stream, "lat40", qemu=False, regions=guarded)
