"""Top-level corner cases and cover point cases on the shared top build."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_top  # noqa: E402

@pytest.mark.parametrize("testcase,seed", [
    ("max_inbound_poison", 121),
    ("rate_limit", 122),
])
def test_cover(testcase, seed):
    run_top("tb_top_cover", testcase, seed)
