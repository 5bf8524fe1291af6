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
from env import unbuilt_groups  # noqa: E402

CASES = [(module, case) for module in TEST_MODULES for case in TEST_FUNCTION.findall((TB / f"{module}.py").read_text())]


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
    "load_stream_rate_target": "0.892 beats per cycle at LMUL 4 and 0.729 at LMUL 8 against one, because each load renames "
    "its whole destination group and the 16 shadow slots cannot hold enough loads to cover 40 cycles",
}

# cases that stay expected failures while an instruction group they need is not built
NEEDS_GROUPS = {
    "lsu_strided": ("strided",),
    "lsu_indexed": ("indexed",),
    "lsu_segment": ("segment",),
    "lsu_fault_forms": ("strided", "indexed", "segment"),
    "lsu_legality": ("strided", "indexed", "segment"),
    "lsu_bus_error_strided": ("strided",),
    "lsu_reset_strided": ("strided", "indexed", "segment"),
    "lsu_reads_outstanding": ("strided",),
    "random_stream_memory_forms": ("strided", "indexed", "segment"),
    "perm_cover_e8": ("perm",),
    "perm_cover_e16": ("perm",),
    "perm_cover_e32": ("perm",),
    "perm_legality": ("perm",),
    "perm_chain": ("perm", "mask"),
    "perm_rate": ("perm",),
    "random_stream_perm": ("perm", "mask"),
    "random_stream_perm_traps": ("perm", "mask"),
    "mask_cover": ("mask",),
    "mask_legality": ("mask",),
    "mask_chain": ("mask",),
    "mask_rate": ("mask",),
    "random_stream_mask": ("mask",),
}
UNBUILT = unbuilt_groups()
for case_name, groups in NEEDS_GROUPS.items():
    missing = sorted(set(groups) & UNBUILT)
    if missing and case_name not in KNOWN_ISSUES:
        KNOWN_ISSUES[case_name] = f"{', '.join(missing)} not built (build flags in rtl/scp_pkg.sv), so the case fails at its first check"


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
        pytest.param(module, case, id=case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
        if case in KNOWN_ISSUES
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
