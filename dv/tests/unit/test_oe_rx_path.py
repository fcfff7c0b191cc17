"""Order-entry receive path tests, from the XGMII pins to the consumer port."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/common/amb_ram_sp.v", ROOT / "rtl/common/amb_fifo.v",
           ROOT / "rtl/amb_rx_mac.v", ROOT / "rtl/amb_oe_parser.v", ROOT / "rtl/amb_oe_receive.v",
           ROOT / "rtl/amb_oe_deliver.v", HERE / "amb_oe_rx_path_tb.v"]
CHECKERS = ["amb_oe_parser_chk.sv", "amb_oe_receive_chk.sv", "amb_oe_deliver_chk.sv"]
TESTS = ["stream_with_errors", "minimum_frames_at_line_rate", "full_frames_at_line_rate",
         "short_gaps"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_rx_path(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run("oe_rx_path", "amb_oe_rx_path_tb", SOURCES, "tb_oe_rx_path", testcase=testcase, seed=4,
        checkers=CHECKERS, test_dir=ROOT / "build" / "sim" / "unit_oe_rx_path" / testcase)
