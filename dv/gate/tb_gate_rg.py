"""Gate-level tests of the synthesized amb_rg netlist at the layout sizes."""

import os
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb import xgmii
from tb.rg_env import RgApb
from tb.xgmii import CLK_PERIOD_PS, RxFrame, XgmiiDriver
from gate_rg_env import GateRgEnv, GateRgModel
import tb_gate
from tb_gate import RawApb, find_memory, finish_x_check, known, power_up

# Cycles checked for X after the internal reset ends
X_WINDOW = 1500

# Outputs that must be known in every cycle after reset, and prdata from the first access on
X_OUTPUTS = ("xgmii_txd", "xgmii_txc", "rej_valid", "irq", "pready", "pslverr")

UNMAPPED = (0x034, 0x070, 0x0FC, 0x1CC, 0xFFFC)

X, XI = E.INSTRUMENTS[0]
Y, YI = E.INSTRUMENTS[1]


def fcs_of(data):
    return zlib.crc32(bytes(data[:-4])).to_bytes(4, "little")


@cocotb.test()
async def rg_smoke(dut):
    # Gate models turn an unknown mux select into X even where both inputs agree, so the
    # functional check starts flops without reset from random values instead of X
    power_up(dut, seed=11)
    env = GateRgEnv(dut, watchdog_cycles=40000)
    await env.start()
    assert await env.reg_read(M.REG_ID) == M.ID_VALUE
    assert await env.reg_read(M.REG_VERSION) == M.VERSION_VALUE
    assert await env.reg_read(M.REG_DELAY) == 14
    for addr in UNMAPPED:
        await env.reg_read(addr)
    await env.reg_write(M.REG_MAX_FRAME, 1400)
    assert await env.reg_read(M.REG_MAX_FRAME) == 1400
    await env.reg_write(M.REG_MAX_FRAME, M.MAX_FRAME_RESET)

    # One UDP session, and a quantity limit of 50 on the second instrument
    sessions = {E.S_UDP: E.standard_sessions()[E.S_UDP]}
    await env.setup(sessions=sessions, limits={YI: E.open_limit(max_qty=50)},
                    instruments=E.INSTRUMENTS[:2])

    frames = [E.udp_frame(E.order(X, E.BUY, qty=100)),
              E.udp_frame(E.order(Y, E.SELL, qty=80)),
              E.arp_frame(),
              E.udp_frame(E.order(Y, E.BUY, qty=20), bad_fcs=True),
              E.udp_frame(E.order(X, E.SELL, qty=30) + E.cancel(X))]
    results = []
    for data in frames:
        results.append(await env.send_wait(data))
    outcomes = [(r.outcome, r.reason if r.outcome == "reject" else 0) for r in results]
    assert outcomes[0] == ("pass", 0) and outcomes[2] == ("pass", 0) \
        and outcomes[4] == ("pass", 0), "model outcomes %s" % outcomes
    assert outcomes[1] == ("reject", R["QTY"]), "model outcome %s" % (outcomes[1],)
    assert outcomes[3] == ("inbound", 0), "model outcome %s" % (outcomes[3],)
    record = await env.exposure(XI)
    assert (record.open_buy, record.open_sell) == (100, 30), record
    await env.finish()

    # Every frame left whole, a rejected one with the CRC inverted, the others as they came
    sent = {id(r): data for r, data in zip(results, frames)}
    left = [tx for tx in env.tx_frames if tx["frame"] is not None and id(tx["frame"]) in sent]
    assert len(left) == len(frames), "%d of %d frames seen on xgmii_txd" % (
        len(left), len(frames))
    for tx in left:
        data = sent[id(tx["frame"])]
        fcs = bytes(tx["raw"][-4:])
        crc = fcs_of(data)
        if tx["frame"].outcome == "reject":
            want = bytes(b ^ 0xFF for b in crc)
        else:
            want = data[-4:]
        assert fcs == want, "%s frame left with FCS %s, expected %s (CRC %s)" % (
            tx["frame"].outcome, fcs.hex(), want.hex(), crc.hex())
    rejects = sum(r.outcome == "reject" for r in results)
    assert env.records_checked == rejects, "%d reject records matched, %d frames rejected" % (
        env.records_checked, rejects)
    dut._log.info("%d words and %d frame FCS checked against the model", env.words_checked,
                  env.fcs_checked)


class XWatch(tb_gate.XWatch):
    """The X watch of Amber-T2T's gate test on the gate's outputs, also noting each reject."""

    def __init__(self, dut, window):
        super().__init__(dut, window, X_OUTPUTS)
        self.rejects = []

    def sample(self, dut):
        if known(dut.rej_valid.value):
            self.rejects.append((self.checked, str(dut.rej_reason.value)))


async def raw_command(apb, table, index, write, problems):
    await apb.write(M.REG_TBL_INDEX, index)
    await apb.write(M.REG_TBL_CMD, table | (M.TBL_CMD_WRITE if write else 0))
    for _ in range(200):
        status, _ = await apb.read(M.REG_TBL_STATUS)
        if status.is_resolvable and not int(status) & 1:
            break
    else:
        problems.append("table %d[%d] stayed busy (TBL_STATUS %s)" % (table, index, status))
    if known(status) is not None and (int(status) >> 1) & 7:
        problems.append("table %d[%d]: TBL_STATUS %s" % (table, index, status))


async def raw_table_write(apb, table, index, entry, problems):
    for word in range(16):
        await apb.write(M.REG_TBL_DATA0 + 4 * word, (entry >> (32 * word)) & M.MASK32)
    await raw_command(apb, table, index, True, problems)


async def raw_table_read(apb, table, index, problems):
    await raw_command(apb, table, index, False, problems)
    entry = 0
    for word in range(16):
        value, _ = await apb.read(M.REG_TBL_DATA0 + 4 * word)
        if not value.is_resolvable:
            problems.append("table %d[%d] word %d reads %s" % (table, index, word, value))
            entry = None
        elif entry is not None:
            entry |= int(value) << (32 * word)
    return entry


@cocotb.test()
async def rg_x_check(dut):
    # Macro contents must start unknown, or this test proves little
    macros = [m for m in os.environ.get("GATE_MACROS", "").split(";") if m]
    assert macros, "GATE_MACROS names no macro instance"
    for instance in macros:
        word = find_memory(dut, instance)[0].value
        assert not word.is_resolvable, "%s word 0 starts at %s" % (instance, word)
    dut._log.info("word 0 of %d macros starts unknown", len(macros))

    # Clock and pins, then a reset from power-up
    env = GateRgEnv(dut)
    env.apb = RgApb(dut)
    dut.kill.value = 0
    dut.rst_n.value = 1
    driver = XgmiiDriver(dut.clk, dut.xgmii_rxd, dut.xgmii_rxc)
    xgmii.clock_origin_ps = cocotb.utils.get_sim_time("ps")
    cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
    watch = XWatch(dut, X_WINDOW)
    watch_task = cocotb.start_soon(watch.run())
    for _ in range(2):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    model = GateRgModel(delay=14)
    apb = RawApb(env)
    problems = []

    # Registers in the first cycles after reset, before initialization ends
    for addr in (M.REG_ID, M.REG_VERSION, M.REG_CTRL, M.REG_MAX_FRAME, M.REG_DEFAULT_ACTION,
                 M.REG_IRQ_MASK, M.REG_HASH_SEED0, M.REG_DELAY, M.REG_CNT_BASE, M.REG_STATUS,
                 M.REG_CYCLE_LO, M.REG_TBL_STATUS, M.REG_LOG_STATUS):
        value, err = await apb.read(addr)
        want, want_err = model.reg_read(addr, 0)
        if addr in (M.REG_STATUS, M.REG_CYCLE_LO, M.REG_TBL_STATUS, M.REG_LOG_STATUS):
            want = None
        if known(err) != int(want_err) or (want is not None and known(value) != want):
            problems.append("read 0x%03x: %s pslverr %s, model 0x%x pslverr %d" % (
                addr, value, err, want or 0, want_err))
    for addr in UNMAPPED[:2]:
        _, err = await apb.read(addr)
        if known(err) != 1:
            problems.append("read of unmapped 0x%x: pslverr %s" % (addr, err))

    for _ in range(200):
        status, _ = await apb.read(M.REG_STATUS)
        if known(status) is not None and int(status) & M.STATUS_INIT_DONE:
            break
    else:
        problems.append("INIT_DONE never read as 1 (STATUS %s)" % status)

    # Limit and exposure rows are cleared by initialization
    for table in (M.LIMIT, M.EXPOSURE):
        entry = await raw_table_read(apb, table, 17, problems)
        if entry not in (0, None):
            problems.append("table %d row 17 after initialization reads 0x%x" % (table, entry))

    # One session and its NEW descriptor, read back, then an order for an instrument with
    # no key, which the gate rejects with NO_INSTR through the key and limit RAMs
    session = E.standard_sessions()[E.S_UDP].entry()
    descriptor = E.standard_descriptors()[0].entry()
    await raw_table_write(apb, M.SESSION, E.S_UDP, session, problems)
    await raw_table_write(apb, M.DESC, E.S_UDP * 16, descriptor, problems)
    entry = await raw_table_read(apb, M.SESSION, E.S_UDP, problems)
    if entry is not None and entry != session & M.SESSION_MASK:
        problems.append("session %d reads 0x%x, written 0x%x" % (E.S_UDP, entry, session))
    frame = E.udp_frame(E.order(X, E.BUY, qty=5))
    rx = driver.send(RxFrame(frame, gap_words=2))
    await rx.done.wait()
    for _ in range(40):
        await RisingEdge(dut.clk)
    if [reason for _, reason in watch.rejects] != [format(R["NO_INSTR"], "05b")]:
        problems.append("rej_valid pulses %s, expected one with NO_INSTR" % watch.rejects)
    if watch.done:
        problems.append("accesses ran past the %d-cycle X window" % watch.window)
    else:
        dut._log.info("accesses and the frame ended %d cycles after reset", watch.checked)

    await finish_x_check(dut, watch, watch_task, apb, problems, " and one frame")
