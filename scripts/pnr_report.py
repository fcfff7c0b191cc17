#!/usr/bin/env python3
"""Summarize OpenROAD flow layout results, one line per design."""

import argparse
import json
import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
CORNER_LINE = re.compile(
    r"corner (\S+) (setup|hold) ws (-?\d+(?:\.\d+)?) wns (-?\d+(?:\.\d+)?) tns (-?\d+(?:\.\d+)?)$")
NETS_LINE = re.compile(r"nets routed (\d+) unrouted (\d+)$")
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError("missing %s" % path)
    return path.read_text(errors="replace")


def read_corners(path, corners):
    """Timing per corner and net counts from the final-report hook's file."""
    timing = {}
    nets = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        match = CORNER_LINE.match(line)
        if match:
            corner, check, worst, wns, tns = match.groups()
            timing[(corner, check)] = (float(worst), float(wns), float(tns))
            continue
        match = NETS_LINE.match(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        raise ReportError("%s:%d does not parse: %s" % (path, number, line))
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in timing:
                raise ReportError("%s has no %s %s line" % (path, corner, check))
    if nets is None:
        raise ReportError("%s has no nets line" % path)
    return timing, nets


def read_drc(path):
    """Violations after the router's last iteration."""
    text = read_text(path)
    if "[INFO DRT-0198] Complete detail routing." not in text:
        raise ReportError("%s: detailed routing did not complete" % path)
    count = None
    for line in text.splitlines():
        if "DRT-0199" in line:
            match = DRC_LINE.match(line.strip())
            if not match:
                raise ReportError("%s: DRT-0199 line does not parse: %s" % (path, line))
            count = int(match.group(1))
    if count is None:
        raise ReportError("%s has no violation count" % path)
    return count


def read_instances(path):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError("%s does not parse: %s" % (path, error))
    counts = []
    for key in ("finish__design__instance__count__stdcell",
                "finish__design__instance__count__macros"):
        value = metrics.get(key)
        if not isinstance(value, int):
            raise ReportError("%s has no integer %s" % (path, key))
        counts.append(value)
    return counts


def summarize(reports, logs, corners):
    corner_report = reports / "6_finish_corners.rpt"
    if not corner_report.is_file():
        raise ReportError("missing %s, written when the flow runs with "
                          "POST_FINAL_REPORT_TCL=scripts/pnr_corners.tcl" % corner_report)
    timing, (routed, unrouted) = read_corners(corner_report, corners)
    drc = read_drc(logs / "5_2_route.log")
    cells, macros = read_instances(logs / "6_report.json")
    return timing, routed, unrouted, drc, cells, macros


def signoff_faults(corners, result):
    """Reasons a routed design fails sign-off, empty when it passes."""
    timing, _, unrouted, drc, _, _ = result
    faults = []
    for corner in corners:
        for check in CHECKS:
            worst, wns, tns = timing[(corner, check)]
            if worst < 0 or wns < 0 or tns < 0:
                faults.append("%s %s slack %.2f ps, TNS %.2f ps" % (corner, check, worst, tns))
    if unrouted:
        faults.append("%d unrouted nets" % unrouted)
    if drc:
        faults.append("%d router DRC violations" % drc)
    return faults


def header(corners, width):
    columns = ["design".ljust(width)]
    for corner in corners:
        for check in CHECKS:
            columns += ["%s %s WS" % (corner, check), "WNS", "TNS"]
    columns += ["routed", "unrouted", "DRC", "cells", "macros"]
    return columns


def row(name, corners, width, result):
    timing, routed, unrouted, drc, cells, macros = result
    columns = [name.ljust(width)]
    for corner in corners:
        for check in CHECKS:
            columns += ["%.2f" % value for value in timing[(corner, check)]]
    columns += [str(routed), str(unrouted), str(drc), str(cells), str(macros)]
    return columns


def main():
    parser = argparse.ArgumentParser(
        description="Print setup and hold WNS and TNS per corner, routed and unrouted nets, "
        "router DRC count and cell and macro counts. Times are in ps. Fails on a missing "
        "or unparsed report, negative slack, an unrouted net or a router violation.")
    parser.add_argument("work", nargs="?", type=Path,
                        help="flow work folder (WORK_HOME) holding reports/ and logs/")
    parser.add_argument("designs", nargs="+", metavar="nickname")
    parser.add_argument("--reports", type=Path, help="reports folder of one design")
    parser.add_argument("--logs", type=Path, help="logs folder of one design")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    args = parser.parse_args()

    if (args.reports is None) != (args.logs is None):
        parser.error("--reports and --logs go together")
    if args.reports is not None:
        if args.work is not None:
            args.designs.insert(0, str(args.work))
        if len(args.designs) != 1:
            parser.error("--reports and --logs take one design")
        folders = {args.designs[0]: (args.reports, args.logs)}
    else:
        if args.work is None:
            parser.error("give the work folder or --reports and --logs")
        folders = {name: (args.work / "reports" / args.platform / name / args.variant,
                          args.work / "logs" / args.platform / name / args.variant)
                   for name in args.designs}

    width = max(len("design"), *(len(name) for name in folders))
    lines = [header(args.corners, width)]
    failed = []
    for name, (reports, logs) in folders.items():
        try:
            result = summarize(reports, logs, args.corners)
        except ReportError as error:
            failed.append("%s: %s" % (name, error))
            continue
        lines.append(row(name, args.corners, width, result))
        faults = signoff_faults(args.corners, result)
        if faults:
            failed.append("%s fails sign-off: %s" % (name, ", ".join(faults)))

    widths = [max(len(line[i]) for line in lines) for i in range(len(lines[0]))]
    for line in lines if len(lines) > 1 else []:
        print("  ".join(cell.rjust(w) if i else cell for i, (cell, w) in
                        enumerate(zip(line, widths))))
    for text in failed:
        print("pnr_report: " + text, file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
