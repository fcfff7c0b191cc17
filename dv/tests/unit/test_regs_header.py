"""Check sw/amb_t2t_regs.h against the tables and layouts of doc/interface.rst."""

import re
import shutil
import subprocess
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "amb_t2t_regs.h"
REGMAP = ROOT / "rtl" / "include" / "amb_regmap.vh"

NAME = r"``([A-Z][A-Z0-9_]*)``"
BITS = r"(\d+)(?::(\d+))?"


def bit_range(high, low):
    """Return (lsb, width) of 'high:low' or of a single bit."""
    high = int(high)
    low = high if low is None else int(low)
    assert high >= low
    return low, high - low + 1


def number(text):
    text = text.replace(",", "").strip()
    return int(text, 16) if text.lower().startswith("0x") else int(text)


def list_tables(text):
    """Return (paragraph before, rows) for every list-table, rows as lists of cell strings."""
    lines = text.splitlines()
    tables = []
    i = 0
    while i < len(lines):
        if lines[i].strip() != ".. list-table::":
            i += 1
            continue
        before = []
        j = i - 1
        while j >= 0 and not lines[j].strip():
            j -= 1
        while j >= 0 and lines[j].strip():
            before.insert(0, lines[j].strip())
            j -= 1
        i += 1
        rows = []
        while i < len(lines):
            line = lines[i]
            if line.strip() and not line.startswith(" "):
                break
            stripped = line.strip()
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
            elif stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
            elif stripped == "-" and rows:
                rows[-1].append("")
            elif stripped == "* -":
                rows.append([""])
            elif stripped and rows and not stripped.startswith(":"):
                rows[-1][-1] = (rows[-1][-1] + " " + stripped).strip()
            i += 1
        tables.append((" ".join(before), rows))
    return tables


def find_table(tables, header):
    found = [rows for _, rows in tables if rows and rows[0] == header]
    assert len(found) == 1, "expected one list-table with header %s" % header
    return found[0][1:]


def section(text, title, next_title):
    start = text.index("\n" + title + "\n")
    end = text.index("\n" + next_title + "\n", start)
    return text[start:end]


def paragraphs(text):
    return [" ".join(block.split()) for block in re.split(r"\n\s*\n", text) if block.strip()]


class Expect:
    """Collects (macro expression, expected value, where) triples."""

    def __init__(self):
        self.items = []

    def add(self, expr, value, where):
        self.items.append((expr, value, where))


def expect_register_map(text, expect, prefix="AMB_", cnt_base=None):
    """Register addresses, reset values and fields of the spec's register map table."""
    tables = list_tables(text)
    rows = find_table(tables, ["Address", "Name", "Access", "Reset", "Fields"])
    assert len(rows) > 20
    for row in rows:
        assert len(row) == 5, "register row %s" % row
        address, name, access, reset, fields = row
        where = "register map row %s" % name
        assert access in ("RO", "RW", "WO"), where

        # Names and addresses
        if " to " in address:
            first, last = [number(a) for a in address.split(" to ")]
            names = re.findall(NAME, name)
            if names:
                assert len(names) == 2, where
                base = re.sub(r"\d+$", "", names[0])
                assert names[1].startswith(base), where
                low = int(names[0][len(base):])
                high = int(names[1][len(base):])
                assert (last - first) // 4 == high - low, where
                for n in range(low, high + 1):
                    expect.add(prefix + "REG_%s(%d)" % (base, n), first + 4 * (n - low), where)
                expect.add(prefix + "REG_%s" % names[0], first, where)
                expect.add(prefix + "REG_%s" % names[1], last, where)
                group = base
            elif name == "counters":
                if cnt_base is not None:
                    assert first == cnt_base, where
                expect.add(prefix + "REG_CNT_BASE", first, where)
                expect.add(prefix + "REG_CNT(%sCNT_N - 1u)" % prefix, last, where)
                group = "CNT"
            else:
                raise AssertionError("cannot parse " + where)
            regs = []
        else:
            addresses = [number(a) for a in address.split(",")]
            names = re.findall(r"``([A-Z_][A-Z0-9_]*)``", name)
            assert len(names) == len(addresses), where
            full = []
            for part in names:
                if part.startswith("_"):
                    part = re.sub(r"_[A-Z]+$", "", full[0]) + part
                full.append(part)
            regs = list(zip(full, addresses))
            for reg, addr in regs:
                expect.add(prefix + "REG_%s" % reg, addr, where)
            group = None

        # Reset values
        if reset == "see text" or (access == "WO" and not reset):
            pass
        elif regs:
            for reg, _ in regs:
                expect.add(prefix + "REG_%s_RESET" % reg, number(reset), where)
        else:
            expect.add(prefix + "REG_%s_RESET" % group, number(reset), where)

        # Fields
        for match in re.finditer(r"\bbits? " + BITS + r"(?:\s+" + NAME + ")?", fields):
            lsb, width = bit_range(match.group(1), match.group(2))
            assert len(regs) == 1, where
            field = regs[0][0]
            if match.group(3):
                field += "_" + match.group(3)
            expect.add(prefix + "%s_SHIFT" % field, lsb, where)
            expect.add(prefix + "%s_WIDTH" % field, width, where)
            expect.add(prefix + "%s_MASK" % field, ((1 << width) - 1) << lsb, where)
        named = set(re.findall(NAME, fields))
        claimed = set(m.group(3) for m in re.finditer(r"\bbits? " + BITS + r"\s+" + NAME, fields))
        assert named <= claimed, "%s: fields %s not parsed" % (where, named - claimed)


def expect_counters(text, expect):
    rows = find_table(list_tables(text), ["Index", "Name", "Counts"])
    for index, (cell, name, _) in enumerate(rows):
        match = re.fullmatch(NAME, name)
        assert match and int(cell) == index, "counter row %s" % [cell, name]
        expect.add("AMB_CNT_%s" % match.group(1), index, "counter %s" % name)
        expect.add("AMB_REG_CNT_%s" % match.group(1), 0x100 + 4 * index, "counter %s" % name)
    expect.add("AMB_CNT_N", len(rows), "counter count")


ERR_NAMES = [("done", "NONE"), ("no such table", "TABLE"), ("index out of range", "INDEX"),
             ("refused", "REFUSED")]


def expect_tables(text, expect):
    tables = list_tables(text)
    for code, meaning in find_table(tables, ["``ERR``", "Meaning"]):
        names = [name for key, name in ERR_NAMES if meaning.startswith(key)]
        assert len(names) == 1, "ERR row %s" % [code, meaning]
        expect.add("AMB_TBL_ERR_%s" % names[0], int(code), "ERR %s" % code)
    rows = find_table(tables, ["``TABLE``", "Name", "Entries", "Index"])
    count = 0
    for ids, names, entries, _ in rows:
        id_list = [int(i) for i in ids.split(",")]
        name_list = re.findall(NAME, names)
        assert len(id_list) == len(name_list), "table row %s" % ids
        match = re.match(r"([\d,]+)", entries)
        assert match, "table row %s entries" % ids
        for table_id, name in zip(id_list, name_list):
            expect.add("AMB_TBL_%s" % name, table_id, "table %s" % name)
            expect.add("AMB_TBL_%s_ENTRIES" % name, number(match.group(1)), "table %s" % name)
            count += 1
    expect.add("AMB_TBL_COUNT", count, "table count")


# Prefix of each table's entry macros
ENTRY_PREFIX = {"FEED": "FEED", "DESC": "DESC", "KEY0": "KEY", "STATE": "STATE", "RULE": "RULE",
                "TMPL_META": "TMPL_META", "SEQ": "SEQ", "TMPL": "TMPL", "HOST_TX": "HOST_TX",
                "TYPES": "TYPES"}


def expect_entry_layouts(text, expect):
    layouts = section(text, "Entry layouts", "Ordering and races")
    tables = list_tables(layouts)
    seen = set()

    # List-table layouts
    for before, rows in tables:
        match = re.match(NAME + ":$", before)
        assert match and rows[0] == ["Bits", "Field", "Meaning"], "layout table after " + before
        table = match.group(1)
        prefix = ENTRY_PREFIX[table]
        seen.add(table)
        for bits, field, _ in rows[1:]:
            name = re.fullmatch(NAME, field)
            assert name, "%s row %s" % (table, field)
            field = name.group(1)
            plain = re.fullmatch(BITS, bits)
            strided = re.fullmatch(r"(\d+) \+ (\d+)f \+ " + BITS, bits)
            where = "%s.%s" % (table, field)
            if plain:
                lsb, width = bit_range(plain.group(1), plain.group(2))
                expect.add("AMB_%s_%s_LSB" % (prefix, field), lsb, where)
                expect.add("AMB_%s_%s_WIDTH" % (prefix, field), width, where)
            elif strided:
                lsb, width = bit_range(strided.group(3), strided.group(4))
                expect.add("AMB_%s_FIELD_BASE" % prefix, int(strided.group(1)), where)
                expect.add("AMB_%s_FIELD_STRIDE" % prefix, int(strided.group(2)), where)
                for f in range(8):
                    expect.add("AMB_%s_FIELD_LSB(%d)" % (prefix, f),
                               int(strided.group(1)) + int(strided.group(2)) * f, where)
                expect.add("AMB_%s_FIELD_%s_LSB" % (prefix, field), lsb, where)
                expect.add("AMB_%s_FIELD_%s_WIDTH" % (prefix, field), width, where)
            else:
                raise AssertionError("cannot parse bits %r of %s" % (bits, where))

    # Prose layouts: a paragraph that opens with the table names and a colon
    for para in paragraphs(layouts):
        head = re.match(r"((?:" + NAME + r"(?:, )?)+): (.*)", para)
        if not head or para.startswith(".. ") or head.group(3).strip() == "":
            continue
        tables_named = re.findall(NAME, head.group(1))
        body = head.group(3)
        table = tables_named[0]
        if table in seen:
            continue
        prefix = ENTRY_PREFIX[table]
        seen.update(tables_named)
        where = table
        claimed = set(tables_named)

        if table == "TYPES":
            match = re.match(r"bits ``16d\+15:16d`` hold the type code of descriptor d, for d "
                             r"from 0 to (\d+)", body)
            assert match, "cannot parse TYPES layout"
            expect.add("AMB_TYPES_CODES", int(match.group(1)) + 1, where)
            expect.add("AMB_TYPES_CODE_WIDTH", 16, where)
            for d in (0, 1, 31):
                expect.add("AMB_TYPES_CODE_LSB(%d)" % d, 16 * d, where)
        elif re.match(r"bits 31:0 hold (template|frame) bytes ``4w`` to ``4w \+ 3``", body):
            expect.add("AMB_%s_DATA_LSB" % prefix, 0, where)
            expect.add("AMB_%s_DATA_WIDTH" % prefix, 32, where)
            claimed.update(re.findall(NAME, body))
        else:
            for match in re.finditer(BITS + r"\s+" + NAME, body):
                lsb, width = bit_range(match.group(1), match.group(2))
                field = match.group(3)
                expect.add("AMB_%s_%s_LSB" % (prefix, field), lsb, where + "." + field)
                expect.add("AMB_%s_%s_WIDTH" % (prefix, field), width, where + "." + field)
                claimed.add(field)
            for match in re.finditer(NAME + r" at bit (\d+)", body):
                expect.add("AMB_%s_%s_LSB" % (prefix, match.group(1)), int(match.group(2)),
                           where + "." + match.group(1))
                claimed.add(match.group(1))
            for match in re.finditer(NAME + r"(?: minus 1)? in bits? " + BITS, body):
                lsb, width = bit_range(match.group(2), match.group(3))
                expect.add("AMB_PATCH_%s_LSB" % match.group(1), lsb, "patch." + match.group(1))
                expect.add("AMB_PATCH_%s_WIDTH" % match.group(1), width,
                           "patch." + match.group(1))
                claimed.add(match.group(1))
        unparsed = set(re.findall(NAME, body)) - claimed - set(ENTRY_PREFIX) - {"KEY1"}
        assert not unparsed, "%s layout: cannot parse %s" % (table, sorted(unparsed))

    missing = set(ENTRY_PREFIX) - seen
    assert not missing, "no layout found for %s" % sorted(missing)


def header_defines(header=HEADER):
    return set(re.findall(r"^#define (\w+)", header.read_text(), re.M))


def evaluate(exprs, tmp_path, header=HEADER):
    """Compile a program that prints every expression and return {expr: value}."""
    gcc = shutil.which("gcc")
    assert gcc, "gcc not found"
    source = tmp_path / "values.c"
    lines = ["#include <stdio.h>", '#include "%s"' % header.name, "int main(void) {"]
    for i, expr in enumerate(exprs):
        lines.append('  printf("%%d %%llu\\n", %d, (unsigned long long)(%s));' % (i, expr))
    lines += ["  return 0;", "}"]
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "values"
    subprocess.run([gcc, "-O2", "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    "-I", str(header.parent), str(source), "-o", str(binary)], check=True)
    out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in out.splitlines():
        index, value = line.split()
        values[exprs[int(index)]] = int(value)
    return values


def check(expect, tmp_path, header=HEADER):
    defines = header_defines(header)
    missing = sorted({re.match(r"\w+", expr).group(0) for expr, _, _ in expect.items}
                     - defines)
    assert not missing, "header lacks %s" % missing
    exprs = sorted({expr for expr, _, _ in expect.items})
    values = evaluate(exprs, tmp_path, header)
    wrong = ["%s = %d, spec %d (%s)" % (expr, values[expr], value, where)
             for expr, value, where in expect.items if values[expr] != value]
    assert not wrong, "\n".join(wrong)


@pytest.fixture(scope="module")
def spec():
    return SPEC.read_text()


def test_register_map(spec, tmp_path):
    expect = Expect()
    expect_register_map(spec, expect)
    assert len(expect.items) > 80
    check(expect, tmp_path)


def test_counters(spec, tmp_path):
    expect = Expect()
    expect_counters(spec, expect)
    assert len(expect.items) == 2 * 29 + 1
    check(expect, tmp_path)


def test_tables_and_errors(spec, tmp_path):
    expect = Expect()
    expect_tables(spec, expect)
    check(expect, tmp_path)


def test_entry_layouts(spec, tmp_path):
    expect = Expect()
    expect_entry_layouts(spec, expect)
    assert len(expect.items) > 150
    check(expect, tmp_path)


def test_header_agrees_with_rtl_regmap(tmp_path):
    """Register, table and counter constants shared with the RTL include file match."""
    rtl = {}
    for name, value in re.findall(r"localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(\w+)\s*=\s*"
                                  r"([^;]+);", REGMAP.read_text()):
        if re.match(r"AMB_(REG|TBL|CNT)_", name):
            value = value.replace("_", "")
            based = re.fullmatch(r"\d*'([hdb])([0-9a-fA-F]+)", value.strip())
            if based:
                rtl[name] = int(based.group(2), {"h": 16, "d": 10, "b": 2}[based.group(1)])
            else:
                rtl[name] = int(value)
    assert len(rtl) > 60

    # The RTL names bit positions of register fields without the _SHIFT suffix
    defines = header_defines()
    rtl.pop("AMB_CNT_INC_W")
    names = {n: n if n in defines else n + "_SHIFT" for n in rtl}
    missing = sorted(n for n, h in names.items() if h not in defines)
    assert not missing, "header lacks %s" % missing
    values = evaluate(sorted(names.values()), tmp_path)
    wrong = ["%s = %d, RTL %s = %d" % (h, values[h], n, rtl[n]) for n, h in names.items()
             if values[h] != rtl[n]]
    assert not wrong, "\n".join(wrong)
