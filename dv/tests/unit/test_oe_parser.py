"""Order-entry receive parser unit tests."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/amb_oe_parser.v"]
TESTS = ["matched_segments", "options_and_mss", "raw_frames", "receive_errors", "line_rate",
         "random_mix"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_parser(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run("oe_parser", "amb_oe_parser", SOURCES, "tb_oe_parser", testcase=testcase, seed=7,
        checkers=["amb_oe_parser_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_parser" / testcase)
