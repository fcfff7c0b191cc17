"""Risk gate table commands against back-to-back frames at the 2,048-byte MAX_FRAME."""

import json
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402

RESULTS = ROOT / "build" / "sim" / "rg_busy" / "longest.json"


def test_rg_busy():
    RESULTS.unlink(missing_ok=True)
    try:
        run_rg_top("tb_rg_busy", "busy_against_longest_frames", 81)
    finally:
        if RESULTS.exists():
            result = json.loads(RESULTS.read_text())
            for kind, longest in result["longest"].items():
                print("rg busy: %s longest %d cycles (at %s)"
                      % (kind, longest["cycles"], longest["point"]))
