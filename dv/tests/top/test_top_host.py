"""Top-level host frame, order queue and corner cases on the shared top build."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from tb.runner import read_filelist, run  # noqa: E402

CHECKERS = sorted(p.name for p in (ROOT / "dv" / "sva").glob("*.sv"))


def _run(module, testcase, seed):
    run(name="top", toplevel="amb_t2t", sources=read_filelist("amb_t2t"), test_module=module,
        testcase=testcase, seed=seed, checkers=CHECKERS, build_args=["--timing"])


@pytest.mark.parametrize("testcase,seed", [
    ("host_idle", 131),
    ("host_longest", 132),
    ("host_send_table_busy", 133),
    ("order_behind_host", 134),
    ("host_behind_order", 135),
    ("host_waits_for_orders", 136),
    ("wait_queue_full", 137),
    ("poison_queue_full", 138),
    ("host_holds_queue", 139),
    ("host_under_kill", 140),
    ("host_passes_waiting_order", 150),
])
def test_host(testcase, seed):
    _run("tb_top_host", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("field_straddles_packet_end", 141),
    ("abort_after_order_start", 142),
])
def test_corners(testcase, seed):
    _run("tb_top_corners", testcase, seed)
