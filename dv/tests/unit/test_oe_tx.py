"""Unit test of amb_oe_tx."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["kinds", "payload_lengths", "long_payload", "hold_commit", "hold_cancel",
         "abort_on_wire",
         "max_frame_timeout", "raw_frames", "start_latency", "back_to_back", "random_mix",
         "reset_mid_frame"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_tx(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="unit_oe_tx",
        toplevel="amb_oe_tx",
        sources=[RTL / "amb_oe_tx_xgmii.v", RTL / "amb_oe_tx_payload.v", RTL / "amb_oe_tx.v"],
        test_module="tb_oe_tx",
        testcase=testcase,
        seed=3,
        checkers=["amb_oe_tx_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_tx" / testcase,
    )
    assert results
