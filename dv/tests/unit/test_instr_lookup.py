"""Unit tests of amb_instr_lookup."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import ROOT, RTL, run  # noqa: E402

TESTS = ["init_sweep", "hash_matches_spec", "hits_every_way", "misses", "key_move",
         "host_waits_for_keys"]


@pytest.mark.parametrize("testcase", TESTS)
def test_instr_lookup(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    run(
        name="instr_lookup",
        toplevel="amb_instr_lookup",
        sources=[RTL / "common" / "amb_ram_sp.v", RTL / "amb_instr_lookup.v"],
        test_module="tb_instr_lookup",
        testcase=testcase,
        seed=3,
        checkers=["amb_instr_lookup_chk.sv"],
        test_dir=ROOT / "build" / "sim" / "instr_lookup" / testcase,
    )
