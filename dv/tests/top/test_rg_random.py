"""Constrained-random risk gate traffic at line rate, one run per seed on the gate top."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402


@pytest.mark.parametrize("seed", [5101, 5202, 5303, 5404])
def test_rg_random(seed):
    run_rg_top("tb_rg_random", "random_line_rate", seed)
