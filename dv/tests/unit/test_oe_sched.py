"""Scheduler unit tests, with the connection unit wired to it."""

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/common/amb_ram_sp.v", ROOT / "rtl/amb_oe_conn.v", ROOT / "rtl/amb_oe_sched.v",
           HERE / "amb_oe_sched_tb.v"]

CASES = ["cut_through_latency", "backlog_and_order", "losses_and_go_back", "control_segments",
         "wait_bound", "gate_hold", "rewind_removes", "starved_classes",
         "queued_first_transmissions", "ring_of_one", "full_ring", "wrap_only_read",
         "probe_behind_removed", "control_not_first", "removed_run_lookup",
         "late_front_looking", "late_front_held", "lookup_answer_dropped"]


@pytest.mark.parametrize("testcase", CASES)
def test_oe_sched(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run("oe_sched", "amb_oe_sched_tb", SOURCES, "tb_oe_sched", testcase=testcase, seed=1,
        checkers=["amb_oe_conn_chk.sv", "amb_oe_sched_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_sched" / testcase)
