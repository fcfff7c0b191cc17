"""Risk gate top-level field capture and exposure width cases."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402


@pytest.mark.parametrize("testcase,seed", [
    ("instr_every_lane", 131),
    ("side_every_lane", 132),
    ("price_every_lane", 133),
    ("qty_every_lane", 134),
    ("signed_fields", 135),
    ("far_offsets", 136),
    ("shared_bytes", 137),
    ("fixed_side", 138),
    ("dense_frames", 139),
    ("wide_exposure_and_limits", 140),
])
def test_rg_capture(testcase, seed):
    run_rg_top("tb_rg_capture", testcase, seed)
