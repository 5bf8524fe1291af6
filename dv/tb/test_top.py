import os
import sys
import zlib
from xml.etree import ElementTree
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
TB = ROOT / "dv" / "tb"
BUILD = Path(os.environ.get("SCP_TB_BUILD", ROOT / "build" / "tb")).resolve()
FILELIST = Path(os.environ.get("SCP_TB_FILELIST", ROOT / "rtl" / "scp_vpu_sim.f"))

# the runner hands sys.path to the simulator's Python
for path in (ROOT / "dv" / "model", TB):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

CASES = [
    "alu_smoke",
    "alu_smoke_response_backpressure",
    "alu_chain_timing",
    "alu_logic",
    "memory_latency_0",
    "memory_latency_40",
    "memory_latency_100",
    "memory_backpressure",
    "memory_order_scalar",
    "bus_error",
    "reset_mid_traffic",
    "release_after_readers",
    "release_store_backpressure",
    "release_trap_kills_reader",
    "csr_order",
    "reduction_and_vl_zero",
    "trap_timing_older_load",
    "trap_first_element",
    "trap_last_element",
    "trap_resume_mid_group",
    "trap_store_mid_group",
    "trap_consumer_shadowed",
    "trap_misaligned_masked",
    "slots_full_widening",
    "custom_legality",
    "dot_overflow_trap",
    "requantize_saturation_trap",
    "random_stream_alu",
    "random_stream_memory",
    "random_stream_traps",
    "alu_cover_e8",
    "alu_cover_e16",
    "alu_cover_e32",
    "alu_cover_mixed",
    "response_bound_window_full",
    "vxsat_order",
    "lsu_cover_latency_0",
    "lsu_cover_latency_40",
    "lsu_cover_latency_100",
    "memory_same_bytes",
    "lsu_fault_only_first",
    "bus_error_data",
    "slots_full_load",
    "reset_then_load",
    "load_stream_rate",
    "chain_random",
    "axi_aw_after_w",
    "store_b_delay_tag_wrap",
]


# failing tests kept in the suite, each a line of the known-issues list in doc/verification.rst
KNOWN_ISSUES = {
    "alu_chain_timing": "superseded registers return to the pool only at in-order retirement, so an older "
    "load or divide at the window head can leave a dependent instruction waiting in rename",
    "chain_random": "as alu_chain_timing; at LMUL 8 an instruction between producer and consumer makes "
    "24 registers needed against 16 shadow slots",
    "trap_consumer_shadowed": "a faulting load traps before it writes, so no younger consumer can have "
    "written shadow copies; the dot-product form of the case needs scp_mac",
    "response_bound_window_full": "vset{i}vl{i} and CSR accesses need a window entry, so behind a full window "
    "their response comes later than 12 cycles after acceptance",
}


@pytest.fixture(scope="session")
def simulator():
    from cocotb_tools import runner as cocotb_runner

    if not FILELIST.is_file():
        pytest.fail(f"{FILELIST} is missing, so the top level cannot be built")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[TB / "tb_top.sv"],
        cwd=ROOT,
        hdl_toplevel="tb_top",
        build_dir=BUILD / "sim",
        build_args=["-f", str(FILELIST), "--assert", "--coverage-user", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"],
        timescale=("1ns", "1ps"),
        always=False,
    )
    return sim


@pytest.mark.parametrize(
    "case",
    [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
        if case in KNOWN_ISSUES
        else case
        for case in CASES
    ],
)
def test_case(simulator, case):
    from cocotb_tools.runner import get_results

    seed = zlib.crc32(case.encode()) & 0x7FFFFFFF
    results = BUILD / "results" / f"{case}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    try:
        simulator.test(
            hdl_toplevel="tb_top",
            test_module="top_tests",
            testcase=case,
            seed=seed,
            build_dir=BUILD / "sim",
            test_dir=BUILD / "run" / case,
            results_xml=str(results),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed % 1000000 + 1}"],
            extra_env={"SCP_TB_BUILD": str(BUILD)},
        )
    except SystemExit:
        pass
    if not results.is_file():
        pytest.fail(f"{case}: the simulation ended without results, see {BUILD / 'run' / case}")
    total, failed = get_results(results)
    assert total == 1, f"{case}: {total} cocotb tests ran"
    reasons = [node.get("message", "") for node in ElementTree.parse(results).iter() if node.tag in ("failure", "error")]
    assert failed == 0, f"{case} failed: {' '.join(reasons)[:400]}"
