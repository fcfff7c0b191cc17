"""Order-entry delivery unit tests."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/common/amb_fifo.v", ROOT / "rtl/amb_oe_deliver.v"]
TESTS = ["segments_in_order", "end_of_stream", "round_robin", "line_rate", "regions_wrap",
         "busy_receive"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_deliver(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run("oe_deliver", "amb_oe_deliver", SOURCES, "tb_oe_deliver", testcase=testcase, seed=3,
        checkers=["amb_oe_deliver_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_deliver" / testcase)
