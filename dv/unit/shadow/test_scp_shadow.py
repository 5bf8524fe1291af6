import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bench import run_bench  # noqa: E402


def test_scp_shadow():
    run_bench("tb_scp_shadow", ["rtl/scp_pkg.sv", "rtl/scp_shadow.sv", "dv/unit/shadow/tb_scp_shadow.sv"], seed=7)
