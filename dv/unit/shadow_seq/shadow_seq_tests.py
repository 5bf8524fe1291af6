import cocotb

from shadow_seq_bench import Bench, Knobs
from shadow_seq_model import CAUSE_ILLEGAL, LSU_LOAD, LSU_UNIT, UNIT_ALU, UNIT_LSU, UNIT_NONE, VTYPE_VTA, WIN

SEEDS = {
    "steady_mix": 1103,
    "trap_storm": 2207,
    "pool_pressure": 3301,
    "narrow_handshakes": 4409,
    "local_responses": 5501,
    "widening_stream": 5813,
    "slow_units": 5927,
    "window_full": 6607,
    "widening_pool_full": 7703,
    "back_to_back_traps": 8803,
    "trap_after_younger_writes": 9901,
    "reset_mid_traffic": 10007,
    "reset_storm": 10103,
    "response_stall": 10211,
    "quiet_load_release": 10303,
}

STREAM_KNOBS = {
    "steady_mix": {},
    "trap_storm": {"trap": 0.6, "trappable": 0.6, "local": 0.1},
    "pool_pressure": {"nreg": (4, 8, 8), "writer": 0.95, "local": 0.05, "disp_ready": 0.9},
    "narrow_handshakes": {"cmt_ready": 0.3, "disp_ready": 0.25, "write": 0.3, "dec_valid": 0.4},
    "local_responses": {"local": 0.3},
    "widening_stream": {"nreg": (8,), "writer": 0.9, "trap": 0.15, "dec_valid": 1.0, "cmt_ready": 1.0},
    "slow_units": {"write_delay": 30, "rdone_delay": 40, "status_delay": 50, "done_delay": 20, "write": 0.5},
    "response_stall": {"cmt_ready": 0.05, "trap": 0.4},
}

STREAM_LENGTH = 500


async def start(dut, name, **knobs):
    bench = Bench(dut, SEEDS[name], Knobs(**knobs), name)
    await bench.reset()
    return bench


@cocotb.test(timeout_time=4, timeout_unit="ms")
@cocotb.parametrize(name=[cocotb.Param(value=name, name=name) for name in STREAM_KNOBS])
async def random_stream(dut, name):
    bench = await start(dut, name, **STREAM_KNOBS[name])
    bench.generate = STREAM_LENGTH
    await bench.drain(limit=STREAM_LENGTH * 40)
    stats = bench.stats
    assert stats["renamed"] >= STREAM_LENGTH, stats
    assert stats["committed"] > 0 and stats["retired"] > 0, stats
    await bench.check_pool_full()
    dut._log.info("%s: %s %s", name, stats, bench.cover)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def window_full(dut):
    bench = await start(dut, "window_full", dec_valid=1.0)
    bench.unit_hold.add(UNIT_ALU)
    for _ in range(WIN + 4):
        bench.push(bench.make_uop(UNIT_ALU, wr_vd=0))
    await bench.run(60)
    assert len(bench.model.entries) == WIN, f"{len(bench.model.entries)} entries held"
    assert int(dut.o_ren_ready.value) == 0 and int(dut.o_dec_ready.value) == 0
    assert bench.model.head_unresponded() is None, "non-trappable entries should have responded"
    bench.unit_hold.clear()
    await bench.drain()
    assert bench.stats["renamed"] == WIN + 4 and bench.stats["retired"] == WIN + 4, bench.stats
    await bench.check_pool_full()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def widening_pool_full(dut):
    bench = await start(dut, "widening_pool_full", dec_valid=1.0)
    bench.unit_hold.add(UNIT_ALU)
    plans = []
    for vd in (8, 16, 24):
        plans.append(bench.push(bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=8, vd=vd)))
    # the first writer never finishes while the third waits, so only release, not retirement, can free v8..v15
    plans[0]["hold_done"] = True
    await bench.run(30)
    assert bench.stats["renamed"] == 2, "the third 8-register writer was renamed with 16 slots taken"
    assert int(dut.o_dec_ready.value) == 0
    bench.unit_hold.clear()
    await bench.run_until(lambda: bench.stats["renamed"] == 3, 100, "the third writer after the first one's release")
    third = bench.model.entries[-1]
    assert bench.stats["retired"] == 0, "a writer retired although the oldest one never finished"
    assert third.pvd == list(range(8, 16)), f"third writer took {third.pvd}, expected the first writer's old v8..v15"
    plans[0]["hold_done"] = False
    await bench.drain()
    await bench.check_pool_full()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def back_to_back_traps(dut):
    bench = await start(dut, "back_to_back_traps", dec_valid=1.0, cmt_ready=1.0)

    def illegal(word):
        return bench.make_uop(UNIT_NONE, wr_vd=0, ltrap=1, lcause=CAUSE_ILLEGAL, ldata=word), {}

    store = bench.make_uop(UNIT_LSU, wr_vd=0, rd_vs3=1, nreg_vd=1, vd=8, trappable=1)
    writer = bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=1, vd=9)
    # the first instructions after each trap trap themselves, ending with a store fault at its last element
    handlers = [
        [illegal(0x5B)],
        [illegal(0x5C), illegal(0x5D)],
        [(store, {"status": bench.random_status(store, True, elem=store["vl"] - 1)}), (writer, {})],
    ]
    bench.trap_handler = lambda: handlers.pop(0) if handlers else []
    load = bench.make_uop(UNIT_LSU, wr_vd=1, nreg_vd=4, vd=4, trappable=1)
    bench.push(load, {"status": bench.random_status(load, True, elem=0)})
    for vd in (8, 12, 16):
        bench.push(bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=2, vd=vd))
    await bench.drain()
    assert bench.stats["traps"] == 4, bench.stats
    assert not handlers, "not every handler ran"
    await bench.check_pool_full()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def trap_after_younger_writes(dut):
    bench = await start(dut, "trap_after_younger_writes", dec_valid=1.0)
    load = bench.make_uop(UNIT_LSU, wr_vd=1, nreg_vd=2, vd=2, trappable=1)
    trap_plan = bench.push(load, {"status": bench.random_status(load, True, elem=37), "hold_status": True})
    for vd, nreg in ((4, 4), (2, 2), (16, 8)):
        bench.push(bench.make_uop(UNIT_ALU, op=0, wr_vd=1, nreg_vd=nreg, vd=vd, rd_vs1=1, vs1=2, nreg_vs1=2), {"vxsat": True})
    await bench.run_until(lambda: len(bench.model.entries) == 4 and all(
        entry.done and entry.rdone for entry in bench.model.entries[1:]), 200, "the younger writers to finish")
    victims = [reg for entry in bench.model.entries[1:] for reg in entry.pvd]
    trap_plan["hold_status"] = False
    await bench.run_until(lambda: bench.stats["traps"] == 1, 40, "the trap")
    assert set(victims) <= bench.model.pool, "killed registers not back in the pool"
    reader = bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=4, vd=4, rd_vs1=1, vs1=2, nreg_vs1=2,
                            rd_vs2=1, vs2=16, nreg_vs2=8)
    bench.push(reader)
    await bench.drain()
    assert bench.model.vxsat_expected == 0, "killed saturating writers counted"
    await bench.check_pool_full()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_mid_traffic(dut):
    bench = await start(dut, "reset_mid_traffic")
    bench.generate = 10_000
    await bench.run(150)
    assert bench.model.entries, "no traffic in flight at the reset"
    bench.generate = 0
    bench.queue.clear()
    first = bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=2, vd=6, rd_vs1=1, vs1=6, nreg_vs1=2)
    bench.queue.append((first, {}))
    bench.knobs.dec_valid = 1.0
    await bench.reset(3)
    # the issue queue in front absorbs a one-cycle wait, so the uop may be taken in the second cycle
    await bench.run_until(lambda: bench.stats["reset_accept_latency"] is not None, 2, "the first uop after reset")
    dut._log.info("first uop after reset accepted %d cycles after reset", bench.stats["reset_accept_latency"])
    bench.generate = 60
    await bench.drain()
    await bench.check_pool_full()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reset_storm(dut):
    bench = await start(dut, "reset_storm", trap=0.4)
    for _ in range(8):
        bench.generate = 10_000
        await bench.run(bench.rng.randint(5, 120))
        await bench.reset(bench.rng.randint(1, 3))
    bench.generate = 80
    await bench.drain()
    await bench.check_pool_full()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def quiet_load_release(dut):
    bench = await start(dut, "quiet_load_release", dec_valid=1.0, cmt_ready=1.0)
    for masked in (False, True):
        bench.unit_hold.add(UNIT_ALU)
        load = bench.make_uop(UNIT_LSU, wr_vd=1, nreg_vd=8, vd=8, trappable=1, op=LSU_LOAD, lsu_mode=LSU_UNIT, nf=0,
                              vstart=0, vm=int(not masked), vtype=VTYPE_VTA)
        load_plan = bench.push(load, {"hold_rdone": True})
        bench.push(bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=8, vd=16))
        bench.push(bench.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=8, vd=24))
        await bench.run(40)
        entry = bench.model.entries[0]
        assert entry.status is not None and entry.committed and not entry.rdone, "the load should be clear and held"

        # an unmasked load gives back the registers it supersedes at its clear status, a masked one only at rdone
        expected = 2 if masked else 3
        assert len(bench.model.entries) == expected, (
            f"{'masked' if masked else 'unmasked'} load held by its rdone: {len(bench.model.entries)} in the window")
        load_plan["hold_rdone"] = False
        await bench.drain()
    await bench.check_pool_full()
