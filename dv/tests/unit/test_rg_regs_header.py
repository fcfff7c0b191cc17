"""Check sw/amb_rg_regs.h against the tables and layouts of doc/rg_interface.rst."""

import re
from pathlib import Path

import pytest

import test_regs_header as base

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "rg_interface.rst"
HEADER = ROOT / "sw" / "amb_rg_regs.h"
REGMAP = ROOT / "rtl" / "include" / "amb_rg_regmap.vh"

NAME = base.NAME
BITS = base.BITS
CNT_BASE = 0x100

# Prefix of each table's entry macros
ENTRY_PREFIX = {"SESSION": "SESSION", "DESC": "DESC", "LIMIT": "LIMIT", "KEY0": "KEY",
                "EXPOSURE": "EXPOSURE", "RELEASE": "CMD", "TCP_SEQ": "TCP_SEQ"}

ERR_NAMES = [("done", "NONE"), ("no such table", "TABLE"), ("index out of range", "INDEX"),
             ("refused", "REFUSED"), ("invalid entry", "ENTRY")]


def expect_register_map(text, expect):
    base.expect_register_map(text, expect, prefix="AMB_RG_", cnt_base=CNT_BASE)


def expect_counters(text, expect):
    rows = base.find_table(base.list_tables(text), ["Index", "Name", "Counts"])
    for index, (cell, name, counts) in enumerate(rows):
        match = re.fullmatch(NAME, name)
        assert match and int(cell) == index, "counter row %s" % [cell, name]
        counter = match.group(1)
        expect.add("AMB_RG_CNT_%s" % counter, index, "counter %s" % name)
        expect.add("AMB_RG_REG_CNT_%s" % counter, CNT_BASE + 4 * index, "counter %s" % name)
        reason = re.fullmatch(r"frames rejected with reason (\d+)", counts)
        if reason:
            expect.add("AMB_RG_CNT_REJ(%s)" % reason.group(1), index, "counter %s" % name)
            expect.add("AMB_RG_RSN_%s" % counter[len("REJ_"):], int(reason.group(1)),
                       "counter %s" % name)
    expect.add("AMB_RG_CNT_N", len(rows), "counter count")


def expect_codes(text, expect):
    tables = base.list_tables(text)
    reasons = base.find_table(tables, ["Code", "Name", "The frame is rejected when"])
    for code, name, _ in reasons:
        match = re.fullmatch(NAME, name)
        assert match, "reason row %s" % name
        expect.add("AMB_RG_RSN_%s" % match.group(1), int(code), "reason %s" % name)
    expect.add("AMB_RG_REASONS", len(reasons) + 1, "reason count")
    classes = [rows for _, rows in tables if rows and rows[0][:2] == ["Code", "Class"]]
    assert len(classes) == 1, "expected one class table"
    for row in classes[0][1:]:
        expect.add("AMB_RG_CLASS_%s" % row[1], int(row[0]), "class %s" % row[1])


def expect_tables(text, expect):
    tables = base.list_tables(text)
    for code, meaning in base.find_table(tables, ["``ERR``", "Meaning"]):
        names = [name for key, name in ERR_NAMES if meaning.startswith(key)]
        assert len(names) == 1, "ERR row %s" % [code, meaning]
        expect.add("AMB_RG_TBL_ERR_%s" % names[0], int(code), "ERR %s" % code)
    rows = base.find_table(tables, ["``TABLE``", "Name", "Entries", "Index"])
    count = 0
    for ids, names, entries, _ in rows:
        id_list = [int(i) for i in ids.split(",")]
        name_list = re.findall(NAME, names)
        assert len(id_list) == len(name_list), "table row %s" % ids
        match = re.match(r"([\d,]+)", entries)
        assert match, "table row %s entries" % ids
        for table_id, name in zip(id_list, name_list):
            expect.add("AMB_RG_TBL_%s" % name, table_id, "table %s" % name)
            expect.add("AMB_RG_TBL_%s_ENTRIES" % name, base.number(match.group(1).rstrip(",")),
                       "table %s" % name)
            count += 1
    expect.add("AMB_RG_TBL_COUNT", count, "table count")


def expect_entry_layouts(text, expect):
    layouts = base.section(text, "Entry layouts", "Instrument keys")
    seen = set()

    # List-table layouts
    for before, rows in base.list_tables(layouts):
        match = re.match(NAME + ":$", before)
        assert match and rows[0] == ["Bits", "Field", "Meaning"], "layout table after " + before
        table = match.group(1)
        prefix = ENTRY_PREFIX[table]
        seen.add(table)
        strided_seen = False
        for bits, field, _ in rows[1:]:
            name = re.fullmatch(NAME, field)
            assert name, "%s row %s" % (table, field)
            field = name.group(1)
            plain = re.fullmatch(BITS, bits)
            strided = re.fullmatch(r"(\d+) \+ (\d+)f \+ " + BITS, bits)
            where = "%s.%s" % (table, field)
            if plain:
                lsb, width = base.bit_range(plain.group(1), plain.group(2))
                expect.add("AMB_RG_%s_%s_LSB" % (prefix, field), lsb, where)
                expect.add("AMB_RG_%s_%s_WIDTH" % (prefix, field), width, where)
            elif strided:
                lsb, width = base.bit_range(strided.group(3), strided.group(4))
                first = int(strided.group(1))
                stride = int(strided.group(2))
                expect.add("AMB_RG_%s_FIELD_BASE" % prefix, first, where)
                expect.add("AMB_RG_%s_FIELD_STRIDE" % prefix, stride, where)
                strided_seen = True
                for f in range(4):
                    expect.add("AMB_RG_%s_FIELD_LSB(%d)" % (prefix, f), first + stride * f, where)
                expect.add("AMB_RG_%s_FIELD_%s_LSB" % (prefix, field), lsb, where)
                expect.add("AMB_RG_%s_FIELD_%s_WIDTH" % (prefix, field), width, where)
            else:
                raise AssertionError("cannot parse bits %r of %s" % (bits, where))
        if strided_seen:
            expect.add("AMB_RG_%s_FIELDS" % prefix, 4, table)

    # Prose layouts: a paragraph that opens with the table names and a colon
    for para in base.paragraphs(layouts):
        head = re.match(r"((?:" + NAME + r"(?:, )?)+): (.*)", para)
        if not head or para.startswith(".. ") or head.group(3).strip() == "":
            continue
        tables_named = re.findall(NAME, head.group(1))
        table = tables_named[0]
        if table in seen:
            continue
        prefix = ENTRY_PREFIX[table]
        seen.update(tables_named)
        body = head.group(3)
        claimed = set(tables_named)
        for match in re.finditer(BITS + r"\s+" + NAME, body):
            lsb, width = base.bit_range(match.group(1), match.group(2))
            field = match.group(3)
            expect.add("AMB_RG_%s_%s_LSB" % (prefix, field), lsb, table + "." + field)
            expect.add("AMB_RG_%s_%s_WIDTH" % (prefix, field), width, table + "." + field)
            claimed.add(field)
        unparsed = set(re.findall(NAME, body)) - claimed - set(ENTRY_PREFIX) - {"KEY1", "FILL"}
        assert not unparsed, "%s layout: cannot parse %s" % (table, sorted(unparsed))

    missing = set(ENTRY_PREFIX) - seen
    assert not missing, "no layout found for %s" % sorted(missing)


def header_defines():
    return base.header_defines(HEADER)


def check(expect, tmp_path):
    base.check(expect, tmp_path, HEADER)


@pytest.fixture(scope="module")
def spec():
    return SPEC.read_text()


def test_register_map(spec, tmp_path):
    expect = base.Expect()
    expect_register_map(spec, expect)
    assert len(expect.items) > 100
    check(expect, tmp_path)


def test_counters(spec, tmp_path):
    expect = base.Expect()
    expect_counters(spec, expect)
    assert len(expect.items) == 2 * 51 + 2 * 26 + 1
    check(expect, tmp_path)


def test_reasons_and_classes(spec, tmp_path):
    expect = base.Expect()
    expect_codes(spec, expect)
    assert len(expect.items) == 26 + 1 + 5
    check(expect, tmp_path)


def test_tables_and_errors(spec, tmp_path):
    expect = base.Expect()
    expect_tables(spec, expect)
    check(expect, tmp_path)


def test_entry_layouts(spec, tmp_path):
    expect = base.Expect()
    expect_entry_layouts(spec, expect)
    assert len(expect.items) > 100
    check(expect, tmp_path)


def test_header_agrees_with_rtl_regmap(tmp_path):
    """Every constant of the gate's RTL register map has the same value in the header."""
    rtl = {}
    for name, value in re.findall(r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(\w+)\s*=\s*"
                                  r"([^;]+);", REGMAP.read_text()):
        value = value.replace("_", "")
        based = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", value.strip())
        if based:
            rtl[name] = int(based.group(2), {"h": 16, "d": 10, "b": 2}[based.group(1)])
        else:
            rtl[name] = int(value)
    assert len(rtl) > 150

    # The RTL names single bits and register fields without a suffix
    defines = header_defines()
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
