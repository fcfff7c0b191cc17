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
PORT_LINE = re.compile(r"port (\S+) (input|output) delay lacks (.+)$")
PORT_COUNT_LINE = re.compile(r"ports without min and max delay (\d+)$")
STAGE_LOG = re.compile(r"([1-5]_.*|6_1_fill)\.log$")
FINAL_TIME_LINE = re.compile(r"^6_report\s+\d+\s+\d+\s", re.MULTILINE)


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError("missing %s" % path)
    return path.read_text(errors="replace")


def read_corners(path, corners):
    """Timing per corner, net counts and ports short of a delay, from the final-report
    hook's file."""
    timing = {}
    nets = None
    ports = []
    port_count = None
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
        match = PORT_LINE.match(line)
        if match:
            ports.append(match.group(1))
            continue
        match = PORT_COUNT_LINE.match(line)
        if match:
            port_count = int(match.group(1))
            continue
        raise ReportError("%s:%d does not parse: %s" % (path, number, line))
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in timing:
                raise ReportError("%s has no %s %s line" % (path, corner, check))
    if nets is None:
        raise ReportError("%s has no nets line" % path)
    if port_count is None:
        raise ReportError("%s has no count of ports without min and max delay" % path)
    if port_count != len(ports):
        raise ReportError("%s counts %d ports without min and max delay but names %d"
                          % (path, port_count, len(ports)))
    return timing, nets, ports


def check_finished(reports, logs):
    """Fail when the final report is not the last step run, so that no figure is left from
    an earlier run that a later one did not finish. The GDS merge runs after the report."""
    final_log = logs / "6_report.log"
    if not final_log.is_file():
        raise ReportError("flow did not finish, no %s" % final_log)
    # flow.sh keeps the log of a failed step too, but adds the step's time only on success
    if not FINAL_TIME_LINE.search(final_log.read_text(errors="replace")):
        raise ReportError("flow did not finish, %s has no run time line" % final_log)
    running = sorted(path.name for path in logs.glob("*.tmp.log"))
    if running:
        raise ReportError("flow did not finish, %s in %s" % (", ".join(running), logs))
    corner_report = reports / "6_finish_corners.rpt"
    if not corner_report.is_file():
        raise ReportError("missing %s, written when the flow runs with "
                          "POST_FINAL_REPORT_TCL=scripts/pnr_corners.tcl" % corner_report)
    written = corner_report.stat().st_mtime
    later = sorted(path.name for path in logs.glob("*.log") if STAGE_LOG.match(path.name)
                   and path.stat().st_mtime > written)
    if later:
        raise ReportError("flow did not finish, %s newer than %s"
                          % (", ".join(later), corner_report))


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
    check_finished(reports, logs)
    corner_report = reports / "6_finish_corners.rpt"
    timing, (routed, unrouted), ports = read_corners(corner_report, corners)
    drc = read_drc(logs / "5_2_route.log")
    cells, macros = read_instances(logs / "6_report.json")
    return timing, routed, unrouted, drc, cells, macros, ports


def signoff_faults(corners, result):
    """Reasons a routed design fails sign-off, empty when it passes."""
    timing, _, unrouted, drc, _, _, ports = result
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
    if ports:
        shown = ", ".join(ports[:5]) + (", ..." if len(ports) > 5 else "")
        faults.append("%d ports without min and max delay (%s)" % (len(ports), shown))
    return faults


def header(corners, widths):
    columns = ["block".ljust(widths[0])] if widths[0] else []
    columns += ["design".ljust(widths[1])]
    for corner in corners:
        for check in CHECKS:
            columns += ["%s %s WS" % (corner, check), "WNS", "TNS"]
    columns += ["routed", "unrouted", "DRC", "cells", "macros"]
    return columns


def row(block, name, corners, widths, result):
    timing, routed, unrouted, drc, cells, macros, _ = result
    columns = [block.ljust(widths[0])] if widths[0] else []
    columns += [name.ljust(widths[1])]
    for corner in corners:
        for check in CHECKS:
            columns += ["%.2f" % value for value in timing[(corner, check)]]
    columns += [str(routed), str(unrouted), str(drc), str(cells), str(macros)]
    return columns


def main():
    parser = argparse.ArgumentParser(
        description="Print setup and hold WNS and TNS per corner, routed and unrouted nets, "
        "router DRC count and cell and macro counts. Times are in ps. Fails on a missing "
        "or unparsed report, a flow that did not finish, negative slack, an unrouted net, "
        "a router violation or a data port without both a minimum and a maximum delay.")
    parser.add_argument("work", nargs="?", type=Path,
                        help="flow work folder (WORK_HOME) holding reports/ and logs/")
    parser.add_argument("designs", nargs="*", metavar="nickname")
    parser.add_argument("--block", nargs="+", action="append", default=[],
                        metavar="ITEM",
                        help="LABEL WORK NICKNAME..., a block's label, work folder and "
                        "designs, once per block, with each row labelled by its block")
    parser.add_argument("--reports", type=Path, help="reports folder of one design")
    parser.add_argument("--logs", type=Path, help="logs folder of one design")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    args = parser.parse_args()

    def design_folders(work, name):
        return (work / "reports" / args.platform / name / args.variant,
                work / "logs" / args.platform / name / args.variant)

    folders = {}
    if (args.reports is None) != (args.logs is None):
        parser.error("--reports and --logs go together")
    if args.reports is not None:
        if args.block:
            parser.error("--reports and --logs take no --block")
        if args.work is not None:
            args.designs.insert(0, str(args.work))
        if len(args.designs) != 1:
            parser.error("--reports and --logs take one design")
        folders[("", args.designs[0])] = (args.reports, args.logs)
    elif args.block:
        if args.work is not None:
            parser.error("give either the work folder and designs or --block")
        for block in args.block:
            if len(block) < 3:
                parser.error("--block takes a label, a work folder and at least one design")
            label, work, names = block[0], Path(block[1]), block[2:]
            for name in names:
                if (label, name) in folders:
                    parser.error("%s %s given twice" % (label, name))
                folders[(label, name)] = design_folders(work, name)
    else:
        if args.work is None or not args.designs:
            parser.error("give the work folder and designs, --block or --reports and --logs")
        for name in args.designs:
            folders[("", name)] = design_folders(args.work, name)

    widths = (max(len("block"), *(len(block) for block, _ in folders)) if args.block else 0,
              max(len("design"), *(len(name) for _, name in folders)))
    lines = [header(args.corners, widths)]
    failed = []
    for (block, name), (reports, logs) in folders.items():
        label = "%s %s" % (block, name) if block else name
        try:
            result = summarize(reports, logs, args.corners)
        except ReportError as error:
            failed.append("%s: %s" % (label, error))
            continue
        lines.append(row(block, name, args.corners, widths, result))
        faults = signoff_faults(args.corners, result)
        if faults:
            failed.append("%s fails sign-off: %s" % (label, ", ".join(faults)))

    columns = [max(len(line[i]) for line in lines) for i in range(len(lines[0]))]
    labels = 2 if widths[0] else 1
    for line in lines if len(lines) > 1 else []:
        print("  ".join(cell.rjust(w) if i >= labels else cell for i, (cell, w) in
                        enumerate(zip(line, columns))))
    for text in failed:
        print("pnr_report: " + text, file=sys.stderr)
    if failed:
        print("pnr_report: %d of %d designs fail" % (len(failed), len(folders)), file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
