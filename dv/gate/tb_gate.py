"""Gate-level tests of the synthesized amb_t2t netlist at the layout sizes."""

import os
import struct

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb import frames as F
from tb import tables as T
from tb.env import (REG_CNT_BASE, REG_CTRL, REG_CYCLE_LO, REG_HASH_SEED0, REG_ID,
                    REG_LAST_RX_TS_LO, REG_LAST_TX_TS_LO, REG_MAX_FRAME, REG_RATE_BURST,
                    REG_STATUS, REG_TBL_STATUS, REG_VERSION, STATUS_INIT_DONE)
from tb.scenario import FEED_A, Instrument, always_rule, send_checked, standard
from gate_env import GateEnv, start_gate_env

# Cycles checked for X after the internal reset ends
X_WINDOW = 1500

# The internal reset ends on the second rising edge after rst_n rises
RESET_SYNC_EDGES = 2

UNMAPPED = (0x05C, 0x0C0, 0x174, 0x200, 0xFFFC)


@cocotb.test()
async def smoke(dut):
    env = await start_gate_env(dut, seed=11, watchdog_cycles=60000)
    assert await env.reg_read(REG_ID) == 0x414D4254
    assert await env.reg_read(REG_VERSION) == 0x00010000
    assert await env.reg_read(REG_STATUS) & STATUS_INIT_DONE, "INIT_DONE clear"
    for addr in UNMAPPED:
        _, err = await env.apb.read(addr)
        assert err == 1, "read of unmapped 0x%x gave no pslverr" % addr
    await env.reg_write(REG_ID, 0x1234, expect_err=1)

    # Configuration registers read back
    await env.reg_write(REG_MAX_FRAME, 1400)
    assert await env.reg_read(REG_MAX_FRAME) == 1400
    await env.reg_write(REG_MAX_FRAME, 1522)
    await env.reg_write(REG_RATE_BURST, 0x00020000)
    await env.reg_read(REG_RATE_BURST)

    instr = Instrument(77, 0x1122334455667788, 0x99)
    feeds = await standard(env, [instr], {77: always_rule()}, feeds=(FEED_A,))
    rx = await send_checked(env, feeds[0].frame([F.quote(instr.value_a, 990, 100, 1010, 200)]))
    assert [o.outcome for o in rx.outcome.orders] == ["queued"], "model predicts no fire"
    await env.wait_tx_idle()
    assert len(env.monitor.frames) == 1, "%d orders sent" % len(env.monitor.frames)
    order = env.monitor.frames[0]
    assert order.fcs_state() == "good", "order FCS %s" % order.fcs_state()
    assert order.data[50:58] == struct.pack(">q", 1010), "order price bytes"

    # Timestamps are one counter, so their difference is the pin-to-pin time
    rx_ts = await env.read64(REG_LAST_RX_TS_LO)
    tx_ts = await env.read64(REG_LAST_TX_TS_LO)
    assert tx_ts - rx_ts == order.start_cycle - rx.start_cycle, (
        "LAST_TX_TS - LAST_RX_TS = %d, pins say %d" % (tx_ts - rx_ts,
                                                        order.start_cycle - rx.start_cycle))

    # Table contents read back through the staging registers
    await env.check_state([instr.index])
    err, entry = await env.table_read(T.RULE, instr.index, bank=env.active_bank)
    assert err == 0 and entry == always_rule(), "rule 77 reads 0x%x" % entry
    await env.finish()
    assert len(env.scoreboard.sent) == 1, "scoreboard matched %d orders" % len(
        env.scoreboard.sent)


class XWatch:
    """Flags every cycle in which an output that must be known carries X or Z."""

    def __init__(self, dut, window):
        self.dut = dut
        self.window = window
        self.checked = 0
        self.accessed = False
        self.findings = {}
        self.done = False

    def _flag(self, name, value):
        if name not in self.findings:
            self.findings[name] = {"first": self.checked, "count": 0, "value": str(value)}
        self.findings[name]["count"] += 1

    async def run(self):
        dut = self.dut
        await RisingEdge(dut.rst_n)
        for _ in range(RESET_SYNC_EDGES):
            await RisingEdge(dut.clk)
        while self.checked < self.window:
            await ReadOnly()
            for name in ("xgmii_txc", "xgmii_txd", "pready", "pslverr"):
                value = getattr(dut, name).value
                if not value.is_resolvable:
                    self._flag(name, value)

            # prdata is checked from the first access on
            if dut.psel.value.is_resolvable and dut.penable.value.is_resolvable:
                if int(dut.psel.value) and int(dut.penable.value):
                    self.accessed = True
            if self.accessed and not dut.prdata.value.is_resolvable:
                self._flag("prdata", dut.prdata.value)
            self.checked += 1
            await RisingEdge(dut.clk)
        self.done = True

    def report(self):
        return ["%s: X or Z in %d of %d cycles, first %d cycles after reset (%s)" % (
            name, f["count"], self.checked, f["first"], f["value"])
            for name, f in sorted(self.findings.items())]


def find_handle(dut, path):
    """The RTL keeps the hierarchy, a netlist keeps flattened instance names whole."""
    try:
        handle = dut
        for part in path.split("."):
            name, _, index = part.partition("[")
            handle = handle[name]
            if index:
                handle = handle[int(index.rstrip("]"))]
        return handle
    except (AttributeError, KeyError, IndexError):
        return dut["\\%s\\" % path]


@cocotb.test()
async def x_check(dut):
    env = GateEnv(dut, seed=5, watchdog_cycles=X_WINDOW + 2000)

    # Contents of one macro must start unknown, or this test proves nothing
    ram_path = os.environ.get("GATE_RAM_PATH")
    assert ram_path, "GATE_RAM_PATH names no macro instance"
    ram = find_handle(dut, ram_path)
    assert not ram.mem[0].value.is_resolvable, "%s word 0 starts at %s, not X" % (
        ram_path, ram.mem[0].value)

    await env.start()
    watch = XWatch(dut, X_WINDOW)
    watch_task = cocotb.start_soon(watch.run())
    await env.reset(wait_init=False)

    # Registers in the first cycles after reset, before initialization ends
    for addr in (REG_ID, REG_VERSION, REG_CTRL, REG_MAX_FRAME, REG_HASH_SEED0, REG_CNT_BASE):
        await env.reg_read(addr)
    for addr in (REG_STATUS, REG_CYCLE_LO, REG_TBL_STATUS):
        await env.apb.read(addr)
    for addr in UNMAPPED[:2]:
        _, err = await env.apb.read(addr)
        assert err == 1, "read of unmapped 0x%x gave no pslverr" % addr
    await env.wait_init()

    # State rows are cleared by initialization, and a written feed entry reads back whole
    err, entry = await env.table_read(T.STATE, 17)
    assert err == 0 and entry == 0, "state 17 after initialization: err %d, 0x%x" % (err, entry)
    feed = T.feed_entry(0xE0000155, 30001, key_space=0x33, multiplier=7)
    await env.table_write(T.FEED, 2, feed)
    err, entry = await env.table_read(T.FEED, 2)
    assert err == 0 and entry == feed, "feed 2 reads 0x%x" % entry
    assert watch.checked < watch.window, "accesses ran past the X window"

    await watch_task
    assert watch.done and watch.checked == X_WINDOW
    assert watch.accessed, "no APB access seen in the X window"
    findings = watch.report()
    for line in findings:
        dut._log.error(line)
    assert not findings, "outputs not known after reset:\n" + "\n".join(findings)
    dut._log.info("%d cycles after reset checked, every output known", watch.checked)
