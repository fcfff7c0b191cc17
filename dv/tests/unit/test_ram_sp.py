"""RAM wrapper tests, on flops and on the fakeram macro models."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

HERE = Path(__file__).resolve().parent
MACROS = sorted((ROOT / "rtl/common/fakeram").glob("*.v"))

# Shapes from the RAM list: one row of macros, width and depth tiling, each macro kind,
# and an array small enough to stay as flops
CASES = [
    (512, 64, 6, True), (177, 2048, 11, True), (85, 1024, 10, True), (149, 256, 8, True),
    (40, 128, 7, True), (32, 64, 6, True), (85, 1024, 10, False),
]


@pytest.mark.parametrize("width,depth,aw,mapped", CASES,
                         ids=["%dx%d_%s" % (w, d, "macros" if m else "flops")
                              for w, d, _, m in CASES])
def test_random_access(width, depth, aw, mapped):
    name = "ram_sp_%dx%d_%s" % (width, depth, "macros" if mapped else "flops")
    sources = [ROOT / "rtl/common/amb_ram_sp.v"] + (MACROS if mapped else [])
    run(name, "amb_ram_sp", sources, "tb_ram_sp", seed=3, test_dir=HERE,
        parameters={"WIDTH": width, "DEPTH": depth, "AW": aw},
        build_args=["+define+AMB_RAM_MACROS"] if mapped else [])
