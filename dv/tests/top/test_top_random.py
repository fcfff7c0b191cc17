"""Constrained-random top-level traffic, one run per seed on the shared top build."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_top  # noqa: E402

@pytest.mark.parametrize("seed", [1101, 2202, 3303, 4404])
def test_random_line_rate(seed):
    run_top("tb_top_random", "random_line_rate", seed)
