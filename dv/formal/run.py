#!/usr/bin/env python3
"""Run every SymbiYosys task in dv/formal and fail unless each one ends as expected."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
BUILD = ROOT / "build" / "formal"

# A task that has not finished in this time counts as failed
TASK_TIMEOUT = 3600


def tasks_of(sby):
    out = subprocess.run(["sby", "--dumptasks", str(sby)], cwd=ROOT, capture_output=True,
                         text=True, check=True).stdout
    return [t for t in out.split() if t] or [None]


def task_options(workdir):
    """Mode, depth and expected status from the task's own preprocessed config."""
    mode, depth, expect = None, None, "pass"
    section = None
    for line in (workdir / "config.sby").read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if section != "options" or not line:
            continue
        key, _, value = line.partition(" ")
        if key == "mode":
            mode = value.strip()
        elif key == "depth":
            depth = int(value)
        elif key == "expect":
            expect = value.strip().lower()
    return mode, depth, expect


def describe(mode, depth):
    if mode == "prove":
        return "unbounded proof" + (f" (induction depth {depth})" if depth else "")
    if mode in ("bmc", "cover"):
        return f"{mode} to depth {depth if depth else 20}"
    return f"mode {mode}"


def run_task(sby, task):
    name = sby.stem + (f"_{task}" if task else "")
    workdir = BUILD / name
    cmd = ["sby", "-f", "-d", str(workdir.relative_to(ROOT)), str(sby.relative_to(ROOT))]
    if task:
        cmd.append(task)
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, env=env,
                              timeout=TASK_TIMEOUT)
        rc, log = proc.returncode, proc.stdout + proc.stderr
    except subprocess.TimeoutExpired as exc:
        rc = None
        log = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) \
            else (exc.stdout or "")
    seconds = time.monotonic() - start
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / f"{name}.log").write_text(log)

    if rc is None:
        return name, False, f"timed out after {TASK_TIMEOUT} s", seconds
    status_file = workdir / "status"
    if not status_file.exists() or not (workdir / "config.sby").exists():
        return name, False, f"no status written (sby rc {rc})", seconds
    status = status_file.read_text().split()
    status = status[0] if status else "NONE"
    mode, depth, expect = task_options(workdir)
    ok = rc == 0 and status.lower() in expect.split(",")
    detail = f"{status} ({describe(mode, depth)}"
    detail += f", expected {expect.upper()})" if expect != "pass" else ")"
    if not ok:
        failed = re.findall(r"failed assertion (\S+)", log)
        if failed:
            detail += " failed: " + ", ".join(sorted(set(failed)))
    return name, ok, detail, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("jobs", nargs="*", help="sby file stems to run, default all")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        print("formal: sby not found")
        return 1
    files = sorted(FORMAL.glob("*.sby"))
    if args.jobs:
        files = [f for f in files if f.stem in args.jobs]
        missing = set(args.jobs) - {f.stem for f in files}
        if missing:
            print("formal: no such job: " + ", ".join(sorted(missing)))
            return 1
    if not files:
        print("formal: no .sby files found")
        return 1

    results = []
    for sby in files:
        for task in tasks_of(sby):
            name, ok, detail, seconds = run_task(sby, task)
            print(f"{'PASS' if ok else 'FAIL'}  {name:34s} {detail}  {seconds:.0f} s", flush=True)
            results.append(ok)

    passed = sum(results)
    print(f"formal: {passed} of {len(results)} tasks passed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
