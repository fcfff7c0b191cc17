"""The unit path check: its table parser, its comparison and its Yosys cone search."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))

import unit_paths  # noqa: E402

SAMPLE = ROOT / "dv" / "tests" / "cases" / "unit_paths_sample.v"

GOOD = """Title
=====

Unit boundaries
---------------

Some words.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Inputs
     - Reason
   * - ``amb_commit_ctrl``
     - ``cc_ord_valid``
     - ``rg_kill``
     - kill acts in its first
       cycle
   * - ``amb_regs``
     - ``prdata``
     - ``paddr``, ``psel``
     - decoded in the access cycle

Next
----
"""


def test_parse_good_table():
    listed = unit_paths.parse_list(GOOD, unit_paths.T2T_UNITS)
    assert listed == {("amb_commit_ctrl", "cc_ord_valid"): {"rg_kill"},
                      ("amb_regs", "prdata"): {"paddr", "psel"}}


@pytest.mark.parametrize("old,new,message", [
    ("     - ``rg_kill``\n", "     - rg_kill\n", "not a list of port names"),
    ("   * - ``amb_regs``", "   * - ``amb_nothing``", "unknown unit"),
    ("     - decoded in the access cycle\n", "", "row has 3 cells"),
    ("       cycle\n", "    cycle\n", "unparsed table line"),
    ("     - ``prdata``", "     - ``prdata``, ``pslverr``", "not one port name"),
    ("   * - ``amb_regs``\n     - ``prdata``", "   * - ``amb_commit_ctrl``\n     - ``cc_ord_valid``",
     "listed twice"),
    ("Unit boundaries\n---", "Unit edges\n---", "no section"),
    ("   :header-rows: 1\n", "", "header-rows"),
])
def test_parse_rejects(old, new, message):
    text = GOOD.replace(old, new)
    assert text != GOOD
    with pytest.raises(unit_paths.TableError, match=message):
        unit_paths.parse_list(text, unit_paths.T2T_UNITS)


def test_units_of_the_other_block_are_rejected():
    with pytest.raises(unit_paths.TableError, match="unknown unit"):
        unit_paths.parse_list(GOOD, unit_paths.RG_UNITS)
    gate = GOOD.replace("``amb_regs``", "``amb_rg_regs``")
    assert ("amb_rg_regs", "prdata") in unit_paths.parse_list(
        gate.replace("``amb_commit_ctrl``", "``amb_rg_delay``"), unit_paths.RG_UNITS)


def test_compare_both_ways():
    listed = {("amb_regs", "prdata"): {"paddr", "psel"}}
    found = {("amb_regs", "prdata"): {"paddr", "pwrite"},
             ("amb_tx_mac", "tx_ord_ready"): {"cc_ord_valid"}}
    problems = unit_paths.compare(listed, found, unit_paths.T2T_UNITS)
    assert problems == [
        "amb_tx_mac: cc_ord_valid to tx_ord_ready is not listed",
        "amb_regs: pwrite to prdata is not listed",
        "amb_regs: psel to prdata is listed but not in the design",
    ]
    assert unit_paths.compare(found, found, unit_paths.T2T_UNITS) == []


def test_cones_stop_at_flops_and_memories(tmp_path):
    found = unit_paths.find_paths("unit_paths_sample", [SAMPLE], "rtl/include", tmp_path)
    assert found == {("unit_paths_sample", "y"): {"a", "b"}}


def test_section_without_a_table_lists_nothing():
    text = GOOD[:GOOD.index(".. list-table::")] + "Next\n----\n"
    assert unit_paths.parse_list(text, unit_paths.T2T_UNITS) == {}
    twice = GOOD.replace("Next\n----\n", GOOD[GOOD.index(".. list-table::"):])
    with pytest.raises(unit_paths.TableError, match="expected one list-table"):
        unit_paths.parse_list(twice, unit_paths.T2T_UNITS)


def test_engine_table_is_empty():
    doc, units = unit_paths.BLOCKS["amb_oe"]
    assert "amb_oe_regs" in units and "amb_rx_mac" not in units
    assert unit_paths.parse_list(doc.read_text(), units) == {}


@pytest.mark.parametrize("block,row", [
    ("amb_t2t", ("amb_commit_ctrl", "cc_ord_valid")),
    ("amb_rg", ("amb_rg_delay", "rd_late")),
])
def test_design_table_parses(block, row):
    doc, units = unit_paths.BLOCKS[block]
    listed = unit_paths.parse_list(doc.read_text(), units)
    assert row in listed
    assert {unit for unit, _ in listed} <= set(units)


def test_unknown_file_list_fails(monkeypatch, capsys):
    monkeypatch.setattr(sys, "argv", ["unit_paths.py", "rtl/amb_other.f"])
    assert unit_paths.main() == 1
    assert "no unit list for rtl/amb_other.f" in capsys.readouterr().out
