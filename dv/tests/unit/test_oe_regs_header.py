"""Check sw/amb_oe_regs.h against the engine's register map, encodings and specification."""

import re
from pathlib import Path

import test_regs_header as base

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "oe_interface.rst"
HEADER = ROOT / "sw" / "amb_oe_regs.h"
REGMAP = ROOT / "rtl" / "include" / "amb_oe_regmap.vh"
DEFS = ROOT / "rtl" / "include" / "amb_oe_defs.vh"

# Encodings of the defines file that software needs
DEFS_PREFIXES = ("AMB_OE_ST_", "AMB_OE_CMD_", "AMB_OE_RSN_", "AMB_OE_RAW_NOT_TCP", "AMB_OE_RAW_NO_CONN",
                 "AMB_OE_HMSG_WORDS", "AMB_OE_RAW_WORDS", "AMB_OE_HREP_DEPTH", "AMB_OE_MSS_MAX")


def localparams(path):
    values = {}
    for name, value in re.findall(r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(\w+)\s*=\s*"
                                  r"([^;]+);", path.read_text()):
        value = value.replace("_", "").strip()
        based = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", value)
        if based:
            values[name] = int(based.group(2), {"h": 16, "d": 10, "b": 2}[based.group(1)])
        elif re.fullmatch(r"\d+", value):
            values[name] = int(value)
    return values


def compare(rtl, tmp_path):
    """Every RTL constant has the same value in the header, under its name or a field suffix."""
    defines = base.header_defines(HEADER)
    names = {}
    for name in rtl:
        found = [n for n in (name, name + "_SHIFT", name + "_LSB") if n in defines]
        names[name] = found[0] if found else None
    missing = sorted(n for n, h in names.items() if h is None)
    assert not missing, "header lacks %s" % missing
    values = base.evaluate(sorted(set(names.values())), tmp_path, HEADER)
    wrong = ["%s = %d, RTL %s = %d" % (h, values[h], n, rtl[n]) for n, h in names.items()
             if values[h] != rtl[n]]
    assert not wrong, "\n".join(wrong)


def test_header_agrees_with_rtl_regmap(tmp_path):
    rtl = localparams(REGMAP)
    assert len(rtl) > 120
    compare(rtl, tmp_path)


def test_header_agrees_with_rtl_encodings(tmp_path):
    rtl = {n: v for n, v in localparams(DEFS).items() if n.startswith(DEFS_PREFIXES)}
    assert len(rtl) > 25
    compare(rtl, tmp_path)


def test_register_table(tmp_path):
    """Each row of the specification's register table names an address in the header."""
    rows = re.findall(r"^``(\w+)``\s+(0x[0-9A-Fa-f]{4})\s+(RO|RW|WO|RW1C)\s", SPEC.read_text(), re.M)
    assert len(rows) == 36
    expect = base.Expect()
    for name, address, _ in rows:
        macro = "AMB_OE_REG_CNT_BASE" if name == "CNT" else "AMB_OE_REG_%s" % name
        expect.add(macro, int(address, 16), "register %s" % name)
    base.check(expect, tmp_path, HEADER)


def test_counter_table(tmp_path):
    """Counter rows of the specification, by index, with the five drop counters in reason order."""
    text = SPEC.read_text()
    table = text[text.index("Counters\n--------"):text.index("Errors\n------")]
    expect = base.Expect()
    rows = re.findall(r"^(\d+)\s+``(\w+)``\s", table, re.M)
    assert len(rows) == 30
    for index, name in rows:
        expect.add("AMB_OE_CNT_%s" % name, int(index), "counter %s" % name)
        expect.add("AMB_OE_REG_CNT_%s" % name, 0x400 + 4 * int(index), "counter %s" % name)
    drops = ["STATE", "LENGTH", "BUFFER", "DESC", "SPEC_BUSY"]
    for offset, name in enumerate(drops):
        expect.add("AMB_OE_CNT_DROP_%s" % name, 28 + offset, "drop counter %s" % name)
    expect.add("AMB_OE_COUNTERS", 35, "counter count")
    # Each drop counter sits at 28 plus its reason code less DROP_STATE's
    for name in drops:
        expect.add("AMB_OE_CNT_DROP_%s - AMB_OE_RSN_DROP_%s" % (name, name), 20,
                   "drop counter %s" % name)
    base.check(expect, tmp_path, HEADER)
