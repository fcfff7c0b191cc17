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

# Copies of the sizes files at the layout sizes, made by make -C syn rg-sizes and oe-sizes
RG_SIZES_DIR = ROOT / "build" / "syn" / "rg_sizes"
OE_SIZES_DIR = ROOT / "build" / "syn" / "oe_sizes"


class Block:
    def __init__(self, top, test_module, prefix, parameters, rtl_macros, sizes_dir=None,
                 sizes_file=None, sizes_target=None, model_sizes=False):
        self.top = top
        self.test_module = test_module
        self.prefix = prefix
        self.parameters = parameters
        self.rtl_macros = rtl_macros
        self.sizes_dir = sizes_dir
        self.sizes_file = sizes_file
        self.sizes_target = sizes_target
        self.model_sizes = model_sizes


# The RTL runs' macros for the X start check: Amber-T2T's host transmit RAM in two 256-word
# tiles, the gate's limit RAM in two 34-bit columns, and the engine's host message staging
# RAM in two 256-word tiles
AMB_T2T = Block("amb_t2t", "tb_gate", "", {"FEED_AW": 3, "INSTR_AW": 8, "TMPL_AW": 4},
                ["u_tx_mac.u_htx_ram.g_macro.g_rows[%d].g_cols[0].g_256x32.u_macro" % row
                 for row in range(2)])
AMB_RG = Block("amb_rg", "tb_gate_rg", "rg_", {},
               ["u_state.u_limit_ram.g_macro.g_rows[0].g_cols[%d].g_256x34.u_macro" % col
                for col in range(2)],
               RG_SIZES_DIR, "amb_rg_defs.vh", "rg-sizes")
AMB_OE = Block("amb_oe", "tb_gate_oe", "oe_", {},
               ["u_regs.u_hmsg_ram.g_macro.g_rows[%d].g_cols[0].g_256x32.u_macro" % row
                for row in range(2)],
               OE_SIZES_DIR, "amb_oe_defs.vh", "oe-sizes", model_sizes=True)
TESTS = {"smoke": AMB_T2T, "x_check": AMB_T2T, "rg_smoke": AMB_RG, "rg_x_check": AMB_RG,
         "oe_smoke": AMB_OE, "oe_x_check": AMB_OE}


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
    parser.add_argument("--sizes", type=Path,
                        help="folder of the sizes copy the netlist was synthesized from")
    args = parser.parse_args()
    block = TESTS[args.test]
    sizes_dir = args.sizes.resolve() if args.sizes else block.sizes_dir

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
    # The engine's model reads its sizes from the copy that the RTL or the netlist was built at
    if block.sizes_file is not None and (args.rtl or block.model_sizes):
        if not (sizes_dir / block.sizes_file).is_file():
            fail("%s/%s missing, run make -C syn %s" % (sizes_dir, block.sizes_file,
                                                         block.sizes_target))
        print("gate: sizes from %s" % (sizes_dir / block.sizes_file))
        if block.model_sizes:
            extra_env["AMB_OE_SIZES"] = str(sizes_dir)
    if args.rtl:
        name = block.prefix + "rtl"
        sources = read_filelist(block.top) + rams
        if block.sizes_file is not None:
            includes.insert(0, str(sizes_dir))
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

    # The runner checks the sources' times but not the include files', so an RTL build at
    # the layout sizes is made again every time
    build_dir = BUILD / ("sim_" + name)
    rebuild = bool(args.rtl and block.sizes_file)
    runner = get_runner("icarus")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=block.top,
        build_dir=str(build_dir),
        includes=includes,
        parameters=parameters,
        build_args=build_args,
        timescale=("1ns", "1ps"),
        always=rebuild,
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
