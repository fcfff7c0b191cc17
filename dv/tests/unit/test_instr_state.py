"""Unit testbench of amb_instr_state."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, SVA, run  # noqa: E402

TESTS = ["init_sweep", "random_streams", "back_to_back", "long_wait", "host_in_window",
         "read_after_fail", "abandons", "join_rule", "early_records", "full_rate",
         "waiting_behind_other"]


@pytest.mark.parametrize("testcase", TESTS)
def test_instr_state(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    checkers = ["amb_instr_state_chk.sv"] if (SVA / "amb_instr_state_chk.sv").exists() else []
    results = run(
        name="unit_instr_state",
        toplevel="amb_instr_state",
        sources=[RTL / "common" / "amb_ram_sp.v", RTL / "amb_instr_state.v"]
        + sorted(RTL.glob("amb_st_*.v")),
        test_module="tb_instr_state",
        testcase=testcase,
        seed=3,
        checkers=checkers,
        test_dir=ROOT / "build" / "sim" / "unit_instr_state" / testcase,
    )
    assert results
