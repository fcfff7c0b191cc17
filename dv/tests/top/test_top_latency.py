"""Latency sweep of amb_t2t on the shared top-level build, in groups that run in parallel.

Run this file as a script after the tests to print the whole sweep's worst and best case.
"""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import run_top  # noqa: E402
from tb_top_latency import GROUPS, LATENCY_TARGET, summary  # noqa: E402

@pytest.mark.parametrize("group", range(GROUPS))
def test_latency_sweep(group):
    run_top("tb_top_latency", "latency_sweep_%d" % group, 140 + group)


def main():
    result = summary()
    worst, best = result["worst"], result["best"]
    print("Latency sweep over %d cases: worst %d cycles, best %d cycles (target %d)." % (
        result["cases"], worst["cycles"], best["cycles"], LATENCY_TARGET))
    print("Worst case (%d of %d cases at %d cycles), case %d: %s." % (
        result["worst_ties"], result["cases"], worst["cycles"], worst["case"], worst["text"]))
    print("Worst case parameters: %s" % ", ".join(
        "%s=%s" % item for item in sorted(worst["params"].items())))
    print("Best case, case %d: %s." % (best["case"], best["text"]))
    print()
    print("README row:")
    print("| Latency, deciding field's last byte on `xgmii_rxd` to the order's /S/ on "
          "`xgmii_txd` | at most 14 cycles | %d cycles worst case, %d best, over %d layouts "
          "(field widths 1 to 8 bytes, either byte order and sign, instrument field 8 to 495 "
          "bytes ahead, every start lane and type offset, 1 and 2-byte type and length "
          "fields, every rule clause, deciding message first, middle or last); worst: %s | "
          "`make test` (`test_latency_sweep`) |" % (
              worst["cycles"], best["cycles"], result["cases"], worst["text"]))


if __name__ == "__main__":
    main()
