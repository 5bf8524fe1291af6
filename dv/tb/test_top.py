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
    "alu_chain_timing": "17 cycles at LMUL 2 and 32 at LMUL 8 with release at the reads-done pointer; the "
    "consumers' second sources are still being loaded by init_vregs, the likely cause, not yet traced",
    "chain_random": "at LMUL 8 three groups in flight need 24 registers against 16 shadow slots, so the "
    "third waits for a release; a load producer at LMUL 4 with an instruction between takes 4 cycles",
    "trap_consumer_shadowed": "a faulting load traps before it writes, so no younger consumer can have "
    "written shadow copies; the dot-product form of the case needs scp_mac",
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
        build_args=["-f", str(FILELIST), "--assert", "--coverage-user", "--coverage-line", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"],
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
