"""Worst-case verdict timing of the risk gate at DELAY 14, and lateness at DELAY 13.

The DELAY 14 run writes its worst margin to build/rg_delay_margin.txt, and the line is
printed at the end of the pytest run.
"""

import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402

RESULTS = ROOT / "build" / "sim" / "rg_delay"
MARGIN_FILE = ROOT / "build" / "rg_delay_margin.txt"


def margin_line(delay):
    path = RESULTS / ("margin_%d.json" % delay)
    if not path.exists():
        return "rg delay: DELAY %d, no margin measured (the simulation wrote no result)" % delay
    result = json.loads(path.read_text())
    return ("rg delay: DELAY %d, worst margin %s cycles over %d frames (%d rejected), "
            "verdict at most %s cycles after the last field byte, worst case %s" % (
                result["delay"], result["worst_margin"], result["frames"],
                result["rejected"], result["longest_after_last_byte"], result["worst_case"]))


def test_rg_delay_worst():
    (RESULTS / "margin_14.json").unlink(missing_ok=True)
    try:
        run_rg_top("tb_rg_delay_worst", "delay_worst_case", 1414, delay=14)
    finally:
        MARGIN_FILE.parent.mkdir(parents=True, exist_ok=True)
        MARGIN_FILE.write_text(margin_line(14) + "\n")
    result = json.loads((RESULTS / "margin_14.json").read_text())
    assert result["worst_margin"] >= 1


def test_rg_delay_short_late():
    run_rg_top("tb_rg_delay_worst", "delay_short_late", 1313, delay=13)
