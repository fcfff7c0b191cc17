"""Unit test of amb_rg_regs."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["reset_and_map", "rw_fields", "max_frame_limit", "kill", "init_done", "cycle_counter",
         "counters", "reject_log", "table_commands", "table_errors", "busy_refusals",
         "request_gap"]


@pytest.mark.parametrize("testcase", TESTS)
def test_rg_regs(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="unit_rg_regs",
        toplevel="amb_rg_regs",
        sources=[RTL / "amb_rg_regs.v"],
        test_module="tb_rg_regs",
        testcase=testcase,
        seed=3,
        checkers=["amb_rg_regs_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_rg_regs" / testcase,
    )
    assert results
