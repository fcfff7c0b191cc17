"""Order-entry engine and risk gate system tests on Verilator."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_oe_rg_top  # noqa: E402


@pytest.mark.parametrize("testcase,seed", [
    ("orders_through_the_gate", 1),
    ("wrong_sum_resend_rejected", 2),
    ("first_of_three_rejected", 3),
    ("wrong_sum_behind_a_waiting_message", 4),
    ("mixed_traffic", 5),
    ("wrong_sum_resend_behind_a_charge", 6),
    ("first_of_three_reuse_at_once", 7),
    ("speculative_groups_behind_the_gate", 8),
    ("retransmission_waits_for_the_first_frame", 9),
    ("rejected_retransmission_keeps_the_message", 10),
    ("abort_with_a_reject_in_flight", 11),
    ("ack_after_a_gate_reject", 12),
])
def test_oe_system(testcase, seed):
    run_oe_rg_top("tb_oe_system", testcase, seed)
