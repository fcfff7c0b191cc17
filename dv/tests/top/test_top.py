"""Top-level tests of amb_t2t on Verilator, one build shared by every test."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_top  # noqa: E402


@pytest.mark.parametrize("testcase,seed", [
    ("smoke", 11),
    ("random_traffic", 202),
    ("failed_frames", 31),
    ("same_instrument", 44),
    ("cut_messages", 51),
    ("host_state_race", 61),
    ("multipliers", 71),
    ("max_frame_cap", 84),
    ("header_counters_of_cut_frames", 85),
    ("max_frame_write_during_a_frame", 86),
    ("abort_after_max_frame", 87),
])
def test_functional(testcase, seed):
    run_top("tb_top", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("latency", 94),
    ("throughput_min_frames", 92),
    ("throughput_max_frames", 93),
])
def test_performance(testcase, seed):
    run_top("tb_top_perf", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("reset_mid_traffic", 101),
    ("busy_refusals", 103),
    ("review_forwarding", 104),
    ("review_failed_read", 109),
    ("review_seq_gap", 106),
    ("bank_swap_race", 107),
    ("kill_switch", 108),
    ("sequence_wraps_one_byte", 114),
    ("sequence_wraps_two_and_four_bytes", 115),
    ("order_id_read_after_write", 116),
    ("feed_entries_clear_after_reset", 111),
    ("feed_entries_clear_after_reset", 112),
    ("feed_entries_clear_after_reset", 113),
])
def test_control(testcase, seed):
    run_top("tb_top_control", testcase, seed)
