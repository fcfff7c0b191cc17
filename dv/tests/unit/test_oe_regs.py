"""Unit test of amb_oe_regs."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["reset_and_map", "init_done", "rw_fields", "tick", "conn_entries", "commands",
         "live_state", "host_messages", "raw_transmit", "raw_receive", "counters", "interrupt"]

SOURCES = [RTL / "common" / "amb_ram_sp.v", RTL / "common" / "amb_fifo.v",
           RTL / "amb_oe_regs_fifo.v", RTL / "amb_oe_regs_raw.v",
           RTL / "amb_oe_regs_entries.v", RTL / "amb_oe_regs_counters.v",
           RTL / "amb_oe_regs.v"]


@pytest.mark.parametrize("testcase", TESTS)
def test_oe_regs(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="unit_oe_regs",
        toplevel="amb_oe_regs",
        sources=SOURCES,
        test_module="tb_oe_regs",
        testcase=testcase,
        seed=5,
        checkers=["amb_oe_regs_chk.sv", "amb_fifo_chk.sv"],
        build_args=["--timing"],
        test_dir=ROOT / "build" / "sim" / "unit_oe_regs" / testcase,
    )
    assert results
