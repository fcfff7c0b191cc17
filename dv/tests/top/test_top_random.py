"""Constrained-random top-level traffic, one run per seed on the shared top build."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import read_filelist, run  # noqa: E402

CHECKERS = sorted(p.name for p in (ROOT / "dv" / "sva").glob("*.sv"))


@pytest.mark.parametrize("seed", [1101, 2202, 3303, 4404])
def test_random_line_rate(seed):
    run(name="top", toplevel="amb_t2t", sources=read_filelist("amb_t2t"),
        test_module="tb_top_random", testcase="random_line_rate", seed=seed,
        checkers=CHECKERS, build_args=["--timing"])
