"""Build the synthesized risk gate netlist with the ASAP7 cell models on Icarus and run one
gate test."""

import argparse
import filecmp
import os
import re
import shutil
import sys
import time
from pathlib import Path

from run_gate import BUILD, HERE, ROOT, cell_models, defined_modules, fail, ram_models, \
    strip_comments

sys.path.insert(0, str(ROOT / "dv"))
from tb.runner import read_filelist  # noqa: E402

# Copy of amb_rg_defs.vh at the layout sizes, made by make -C syn rg-sizes
SIZES_DIR = ROOT / "build" / "syn" / "rg_sizes"

# Limit RAM at the layout sizes, for the X start check in RTL runs
RTL_MACROS = ["u_state.u_limit_ram.g_macro.g_rows[0].g_cols[%d].g_256x34.u_macro" % col
              for col in range(2)]


def copy_netlist(source):
    if not source.is_file():
        fail("netlist %s not found" % source)
    target = BUILD / "netlist" / "amb_rg_reduced.v"
    target.parent.mkdir(parents=True, exist_ok=True)
    if not target.exists() or not filecmp.cmp(source, target, shallow=False):
        shutil.copyfile(source, target)
    return target


def check_netlist(netlist, models):
    """Every cell the netlist uses must have a model, and nothing may start known."""
    text = netlist.read_text()
    if not re.search(r"^\s*module\s+amb_rg\b", text, re.M):
        fail("%s holds no amb_rg module" % netlist)
    if re.search(r"\binitial\b", strip_comments(text)):
        fail("%s has an initial block" % netlist)
    instances = re.findall(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(", text, re.M)
    cells = re.findall(r"^\s*(DFF\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", text, re.M | re.S)
    power_up = ["%s %s" % (name, "QN" if ".QN(" in pins else "Q")
                for _, name, pins in cells if ".RESETN(" not in pins and ".SETN(" not in pins]
    used = {cell for cell, _ in instances} - {"module", "input", "output", "wire", "assign"}
    missing = sorted(used - defined_modules(models))
    if missing:
        fail("no model for %s" % ", ".join(missing))
    macros = [name for cell, name in instances if cell.startswith("fakeram7_")]
    if not macros:
        fail("%s instantiates no fakeram macro" % netlist)
    counts = {}
    for cell, _ in instances:
        counts[cell] = counts.get(cell, 0) + 1
    return macros, counts, power_up


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("test", choices=("rg_smoke", "rg_x_check"))
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--rtl", action="store_true",
                        help="run the same test on the RTL at the layout sizes")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            fail("%s not on PATH" % tool)
    try:
        from cocotb_tools.runner import get_results, get_runner
    except ImportError:
        fail("cocotb is not installed, run make setup")

    rams = ram_models()
    extra_env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv"),
                                               os.environ.get("PYTHONPATH", "")])}
    includes = [str(ROOT / "rtl" / "include")]
    if args.rtl:
        name = "rg_rtl"
        if not (SIZES_DIR / "amb_rg_defs.vh").is_file():
            fail("%s/amb_rg_defs.vh missing, run make -C syn rg-sizes" % SIZES_DIR)
        sources = read_filelist("amb_rg") + rams
        includes.insert(0, str(SIZES_DIR))
        build_args = ["-DAMB_RAM_MACROS"]
        extra_env["GATE_MACROS"] = ";".join(RTL_MACROS)
        print("gate: gate RTL at the layout sizes with the fakeram models")
    else:
        if args.netlist is None:
            fail("no netlist given")
        name = "rg_netlist"
        netlist = copy_netlist(args.netlist)
        cells = cell_models()
        macros, counts, power_up = check_netlist(netlist, cells + rams)
        power_up_file = BUILD / "rg_power_up_flops.txt"
        power_up_file.write_text("\n".join(power_up) + "\n")
        extra_env["GATE_POWER_UP"] = str(power_up_file)
        sources = cells + rams + [netlist]
        build_args = []
        extra_env["GATE_MACROS"] = ";".join(macros)
        stamp = time.strftime("%Y-%m-%d %H:%M", time.localtime(args.netlist.stat().st_mtime))
        print("gate: netlist %s (%s), %d instances, %d macros, %d flops without reset" % (
            args.netlist, stamp, sum(counts.values()), len(macros), len(power_up)))
        print("gate: cell models %s" % ", ".join(c.name for c in cells))
    print("gate: RAM models %s" % ", ".join(r.name for r in rams))

    build_dir = BUILD / ("sim_" + name)
    runner = get_runner("icarus")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel="amb_rg",
        build_dir=str(build_dir),
        includes=includes,
        build_args=build_args,
        timescale=("1ns", "1ps"),
        always=False,
        waves=False,
    )
    started = time.time()
    results = runner.test(
        hdl_toplevel="amb_rg",
        test_module="tb_gate_rg",
        test_dir=str(HERE),
        build_dir=str(build_dir),
        testcase=args.test,
        seed=args.seed,
        extra_env=extra_env,
        results_xml=str(build_dir / ("%s.xml" % args.test)),
    )
    total, failed = get_results(results)
    if total != 1:
        fail("%d tests ran, expected %s alone" % (total, args.test))
    if failed:
        fail("%s failed on the %s" % (args.test, name))
    print("gate: %s passed on the %s in %.0f s" % (args.test, name, time.time() - started))


if __name__ == "__main__":
    main()
