import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bench import run_bench  # noqa: E402


def test_scp_seq():
    dispatch = [f"rtl/scp_seq_disp_{unit}.sv" for unit in ("alu", "mac", "rq", "perm", "mask", "lsu")]
    run_bench("tb_scp_seq", ["rtl/scp_pkg.sv", "rtl/scp_seq.sv", "rtl/scp_seq_board.sv", "rtl/scp_seq_disp.sv",
                             *dispatch, "rtl/scp_seq_entry.sv", "rtl/scp_seq_window.sv", "dv/unit/seq/tb_scp_seq.sv"],
              seed=7)
