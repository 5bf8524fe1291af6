import os
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "unit" / "shadow"
SOURCES = ["rtl/scp_pkg.sv", "rtl/scp_shadow.sv", "dv/unit/shadow/tb_scp_shadow.sv"]


def test_scp_shadow():
    BUILD.mkdir(parents=True, exist_ok=True)
    build = subprocess.run(
        ["verilator", "--binary", "--timing", "--assert", "-j", os.environ.get("SCP_JOBS", "2"),
         "-Mdir", str(BUILD), "--top-module", "tb_scp_shadow", *SOURCES],
        cwd=ROOT, capture_output=True, text=True)
    assert build.returncode == 0, build.stderr[-4000:]

    run = subprocess.run([str(BUILD / "Vtb_scp_shadow"), "+verilator+seed+7"],
                         cwd=ROOT, capture_output=True, text=True, timeout=300)
    print(run.stdout)
    assert run.returncode == 0, run.stdout[-4000:] + run.stderr[-4000:]
    assert "PASS" in run.stdout
