import fcntl
import os
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]


def build_and_run(top, sources, plusargs, build_flags=()):
    """Build a self-checking Verilator bench under build/unit/<name> and return its run.

    Tests of one bench may run in parallel pytest workers: the build holds the folder's lock alone,
    and each run holds it shared, so no worker relinks the binary while another starts or runs it.
    """
    build_dir = ROOT / "build" / "unit" / top.removeprefix("tb_")
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        build = subprocess.run(
            ["verilator", "--binary", "--timing", "--assert", *build_flags, "-j", os.environ.get("SCP_JOBS", "2"),
             "-Mdir", str(build_dir), f"-I{ROOT / 'dv' / 'unit'}", "--top-module", top, *sources],
            cwd=ROOT, capture_output=True, text=True)
        assert build.returncode == 0, build.stderr[-4000:]
        if os.environ.get("SCP_BUILD_ONLY"):
            pytest.skip("bench built, test not run")
        fcntl.flock(lock, fcntl.LOCK_SH)
        run = subprocess.run([str(build_dir / f"V{top}"), *plusargs], cwd=ROOT, capture_output=True, text=True,
                             timeout=300)
    assert run.returncode == 0, run.stdout[-4000:] + run.stderr[-4000:]
    return run


def run_bench(top, sources, seed):
    run = build_and_run(top, sources, [f"+verilator+seed+{seed}"])
    print(run.stdout)
    assert "PASS" in run.stdout
