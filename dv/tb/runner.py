"""Build and run cocotb tests on Verilator with random initial state and assertions on."""

import fcntl
import os
import re
import time
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
SVA = ROOT / "dv" / "sva"
BUILD = ROOT / "build" / "sim"
COVERAGE = ROOT / "build" / "coverage"

VERILATOR_BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-DECLFILENAME",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "--timescale", "1ns/1ps",
    "-O2",
]


def coverage_on():
    """Line and branch coverage builds are selected with AMB_COVERAGE=1."""
    return os.environ.get("AMB_COVERAGE") == "1"


def with_formal_twins(checkers):
    """Add amb_<unit>_formal_chk.sv next to every amb_<unit>_chk.sv that exists."""
    names = list(checkers)
    for name in checkers:
        if name.endswith("_formal_chk.sv"):
            continue
        twin = name.replace("_chk.sv", "_formal_chk.sv")
        if twin not in names and (SVA / twin).exists():
            names.append(twin)
    return names


def read_filelist(name):
    """Return the source paths listed in rtl/<name>.f, relative to the repository."""
    paths = []
    for line in (RTL / f"{name}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            paths.append(ROOT / line)
    return paths


def run(name, toplevel, sources, test_module, parameters=None, testcase=None,
        seed=1, checkers=(), build_args=(), test_dir=None):
    """Build once per name into build/sim/<name> and run the cocotb module there."""
    runner = get_runner("verilator")
    build_dir = BUILD / name
    args = VERILATOR_BUILD_ARGS + list(build_args)
    test_args = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]

    # Coverage runs build apart and leave one data file per run in build/coverage
    if coverage_on():
        build_dir = BUILD / f"{name}_cov"
        args += ["--coverage-line", "--coverage-user"]
        COVERAGE.mkdir(parents=True, exist_ok=True)
        label = re.sub(r"[^A-Za-z0-9_.-]", "_", f"{name}-{testcase or 'all'}-{seed}")
        data = COVERAGE / f"{label}-{os.getpid()}-{time.monotonic_ns()}.dat"
        test_args.append(f"+verilator+coverage+file+{data}")

    checkers = with_formal_twins(checkers)
    if "amb_assert_arm.sv" not in checkers:
        checkers.append("amb_assert_arm.sv")
    checkers = list(dict.fromkeys(checkers + ["amb_cover.sv"]))
    srcs = [str(s) for s in sources] + [str(SVA / c) for c in checkers]
    build_dir.mkdir(parents=True, exist_ok=True)

    # Parallel pytest workers share build folders, so one builds while the rest wait
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=srcs,
            hdl_toplevel=toplevel,
            build_dir=str(build_dir),
            includes=[str(RTL / "include"), str(SVA)],
            parameters=parameters or {},
            build_args=args,
            always=False,
            waves=False,
        )
    results = runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(test_dir) if test_dir else None,
        build_dir=str(build_dir),
        testcase=testcase,
        seed=seed,
        test_args=test_args,
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")])},
    )
    return results
