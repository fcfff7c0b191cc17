"""Order-entry engine top-level tests on Verilator."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_oe_top  # noqa: E402

CASES = [
    ("handshake_and_one_message", 1),
    ("latency", 2),
    ("drops_of_every_reason", 3),
    ("speculative_commit_and_cancel", 4),
    ("resolve_with_the_first_beat", 5),
    ("group_reused_at_once", 6),
    ("one_ack_ends_64_messages", 7),
    ("receive_overlap_and_out_of_order", 8),
    ("close_and_peer_fin", 9),
    ("abort_with_messages_outstanding", 10),
    ("retransmission_after_timeout", 11),
    ("host_message_and_report", 12),
    ("raw_frames_both_ways", 13),
    ("register_defaults_and_refusals", 14),
    ("reset_in_mid_traffic", 15),
    ("access_in_the_first_cycle_after_reset", 16),
    ("gate_reject_rewinds", 17),
    ("late_payload_and_wrong_sum", 18),
    ("zero_window_and_probe", 19),
    ("resolve_timeout", 20),
    ("receive_checks_and_stray_segments", 21),
    ("fast_retransmit", 22),
    ("message_ended_early", 23),
    ("simultaneous_close", 24),
    ("window_update_after_delivery", 25),
    ("gate_ignores_resends_and_poisoned_frames", 26),
]


@pytest.mark.parametrize("testcase,seed", CASES)
def test_oe_basic(testcase, seed):
    run_oe_top("tb_oe_basic", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("random_traffic", 31),
    ("small_regions_and_backpressure", 2),
    ("small_rings_and_removals", 41),
    ("persist_behind_cancelled_groups", 42),
])
def test_oe_random(testcase, seed):
    run_oe_top("tb_oe_random", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("window_counts_the_acknowledged_segment", 51),
    ("ack_after_a_cancelled_frame", 52),
    ("ack_after_a_resolve_timeout", 53),
    ("window_update_after_a_cancelled_frame", 54),
    ("window_update_of_a_small_region", 55),
    ("no_probe_while_the_message_is_written", 56),
])
def test_oe_acks(testcase, seed):
    run_oe_top("tb_oe_acks", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("one_descriptor_three_messages", 81),
    ("one_descriptor_twenty_messages", 82),
    ("full_region_of_two", 83),
    ("full_region_of_four", 84),
    ("freed_descriptor_resend", 85),
    ("freed_descriptor_taken_again", 86),
    ("freed_descriptor_resend_first_resend", 88),
    ("freed_descriptor_taken_again_first_resend", 89),
    ("stream_through_two_descriptors", 87),
])
def test_oe_rings(testcase, seed):
    run_oe_top("tb_oe_rings", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("no_probe_behind_seven_busy_connections", 61),
    ("no_probe_behind_fifteen_busy_connections", 62),
    ("probe_while_the_message_exceeds_the_window", 63),
    ("probe_while_the_message_exceeds_the_window_fast_timer", 64),
    ("probe_after_the_first_message_is_acknowledged", 65),
    ("probe_after_the_first_message_is_acknowledged_fast_timer", 66),
])
def test_oe_persist(testcase, seed):
    run_oe_top("tb_oe_persist", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("go_back_first_message_fits", 61),
    ("go_back_first_message_too_long", 62),
    ("go_back_long_walk", 73),
    ("partial_ack_first_message_fits", 63),
    ("partial_ack_first_message_too_long", 64),
    ("gate_reject_first_message_fits", 65),
    ("gate_reject_first_message_too_long", 66),
    ("window_shrinks_and_grows", 67),
    ("host_message_fits", 68),
    ("host_message_too_long", 69),
    ("close_wait", 70),
    ("one_descriptor_region", 71),
    ("two_descriptor_region", 72),
])
def test_oe_persist_corners(testcase, seed):
    run_oe_top("tb_oe_persist_corners", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("probe_behind_a_cancelled_shorter_message", 61),
    ("no_probe_behind_a_cancelled_longer_message", 62),
    ("probe_after_an_ack_past_the_resends", 63),
    ("probe_after_an_ack_past_the_short_resends", 65),
    ("go_back_onto_a_removed_descriptor", 64),
])
def test_oe_persist_removed(testcase, seed):
    run_oe_top("tb_oe_persist_removed", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("probe_after_removed_messages", 81),
    ("probe_after_removed_messages_reports_held", 82),
    ("probe_after_removed_messages_across_the_ring_end", 88),
    ("probe_after_gate_rejected_messages", 83),
    ("probe_after_removed_messages_under_load", 84),
    ("probe_after_removed_messages_on_four_connections", 89),
    ("first_transmission_after_removed_messages", 87),
    ("no_probe_when_the_next_message_fits", 85),
    ("rto_registers_lowered_while_open", 86),
])
def test_oe_persist_late(testcase, seed):
    run_oe_top("tb_oe_persist_late", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("message_behind_a_removed_run/n=60", 91),
    ("message_behind_a_removed_run/n=400", 92),
])
def test_oe_removed_run(testcase, seed):
    run_oe_top("tb_oe_removed_run", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("removed_run_stress", 100),
    ("removed_run_stress", 102),
    ("removed_run_stress", 104),
])
def test_oe_removed_stress(testcase, seed):
    run_oe_top("tb_oe_removed_stress", testcase, seed)
