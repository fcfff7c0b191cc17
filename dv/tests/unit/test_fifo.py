"""Unit test of amb_fifo."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent

# The two shapes the verdict unit uses, and the smallest
SHAPES = [(81, 8, 3), (64, 16, 4), (5, 2, 1)]


@pytest.mark.parametrize("width,depth,aw", SHAPES,
                         ids=["%dx%d" % (w, d) for w, d, _ in SHAPES])
def test_fifo(width, depth, aw):
    run("fifo_%dx%d" % (width, depth), "amb_fifo", [ROOT / "rtl/common/amb_fifo.v"], "tb_fifo",
        parameters={"WIDTH": width, "DEPTH": depth, "AW": aw}, seed=9,
        checkers=["amb_fifo_chk.sv"], test_dir=HERE)
