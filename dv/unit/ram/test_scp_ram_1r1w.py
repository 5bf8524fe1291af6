import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bench import run_bench  # noqa: E402

SOURCES = [
    "rtl/ram/scp_ram_1r1w.sv",
    "rtl/ram/sim/fakeregfile_64x64.v",
    "rtl/ram/sim/fakeregfile_128x64.v",
    "dv/unit/ram/tb_scp_ram_1r1w.sv",
]


def test_scp_ram_1r1w():
    run_bench("tb_scp_ram_1r1w", SOURCES, seed=1)
