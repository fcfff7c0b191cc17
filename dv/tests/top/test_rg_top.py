"""Risk gate top-level tests on Verilator, one build per DELAY value."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_rg_top  # noqa: E402


@pytest.mark.parametrize("testcase,seed", [
    ("smoke", 1),
    ("frame_reasons", 2),
    ("message_reasons", 3),
    ("log_and_interrupt", 4),
    ("counters_and_clear", 5),
    ("registers", 6),
    ("aborted_frames", 7),
    ("default_action_and_arp", 8),
    ("reset_in_traffic", 9),
])
def test_rg_basic(testcase, seed):
    run_rg_top("tb_rg_basic", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("limits_at_the_edges", 21),
    ("multiplier_and_signed_fields", 22),
    ("tcp_rules", 23),
    ("host_exposure_commands", 24),
    ("rate_buckets", 25),
    ("message_header_layouts", 26),
    ("refill_phase_and_order", 27),
])
def test_rg_checks(testcase, seed):
    run_rg_top("tb_rg_checks", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("last_field_in_last_byte", 41),
    ("eight_short_orders_per_frame", 47),
    ("host_sequence_racing_a_segment", 48),
    ("rejected_segment_then_retransmission", 42),
    ("bad_fcs_on_a_rejected_frame", 43),
    ("host_release_racing_a_charge", 44),
    ("limit_write_racing_traffic", 45),
    ("kill_during_a_frame", 46),
    ("session_and_descriptor_writes_racing_frames", 49),
    ("key_move_racing_traffic", 50),
    ("rg1_back_to_back_charges_every_gap", 51),
    ("rg2_session_rewrite_racing_tcp", 52),
    ("rg3_cancels_while_killed", 53),
    ("rg4_two_connections_one_port", 54),
    ("rg5_bad_preamble_with_good_fcs", 55),
    ("max_frame_write_during_a_frame", 56),
])
def test_rg_corners(testcase, seed):
    run_rg_top("tb_rg_corners", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("cut_messages_at_every_byte", 71),
    ("max_frame_cuts_a_message", 72),
    ("clear_in_a_busy_cycle", 73),
    ("aborts_and_runts_at_every_length", 74),
])
def test_rg_counters(testcase, seed):
    run_rg_top("tb_rg_counters", testcase, seed)


def test_rg_late():
    run_rg_top("tb_rg_late", "late_verdicts", 61, delay=13)
