"""Risk gate top-level cases for the gate's cover points."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402


@pytest.mark.parametrize("testcase,seed", [
    ("pending_table_at_line_rate", 71),
    ("check_inside_a_commit", 72),
    ("host_command_between_commits", 73),
    ("full_log_pop_in_verdict_cycle", 74),
])
def test_rg_cover(testcase, seed):
    run_rg_top("tb_rg_cover", testcase, seed)
