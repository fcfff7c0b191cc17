"""Order-entry engine top-level environment at the layout sizes, for the synthesized netlist."""

import os
from pathlib import Path

from model import amb_oe_model as M
from tb.oe_env import OeEnv


def check_sizes():
    """The model must have read the sizes copy the netlist was synthesized from."""
    folder = os.environ.get("AMB_OE_SIZES")
    assert folder, "AMB_OE_SIZES is not set, so the model would run at the shipped sizes"
    assert M.DEFS == M._read_params("amb_oe_defs.vh", Path(folder)), "model sizes differ"
    return {name: M.DEFS["AMB_OE_" + name] for name in ("CONNS", "TXB_ROWS", "MDESC",
                                                        "RXB_ROWS", "RSEG")}


class GateOeEnv(OeEnv):
    def __init__(self, dut, seed=1, watchdog_cycles=40000, wait_init=True):
        super().__init__(dut, seed=seed, watchdog_cycles=watchdog_cycles)
        self.sizes = check_sizes()
        self.wait_init_at_start = wait_init

    async def reset(self, hold=4, wait_init=None):
        # The X check reads registers before INIT_DONE, so start() may leave it out
        if wait_init is None:
            wait_init = self.wait_init_at_start
        await super().reset(hold, wait_init)
