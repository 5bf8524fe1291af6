import sys
from pathlib import Path

import pytest

TB = Path(__file__).resolve().parent
for path in (TB.parent / "model", TB):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cover_streams  # noqa: E402
import env  # noqa: E402
import program  # noqa: E402
import streams  # noqa: E402

STANDARD = ["alu_basic", "mem_basic", "mem_order", "chain", "release", "slots_full", "slots_full_load", "window_full", "mem_same_bytes", "aw_after_w"]
STREAM_SEEDS = [0x51A0_0001, 0x51A0_0002, 0x3E30_0001, 0x3E30_0002]


def compare_with_qemu(elf):
    iss, run, _ = env.reference_output(elf)
    code, output = program.run_qemu(elf)
    assert iss.exit_code == 0 and code == 0
    assert len(output) == program_dump_bytes()
    assert bytes(iss.stdout) == output, env.first_difference(output, bytes(iss.stdout))
    assert run.responses, "no instruction reached the unit"


def compare_results_with_qemu(elf, results):
    """Programs that print their scalar results ahead of the register dump."""
    iss, run, _ = env.reference_output(elf)
    code, output = program.run_qemu(elf)
    assert iss.exit_code == 0 and code == 0
    assert len(output) == 4 * max(1, results) + program_dump_bytes()
    assert bytes(iss.stdout) == output, env.first_difference(output, bytes(iss.stdout))
    assert not [response for response in run.responses if response[2].trap], "the stream is meant to be trap-free"


def program_dump_bytes():
    return 32 * 128 + 5 * 4


@pytest.mark.parametrize("case", STANDARD)
def test_program_matches_qemu(case):
    compare_with_qemu(program.build(case))


@pytest.mark.parametrize("seed", STREAM_SEEDS)
def test_stream_matches_qemu(seed):
    maker = streams.alu_stream if seed >> 16 == 0x51A0 else streams.memory_stream
    compare_with_qemu(program.build(str(maker(seed))))


def test_trap_program_runs_handler():
    elf = program.build("trap_element", ["FAULT_INDEX=13", "RESUME"])
    guard, after = elf.symbols["guard"], elf.symbols["after_guard"]
    regions = [(0, 0, guard - 32, 3), (1, after, 0xFFFFFFE0, 3)]
    iss, _, _ = env.reference_output(elf, regions)
    assert iss.traps == [(elf.symbols["trap_load"], 5, guard)]
    free_run, _, _ = env.reference_output(elf)
    assert free_run.traps == []
    assert bytes(iss.stdout) == bytes(free_run.stdout)


@pytest.mark.parametrize("sew", [8, 16, 32])
def test_alu_cover_matches_qemu(sew):
    path, results = cover_streams.alu_cover_stream(sew, cover_streams.ALU_COVER_SEEDS[sew])
    compare_results_with_qemu(program.build(str(path)), results)


@pytest.mark.parametrize("seed", cover_streams.ALU_MIXED_SEEDS)
def test_alu_mixed_matches_qemu(seed):
    path, results = cover_streams.alu_mixed_stream(seed)
    compare_results_with_qemu(program.build(str(path)), results)


def test_lsu_and_chain_streams_match_qemu():
    for seed in cover_streams.LSU_COVER_SEEDS.values():
        path, results = cover_streams.lsu_cover_stream(seed)
        compare_results_with_qemu(program.build(str(path)), results)
    for seed in cover_streams.CHAIN_SEEDS:
        path, _ = cover_streams.chain_stream(seed)
        compare_results_with_qemu(program.build(str(path)), 0)
