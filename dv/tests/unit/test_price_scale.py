"""Unit test of amb_price_scale."""

import os
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402


def test_price_scale():
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run(
        name="price_scale",
        toplevel="amb_price_scale",
        sources=[RTL / "amb_price_scale.v"],
        test_module="tb_price_scale",
        seed=7,
        checkers=["amb_price_scale_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "price_scale",
    )
