"""Risk gate header parser unit tests."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/amb_rg_parser.v"]
TESTS = ["headers_match", "forced_rejects", "not_checked", "session_table", "hitless_update",
         "truncation_and_padding", "inbound_kinds", "random_mix", "no_session_rejects",
         "payload_length_limits", "fcs_never_payload"]


@pytest.mark.parametrize("testcase", TESTS)
def test_rg_parser(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    checkers = ["amb_rg_parser_chk.sv"] if (ROOT / "dv/sva/amb_rg_parser_chk.sv").exists() else []
    run("rg_parser", "amb_rg_parser", SOURCES, "tb_rg_parser", testcase=testcase, seed=5,
        checkers=checkers, test_dir=ROOT / "build" / "sim" / "unit_rg_parser" / testcase)
