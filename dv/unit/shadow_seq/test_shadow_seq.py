import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit_shadow_seq"
RTL = [ROOT / "rtl" / name for name in ("scp_pkg.sv", "scp_shadow.sv", "scp_seq.sv", "scp_seq_board.sv", "scp_seq_disp.sv",
                                         "scp_seq_disp_alu.sv", "scp_seq_disp_mac.sv", "scp_seq_disp_rq.sv",
                                         "scp_seq_disp_perm.sv", "scp_seq_disp_mask.sv", "scp_seq_disp_lsu.sv",
                                         "scp_seq_entry.sv", "scp_seq_window.sv")]
VERILATOR_SEED = 29
JOBS = os.environ.get("SCP_JOBS", "2")


def run(toplevel, sources, module, build):
    sys.path.insert(0, str(HERE))
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(JOBS)
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(sources=sources, includes=[HERE.parent], hdl_toplevel=toplevel, build_dir=build,
                 build_args=["--assert", "-Wno-fatal", "-j", JOBS, "--x-assign", "unique", "--x-initial", "unique"])
    results = runner.test(test_module=module, hdl_toplevel=toplevel, build_dir=build, test_dir=build,
                          seed=VERILATOR_SEED,
                          plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{VERILATOR_SEED}"])
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} tests failed, see {results}"


def test_shadow_seq():
    run("tb_shadow_seq", RTL + [HERE / "tb_shadow_seq.sv"], "shadow_seq_tests", BUILD / "pair")

