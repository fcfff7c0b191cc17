"""Build and run cocotb tests on Verilator with random initial state and assertions on."""

import fcntl
import hashlib
import json
import os
import re
import shutil
import time
import xml.etree.ElementTree as ET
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

# Every build compiles the same Verilator runtime files, which take most of a small
# unit's build time, so they go through ccache where it is installed.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))


class BuildError(RuntimeError):
    """The Verilator build failed, so no test ran."""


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


def build_dir_for(toplevel, sources, parameters, args):
    """One folder per build configuration, whatever test module asks for it.

    The folder is named by the configuration. Verilator itself checks the sources and
    include files for changes and rebuilds in place when any of them differ.
    """
    config = {
        "toplevel": toplevel,
        "sources": [os.path.relpath(s, ROOT) for s in sources],
        "parameters": {key: str(value) for key, value in sorted(parameters.items())},
        "args": list(args),
    }
    text = json.dumps(config, indent=1)
    digest = hashlib.sha256(text.encode()).hexdigest()[:12]
    return BUILD / f"{toplevel}-{digest}", text


def check_results(results, testcase):
    """Fail unless the cocotb results name at least one test, the asked one, all passed."""
    path = Path(results)
    if not path.is_file():
        raise AssertionError(f"no cocotb results file at {path}")
    cases = list(ET.parse(path).getroot().iter("testcase"))
    names = [case.get("name") for case in cases]
    if not cases:
        raise AssertionError("no cocotb test ran")
    if testcase and testcase not in names:
        raise AssertionError(f"cocotb test {testcase} did not run, ran {names}")
    bad = [case.get("name") for case in cases
           if any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))]
    if bad:
        raise AssertionError(f"cocotb tests failed or skipped: {bad}")


def run(name, toplevel, sources, test_module, parameters=None, testcase=None,
        seed=1, checkers=(), build_args=(), test_dir=None):
    """Build the configuration once into build/sim and run the cocotb module on it."""
    runner = get_runner("verilator")
    parameters = parameters or {}
    args = VERILATOR_BUILD_ARGS + list(build_args)
    test_args = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]

    # Coverage builds write one data file per run into build/coverage
    if coverage_on():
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
    build_dir, config = build_dir_for(toplevel, srcs, parameters, args)
    build_dir.mkdir(parents=True, exist_ok=True)

    # Parallel pytest workers share build folders, so one builds while the rest wait
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        (build_dir / "config.json").write_text(config + "\n")
        try:
            runner.build(
                sources=srcs,
                hdl_toplevel=toplevel,
                build_dir=str(build_dir),
                includes=[str(RTL / "include"), str(SVA)],
                parameters=parameters,
                build_args=args,
                always=False,
                waves=False,
            )
        except RuntimeError as error:
            raise BuildError(f"Verilator build of {name} in {build_dir} failed: {error}") from None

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
    check_results(results, testcase)
    return results


def run_top(test_module, testcase, seed):
    """Run one cocotb case on the top-level build that every top test module shares."""
    checkers = sorted(p.name for p in SVA.glob("*.sv")
                      if not p.name.startswith(("amb_rg_", "amb_oe_")))
    # The checkers' arming block waits on rst_n, which needs timing support in Verilator
    return run(name="top", toplevel="amb_t2t", sources=read_filelist("amb_t2t"),
               test_module=test_module, testcase=testcase, seed=seed, checkers=checkers,
               build_args=["--timing"])


def run_rg_top(test_module, testcase, seed, delay=14):
    """Run one cocotb case on the risk gate top, one build per DELAY value."""
    checkers = sorted(p.name for p in SVA.glob("amb_rg_*_chk.sv")) + ["amb_rg_cover.sv"]
    os.environ["RG_DELAY"] = str(delay)
    return run(name="rg_top", toplevel="amb_rg", sources=read_filelist("amb_rg"),
               test_module=test_module, testcase=testcase, seed=seed, checkers=checkers,
               parameters={"DELAY": delay}, build_args=["--timing"])


def run_oe_top(test_module, testcase, seed):
    """Run one cocotb case on the order-entry engine top, one build for every test module."""
    checkers = sorted(p.name for p in SVA.glob("amb_oe_*_chk.sv"))
    checkers += [name for name in ("amb_rx_mac_chk.sv", "amb_fifo_chk.sv") if (SVA / name).exists()]
    return run(name="oe_top", toplevel="amb_oe", sources=read_filelist("amb_oe"),
               test_module=test_module, testcase=testcase, seed=seed, checkers=checkers,
               build_args=["--timing"])


def run_oe_rg_top(test_module, testcase, seed, delay=14):
    """Run one cocotb case on the engine and the risk gate joined by the system wrapper."""
    names = ["amb_rx_mac_chk.sv", "amb_tx_mac_chk.sv", "amb_fifo_chk.sv"]
    checkers = sorted(p.name for p in SVA.glob("amb_oe_*.sv")) + \
        sorted(p.name for p in SVA.glob("amb_rg_*_chk.sv")) + ["amb_rg_cover.sv"] + \
        [name for name in names if (SVA / name).exists()]
    sources = list(dict.fromkeys(read_filelist("amb_oe") + read_filelist("amb_rg")))
    sources.append(ROOT / "dv" / "tests" / "top" / "amb_oe_rg_tb.v")
    os.environ["RG_DELAY"] = str(delay)
    return run(name="oe_rg_top", toplevel="amb_oe_rg_tb", sources=sources,
               test_module=test_module, testcase=testcase, seed=seed, checkers=checkers,
               parameters={"RG_DELAY": delay}, build_args=["--timing"])
