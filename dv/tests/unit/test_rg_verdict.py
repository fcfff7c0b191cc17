"""Unit test of amb_rg_verdict."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["frame_reasons", "default_pass", "message_reasons", "result_timing", "tcp_sequence",
         "late_flag", "host_sequence", "random_mix"]


@pytest.mark.parametrize("testcase", TESTS)
def test_rg_verdict(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="unit_rg_verdict",
        toplevel="amb_rg_verdict",
        sources=[RTL / "common" / "amb_fifo.v", RTL / "amb_rg_verdict.v"],
        test_module="tb_rg_verdict",
        testcase=testcase,
        seed=5,
        checkers=["amb_rg_verdict_chk.sv", "amb_fifo_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_rg_verdict" / testcase,
    )
    assert results
