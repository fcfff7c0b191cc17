"""Smoke tests of amb_instr_state."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["sweep_and_latency", "frames_random", "frames_dense", "long_waits", "host_races", "bursts"]


@pytest.mark.parametrize("testcase", TESTS)
def test_st_smoke(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run(
        name="st_smoke",
        toplevel="amb_instr_state",
        sources=[RTL / "common" / "amb_ram_sp.v", RTL / "amb_instr_state.v"],
        test_module="tb_st_smoke",
        testcase=testcase,
        seed=5,
        checkers=["amb_instr_state_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "st_smoke" / testcase,
    )
