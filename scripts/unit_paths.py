#!/usr/bin/env python3
"""Compare every unit's input-to-output combinational paths with the microarchitecture's list."""

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
SECTION = "Unit boundaries"
WORK = ROOT / "build" / "elab" / "paths"

T2T_UNITS = [
    "amb_rx_mac",
    "amb_hdr_parser",
    "amb_field_extract",
    "amb_price_scale",
    "amb_instr_lookup",
    "amb_instr_state",
    "amb_rule_engine",
    "amb_commit_ctrl",
    "amb_order_builder",
    "amb_tx_mac",
    "amb_regs",
    "amb_table_access",
]

# The gate's reused units are checked with Amber-T2T's
RG_UNITS = [
    "amb_rg_delay",
    "amb_rg_parser",
    "amb_rg_extract",
    "amb_rg_state",
    "amb_rg_check",
    "amb_rg_verdict",
    "amb_rg_regs",
]

# The engine's reused receive MAC is checked with Amber-T2T's
OE_UNITS = [
    "amb_oe_parser",
    "amb_oe_receive",
    "amb_oe_deliver",
    "amb_oe_accept",
    "amb_oe_conn",
    "amb_oe_sched",
    "amb_oe_tx",
    "amb_oe_regs",
]

# Each block's units and the document that lists their paths, by file list name
BLOCKS = {
    "amb_t2t": (ROOT / "doc" / "architecture.rst", T2T_UNITS),
    "amb_rg": (ROOT / "doc" / "rg_architecture.rst", RG_UNITS),
    "amb_oe": (ROOT / "doc" / "oe_architecture.rst", OE_UNITS),
}

# The cone of an output stops at these cells: flops and memories
STOP_CELLS = [
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
    "$dffsr", "$dffsre", "$mem", "$mem_v2",
]

TABLE_COLUMNS = ["Unit", "Output", "Inputs", "Reason"]
UNDERLINE = re.compile(r"^([=\-~^\"'`#*+])\1+$")
NAME_CELL = re.compile(r"^``(\w+)``$")
NAMES_CELL = re.compile(r"^``\w+``(, ``\w+``)*$")


class TableError(Exception):
    pass


def section_lines(text, title):
    """Numbered lines of one section, up to the next heading of any level."""
    lines = text.splitlines()
    start = None
    for i in range(len(lines) - 1):
        if lines[i].strip() == title and UNDERLINE.match(lines[i + 1].strip() or " "):
            start = i + 2
            break
    if start is None:
        raise TableError(f"no section '{title}'")
    end = len(lines)
    for i in range(start, len(lines) - 1):
        if lines[i].strip() and not lines[i].startswith(" ") and \
                UNDERLINE.match(lines[i + 1].strip() or " ") and \
                len(lines[i + 1].strip()) >= len(lines[i].strip()):
            end = i
            break
    return [(n + 1, lines[n]) for n in range(start, end)]


def table_rows(numbered):
    """Rows of the one list-table in the lines, each a list of (line number, cell text).

    A section without a table lists no paths, because reStructuredText has no empty table.
    """
    starts = [k for k, (_, line) in enumerate(numbered) if line.strip() == ".. list-table::"]
    if not starts:
        return []
    if len(starts) != 1:
        raise TableError(f"expected one list-table in the section, found {len(starts)}")
    rows = []
    header_rows = None
    for number, line in numbered[starts[0] + 1:]:
        if not line.strip():
            continue
        if not line.startswith("   "):
            break
        if line.startswith("   :"):
            match = re.match(r"^   :header-rows: (\d+)$", line)
            if match:
                header_rows = int(match.group(1))
            continue
        if line.startswith("   * - "):
            rows.append([[number, line[len("   * - "):].strip()]])
        elif line.startswith("     - ") and rows:
            rows[-1].append([number, line[len("     - "):].strip()])
        elif line.startswith("       ") and rows:
            rows[-1][-1][1] += " " + line.strip()
        else:
            raise TableError(f"line {number}: unparsed table line: {line.strip()}")
    if header_rows != 1:
        raise TableError("the table needs :header-rows: 1")
    if not rows or [cell for _, cell in rows[0]] != TABLE_COLUMNS:
        raise TableError(f"the table header must be {', '.join(TABLE_COLUMNS)}")
    return rows[1:]


def parse_list(text, units, title=SECTION):
    """Listed paths as {(unit, output): set of inputs} from the section's table."""
    listed = {}
    for row in table_rows(section_lines(text, title)):
        number = row[0][0]
        cells = [cell for _, cell in row]
        if len(cells) != len(TABLE_COLUMNS):
            raise TableError(f"line {number}: row has {len(cells)} cells")
        unit = NAME_CELL.match(cells[0])
        output = NAME_CELL.match(cells[1])
        if not unit or unit.group(1) not in units:
            raise TableError(f"line {number}: unknown unit {cells[0]}")
        if not output:
            raise TableError(f"line {number}: output is not one port name: {cells[1]}")
        if not NAMES_CELL.match(cells[2]):
            raise TableError(f"line {number}: inputs are not a list of port names: {cells[2]}")
        if not cells[3]:
            raise TableError(f"line {number}: no reason given")
        key = (unit.group(1), output.group(1))
        if key in listed:
            raise TableError(f"line {number}: {key[0]} {key[1]} is listed twice")
        listed[key] = set(re.findall(r"``(\w+)``", cells[2]))
    return listed


def compare(listed, found, units):
    """Problems with the list, one line each: paths not listed and listed paths not found."""
    problems = []
    for unit in units:
        outputs = {o for (u, o) in found if u == unit} | {o for (u, o) in listed if u == unit}
        for output in sorted(outputs):
            have = found.get((unit, output), set())
            want = listed.get((unit, output), set())
            for name in sorted(have - want):
                problems.append(f"{unit}: {name} to {output} is not listed")
            for name in sorted(want - have):
                problems.append(f"{unit}: {name} to {output} is listed but not in the design")
    return problems


def run_yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"yosys failed, see {log}\n{result.stderr.strip()}")


def find_paths(unit, sources, include, workdir):
    """{(unit, output): set of inputs} for every output whose cone reaches an input port."""
    workdir.mkdir(parents=True, exist_ok=True)
    ports = workdir / f"{unit}.outputs"
    cones = workdir / f"{unit}.cones"
    for path in (ports, cones):
        if path.exists():
            path.unlink()
    read = (f"read_slang -I {include} --top {unit} {' '.join(str(s) for s in sources)}\n"
            f"hierarchy -top {unit}\nproc\nflatten\nopt -fast\nopt_clean\n")
    run_yosys(read + f"tee -q -o {ports} select -list o:*\n", workdir / f"{unit}.ports.log")
    outputs = [line.strip().split("/", 1)[1] for line in ports.read_text().splitlines()
               if line.strip()]
    if not outputs:
        raise RuntimeError(f"{unit}: no output ports read")
    stop = ",".join(STOP_CELLS)
    script = read + "".join(
        f"tee -q -a {cones} log OUTPUT {name}\n"
        f"tee -q -a {cones} select -list o:{name} %ci*:-{stop} i:* %i\n" for name in outputs)
    run_yosys(script, workdir / f"{unit}.cones.log")

    found = {}
    seen = []
    current = None
    for line in cones.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        if line.startswith("OUTPUT "):
            current = line.split(" ", 1)[1]
            seen.append(current)
        elif current is not None and line.startswith(unit + "/"):
            found.setdefault((unit, current), set()).add(line.split("/", 1)[1])
        else:
            raise RuntimeError(f"{unit}: unparsed line in {cones}: {line}")
    if seen != outputs:
        raise RuntimeError(f"{unit}: cones of {len(seen)} of {len(outputs)} outputs were read")
    return found


def file_list(path):
    sources = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            sources.append(line)
    return sources


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("filelist", help="design file list, for example rtl/amb_t2t.f")
    parser.add_argument("--doc", help="document that holds the table, by default the block's")
    args = parser.parse_args()

    block = Path(args.filelist).stem
    if block not in BLOCKS:
        print(f"paths: no unit list for {args.filelist}, known: {', '.join(BLOCKS)}")
        return 1
    doc, units = BLOCKS[block]
    doc = Path(args.doc) if args.doc else doc
    try:
        listed = parse_list(doc.read_text(), units)
    except (OSError, TableError) as err:
        print(f"paths: {doc}: {err}")
        return 1

    sources = file_list(ROOT / args.filelist)
    jobs = max(1, min(int(os.environ.get("JOBS") or 1), 4))
    found = {}
    failed = False
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = {unit: pool.submit(find_paths, unit, sources, "rtl/include", WORK)
                for unit in units}
        for unit, run in runs.items():
            try:
                found.update(run.result())
            except RuntimeError as err:
                print(f"paths: {err}")
                failed = True
    if failed:
        return 1

    for (unit, output), inputs in sorted(found.items()):
        print(f"paths: {unit} {output} <- {', '.join(sorted(inputs))}")
    problems = compare(listed, found, units)
    for problem in problems:
        print(f"paths: {problem}")
    if problems:
        print(f"paths: FAILED, {len(problems)} differences from {SECTION} in {doc}")
        return 1
    print(f"paths: {len(found)} combinational outputs in {len(units)} units of {block}, "
          "all listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
