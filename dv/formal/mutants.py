#!/usr/bin/env python3
"""Run the deliberate test bugs of dv/formal/mutants.tsv against the instrument state proofs."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
TABLE = FORMAL / "mutants.tsv"
WORK = ROOT / "build" / "formal" / "mutants_state"
JOB = FORMAL / "amb_instr_state.sby"

# A mutant run that has not ended in this time counts as not caught
RUN_TIMEOUT = 900


def read_table():
    lines = TABLE.read_text().splitlines(keepends=True)
    header = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    return header, rows


def write_table(header, rows):
    fields = ["id", "file", "fault", "old", "new", "task", "depth", "result"]
    with TABLE.open("w", newline="") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, escapechar=None)
        writer.writeheader()
        writer.writerows(rows)


def mutant_job(row, workdir):
    """Write the mutated RTL and a copy of the job that reads it, with the task made BMC."""
    path = row["file"]
    old = row["old"].replace("\\n", "\n")
    new = row["new"].replace("\\n", "\n")
    text = (ROOT / path).read_text()
    if text.count(old) != 1:
        return None, f"mutation does not apply once to {path}"
    mutated = workdir / Path(path).name
    mutated.write_text(text.replace(old, new))

    sby_text = JOB.read_text()
    listed = re.compile(rf"^({re.escape(path)})\s+{re.escape(path)}\s*$", re.M)
    if not listed.search(sby_text):
        return None, f"{JOB.name} does not list {path}"
    sby_text = listed.sub(rf"\1 {mutated.relative_to(ROOT)}", sby_text)
    task = row["task"]
    if not re.search(rf"^{task}: mode prove$", sby_text, re.M):
        return None, f"{JOB.name} has no proof task {task}"
    # BMC from reset with every property of the harness checked, so a catch is a real trace
    # and no property of another group is taken as given
    sby_text = re.sub(rf"^{task}: mode prove$", f"{task}: mode bmc\n{task}: depth {row['depth']}",
                      sby_text, flags=re.M)
    sby_text = re.sub(rf"^{task}: depth 1\n", "", sby_text, flags=re.M)
    sby_text = re.sub(rf"^{task}: (abc pdr|smtbmc \w+)$", f"{task}: abc bmc3", sby_text, flags=re.M)
    sby_text = re.sub(rf"^({task}: read_slang .*?)-D FV_GROUP=\S+ ", r"\1", sby_text, flags=re.M)
    sby = workdir / JOB.name
    sby.write_text(sby_text)
    return sby, None


def run_mutant(row):
    workdir = WORK / row["id"]
    shutil.rmtree(workdir, ignore_errors=True)
    workdir.mkdir(parents=True)
    sby, error = mutant_job(row, workdir)
    if error:
        return False, error, 0.0
    cmd = ["sby", "-f", "-d", str((workdir / "sby").relative_to(ROOT)),
           str(sby.relative_to(ROOT)), row["task"]]
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, env=env,
                              timeout=RUN_TIMEOUT)
        log = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return False, f"NOT caught, no result after {RUN_TIMEOUT} s", time.monotonic() - start
    seconds = time.monotonic() - start
    (workdir / "sby.log").write_text(log)
    status_file = workdir / "sby" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NONE"
    failed = sorted(set(re.findall(r"failed assertion \S+?\.(?:\\)?(\w+) at", log)))
    if status == "FAIL" and failed:
        return True, f"caught by {', '.join(failed)}", seconds
    return False, f"NOT caught, {status} (BMC depth {row['depth']})", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids to run, default all")
    parser.add_argument("--record", action="store_true",
                        help="write each outcome into the result column of the table")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal mutants: sby not found")
        return 1
    header, rows = read_table()
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    missing = set(args.ids) - {row["id"] for row in rows}
    if missing or not chosen:
        print("formal mutants: no such mutant: " + ", ".join(sorted(missing)))
        return 1

    caught = 0
    for row in chosen:
        ok, detail, seconds = run_mutant(row)
        caught += ok
        print(f"{'PASS' if ok else 'FAIL'}  {row['id']}  {row['task']:14s} {detail}  "
              f"{seconds:.0f} s", flush=True)
        row["result"] = detail.split(",")[0] if ok else "not caught"
        if ok:
            row["result"] = detail
    if args.record:
        write_table(header, rows)
    print(f"formal mutants: {caught} of {len(chosen)} caught")
    return 0 if caught == len(chosen) else 1


if __name__ == "__main__":
    sys.exit(main())
