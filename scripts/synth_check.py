#!/usr/bin/env python3
"""Check the timing log of a full-size synthesis (syn/sta_synth.tcl) and summarize it."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"(-?\d+(?:\.\d+)?)"
WORST_LINE = re.compile(r"^worst slack max (\S+)$")
TNS_LINE = re.compile(r"^tns max (\S+)$")
UNIT_LINE = re.compile(r"^unit (\S+):$")
SLACK_LINE = re.compile(r"^\s*" + NUMBER + r"\s+slack \((MET|VIOLATED)\)\s*$")
POINT_LINE = re.compile(r"^(Startpoint|Endpoint): (\S+)")


class LogError(Exception):
    pass


def number(text, what):
    if not re.fullmatch(NUMBER, text):
        raise LogError("%s does not parse: %r" % (what, text))
    return float(text)


def only_line(lines, pattern, what):
    found = [pattern.match(line) for line in lines]
    found = [match for match in found if match]
    if len(found) != 1:
        raise LogError("%d lines of %s, expected one" % (len(found), what))
    return number(found[0].group(1), what)


def unit_sections(lines):
    """Lines of each unit report, from its header to the next header or the end."""
    sections = {}
    name = None
    for line in lines:
        match = UNIT_LINE.match(line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def unit_path(name, lines):
    points = {}
    slack = None
    for line in lines:
        match = POINT_LINE.match(line)
        if match and match.group(1) not in points:
            points[match.group(1)] = match.group(2)
        match = SLACK_LINE.match(line)
        if match and slack is None:
            slack = number(match.group(1), "slack of unit %s" % name)
    if slack is None or len(points) != 2:
        raise LogError("unit %s has no path report" % name)
    return slack, points["Startpoint"], points["Endpoint"]


def check(path, units):
    if not path.is_file():
        raise LogError("missing %s" % path)
    lines = path.read_text(errors="replace").splitlines()
    worst = only_line(lines, WORST_LINE, "worst slack max")
    tns = only_line(lines, TNS_LINE, "tns max")
    sections = unit_sections(lines)
    rows = []
    for name in units:
        if name not in sections:
            raise LogError("unit %s has no report" % name)
        rows.append((name,) + unit_path(name, sections[name]))
    return worst, tns, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", type=Path)
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    try:
        worst, tns, rows = check(args.log, args.units)
    except LogError as error:
        print("synth check: %s: %s" % (args.log, error), file=sys.stderr)
        return 1

    print("%s: worst setup slack %.1f ps, TNS %.1f ps" % (args.log.name, worst, tns))
    for name, slack, start, end in rows:
        print("  %-10s %9.1f ps  %s -> %s" % (name, slack, start, end))
    failed = [name for name, slack, _, _ in rows if slack < 0]
    if worst < 0 or failed:
        print("synth check: negative setup slack%s" %
              (" in " + " ".join(failed) if failed else ""), file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
