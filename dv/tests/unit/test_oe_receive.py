"""Order-entry receive unit tests."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/common/amb_ram_sp.v", ROOT / "rtl/amb_oe_receive.v"]
TESTS = ["in_order", "trim_and_order", "fin_and_states", "closed_mid_segment",
         "drops_and_failures", "window_limits", "acknowledged_window", "small_region_update",
         "regions_wrap", "line_rate"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_receive(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run("oe_receive", "amb_oe_receive", SOURCES, "tb_oe_receive", testcase=testcase, seed=9,
        checkers=["amb_oe_receive_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_receive" / testcase)
