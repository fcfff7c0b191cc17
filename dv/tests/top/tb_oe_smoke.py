"""Order-entry engine smoke test: reset, identity, initialization, register defaults and
refusals, with the datapath ports quiet."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from tb import xgmii
from tb.apb import ApbMaster
from tb.xgmii import CLK_PERIOD_PS, cycle_now

# Registers
ID, VERSION, CTRL, STATUS, IRQ_STATUS, IRQ_MASK = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014
MAX_FRAME, MSS, TICK_PERIOD = 0x018, 0x01C, 0x020
CNT_CLEAR, CONN_STAGE, CONN_CMD, CONN_SEL, LIVE = 0x04C, 0x100, 0x140, 0x144, 0x180
HMSG_DATA, HMSG_SEND, HMSG_STATUS, HREP_POP, HREP_STATUS = 0x200, 0x204, 0x208, 0x20C, 0x210
RAW_TX_DATA, RAW_TX_SEND, RAW_TX_STATUS, RAW_RX_DATA, RAW_RX_INFO = 0x300, 0x304, 0x308, 0x310, 0x314
CNT_BASE, COUNTERS = 0x400, 35
STATUS_INIT_DONE, STATUS_CMD_BUSY = 0x1, 0x2
WRITE, READ, OPEN, CLOSE, ABORT = 1, 2, 3, 4, 5

# Reset values of the read-write registers
DEFAULTS = {CTRL: 0, IRQ_MASK: 0, MAX_FRAME: 1522, MSS: 1460, TICK_PERIOD: 312, 0x024: 200,
            0x028: 6400, 0x02C: 8, 0x030: 200, 0x034: 1000, 0x038: 64, 0x03C: 256, 0x040: 0,
            0x044: 0, 0x048: 0, CONN_SEL: 0}
INIT_CYCLES = 1100
IDLE_WORD = 0x07070707


class Smoke:
    def __init__(self, dut):
        self.dut = dut
        self.errors = []

    async def start(self):
        dut = self.dut
        for name in ("msg_valid", "msg_first", "msg_data", "msg_conn", "msg_len", "msg_tag",
                     "msg_spec", "msg_group", "msg_sum_valid", "msg_sum", "res_valid",
                     "res_group", "res_commit", "gate_rej_valid", "gate_rej_session",
                     "gate_rej_tcp", "gate_rej_seq"):
            getattr(dut, name).value = 0
        dut.rep_ready.value = 1
        dut.cons_ready.value = 1
        dut.xgmii_rxd.value = IDLE_WORD
        dut.xgmii_rxc.value = 0xF
        dut.rst_n.value = 1
        self.apb = ApbMaster(dut)
        xgmii.clock_origin_ps = get_sim_time("ps")
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.quiet())

        # Reset, and the outputs while it is asserted
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.xgmii_txd.value) == IDLE_WORD and int(dut.xgmii_txc.value) == 0xF
        assert not int(dut.irq.value) and not int(dut.pready.value)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_end = cycle_now() + 2
        while cycle_now() < self.reset_end:
            await RisingEdge(dut.clk)

    async def quiet(self):
        """With no traffic, the datapath outputs stay idle and nothing is reported."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.msg_ready.value) and not int(dut.u_regs.or_init_done.value):
                self.errors.append("cycle %d: msg_ready high before INIT_DONE" % cycle_now())
            for name in ("rep_valid", "cons_valid"):
                if int(getattr(dut, name).value):
                    self.errors.append("cycle %d: %s high" % (cycle_now(), name))
            if int(dut.xgmii_txd.value) != IDLE_WORD or int(dut.xgmii_txc.value) != 0xF:
                self.errors.append("cycle %d: xgmii_txd not idle" % cycle_now())

    async def read(self, addr):
        value, err = await self.apb.read(addr)
        assert not err, "read of 0x%x refused" % addr
        return value

    async def write(self, addr, value):
        assert not await self.apb.write(addr, value), "write of 0x%x to 0x%x refused" % (value, addr)

    async def refused(self, addr, value):
        assert await self.apb.write(addr, value), "write of 0x%x to 0x%x accepted" % (value, addr)

    async def command(self, conn, cmd):
        err = await self.apb.write(CONN_CMD, conn | cmd << 8)
        for _ in range(8):
            if not (await self.read(STATUS)) & STATUS_CMD_BUSY:
                return err
        raise AssertionError("CMD_BUSY stuck after command %d" % cmd)

    async def wait_init(self):
        while not (await self.read(STATUS)) & STATUS_INIT_DONE:
            assert cycle_now() - self.reset_end <= INIT_CYCLES + 8, "INIT_DONE late"
        return cycle_now() - self.reset_end

    def done(self):
        assert not self.errors, "\n".join(self.errors[:20])


@cocotb.test()
async def smoke(dut):
    """Identity and APB timing before INIT_DONE, then defaults and refusals after it."""
    smoke = Smoke(dut)
    await smoke.start()

    # APB works from the first cycle after reset; datapath ports wait for the sweeps
    assert await smoke.read(ID) == 0x414D4F45
    first_read = smoke.apb.last_access_cycle
    assert await smoke.read(VERSION) == 0x00000001
    assert smoke.apb.last_access_cycle - first_read == 3
    await smoke.wait_init()
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.msg_ready.value), "msg_ready low after INIT_DONE"
    await RisingEdge(dut.clk)

    # Register defaults
    for addr, value in DEFAULTS.items():
        assert await smoke.read(addr) == value, "reset value of 0x%x" % addr
    assert await smoke.read(IRQ_STATUS) == 0
    assert await smoke.read(HMSG_STATUS) == 0
    assert await smoke.read(HREP_STATUS) == 0
    assert await smoke.read(HREP_POP) == 0
    assert await smoke.read(RAW_TX_STATUS) == 0
    assert await smoke.read(RAW_RX_INFO) == 0
    assert await smoke.read(RAW_RX_DATA) == 0
    for index in range(COUNTERS):
        assert await smoke.read(CNT_BASE + 4 * index) == 0, "counter %d" % index
    for conn in (0, 9, 15):
        await smoke.write(CONN_SEL, conn)
        assert await smoke.read(LIVE) == 0, "connection %d not CLOSED" % conn
        assert not await smoke.command(conn, READ)
        words = [await smoke.read(CONN_STAGE + 4 * i) for i in range(10)]
        assert words == [0] * 6 + [conn * 512 | 9 << 16, conn * 64 | 6 << 16,
                                   conn * 512 | 9 << 16, conn * 32 | 5 << 16], words

    # Refusals by access kind and value, none of which changes anything
    await smoke.refused(ID, 0)
    await smoke.refused(STATUS, 0xFFFFFFFF)
    await smoke.refused(CNT_BASE, 1)
    for addr in (CNT_CLEAR, CONN_CMD, HMSG_DATA, HMSG_SEND, RAW_TX_DATA, RAW_TX_SEND, 0x050,
                 0x128, 0x1B0, 0x48C, 0x800):
        value, err = await smoke.apb.read(addr)
        assert err and value == 0, "read of 0x%x: 0x%x err %d" % (addr, value, err)
    await smoke.refused(0x800, 1)
    await smoke.refused(MAX_FRAME, 63)
    await smoke.refused(MAX_FRAME, 1523)
    await smoke.refused(MSS, 1461)
    await smoke.refused(TICK_PERIOD, 0)
    assert await smoke.read(MAX_FRAME) == 1522 and await smoke.read(MSS) == 1460

    # Commands that the CLOSED state refuses, and sends without their words
    assert await smoke.command(2, CLOSE)
    assert await smoke.command(2, ABORT)
    assert await smoke.command(2, 0)
    await smoke.refused(HMSG_SEND, 4 | 2 << 12)
    await smoke.refused(RAW_TX_SEND, 60)
    await smoke.refused(RAW_TX_SEND, 13)
    assert await smoke.read(HREP_STATUS) == 0

    # A WRITE of a CLOSED, idle connection with an unaligned region is refused, a good one taken
    for i, word in enumerate([0x0A000001, 0x30391F90, 0x33221100, 0x5544, 0x0301, 0x1000,
                              0x100 | 9 << 16, 5 * 64 | 6 << 16, 5 * 512 | 9 << 16,
                              5 * 32 | 5 << 16]):
        await smoke.write(CONN_STAGE + 4 * i, word)
    assert await smoke.command(5, WRITE)
    await smoke.write(CONN_STAGE + 24, 5 * 512 | 9 << 16)
    assert not await smoke.command(5, WRITE)
    assert await smoke.read(CONN_STAGE + 24) == 5 * 512 | 9 << 16

    # Nothing moved on the wire, and only the idle receive port was seen
    await smoke.write(CNT_CLEAR, 0)
    for index in range(COUNTERS):
        assert await smoke.read(CNT_BASE + 4 * index) == 0, "counter %d" % index
    smoke.done()
