"""Registers and table access unit tests on Verilator."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
SOURCES = [ROOT / "rtl/amb_regs.v", ROOT / "rtl/amb_table_access.v", HERE / "amb_regs_ta_tb.v"]
CHECKERS = ["amb_regs_chk.sv", "amb_table_access_chk.sv"]


def _run(testcase):
    run("regs_ta", "amb_regs_ta_tb", SOURCES, "tb_regs_ta", testcase=testcase, seed=7,
        checkers=CHECKERS)


def test_reset_and_map():
    _run("test_reset_and_map")


def test_rw_fields():
    _run("test_rw_fields")


def test_kill():
    _run("test_kill")


def test_counters():
    _run("test_counters")


def test_cycle_and_timestamps():
    _run("test_cycle_and_timestamps")


def test_host_tx_ctrl():
    _run("test_host_tx_ctrl")


def test_table_commands():
    _run("test_table_commands")


def test_busy_refusals():
    _run("test_busy_refusals")


def test_init_wait():
    _run("test_init_wait")


def test_bank_swap():
    _run("test_bank_swap")


def test_random_registers():
    _run("test_random_registers")


def test_random_commands():
    _run("test_random_commands")
