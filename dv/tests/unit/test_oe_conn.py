"""Connection unit tests."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/common/amb_ram_sp.v", ROOT / "rtl/amb_oe_conn.v"]

CASES = [
    ("open_handshake", 1), ("syn_sent_drops", 1), ("retransmission_and_retry_limit", 1),
    ("ack_restarts_timer", 1), ("fast_retransmit", 1), ("active_close", 1),
    ("passive_close", 1), ("simultaneous_close", 1), ("rst_and_abort", 1),
    ("rewind_and_poisoned_end", 1), ("persist_probe", 1), ("skips_and_ring_wrap", 1),
    ("ack_meets_timeout", 1), ("owed_ack_meets_frame", 1), ("frame_event_rules", 1),
    ("head_passes_ptr_desc", 1), ("timer_bound_when_busy", 1),
    ("poisoned_frame_settles_nothing", 1), ("gate_reject_owes_ack", 1),
    ("persist_waits_for_fit", 1), ("persist_first_message_fits", 1),
    ("persist_after_lookup", 1), ("lookup_void_on_write", 1), ("lookup_held_by_admissions", 1),
    ("removed_shorter_at_max", 1), ("removed_longer_at_max", 1),
    ("go_back_onto_removed_head", 1), ("known_after_go_back", 1), ("rewind_at_max", 1),
    ("lookup_follows_head", 1), ("removed_messages_passed", 1),
    ("sixty_removed_before_next", 1), ("lookups_under_admissions", 1), ("full_ring_of_two", 1),
    ("ring_of_one", 1), ("rto_registers_lowered", 1), ("poisoned_end_across_ring_end", 1),
    ("lookup_waits_for_rewind", 1), ("rewind_after_open", 1),
    ("take_back_in_wrapped_ring_of_two", 1), ("jump_skip_moves_ptr_desc", 1),
    ("jump_in_small_region", 1),
    ("stale_jump_changes_nothing", 1),
    ("random_mix", 1), ("random_mix", 2), ("random_mix", 3),
]


@pytest.mark.parametrize("testcase,seed", CASES)
def test_oe_conn(testcase, seed):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run("oe_conn", "amb_oe_conn", SOURCES, "tb_oe_conn", testcase=testcase, seed=seed,
        checkers=["amb_oe_conn_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_conn" / f"{testcase}_{seed}")
