"""Unit tests of amb_field_extract."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import RTL, SVA, run  # noqa: E402

TESTS = ["random_layouts", "type_offsets_and_early_fields", "back_to_back_short_messages",
         "field_straddles_packet_end", "cut_packets", "malformed_and_unknown",
         "table_readback_and_timing", "cut_inside_word", "two_byte_codes_one_bit_apart",
         "withdrawn_match"]


def sources():
    extra = sorted(p for p in RTL.glob("amb_fx_*.v"))
    return [RTL / "common" / "amb_ram_sp.v", RTL / "amb_field_extract.v"] + extra


def checkers():
    return [c for c in ["amb_field_extract_chk.sv"] if (SVA / c).exists()]


@pytest.mark.parametrize("testcase", TESTS)
def test_field_extract(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="unit_field_extract",
        toplevel="amb_field_extract",
        sources=sources(),
        test_module="tb_field_extract",
        testcase=testcase,
        seed=5,
        checkers=checkers(),
        test_dir=RTL.parent / "build" / "sim" / "unit_field_extract" / testcase,
    )
    _check(results)


def _check(results):
    import xml.etree.ElementTree as ET
    root = ET.parse(results).getroot()
    failures = [tc.get("name") for tc in root.iter("testcase")
                if tc.find("failure") is not None or tc.find("error") is not None]
    ran = [tc.get("name") for tc in root.iter("testcase")]
    assert ran, "no cocotb test ran"
    assert not failures, "failed: %s" % failures
