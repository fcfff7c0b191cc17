"""Unit test of amb_rg_check."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, SVA, run  # noqa: E402

TESTS = ["order_limits", "cumulative_limits", "each_reason", "first_reason_order", "saturation",
         "tokens", "release_own_session", "take_on_every_refill_phase", "random_mix"]


@pytest.mark.parametrize("testcase", TESTS)
def test_rg_check(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    checkers = ["amb_rg_check_chk.sv"] if (SVA / "amb_rg_check_chk.sv").exists() else []
    results = run(
        name="unit_rg_check",
        toplevel="amb_rg_check",
        sources=[RTL / "amb_rg_check.v"] + sorted(RTL.glob("amb_rg_check_*.v")),
        test_module="tb_rg_check",
        testcase=testcase,
        seed=3,
        checkers=checkers,
        test_dir=ROOT / "build" / "sim" / "unit_rg_check" / testcase,
    )
    assert results
