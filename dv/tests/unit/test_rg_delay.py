"""Delay line unit tests."""

import os
import subprocess
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/amb_rg_delay.v"]

# The shipped delay, the range ends, and a short delay where late actions are legal
CASES = [
    (14, "pass_frames"), (14, "poison_lanes"), (14, "aborts_and_short_frames"),
    (14, "queue_limit"), (14, "reset_behaviour"), (14, "random_mix"),
    (16, "poison_lanes"), (16, "random_mix"),
    (2, "poison_lanes"), (2, "aborts_and_short_frames"), (2, "reset_behaviour"),
    (2, "random_mix"),
    (6, "late_actions"), (6, "late_behind_owed_frame"), (6, "random_mix"),
]


@pytest.mark.parametrize("delay,testcase", CASES)
def test_rg_delay(delay, testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run(f"rg_delay_{delay}", "amb_rg_delay", SOURCES, "tb_rg_delay", parameters={"DELAY": delay},
        testcase=testcase, seed=3, checkers=["amb_rg_delay_chk.sv"],
        test_dir=ROOT / "build" / "sim" / f"unit_rg_delay_{delay}" / testcase)


@pytest.mark.parametrize("delay", [1, 17])
def test_rg_delay_out_of_range(delay):
    """A delay outside 2 to 16 stops elaboration."""
    result = subprocess.run(
        ["verilator", "--lint-only", "-Wall", f"-I{ROOT / 'rtl/include'}", f"-GDELAY={delay}",
         "--top-module", "amb_rg_delay", str(SOURCES[0])],
        capture_output=True, text=True, cwd=ROOT, check=False)
    assert result.returncode != 0
    assert "amb_rg_delay_range_2_to_16" in result.stderr
