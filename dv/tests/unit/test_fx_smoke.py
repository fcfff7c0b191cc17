"""Smoke tests of amb_field_extract."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["directed_latency", "random_packets", "back_to_back_small", "malformed_and_unknown",
         "cut_frames", "host_port"]


@pytest.mark.parametrize("testcase", TESTS)
def test_fx_smoke(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run(
        name="fx_smoke",
        toplevel="amb_field_extract",
        sources=[RTL / "common" / "amb_ram_sp.v", RTL / "amb_fx_capture.v", RTL / "amb_fx_frame.v",
                 RTL / "amb_fx_fields.v", RTL / "amb_field_extract.v"],
        test_module="tb_fx_smoke",
        testcase=testcase,
        seed=7,
        checkers=["amb_field_extract_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "fx_smoke" / testcase,
    )
