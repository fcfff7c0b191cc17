"""Unit tests of amb_instr_lookup."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from tb.runner import RTL, run  # noqa: E402

TESTS = ["init_sweep", "hash_matches_spec", "hits_every_way", "misses", "key_move",
         "host_waits_for_keys"]


@pytest.mark.parametrize("testcase", TESTS)
def test_instr_lookup(testcase):
    os.environ["PYTHONPATH"] = os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])
    results = run(
        name="instr_lookup",
        toplevel="amb_instr_lookup",
        sources=[RTL / "common" / "amb_ram_sp.v", RTL / "amb_instr_lookup.v"],
        test_module="tb_instr_lookup",
        testcase=testcase,
        seed=3,
        checkers=["amb_instr_lookup_chk.sv"],
        test_dir=Path(RTL).parent / "build" / "sim" / "instr_lookup" / testcase,
    )
    _check(results)


def _check(results):
    import xml.etree.ElementTree as ET
    root = ET.parse(results).getroot()
    failures = [tc.get("name") for tc in root.iter("testcase")
                if tc.find("failure") is not None or tc.find("error") is not None]
    ran = [tc.get("name") for tc in root.iter("testcase")]
    assert ran, "no cocotb test ran"
    assert not failures, "failed: %s" % failures
