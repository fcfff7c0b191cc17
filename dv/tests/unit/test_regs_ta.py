"""Registers and table access unit tests on Verilator."""

import shutil
import subprocess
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


def _port_to_port(source, top, work):
    """Input ports of top with a combinational path to one of its output ports."""
    yosys = shutil.which("yosys")
    assert yosys, "yosys not found"
    listing = work / ("%s.paths" % top)
    script = ("read_verilog -sv -I %s %s; hierarchy -top %s; proc; flatten; memory; opt -fast; "
              "opt_clean; tee -q -o %s select -list o:* %%a %%cie* %%a i:* %%i" % (
                  ROOT / "rtl" / "include", source, top, listing))
    subprocess.run([yosys, "-q", "-p", script], check=True, capture_output=True)
    return sorted(line.strip().split("/", 1)[1] for line in listing.read_text().splitlines()
                  if line.strip())


def test_no_port_to_port_path(tmp_path):
    """Every output of the register and table access units comes from a flop."""
    # A module with one such path shows that the check finds them
    probe = tmp_path / "probe.v"
    probe.write_text("module probe (input clk, input a, input b, output y, output z);\n"
                     "  reg q;\n  always @(posedge clk) q <= b;\n"
                     "  assign y = ~a;\n  assign z = q;\nendmodule\n")
    assert _port_to_port(probe, "probe", tmp_path) == ["a"]
    for source, top in ((ROOT / "rtl/amb_regs.v", "amb_regs"),
                        (ROOT / "rtl/amb_table_access.v", "amb_table_access")):
        paths = _port_to_port(source, top, tmp_path)
        assert not paths, "%s: inputs with a path to an output: %s" % (top, ", ".join(paths))
