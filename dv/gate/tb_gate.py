"""Gate-level tests of the synthesized amb_t2t netlist at the layout sizes."""

import os
import random
import struct

import cocotb
import cocotb.simulator
from cocotb.handle import _make_sim_object
from cocotb.triggers import ReadOnly, RisingEdge

from tb import frames as F
from tb import tables as T
from tb.env import (REG_CNT_BASE, REG_CTRL, REG_CYCLE_LO, REG_HASH_SEED0, REG_ID,
                    REG_LAST_RX_TS_LO, REG_LAST_TX_TS_LO, REG_MAX_FRAME, REG_RATE_BURST,
                    REG_STATUS, REG_TBL_CMD, REG_TBL_DATA0, REG_TBL_INDEX, REG_TBL_STATUS,
                    REG_VERSION, STATUS_INIT_DONE, TBL_CMD_WRITE)
from tb.scenario import FEED_A, Instrument, always_rule, send_checked, standard
from gate_env import GateEnv, start_gate_env

# Cycles checked for X after the internal reset ends
X_WINDOW = 1500

# The internal reset ends on the second rising edge after rst_n rises
RESET_SYNC_EDGES = 2

UNMAPPED = (0x05C, 0x0C0, 0x174, 0x200, 0xFFFC)


def power_up(dut, seed):
    """Give every flop without reset a random value, as silicon powers up."""
    path = os.environ.get("GATE_POWER_UP")
    if not path:
        return 0
    pins = dict(line.split() for line in open(path) if line.strip())
    rng = random.Random(seed)
    count = 0

    # Looking up 25,000 cells by name is slow on Icarus, so we walk the top scope once
    for cell in dut._handle.iterate(cocotb.simulator.OBJECTS):
        name = cell.get_name_string()
        pin = pins.get("\\" + name, pins.get(name))
        if pin is None:
            continue
        for port in cell.iterate(cocotb.simulator.OBJECTS):
            if port.get_name_string() == pin:
                _make_sim_object(port, "%s.%s" % (name, pin)).value = rng.getrandbits(1)
                count += 1
                break
    assert count == len(pins), "%d of %d flops found" % (count, len(pins))
    dut._log.info("%d flops without reset powered up at random, RAM contents left X", count)
    return count


@cocotb.test()
async def smoke(dut):
    # Gate models turn an unknown mux select into X even where both inputs agree, so the
    # functional check starts flops without reset from random values instead of X
    power_up(dut, seed=11)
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

    def __init__(self, dut, window, outputs=("xgmii_txc", "xgmii_txd", "pready", "pslverr")):
        self.dut = dut
        self.window = window
        self.outputs = outputs
        self.checked = 0
        self.accessed = False
        self.findings = {}
        self.events = []
        self.done = False

    def _flag(self, name, value):
        dut = self.dut
        if name not in self.findings:
            self.findings[name] = {"first": self.checked, "count": 0, "value": str(value)}
        self.findings[name]["count"] += 1
        if len(self.events) < 40:
            self.events.append("cycle %d: %s = %s with psel %s penable %s pwrite %s paddr %s" % (
                self.checked, name, value, dut.psel.value, dut.penable.value, dut.pwrite.value,
                dut.paddr.value))

    async def run(self):
        dut = self.dut
        await RisingEdge(dut.rst_n)
        for _ in range(RESET_SYNC_EDGES):
            await RisingEdge(dut.clk)
        while self.checked < self.window:
            await ReadOnly()
            for name in self.outputs:
                value = getattr(dut, name).value
                if not value.is_resolvable:
                    self._flag(name, value)
            self.sample(dut)

            # prdata is checked from the first access on
            if dut.psel.value.is_resolvable and dut.penable.value.is_resolvable:
                if int(dut.psel.value) and int(dut.penable.value):
                    self.accessed = True
            if self.accessed and not dut.prdata.value.is_resolvable:
                self._flag("prdata", dut.prdata.value)
            self.checked += 1
            await RisingEdge(dut.clk)
        self.done = True

    def sample(self, dut):
        pass

    def report(self):
        return ["%s: X or Z in %d of %d cycles, first %d cycles after reset (%s)" % (
            name, f["count"], self.checked, f["first"], f["value"])
            for name, f in sorted(self.findings.items())]


class RawApb:
    """APB transfers that hand back prdata and pslverr as read, X included."""

    def __init__(self, env, max_wait=100):
        self.env = env
        self.dut = env.dut
        self.max_wait = max_wait
        self.log = []

    async def transfer(self, addr, write=False, wdata=0):
        dut = self.dut
        apb = self.env.apb
        async with apb.lock:
            await RisingEdge(dut.clk)
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(write)
            dut.paddr.value = addr
            dut.pwdata.value = wdata if write else 0
            await RisingEdge(dut.clk)
            dut.penable.value = 1
            for _ in range(self.max_wait):
                await ReadOnly()
                ready = dut.pready.value
                if not ready.is_resolvable or int(ready):
                    break
                await RisingEdge(dut.clk)
            rdata = dut.prdata.value
            err = dut.pslverr.value
            await RisingEdge(dut.clk)
            apb.idle()
        self.log.append((addr, write, str(rdata), str(err)))
        if not ready.is_resolvable or not int(ready):
            raise AssertionError("APB access to 0x%x: pready %s" % (addr, ready))
        return rdata, err

    async def read(self, addr):
        return await self.transfer(addr)

    async def write(self, addr, value):
        _, err = await self.transfer(addr, True, value)
        return err


def known(value):
    return int(value) if value.is_resolvable else None


def find_memory(dut, instance):
    """A netlist keeps a flattened macro name whole as an escaped identifier."""
    if instance.startswith("\\"):
        return dut._id(instance + " .mem", extended=False)
    handle = dut
    for part in instance.split("."):
        name, _, index = part.partition("[")
        handle = handle[name]
        if index:
            handle = handle[int(index.rstrip("]"))]
    return handle.mem


async def raw_table_read(apb, table, index, words, problems):
    await apb.write(REG_TBL_INDEX, index)
    await apb.write(REG_TBL_CMD, table)
    for _ in range(200):
        status, _ = await apb.read(REG_TBL_STATUS)
        if status.is_resolvable and not int(status) & 1:
            break
    else:
        problems.append("table %d[%d] read stayed busy (TBL_STATUS %s)" % (table, index, status))
    if known(status) is not None and int(status) & 6:
        problems.append("table %d[%d] read: TBL_STATUS %s" % (table, index, status))
    entry = 0
    for word in range(words):
        value, _ = await apb.read(REG_TBL_DATA0 + 4 * word)
        if not value.is_resolvable:
            problems.append("table %d[%d] word %d reads %s" % (table, index, word, value))
            entry = None
        elif entry is not None:
            entry |= int(value) << (32 * word)
    return entry


@cocotb.test()
async def x_check(dut):
    env = GateEnv(dut, seed=5, watchdog_cycles=X_WINDOW + 2000)

    # Macro contents must start unknown, or this test proves little
    macros = [m for m in os.environ.get("GATE_MACROS", "").split(";") if m]
    assert macros, "GATE_MACROS names no macro instance"
    for instance in macros:
        word = find_memory(dut, instance)[0].value
        assert not word.is_resolvable, "%s word 0 starts at %s" % (instance, word)
    dut._log.info("word 0 of %d macros starts unknown", len(macros))

    await env.start()
    watch = XWatch(dut, X_WINDOW)
    watch_task = cocotb.start_soon(watch.run())
    await env.reset(wait_init=False)
    apb = RawApb(env)
    problems = []

    # Registers in the first cycles after reset, before initialization ends
    for addr in (REG_ID, REG_VERSION, REG_CTRL, REG_MAX_FRAME, REG_HASH_SEED0, REG_CNT_BASE,
                 REG_STATUS, REG_CYCLE_LO, REG_TBL_STATUS):
        value, err = await apb.read(addr)
        want, want_err = env.model.reg_read(addr)
        if addr in (REG_STATUS, REG_CYCLE_LO, REG_TBL_STATUS):
            want = None
        if known(err) != int(want_err) or (want is not None and known(value) != want):
            problems.append("read 0x%03x: %s pslverr %s, model 0x%x pslverr %d" % (
                addr, value, err, want or 0, want_err))
    for addr in UNMAPPED[:2]:
        _, err = await apb.read(addr)
        if known(err) != 1:
            problems.append("read of unmapped 0x%x: pslverr %s" % (addr, err))

    for _ in range(200):
        status, _ = await apb.read(REG_STATUS)
        if known(status) is not None and int(status) & STATUS_INIT_DONE:
            break
    else:
        problems.append("INIT_DONE never read as 1 (STATUS %s)" % status)

    # State rows are cleared by initialization, and a written feed entry reads back whole
    entry = await raw_table_read(apb, T.STATE, 17, T.ENTRY_WORDS[T.STATE], problems)
    if entry not in (0, None):
        problems.append("state 17 after initialization reads 0x%x" % entry)
    feed = T.feed_entry(0xE0000155, 30001, key_space=0x33, multiplier=7)
    for word in range(T.ENTRY_WORDS[T.FEED]):
        await apb.write(REG_TBL_DATA0 + 4 * word, (feed >> (32 * word)) & 0xFFFFFFFF)
    await apb.write(REG_TBL_INDEX, 2)
    await apb.write(REG_TBL_CMD, T.FEED | TBL_CMD_WRITE)
    entry = await raw_table_read(apb, T.FEED, 2, T.ENTRY_WORDS[T.FEED], problems)
    if entry is not None and entry != feed:
        problems.append("feed 2 reads 0x%x, written 0x%x" % (entry, feed))
    if watch.done:
        problems.append("accesses ran past the %d-cycle X window" % watch.window)
    else:
        dut._log.info("accesses ended %d cycles after reset", watch.checked)

    await finish_x_check(dut, watch, watch_task, apb, problems)


async def finish_x_check(dut, watch, watch_task, apb, problems, traffic=""):
    """Wait for the X watch to end, then fail on any finding of it or of the test."""
    await watch_task
    assert watch.done and watch.checked == watch.window
    assert watch.accessed, "no APB access seen in the X window"
    findings = watch.report() + problems
    for line in findings + watch.events:
        dut._log.error(line)
    assert not findings, "outputs not known after reset:\n" + "\n".join(findings)
    dut._log.info("%d cycles after reset checked in %d accesses%s, every output known",
                  watch.checked, len(apb.log), traffic)
