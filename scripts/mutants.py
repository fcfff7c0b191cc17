#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants. The mutants are deliberate test bugs."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "result", "note"]
RESULTS = ("killed", "equivalent", "waived", "survived")
BLOCKS = (("oe_", "order-entry engine"), ("rg_", "risk gate"), ("", "Amber-T2T"))
JOBS = int(os.environ.get("JOBS") or os.cpu_count() or 1)

# Fixed operator list, tried in this order from a seeded start
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!(", "("),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\bcase\b|valid|ready|state|_req\b|_ack\b|busy|pending|start|done|"
    r"full|empty|kill|verdict|pass|hit|_en\b|_we\b")

RESET_IF = re.compile(r"if\s*\(\s*!\s*rst_n\s*\)")

SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire|reg|"
                  r"integer|genvar|end|begin|else\s*$)")


def unit_files():
    """Unit name to its RTL file. A sub-module file (amb_rg_state_update.v) is a unit of its own."""
    units = {}
    for path in sorted((ROOT / "rtl").glob("amb_*.v")):
        name = path.stem[len("amb_"):]
        if name in ("t2t", "rg", "oe"):
            continue
        units.setdefault(name, []).append(path)
    return units


def candidates(path):
    """Lines of logic with at least one operator from the list, outside reset branches."""
    rows = []
    in_reset = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if RESET_IF.search(code):
            in_reset = True
            continue
        if in_reset:
            if re.search(r"\bend\s+else\b", code):
                in_reset = False
            continue
        if not code.strip() or SKIP.match(code):
            continue
        if "<=" not in code and "assign" not in code and "if" not in code and "?" not in code:
            continue
        ops = [(old, new) for old, new in OPERATORS if old in code.replace("<=", "  ")]
        if ops:
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rows.append((number, text, kind, ops))
    return rows


def seeded_shuf(items, count, seed):
    """Pick count items with coreutils shuf and a random source made from the seed."""
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random_source_{seed}"
    rng = random.Random(seed)
    source.write_bytes(bytes(rng.getrandbits(8) for _ in range(1 << 16)))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(items) + "\n", capture_output=True, text=True,
                         check=True)
    return [line for line in out.stdout.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    for row in rows:
        for name in FIELDS:
            if row.get(name) is None:
                row[name] = ""
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n")
        handle.write("# design and run against the test named in its row. Never applied to rtl/.\n")
        handle.write("# A row ends killed, equivalent (note names the proof in dv/mutants/equiv),\n")
        handle.write("# waived (note gives the reason) or survived (listed as a known issue).\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    """Add new rows, half control and half data, spread across the units."""
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    units = unit_files()
    if args.units:
        unknown = sorted(set(args.units) - set(units))
        if unknown:
            raise SystemExit(f"mutants: no RTL for units {' '.join(unknown)}")
        units = {name: units[name] for name in args.units}
    pool = {"control": [], "data": []}
    for unit, paths in units.items():
        for path in paths:
            rel = str(path.relative_to(ROOT))
            for number, text, kind, ops in candidates(path):
                if (rel, str(number)) not in taken:
                    pool[kind].append(f"{unit}\t{rel}\t{number}")
    rng = random.Random(args.seed)
    next_id = max([int(r["id"][1:]) for r in rows] or [0]) + 1
    tests = dict(item.split("=", 1) for item in args.test)
    for kind in ("control", "data"):
        picks = seeded_shuf(sorted(pool[kind]), args.count // 2, args.seed + len(kind))
        for pick in picks:
            unit, rel, number = pick.split("\t")
            text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
            ops = [op for n, t, k, op in candidates(ROOT / rel) if n == int(number)][0]
            old, new = ops[rng.randrange(len(ops))]
            code = text.split("//")[0]
            position = code.replace("<=", "  ").find(old)
            mutated = text[:position] + new + text[position + len(old):]
            rows.append({
                "id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": number,
                "kind": kind, "old": text.strip(), "new": mutated.strip(),
                "test": tests.get(unit, tests.get("*", "")),
                "result": "", "note": "",
            })
            next_id += 1
    write_table(rows)
    print(f"table now has {len(rows)} rows")


def find_line(lines, row):
    """The row's line, or its text alone in the file if edits above it moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def mutated_text(row):
    """The row's file with the row applied, or None if the line is gone."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def apply_mutant(row, dest):
    """Copy the project into dest and apply one row. Returns False if the line is gone."""
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "Makefile"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, dest / item, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(src, dest / item)
    text = mutated_text(row)
    if text is None:
        return False
    (dest / row["file"]).write_text(text)
    return True


def child_env():
    """Mutant copies build apart but share the compiler cache of this tree."""
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    return env


def outcome_of(report):
    """Killed only when a test ran on the built mutant and failed.

    A build error, a collection or fixture error or a missing report is no kill. JUnit
    puts failures of the test call under failure and the rest under error.
    """
    if not report.is_file():
        return "no-report"
    cases = list(ET.parse(report).getroot().iter("testcase"))
    failed = [case.find("failure") for case in cases if case.find("failure") is not None]
    if not failed:
        return "error"
    if any("BuildError" in (f.get("message") or "") for f in failed):
        return "no-build"
    return "killed"


def run_one(row, timeout):
    dest = WORK / row["id"]
    if not apply_mutant(row, dest):
        return row["id"], "line-gone", ""
    report = dest / "mutant-results.xml"
    cmd = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
           f"--junitxml={report}"] + row["test"].split()
    try:
        proc = subprocess.run(cmd, cwd=dest, capture_output=True, text=True, timeout=timeout,
                              env=child_env())
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", ""
    (dest / "mutant-run.log").write_text(proc.stdout + proc.stderr)
    if proc.returncode == 0:
        return row["id"], "survived", ""
    return row["id"], outcome_of(report), ""


def collected_nodes(test):
    """Node ids that pytest selects for one row's test column."""
    cmd = [sys.executable, "-m", "pytest", "-q", "--collect-only", "-p", "no:cacheprovider"]
    proc = subprocess.run(cmd + test.split(), cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0:
        return []
    return [line.strip() for line in proc.stdout.splitlines() if "::" in line]


def passed_in_report(report):
    """Node ids that passed in a pytest JUnit report, or None if it can't be used.

    The report only stands for this design if it is newer than every RTL and test file.
    """
    if not report.is_file():
        return None
    stamp = report.stat().st_mtime
    for folder in ("rtl", "dv"):
        for path in (ROOT / folder).rglob("*"):
            if (path.is_file() and "__pycache__" not in path.parts
                    and path.suffix != ".xml" and path.stat().st_mtime > stamp):
                return None
    passed = set()
    for case in ET.parse(report).getroot().iter("testcase"):
        if any(case.find(tag) is not None for tag in ("failure", "error", "skipped")):
            continue
        parts = case.get("classname", "").split(".")
        # classname is the dotted module path, then any class names
        for split in range(len(parts), 0, -1):
            path = ROOT / ("/".join(parts[:split]) + ".py")
            if path.is_file():
                node = "::".join(["/".join(parts[:split]) + ".py"] + parts[split:]
                                 + [case.get("name", "")])
                passed.add(node)
                break
    return passed


def baseline(tests, args):
    """Each named test must pass on the unchanged design, or a kill means nothing."""
    passed = passed_in_report(ROOT / args.baseline_from) if args.baseline_from else None
    if args.baseline_from and passed is None:
        print(f"baseline: {args.baseline_from} is missing or older than rtl/ or dv/, "
              "running the tests", flush=True)
    results = {}
    for test in tests:
        nodes = collected_nodes(test) if passed is not None else []
        if nodes and all(node in passed for node in nodes):
            results[test] = True
            print(f"baseline pass: {test} ({len(nodes)} tests passed in {args.baseline_from})",
                  flush=True)
            continue
        cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-n",
               str(args.jobs)] + test.split()
        results[test] = subprocess.run(cmd, cwd=ROOT, capture_output=True).returncode == 0
        print(f"baseline {'pass' if results[test] else 'FAIL'}: {test}", flush=True)
    return results


def block_of(row):
    return next(name for prefix, name in BLOCKS if row["unit"].startswith(prefix))


def run(args):
    """Run every row but the proved ones, and compare each outcome with the table.

    A killed row must still be killed. A waived or survived row must still survive, so a
    new kill shows up as a table to update. A row without a result fails until one is set.
    """
    table = read_table()
    rows = [r for r in table if not args.only or r["id"] in args.only]
    if not rows:
        print("mutants: no rows selected")
        return 1
    odd = [r["id"] for r in table if r["result"] not in RESULTS + ("",)]
    if odd:
        print(f"mutants: unknown result in rows {' '.join(odd)}")
        return 1
    for block in sorted({block_of(r) for r in table}):
        waived = [r for r in table if block_of(r) == block and r["result"] == "waived"]
        if len(waived) > 2 or any(not r["note"] for r in waived):
            print(f"mutants: {block} may have at most two waived rows, each with its reason")
            return 1
    proved = [r for r in rows if r["result"] == "equivalent"]
    rows = [r for r in rows if r["result"] != "equivalent"]
    for row in proved:
        print(f"{row['id']} equivalent, proved by mutants.py equiv", flush=True)
    if rows and not all(baseline(sorted({r["test"] for r in rows}), args).values()):
        print("mutants: a named test fails on the unchanged design")
        return 1
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, _ = future.result()
            outcomes[ident] = outcome
            print(f"{ident} {outcome}", flush=True)
    wrong = []
    for row in rows:
        expected = "killed" if row["result"] == "killed" else "survived"
        if not row["result"] or outcomes[row["id"]] != expected:
            wrong.append(f"{row['id']}: {outcomes[row['id']]}, table says "
                         f"{row['result'] or 'nothing'}")
    # Counts of what this run saw: a waived row counts as waived only while it survives
    seen = {r["id"]: "equivalent" for r in proved}
    for row in rows:
        outcome = outcomes[row["id"]]
        seen[row["id"]] = "waived" if row["result"] == "waived" and outcome == "survived" \
            else outcome
    selected = rows + proved
    for block in sorted({block_of(r) for r in selected}):
        mine = [seen[r["id"]] for r in selected if block_of(r) == block]
        names = list(RESULTS) + sorted(set(mine) - set(RESULTS))
        counts = ", ".join(f"{mine.count(name)} {name}" for name in names)
        print(f"mutants, {block}: {len(mine)} rows, {counts}")
    print(f"mutants: {len(selected)} rows, {len(wrong)} not as the table says")
    for line in wrong:
        print(f"  {line}")
    return 0 if not wrong else 1


def proof_file(row):
    found = [path for path in (EQUIV / f"{row['id']}.eqy", EQUIV / f"{row['id']}.sby")
             if path.exists()]
    return found[0] if len(found) == 1 else None


def prove_one(row, timeout):
    """Rerun one equivalence proof with gold.v and gate.v beside it."""
    proof = proof_file(row)
    if proof is None:
        return row["id"], "no proof file"
    gate = mutated_text(row)
    if gate is None:
        return row["id"], "line-gone"
    dest = WORK / f"{row['id']}_equiv"
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    shutil.copy2(ROOT / row["file"], dest / "gold.v")
    (dest / "gate.v").write_text(gate)
    # A proof of a unit with sub-modules reads them from this copy
    shutil.copytree(ROOT / "rtl", dest / "rtl")
    for header in (ROOT / "rtl" / "include").glob("*.vh"):
        shutil.copy2(header, dest / header.name)
    shutil.copy2(proof, dest / proof.name)
    tool = "eqy" if proof.suffix == ".eqy" else "sby"
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    try:
        proc = subprocess.run([tool, "-f", proof.name], cwd=dest, capture_output=True,
                              text=True, timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout"
    (dest / "run.log").write_text(proc.stdout + proc.stderr)
    # Both tools leave a file named after the outcome in their work folder
    outcome = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT", "ERROR")
               if (dest / proof.stem / name).exists()]
    if proc.returncode == 0 and outcome == ["PASS"]:
        return row["id"], "proved"
    return row["id"], f"not proved ({' '.join(outcome) or 'rc ' + str(proc.returncode)})"


def equiv(args):
    rows = [r for r in read_table() if r["result"] == "equivalent"]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("mutants: no equivalent rows selected")
        return 1
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove_one, row, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome = future.result()
            results[ident] = outcome
            print(f"{ident} {outcome}", flush=True)
    proved = sum(1 for v in results.values() if v == "proved")
    print(f"equivalence: {proved} proved, {len(results) - proved} not proved")
    return 0 if proved == len(results) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=2026)
    draw_parser.add_argument("--test", action="append", default=[],
                             help="unit=pytest node, or *=node as the default")
    draw_parser.add_argument("--units", nargs="*",
                             help="draw only over these units (rtl/amb_<unit>.v)")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=JOBS)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--baseline-from", metavar="REPORT",
                            help="JUnit report of a test run on this design, used for the "
                                 "baseline when it is newer than rtl/ and dv/ and names "
                                 "every selected test as passed")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--only", nargs="*")
    equiv_parser.add_argument("--jobs", type=int, default=min(JOBS, 3))
    equiv_parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "equiv":
        return equiv(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
