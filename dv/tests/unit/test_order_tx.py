"""Order builder and transmit MAC unit tests."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb.runner import BUILD, ROOT, RTL, run  # noqa: E402

SOURCES = [
    RTL / "common" / "amb_ram_sp.v",
    RTL / "amb_order_builder.v",
    RTL / "amb_tx_mac.v",
    ROOT / "dv" / "tests" / "unit" / "amb_order_tx_tb.v",
]
CHECKERS = ("amb_order_builder_chk.sv", "amb_tx_mac_chk.sv")


@pytest.mark.parametrize("case", [
    "test_reset_idle",
    "test_order_frames",
    "test_poison_padding",
    "test_order_cap",
    "test_udp_zero_checksum",
    "test_host_frames",
    "test_arbitration",
    "test_table_port",
])
def test_order_tx(case):
    run("order_tx", "amb_order_tx_tb", SOURCES, "tb_order_tx", testcase=case, seed=3,
        checkers=CHECKERS, test_dir=BUILD / "order_tx")
