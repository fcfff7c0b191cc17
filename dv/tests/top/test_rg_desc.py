"""Risk gate top-level descriptor write cases."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402


@pytest.mark.parametrize("testcase,seed", [
    ("every_descriptor_of_a_row_in_turn", 111),
    ("descriptor_write_after_frame_end", 112),
    ("descriptor_write_inside_a_frame", 113),
    ("descriptor_writes_racing_other_rows", 114),
])
def test_rg_desc(testcase, seed):
    run_rg_top("tb_rg_desc", testcase, seed)
