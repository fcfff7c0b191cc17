"""Unit test of amb_rg_state."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, SVA, run  # noqa: E402

TESTS = ["init_sweep", "limits_whole", "exposure_commands", "rg1_handoff", "discard_window",
         "host_races", "lookup_queue", "desc_no_charge", "random_mix"]


@pytest.mark.parametrize("testcase", TESTS)
def test_rg_state(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    checkers = ["amb_rg_state_chk.sv"] if (SVA / "amb_rg_state_chk.sv").exists() else []
    results = run(
        name="unit_rg_state",
        toplevel="amb_rg_state",
        sources=[RTL / "common" / "amb_ram_sp.v", RTL / "amb_rg_state.v"]
        + sorted(RTL.glob("amb_rg_state_*.v")),
        test_module="tb_rg_state",
        testcase=testcase,
        seed=3,
        checkers=checkers,
        test_dir=ROOT / "build" / "sim" / "unit_rg_state" / testcase,
    )
    assert results


@pytest.mark.parametrize("testcase", ["init_sweep", "host_races", "random_mix"])
def test_rg_state_macros(testcase):
    """The same unit with both RAMs tiled from fakeram macros, as synthesized."""
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    checkers = ["amb_rg_state_chk.sv"] if (SVA / "amb_rg_state_chk.sv").exists() else []
    results = run(
        name="unit_rg_state_macros",
        toplevel="amb_rg_state",
        sources=sorted((RTL / "common" / "fakeram").glob("*.v"))
        + [RTL / "common" / "amb_ram_sp.v", RTL / "amb_rg_state.v"]
        + sorted(RTL.glob("amb_rg_state_*.v")),
        test_module="tb_rg_state",
        testcase=testcase,
        seed=3,
        checkers=checkers,
        build_args=["-DAMB_RAM_MACROS"],
        test_dir=ROOT / "build" / "sim" / "unit_rg_state_macros" / testcase,
    )
    assert results
