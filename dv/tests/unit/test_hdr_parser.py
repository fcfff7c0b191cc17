"""Header parser unit tests."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/amb_hdr_parser.v"]


def _run(testcase):
    run("hdr_parser", "amb_hdr_parser", SOURCES, "tb_hdr_parser", testcase=testcase,
        seed=7, checkers=["amb_hdr_parser_chk.sv"], test_dir=HERE)


def test_headers_match():
    _run("headers_match")


def test_header_errors():
    _run("header_errors")


def test_feed_table():
    _run("feed_table")


def test_truncation():
    _run("truncation")


def test_sequence_numbers():
    _run("sequence_numbers")


def test_verdict_stream():
    _run("verdict_stream")


def test_host_during_frame():
    _run("host_during_frame")


def test_fields_past_frame_end():
    _run("fields_past_frame_end")


def test_type_valid_reset():
    _run("type_valid_reset")


def test_sequence_wrap():
    _run("sequence_wrap")
