import os
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "unit" / "seq"
SOURCES = ["rtl/scp_pkg.sv", "rtl/scp_seq.sv", "dv/unit/seq/tb_scp_seq.sv"]


def test_scp_seq():
    BUILD.mkdir(parents=True, exist_ok=True)
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-j", os.environ.get("SCP_JOBS", "2"),
         "-Mdir", str(BUILD), "--top-module", "tb_scp_seq", *SOURCES],
        cwd=ROOT, capture_output=True, text=True)
    assert build.returncode == 0, build.stderr[-4000:]

    run = subprocess.run([str(BUILD / "Vtb_scp_seq"), "+verilator+seed+7"],
                         cwd=ROOT, capture_output=True, text=True, timeout=300)
    print(run.stdout)
    assert run.returncode == 0, run.stdout[-4000:] + run.stderr[-4000:]
    assert "PASS" in run.stdout
