#!/usr/bin/env python3
"""Merge Verilator coverage runs and report line and branch coverage of rtl/ and cover points."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COVERAGE = ROOT / "build" / "coverage"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
FILELISTS = [ROOT / "rtl" / "amb_t2t.f", ROOT / "rtl" / "amb_rg.f", ROOT / "rtl" / "amb_oe.f"]
COVERS = [ROOT / "dv" / "sva" / "amb_cover.sv", ROOT / "dv" / "sva" / "amb_rg_cover.sv"]
THRESHOLD = 90.0


def show(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def listed_files(filelist):
    files = []
    for line in filelist.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            files.append(line)
    return files


def shipped_files():
    return sorted({f for filelist in FILELISTS for f in listed_files(filelist)})


def read_waivers(waivers):
    """Waived lines per file and waived cover points, with their reasons.

    A line is 'rtl/file.v:LINE[-LINE] reason' or 'cover:NAME reason'.
    """
    waived = defaultdict(dict)
    covers = {}
    errors = []
    if not waivers.exists():
        return waived, covers, [f"{show(waivers)} is missing"]
    for number, raw in enumerate(waivers.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"cover:(\w+)\s+(\S.*)", line)
        if match:
            covers[match.group(1)] = match.group(2)
            continue
        match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)", line)
        if not match:
            errors.append(f"waivers line {number} not understood: {raw}")
            continue
        path, first, last, reason = match.groups()
        for line_no in range(int(first), int(last or first) + 1):
            waived[path][line_no] = reason
    return waived, covers, errors


def cover_names():
    """Cover point labels of each cover file, in file order, keyed by file name."""
    names = {}
    for covers in COVERS:
        if not covers.exists():
            raise SystemExit(f"coverage: {show(covers)} is missing")
        found = re.findall(r"^\s*(\w+)\s*:\s*\n?\s*cover\s+property", covers.read_text(), re.M)
        if not found:
            raise SystemExit(f"coverage: no cover property found in {show(covers)}")
        names[covers.name] = found
    return names


def parse_covers(merged):
    """Hit counts of the cover file points in the merged data, summed by file and name.

    Each unit build holds only its own units, so the same point comes from many runs and
    instance paths, and only its name ties them together.
    """
    hits = defaultdict(int)
    for raw in merged.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        source = Path(fields.get("f", "")).name
        if fields.get("t") != "user" or source not in {c.name for c in COVERS}:
            continue
        if "o" not in fields or not count.strip().isdigit():
            raise SystemExit(f"coverage: unexpected cover record in {merged.name}: {raw!r}")
        hits[(source, fields["o"])] += int(count)
    return hits


def run(cmd):
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if proc.returncode != 0:
        sys.stdout.write(proc.stdout + proc.stderr)
        raise SystemExit(f"coverage: {' '.join(cmd[:2])} failed with rc {proc.returncode}")
    return proc


def parse_info(info):
    """Hit counts per line and per branch, summed over instances, keyed by repo path."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    current = None
    for raw in info.read_text().splitlines():
        key, _, value = raw.partition(":")
        if key == "SF":
            path = Path(value)
            try:
                current = str(path.resolve().relative_to(ROOT))
            except ValueError:
                current = str(path)
        elif key == "DA":
            line_no, count = value.split(",")[:2]
            lines[current][int(line_no)] += int(count)
        elif key == "BRDA":
            line_no, block, branch, count = value.split(",", 3)
            hits = 0 if count == "-" else int(count)
            branches[current][(int(line_no), block, branch)] += hits
        elif key in ("TN", "end_of_record", "LF", "LH", "BRF", "BRH", "FNF", "FNH", ""):
            continue
        else:
            raise SystemExit(f"coverage: unexpected line in {info.name}: {raw}")
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--partial", action="store_true",
                        help="report only RTL files that have data, for a subset of tests")
    parser.add_argument("--dir", type=Path, default=COVERAGE,
                        help="folder with the runs, default build/coverage")
    parser.add_argument("--waivers", type=Path, default=WAIVERS,
                        help="waiver file, default dv/coverage_waivers.txt")
    parser.add_argument("--threshold", type=float, default=THRESHOLD,
                        help="percent of lines and of branches that must be covered")
    args = parser.parse_args()
    coverage = args.dir.resolve()
    threshold = args.threshold

    if shutil.which("verilator_coverage") is None:
        print("coverage: verilator_coverage not found")
        return 1
    runs = sorted(p for p in coverage.glob("*.dat") if p.name != "merged.dat")
    if not runs:
        print(f"coverage: no runs in {show(coverage)}, set AMB_COVERAGE=1 for the tests")
        return 1

    # Merge, annotate and convert
    merged = coverage / "merged.dat"
    info = coverage / "merged.info"
    annotated = coverage / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in runs])
    run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all", "--annotate-min", "1",
         str(merged)])
    run(["verilator_coverage", "--write-info", str(info), str(merged)])
    lines, branches = parse_info(info)
    names = cover_names()
    cover_hits = parse_covers(merged)

    waived, cover_waived, errors = read_waivers(args.waivers)
    for error in errors:
        print("coverage: " + error)

    files = sorted(f for f in lines if f.startswith("rtl/"))
    missing = [] if args.partial else [f for f in shipped_files() if f not in lines]

    # Verilator counts only procedural code, so a purely structural file has no points
    structural = [f for f in missing if not re.search(r"\balways\b", (ROOT / f).read_text())]
    missing = [f for f in missing if f not in structural]

    # Per file and total
    report = []
    uncovered = []
    totals = [0, 0, 0, 0]
    header = f"{'file':36s} {'lines':>15s} {'branches':>15s}"
    report.append(header)
    for path in files:
        line_hits = lines[path]
        branch_hits = branches.get(path, {})
        line_hit = sum(1 for c in line_hits.values() if c > 0)
        branch_hit = sum(1 for c in branch_hits.values() if c > 0)
        totals[0] += line_hit
        totals[1] += len(line_hits)
        totals[2] += branch_hit
        totals[3] += len(branch_hits)
        report.append(f"{path:36s} {line_hit:5d}/{len(line_hits):<5d}{percent(line_hit, len(line_hits)):5.1f}% "
                      f"{branch_hit:5d}/{len(branch_hits):<5d}{percent(branch_hit, len(branch_hits)):5.1f}%")
        cold = {n for n, c in line_hits.items() if c == 0}
        cold |= {key[0] for key, c in branch_hits.items() if c == 0}
        for line_no in sorted(cold):
            uncovered.append((path, line_no, waived.get(path, {}).get(line_no)))
    for path in structural:
        report.append(f"{path:36s} {'structural, no points':>31s}")
    for path in missing:
        report.append(f"{path:36s} {'no data':>15s} {'no data':>15s}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    report.append(f"{'total rtl/':36s} {totals[0]:5d}/{totals[1]:<5d}{line_pct:5.1f}% "
                  f"{totals[2]:5d}/{totals[3]:<5d}{branch_pct:5.1f}%")

    # Each block on its own, shared units counted in both
    below_blocks = []
    for filelist in FILELISTS:
        own = [f for f in listed_files(filelist) if f in lines]
        block = [0, 0, 0, 0]
        for path in own:
            block[0] += sum(1 for c in lines[path].values() if c > 0)
            block[1] += len(lines[path])
            block[2] += sum(1 for c in branches.get(path, {}).values() if c > 0)
            block[3] += len(branches.get(path, {}))
        block_line = percent(block[0], block[1])
        block_branch = percent(block[2], block[3])
        label = f"total {show(filelist)}"
        report.append(f"{label:36s} {block[0]:5d}/{block[1]:<5d}{block_line:5.1f}% "
                      f"{block[2]:5d}/{block[3]:<5d}{block_branch:5.1f}%")
        if block_line < threshold or block_branch < threshold:
            below_blocks.append(show(filelist))
    report.append(f"{len(runs)} runs merged, annotated sources in "
                  f"{show(annotated)}")

    # Cover points of each file, each with its total over every run
    everyone = [(source, name) for source, listed in names.items() for name in listed]
    twice = sorted({name for _, name in everyone
                    if sum(1 for _, other in everyone if other == name) > 1})
    unhit = []
    for source, listed in names.items():
        report.append("")
        report.append(f"{'cover point (' + source + ')':36s} {'hits':>10s}")
        for name in listed:
            count = cover_hits.get((source, name), 0)
            note = "" if count else "  " + (f"waived: {cover_waived[name]}"
                                            if name in cover_waived else "NOT HIT")
            report.append(f"{name:36s} {count:10d}{note}")
            if not count and name not in cover_waived:
                unhit.append(name)
        hit = sum(1 for name in listed if cover_hits.get((source, name)))
        report.append(f"{hit}/{len(listed)} cover points of {source} hit")
    stale = sorted(f"{source}:{name}" for source, name in set(cover_hits) - set(everyone))
    unknown_waivers = sorted(set(cover_waived) - {name for _, name in everyone})

    open_lines = [(p, n) for p, n, reason in uncovered if reason is None]
    listing = [f"{p}:{n} {reason or 'NOT WAIVED'}" for p, n, reason in uncovered]
    (coverage / "uncovered.txt").write_text("\n".join(listing) + ("\n" if listing else ""))
    (coverage / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))

    # Verdict
    below = line_pct < threshold or branch_pct < threshold or bool(below_blocks)
    if not files:
        print("coverage: FAIL, no rtl/ file has coverage data")
        return 1
    if missing:
        print(f"coverage: FAIL, {len(missing)} shipped RTL files have no coverage data")
        return 1
    if errors:
        print("coverage: FAIL, the waiver file has lines that are not understood")
        return 1
    if twice:
        print("coverage: FAIL, cover point names used more than once: " + ", ".join(twice))
        return 1
    if stale:
        print("coverage: FAIL, the data has cover points that the cover files lack: "
              + ", ".join(stale))
        return 1
    if unknown_waivers:
        print("coverage: FAIL, waivers name cover points that do not exist: "
              + ", ".join(unknown_waivers))
        return 1
    if unhit and not args.partial:
        print(f"coverage: FAIL, {len(unhit)} cover points never hit and not waived: "
              + ", ".join(unhit))
        return 1
    if below and open_lines:
        print(f"coverage: FAIL, below {threshold:g}% with {len(open_lines)} uncovered lines "
              f"not waived (all listed in {show(coverage / 'uncovered.txt')})")
        for path, line_no in open_lines[:40]:
            print(f"  {path}:{line_no}")
        if len(open_lines) > 40:
            print(f"  ... and {len(open_lines) - 40} more")
        return 1
    if below:
        print(f"coverage: PASS, below {threshold:g}% but every uncovered line is waived, "
              "every cover point hit or waived")
    else:
        print(f"coverage: PASS, line and branch coverage at or above {threshold:g}%, "
              "every cover point hit or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
