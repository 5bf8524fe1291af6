import os
import re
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

# every cocotb test of the top-level modules is one case, run in its own simulation
TEST_MODULES = sorted(path.stem for path in TB.glob("top_tests*.py"))
TEST_FUNCTION = re.compile(r"^@cocotb\.test\(\)\s*\nasync def (\w+)", re.MULTILINE)
CASES = [(module, case) for module in TEST_MODULES for case in TEST_FUNCTION.findall((TB / f"{module}.py").read_text())]


# failing tests kept in the suite, each a line of the known-issues list in doc/verification.rst
KNOWN_ISSUES = {
    "alu_chain_timing": "superseded registers return to the pool only at in-order retirement, so at LMUL 8 a "
    "dependent instruction waits in rename behind a load at the window head (95 cycles) or an instruction between (64)",
    "chain_random": "as alu_chain_timing; at LMUL 8 an instruction between producer and consumer makes "
    "24 registers needed against 16 shadow slots, and a load at the window head holds them all",
    "response_bound_window_full": "vset{i}vl{i} and CSR accesses need a window entry, so behind a full window "
    "their response comes 34 to 66 cycles after acceptance",
    "conv_throughput": "with scp_mac and scp_rq built, MAC use is 0.433 against 0.85, also with release at the "
    "reads-done pointer: each weight load waits about 100 cycles for four free registers, so the dot products wait for weights",
}


# cases that need units behind build flags, known issues only while a flag is clear
NEEDS_UNITS = {
    **dict.fromkeys(
        ("mac_cover_e8", "mac_cover_e16", "mac_cover_e32", "mac_vsmul_most_negative", "random_stream_mac", "dot_numpy",
         "random_stream_dot", "dot_trap_first_element", "dot_trap_last_element", "dot_trap_resume_mid_group",
         "dot_trap_masked_inactive", "dot_response_full_window", "dot_chain_timing", "trap_consumer_shadowed"),
        ("mac",),
    ),
    **dict.fromkeys(
        ("rq_unfused_qemu", "rq_trap_first_element", "rq_trap_last_element", "rq_trap_resume_mid_group",
         "rq_trap_consumer_shadowed", "rq_legality"),
        ("rq",),
    ),
    **dict.fromkeys(("rq_chain_timing", "rq_accuracy_onnx", "conv_throughput", "random_stream_rq"), ("mac", "rq")),
}


def known_issue(case):
    from env import unbuilt_groups

    if case in KNOWN_ISSUES:
        return KNOWN_ISSUES[case]
    missing = [f"scp_{group}" for group in NEEDS_UNITS.get(case, ()) if group in unbuilt_groups()]
    if missing:
        return f"{' and '.join(missing)} not built, and the test fails rather than pass on illegal-instruction traps"
    return None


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
    "module, case",
    [
        pytest.param(module, case, id=case, marks=pytest.mark.xfail(strict=True, reason=known_issue(case)))
        if known_issue(case)
        else pytest.param(module, case, id=case)
        for module, case in CASES
    ],
)
def test_case(simulator, module, case):
    from cocotb_tools.runner import get_results

    seed = zlib.crc32(case.encode()) & 0x7FFFFFFF
    results = BUILD / "results" / f"{case}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    try:
        simulator.test(
            hdl_toplevel="tb_top",
            test_module=module,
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
