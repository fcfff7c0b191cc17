"""Order-entry engine latency and throughput tests on Verilator."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_oe_top  # noqa: E402

FIGURES = ROOT / "build" / "perf"

CASES = [
    ("latency_sweep", 41),
    ("throughput_send", 42),
    ("throughput_receive", 43),
    ("oe1_whole_store", 44),
    ("oe1_equal_split", 45),
    ("wait_bound_under_a_burst", 46),
]


@pytest.mark.parametrize("testcase,seed", CASES)
def test_oe_perf(testcase, seed):
    figure = FIGURES / f"{testcase}.txt"
    figure.unlink(missing_ok=True)
    try:
        run_oe_top("tb_oe_perf", testcase, seed)
    finally:
        # The measured figure goes into the pytest report, pass or fail
        if figure.exists():
            print(figure.read_text().strip())
