"""Build a block's synthesized netlist with the ASAP7 cell models on Icarus and run one gate test."""

import argparse
import filecmp
import os
import re
import shutil
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
BUILD = ROOT / "build" / "gate"
FAKERAM = ROOT / "rtl" / "common" / "fakeram"
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELL_MODELS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"

sys.path.insert(0, str(ROOT / "dv"))
from tb.runner import read_filelist  # noqa: E402

# Copy of amb_rg_defs.vh at the gate's layout sizes, made by make -C syn rg-sizes
RG_SIZES_DIR = ROOT / "build" / "syn" / "rg_sizes"


class Block:
    def __init__(self, top, test_module, prefix, parameters, sizes_dir, rtl_macros):
        self.top = top
        self.test_module = test_module
        self.prefix = prefix
        self.parameters = parameters
        self.sizes_dir = sizes_dir
        self.rtl_macros = rtl_macros


# The RTL runs' macros for the X start check: Amber-T2T's host transmit RAM in two 256-word
# tiles, and the gate's limit RAM in two 34-bit columns
AMB_T2T = Block("amb_t2t", "tb_gate", "", {"FEED_AW": 3, "INSTR_AW": 8, "TMPL_AW": 4}, None,
                ["u_tx_mac.u_htx_ram.g_macro.g_rows[%d].g_cols[0].g_256x32.u_macro" % row
                 for row in range(2)])
AMB_RG = Block("amb_rg", "tb_gate_rg", "rg_", {}, RG_SIZES_DIR,
               ["u_state.u_limit_ram.g_macro.g_rows[0].g_cols[%d].g_256x34.u_macro" % col
                for col in range(2)])
TESTS = {"smoke": AMB_T2T, "x_check": AMB_T2T, "rg_smoke": AMB_RG, "rg_x_check": AMB_RG}


def fail(text):
    print("gate: " + text, file=sys.stderr)
    sys.exit(1)


def cell_models():
    """The platform's RVT behavioural models and its empty physical cells, used in place."""
    models = sorted(CELL_MODELS.glob("*RVT*.v"))
    kinds = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")
    for kind in kinds:
        if not any("_%s_" % kind in m.name for m in models):
            fail("no %s cell model in %s" % (kind, CELL_MODELS))
    empty = CELL_MODELS / "empty.v"
    if not empty.exists():
        fail("missing %s" % empty)
    return models + [empty]


def ram_models():
    models = sorted(FAKERAM.glob("fakeram7_*.v"))
    if not models:
        fail("no fakeram models in %s" % FAKERAM)

    # Memories must start unknown, so no model may set them
    for model in models:
        if re.search(r"\binitial\b", strip_comments(model.read_text())):
            fail("%s has an initial block" % model)
    return models


def strip_comments(text):
    return re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)


def defined_modules(paths):
    names = set()
    for path in paths:
        names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(errors="replace"), re.M))
    return names


def copy_netlist(source, top):
    if not source.is_file():
        fail("netlist %s not found" % source)
    target = BUILD / "netlist" / ("%s_reduced.v" % top)
    target.parent.mkdir(parents=True, exist_ok=True)
    if not target.exists() or not filecmp.cmp(source, target, shallow=False):
        shutil.copyfile(source, target)
    return target


def check_netlist(netlist, models, top):
    """Every cell the netlist uses must have a model, and nothing may start known."""
    text = netlist.read_text()
    if not re.search(r"^\s*module\s+%s\b" % top, text, re.M):
        fail("%s holds no %s module" % (netlist, top))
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
    parser.add_argument("test", choices=sorted(TESTS))
    parser.add_argument("--netlist", type=Path)
    parser.add_argument("--rtl", action="store_true",
                        help="run the same test on the RTL at the layout sizes")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    block = TESTS[args.test]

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
        name = block.prefix + "rtl"
        sources = read_filelist(block.top) + rams
        if block.sizes_dir is not None:
            if not (block.sizes_dir / "amb_rg_defs.vh").is_file():
                fail("%s/amb_rg_defs.vh missing, run make -C syn rg-sizes" % block.sizes_dir)
            includes.insert(0, str(block.sizes_dir))
        build_args = ["-DAMB_RAM_MACROS"]
        parameters = block.parameters
        extra_env["GATE_MACROS"] = ";".join(block.rtl_macros)
        print("gate: %s RTL at the layout sizes with the fakeram models" % block.top)
    else:
        if args.netlist is None:
            fail("no netlist given")
        name = block.prefix + "netlist"
        netlist = copy_netlist(args.netlist, block.top)
        cells = cell_models()
        macros, counts, power_up = check_netlist(netlist, cells + rams, block.top)
        power_up_file = BUILD / (block.prefix + "power_up_flops.txt")
        power_up_file.write_text("\n".join(power_up) + "\n")
        extra_env["GATE_POWER_UP"] = str(power_up_file)
        sources = cells + rams + [netlist]
        build_args = []
        parameters = {}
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
        hdl_toplevel=block.top,
        build_dir=str(build_dir),
        includes=includes,
        parameters=parameters,
        build_args=build_args,
        timescale=("1ns", "1ps"),
        always=False,
        waves=False,
    )
    started = time.time()
    results = runner.test(
        hdl_toplevel=block.top,
        test_module=block.test_module,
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
