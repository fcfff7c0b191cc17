"""Rule engine unit tests."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import ROOT, run  # noqa: E402

SOURCES = [ROOT / "rtl/common/amb_ram_sp.v", ROOT / "rtl/amb_rule_engine.v"]


def _run(testcase):
    run("rule_engine", "amb_rule_engine", SOURCES, "tb_rule_engine", testcase=testcase,
        seed=11, checkers=["amb_rule_engine_chk.sv"])


def test_init_sweep_and_host_port():
    _run("init_sweep_and_host_port")


def test_directed_compares():
    _run("directed_compares")


def test_random_traffic_with_verdicts_and_host():
    _run("random_traffic_with_verdicts_and_host")
