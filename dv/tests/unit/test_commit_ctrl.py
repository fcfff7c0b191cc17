"""Commit control unit tests."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

SOURCES = [ROOT / "rtl/amb_commit_ctrl.v"]


def _run(testcase):
    run("commit_ctrl", "amb_commit_ctrl", SOURCES, "tb_commit_ctrl", testcase=testcase,
        seed=7, checkers=["amb_commit_ctrl_chk.sv"])


def test_handover_latency_and_order_ids():
    _run("handover_latency_and_order_ids")


def test_kill_switch():
    _run("kill_switch")


def test_token_bucket():
    _run("token_bucket")


def test_queue_full():
    _run("queue_full")


def test_send_and_poison():
    _run("send_and_poison")


def test_wait_for_check():
    _run("wait_for_check")


def test_random_against_model():
    _run("random_against_model")
