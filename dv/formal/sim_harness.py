import os
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"
JOBS = os.environ.get("SCP_JOBS", "2")
SOURCES = [
    ROOT / "rtl" / "scp_pkg.sv",
    HERE / "scp_formal_pkg.sv",
    ROOT / "rtl" / "scp_shadow.sv",
    ROOT / "rtl" / "scp_seq.sv",
    ROOT / "rtl" / "scp_seq_board.sv",
    ROOT / "rtl" / "scp_seq_disp.sv",
    ROOT / "rtl" / "scp_seq_disp_alu.sv",
    ROOT / "rtl" / "scp_seq_disp_mac.sv",
    ROOT / "rtl" / "scp_seq_disp_rq.sv",
    ROOT / "rtl" / "scp_seq_disp_perm.sv",
    ROOT / "rtl" / "scp_seq_disp_mask.sv",
    ROOT / "rtl" / "scp_seq_disp_lsu.sv",
    ROOT / "rtl" / "scp_seq_entry.sv",
    ROOT / "rtl" / "scp_seq_window.sv",
    HERE / "scp_window_env.sv",
]
CYCLES = 40000

# named seeds, each a separate run of every harness
SEEDS = {"window_fill": 11, "trap_burst": 4093, "slow_commit": 77031}


@pytest.fixture(scope="module", params=["scp_window_proof"])
def harness(request):
    name = request.param
    tool = shutil.which("verilator")
    if tool is None:
        pytest.fail("verilator is not on PATH")
    build = BUILD / f"sim_{name}"
    shutil.rmtree(build, ignore_errors=True)
    build.mkdir(parents=True)
    result = subprocess.run(
        [tool, "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-j", JOBS, f"-I{HERE}",
         f"-I{ROOT / 'dv' / 'unit'}", "--x-initial", "unique", "--x-assign", "unique",
         f"-DHARNESS={name}", "--top-module", "scp_formal_sim", "-Mdir", str(build),
         *map(str, SOURCES), str(HERE / f"{name}.sv"), str(HERE / "scp_formal_sim.sv")],
        capture_output=True, text=True, check=False)
    if result.returncode != 0:
        pytest.fail(f"{name} does not build:\n{result.stderr[-2000:]}")
    return build / "Vscp_formal_sim"


@pytest.mark.parametrize("seed", SEEDS.values(), ids=SEEDS.keys())
def test_harness(harness, seed):
    result = subprocess.run(
        [str(harness), f"+cycles={CYCLES}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        capture_output=True, text=True, check=False, timeout=600)
    output = result.stdout + result.stderr
    assert result.returncode == 0, output[-3000:]
    assert "scp_formal_sim passed" in output, output[-3000:]
    assert "Assertion failed" not in output and "%Error" not in output, output[-3000:]
