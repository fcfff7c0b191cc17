"""Unit tests of amb_rg_extract."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, SVA, run  # noqa: E402

TESTS = ["table_access", "descriptor_row_merge", "classes_and_types", "field_values",
         "offsets_and_straddles", "line_rate_and_cap", "framing_errors", "descriptor_faults",
         "worst_case_timing", "two_in_one_word", "random_mix", "random_dense",
         "fields_past_the_end"]


def sources():
    return [RTL / "common" / "amb_ram_sp.v", RTL / "amb_rg_extract_capture.v",
            RTL / "amb_rg_extract_fields.v", RTL / "amb_rg_extract.v"]


@pytest.mark.parametrize("testcase", TESTS)
def test_rg_extract(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    checkers = [c for c in ["amb_rg_extract_chk.sv"] if (SVA / c).exists()]
    results = run(
        name="unit_rg_extract",
        toplevel="amb_rg_extract",
        sources=sources(),
        test_module="tb_rg_extract",
        testcase=testcase,
        seed=3,
        checkers=checkers,
        test_dir=ROOT / "build" / "sim" / "unit_rg_extract" / testcase,
    )
    assert results
