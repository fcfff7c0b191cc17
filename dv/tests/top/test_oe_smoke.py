"""Order-entry engine top-level smoke test on Verilator."""

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_oe_top  # noqa: E402


def test_oe_smoke():
    run_oe_top("tb_oe_smoke", "smoke", 1)
