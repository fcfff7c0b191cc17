"""Unit test of amb_oe_accept."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["admission_drops", "payload_buffer", "deadline_and_early_end", "resolve_groups",
         "gate_rejects", "abort_and_acks", "resolve_timeout", "host_messages", "random_mix",
         "open_and_bypass", "random_events", "random_small_regions",
         "report_rate", "one_descriptor_region", "full_region_of_two", "persist_lookup",
         "sched_lookup", "freed_while_on_wire", "random_tiny_regions", "report_poison_edge",
         "rewind_merge_equal", "gate_reject_full_two", "ready_while_filling",
         "rows_during_host_copy"]

SOURCES = [RTL / "common" / "amb_ram_sp.v", RTL / "common" / "amb_fifo.v",
           RTL / "amb_oe_accept_find.v", RTL / "amb_oe_accept_desc.v",
           RTL / "amb_oe_accept_fill.v", RTL / "amb_oe_accept_store.v",
           RTL / "amb_oe_gate_queue.v", RTL / "amb_oe_accept_walker.v",
           RTL / "amb_oe_accept.v"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_accept(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="unit_oe_accept",
        toplevel="amb_oe_accept",
        sources=SOURCES,
        test_module="tb_oe_accept",
        testcase=testcase,
        seed=7,
        checkers=["amb_oe_accept_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_accept" / testcase,
    )
    assert results
