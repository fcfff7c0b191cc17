"""Cocotb tests of amb_regs and amb_table_access through amb_regs_ta_tb."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

WATCHDOG_CYCLES = 40000

# Register addresses
ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
BANK_SWAP = 0x010
KILL_CLEAR = 0x014
MAX_FRAME = 0x018
RATE_REFILL = 0x01C
RATE_BURST = 0x020
ORDER_ID_LO = 0x024
ORDER_ID_HI = 0x028
HASH_SEED0 = 0x02C
HASH_SEED1 = 0x030
HOST_TX_CTRL = 0x034
CYCLE_LO = 0x038
CYCLE_HI = 0x03C
LAST_RX_TS_LO = 0x040
LAST_RX_TS_HI = 0x044
LAST_TX_TS_LO = 0x048
LAST_TX_TS_HI = 0x04C
TBL_CMD = 0x050
TBL_INDEX = 0x054
TBL_STATUS = 0x058
TBL_DATA0 = 0x080
CNT_BASE = 0x100
CNT_N = 29

# STATUS bits
INIT_DONE = 1 << 0
ACTIVE_BANK = 1 << 1
SWAP_PENDING = 1 << 2
KILL_ACTIVE = 1 << 3
KILL_PIN = 1 << 4
HOST_TX_BUSY = 1 << 5

# Tables: id -> (name, entries, host port, banked, entry bits)
TABLES = {
    0: ("FEED", 64, 0, False, 192),
    1: ("TYPES", 64, 1, False, 512),
    2: ("DESC", 2048, 1, False, 320),
    3: ("KEY0", 4096, 2, False, 128),
    4: ("KEY1", 4096, 2, False, 128),
    5: ("STATE", 4096, 3, False, 320),
    6: ("RULE", 4096, 4, True, 320),
    7: ("TMPL", 8192, 5, True, 32),
    8: ("TMPL_META", 256, 5, True, 160),
    9: ("SEQ", 64, 0, False, 96),
    10: ("HOST_TX", 512, 6, False, 32),
}
TBL_RULE = 6
TBL_TMPL = 7
TBL_META = 8
TBL_SEQ = 9
TBL_HOST_TX = 10

ERR_NONE = 0
ERR_TABLE = 1
ERR_INDEX = 2
ERR_REFUSED = 3

INPUT_DEFAULTS = {
    "rst_n": 0,
    "psel": 0,
    "penable": 0,
    "pwrite": 0,
    "paddr": 0,
    "pwdata": 0,
    "kill_sync": 0,
    "init_done": 1,
    "cc_next_oid": 0,
    "tx_htx_busy": 0,
    "rxm_frame_start": 0,
    "rxm_frame_bank": 0,
    "cc_frame_retire": 0,
    "cc_frame_retire_bank": 0,
    "cc_bank_busy": 0,
    "tx_ts_valid": 0,
    "tx_ts_rx": 0,
    "cnt_inc": 0,
    "tb_hold": 0,
}

SAMPLED = [
    "pready", "pslverr", "prdata", "rg_now", "rg_active_bank", "rg_swap_pending", "ta_busy",
    "rg_kill", "rg_rate_load", "rg_oid_load", "rg_htx_send", "tb_req", "tb_ack",
]


class Access:
    def __init__(self, rdata, err, cycle, now, waited):
        self.rdata = rdata
        self.err = err
        self.cycle = cycle
        self.now = now
        self.waited = waited


class Bench:
    """Drives every input once per cycle after the rising edge and samples in ReadOnly."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.levels = dict(INPUT_DEFAULTS)
        self.pulses = {}
        self.scheduled = {}
        self.hooks = []
        self.monitors = []
        self.snap = {}
        self.inputs = {}
        self.in_reset = True
        self.mem = {}
        self.requests = []
        self.monitors.append(Bench._check_port)

    def pulse(self, name, value=1):
        self.pulses[name] = value

    def schedule(self, cycle, name, value=1):
        self.scheduled.setdefault(cycle, []).append((name, value))

    async def cyc(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            for hook in self.hooks:
                hook(self)
            values = dict(self.levels)
            values.update(self.pulses)
            self.pulses = {}
            for name, value in self.scheduled.pop(self.cycle, []):
                values[name] = value
            for name, value in values.items():
                getattr(self.dut, name).value = value
            self.inputs = values
            await ReadOnly()
            self.snap = {name: int(getattr(self.dut, name).value) for name in SAMPLED}
            for monitor in self.monitors:
                monitor(self)

    def _check_port(self):
        """Record every acknowledged request and model the responder memories."""
        req = self.snap["tb_req"]
        ack = self.snap["tb_ack"]
        assert req & (req - 1) == 0, "more than one host port request"
        assert ack & ~req == 0, "ack without request"
        if req & ack:
            port = req.bit_length() - 1
            table = int(self.dut.ta_table.value)
            bank = int(self.dut.ta_bank.value)
            index = int(self.dut.ta_index.value)
            write = int(self.dut.ta_we.value)
            wdata = int(self.dut.ta_wdata.value)
            row = ((table & 1) << 3) | (bank << 2) | (index & 3)
            self.requests.append(dict(port=port, table=table, bank=bank, index=index,
                                      write=write, wdata=wdata, cycle=self.cycle))
            if write:
                self.mem[(port, row)] = wdata

    async def apb(self, addr, write, data=0):
        self.levels.update(psel=1, penable=0, pwrite=int(write), paddr=addr, pwdata=data)
        await self.cyc()
        self.levels["penable"] = 1
        waited = 0
        while True:
            await self.cyc()
            if self.snap["pready"]:
                break
            assert not self.snap["pslverr"], "pslverr without pready"
            waited += 1
            assert waited < 1000, "APB access never completed"
        if not self.in_reset:
            assert waited == 0, "APB access at 0x%03x waited %d cycles" % (addr, waited)
        access = Access(self.snap["prdata"] if not write else 0, self.snap["pslverr"],
                        self.cycle, self.snap["rg_now"], waited)
        self.levels.update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0)
        return access

    async def write(self, addr, data, err=0):
        access = await self.apb(addr, True, data & 0xFFFFFFFF)
        assert access.err == err, "write 0x%03x: pslverr %d, expected %d" % (
            addr, access.err, err)
        return access

    async def read(self, addr, err=0):
        access = await self.apb(addr, False)
        assert access.err == err, "read 0x%03x: pslverr %d, expected %d" % (
            addr, access.err, err)
        return access.rdata

    async def wait_idle(self, limit=200):
        for _ in range(limit):
            status = await self.read(TBL_STATUS)
            if not status & 1:
                return status >> 1
        raise AssertionError("table command never finished")

    async def stage(self, value):
        for word in range(16):
            await self.write(TBL_DATA0 + 4 * word, (value >> (32 * word)) & 0xFFFFFFFF)

    async def staged(self):
        value = 0
        for word in range(16):
            value |= (await self.read(TBL_DATA0 + 4 * word)) << (32 * word)
        return value

    async def command(self, table, write, index, bank=0, data=None):
        """Run one table command and return its ERR code."""
        if data is not None:
            await self.stage(data)
        await self.write(TBL_INDEX, index)
        await self.write(TBL_CMD, table | (int(write) << 8) | (bank << 9))
        return await self.wait_idle()


async def watchdog(dut, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk)
    raise AssertionError("watchdog: test ran past %d cycles" % limit)


async def start_clock(dut):
    # Reset is asserted before the first edge, so no flop or assertion sees random state
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, 3200, unit="ps").start()


async def start(dut, seed, init_done=1, reset_cycles=4):
    random.seed(seed)
    await start_clock(dut)
    cocotb.start_soon(watchdog(dut, WATCHDOG_CYCLES))
    bench = Bench(dut)
    bench.levels["init_done"] = init_done
    await bench.cyc(reset_cycles)
    bench.levels["rst_n"] = 1
    await bench.cyc()
    bench.in_reset = False
    bench.release_cycle = bench.cycle
    assert bench.snap["rg_now"] == 0, "cycle counter not zero after reset"
    return bench


def rand512():
    return random.getrandbits(512)


@cocotb.test()
async def test_reset_and_map(dut):
    """Reset values, pready in reset, unmapped addresses and read-only registers."""
    random.seed(11)
    await start_clock(dut)
    cocotb.start_soon(watchdog(dut, WATCHDOG_CYCLES))
    bench = Bench(dut)

    # An access set up in reset waits, is decoded in the first cycle out of reset and ends
    # in the second
    def release(b):
        if b.cycle == 6:
            b.levels["rst_n"] = 1

    bench.hooks.append(release)
    bench.levels["rst_n"] = 0
    await bench.cyc()
    bench.levels.update(psel=1, paddr=ID)
    await bench.cyc()
    bench.levels["penable"] = 1
    waited = 0
    while True:
        await bench.cyc()
        if bench.snap["pready"]:
            break
        assert not bench.snap["pslverr"]
        waited += 1
    assert bench.cycle == 7, "access ended in cycle %d" % bench.cycle
    assert waited == 4
    assert bench.snap["prdata"] == 0x414D4254
    bench.hooks.remove(release)
    bench.levels.update(psel=0, penable=0)
    bench.in_reset = False

    expected = {
        ID: 0x414D4254, VERSION: 0x00010000, CTRL: 0, STATUS: INIT_DONE, BANK_SWAP: 0,
        KILL_CLEAR: 0, MAX_FRAME: 1522, RATE_REFILL: 0, RATE_BURST: 16, ORDER_ID_LO: 0,
        ORDER_ID_HI: 0, HASH_SEED0: 0, HASH_SEED1: 0, HOST_TX_CTRL: 0, CYCLE_HI: 0,
        LAST_RX_TS_LO: 0, LAST_RX_TS_HI: 0, LAST_TX_TS_LO: 0, LAST_TX_TS_HI: 0, TBL_CMD: 0,
        TBL_INDEX: 0, TBL_STATUS: 0,
    }
    for addr, value in expected.items():
        got = await bench.read(addr)
        assert got == value, "reset value of 0x%03x: 0x%x, expected 0x%x" % (addr, got, value)
    for word in range(16):
        assert await bench.read(TBL_DATA0 + 4 * word) == 0
    for index in range(CNT_N):
        assert await bench.read(CNT_BASE + 4 * index) == 0

    # Byte lanes of the address are ignored
    assert await bench.read(ID + 3) == 0x414D4254
    assert await bench.read(RATE_BURST + 2) == 16

    # Unmapped addresses
    unmapped = list(range(0x05C, 0x080, 4)) + list(range(0x0C0, 0x100, 4))
    unmapped += list(range(0x100 + 4 * CNT_N, 0x200, 4))
    unmapped += [0x200, 0x400, 0x1000, 0x8000, 0xFFFC, 0x0180, 0x1100, 0x2080]
    unmapped += [random.randrange(0x200, 0x10000) & ~3 for _ in range(20)]
    for addr in unmapped:
        rdata = await bench.read(addr, err=1)
        assert rdata == 0
        await bench.write(addr, 0xFFFFFFFF, err=1)

    # Read-only registers refuse writes and keep their value
    read_only = [ID, VERSION, STATUS, CYCLE_LO, CYCLE_HI, LAST_RX_TS_LO, LAST_RX_TS_HI,
                 LAST_TX_TS_LO, LAST_TX_TS_HI, TBL_STATUS]
    read_only += [CNT_BASE + 4 * index for index in range(CNT_N)]
    for addr in read_only:
        await bench.write(addr, 0xFFFFFFFF, err=1)
    assert await bench.read(ID) == 0x414D4254
    assert await bench.read(VERSION) == 0x00010000
    assert await bench.read(STATUS) == INIT_DONE
    assert await bench.read(TBL_STATUS) == 0
    assert await bench.read(LAST_RX_TS_LO) == 0
    for index in range(CNT_N):
        assert await bench.read(CNT_BASE + 4 * index) == 0
    assert not bench.requests


@cocotb.test()
async def test_rw_fields(dut):
    """Field widths, read back, rate and order ID pulses."""
    bench = await start(dut, 12)
    loads = []
    oid_loads = []

    def watch(b):
        if b.snap["rg_rate_load"]:
            loads.append((b.cycle, int(b.dut.rg_rate_refill.value), int(b.dut.rg_rate_burst.value)))
        if b.snap["rg_oid_load"]:
            oid_loads.append((b.cycle, int(b.dut.rg_oid_value.value)))

    bench.monitors.append(watch)

    fields = {MAX_FRAME: 0x3FFF, RATE_REFILL: 0xFFFF, RATE_BURST: 0xFFFF,
              HASH_SEED0: 0xFFFFFFFF, HASH_SEED1: 0xFFFFFFFF, HOST_TX_CTRL: 0xFFF,
              TBL_INDEX: 0x1FFF, CTRL: 0x1}
    for addr, mask in fields.items():
        for _ in range(3):
            value = random.getrandbits(32) & ~(1 << 31)
            if addr == CTRL:
                value &= ~2
            await bench.write(addr, value)
            got = await bench.read(addr)
            assert got == value & mask, "0x%03x read 0x%x after writing 0x%x" % (addr, got, value)
    await bench.write(CTRL, 0)

    await bench.write(MAX_FRAME, 9000)
    await bench.cyc()
    assert int(dut.rg_max_frame.value) == 9000
    await bench.write(HASH_SEED0, 0x12345678)
    await bench.write(HASH_SEED1, 0x9ABCDEF0)
    await bench.cyc()
    assert int(dut.rg_hash_seed0.value) == 0x12345678
    assert int(dut.rg_hash_seed1.value) == 0x9ABCDEF0
    await bench.write(HOST_TX_CTRL, 77)
    await bench.cyc()
    assert int(dut.rg_htx_len.value) == 77

    # A write of either rate register pulses rg_rate_load once with the new values
    loads.clear()
    access = await bench.write(RATE_REFILL, 100)
    await bench.cyc(3)
    assert loads == [(access.cycle + 1, 100, loads[0][2])]
    loads.clear()
    access = await bench.write(RATE_BURST, 5)
    await bench.cyc(3)
    assert loads == [(access.cycle + 1, 100, 5)]
    loads.clear()
    await bench.read(RATE_BURST)
    await bench.write(MAX_FRAME, 1)
    await bench.cyc(3)
    assert not loads

    # ORDER_ID_LO is held, ORDER_ID_HI loads the pair
    oid_loads.clear()
    await bench.write(ORDER_ID_LO, 0x89ABCDEF)
    await bench.cyc(3)
    assert not oid_loads
    access = await bench.write(ORDER_ID_HI, 0x01234567)
    await bench.cyc(3)
    assert oid_loads == [(access.cycle + 1, 0x0123456789ABCDEF)]
    oid_loads.clear()
    access = await bench.write(ORDER_ID_HI, 0x7)
    await bench.cyc(3)
    assert oid_loads == [(access.cycle + 1, 0x0000000789ABCDEF)]

    # Reads return the live next order ID, low half first
    bench.levels["cc_next_oid"] = 0x1111222233334444
    assert await bench.read(ORDER_ID_LO) == 0x33334444
    bench.levels["cc_next_oid"] = 0x5555666677778888
    await bench.cyc(5)
    assert await bench.read(ORDER_ID_HI) == 0x11112222
    assert await bench.read(ORDER_ID_HI) == 0x11112222
    assert await bench.read(ORDER_ID_LO) == 0x77778888
    assert await bench.read(ORDER_ID_HI) == 0x55556666


@cocotb.test()
async def test_kill(dut):
    """CTRL.KILL, the latched kill pin and KILL_CLEAR."""
    bench = await start(dut, 13)
    assert not bench.snap["rg_kill"]
    await bench.write(CTRL, 1)
    await bench.cyc()
    assert bench.snap["rg_kill"]
    assert await bench.read(STATUS) == INIT_DONE | KILL_ACTIVE
    await bench.write(CTRL, 0)
    await bench.cyc()
    assert not bench.snap["rg_kill"]

    # One cycle of the synchronized pin latches KILL_PIN
    bench.pulse("kill_sync")
    await bench.cyc()
    assert not bench.snap["rg_kill"]
    await bench.cyc()
    assert bench.snap["rg_kill"]
    await bench.cyc(20)
    assert bench.snap["rg_kill"]
    assert await bench.read(STATUS) == INIT_DONE | KILL_ACTIVE | KILL_PIN

    # Bit 0 clear only
    await bench.write(KILL_CLEAR, 0xFFFFFFFE)
    assert await bench.read(STATUS) == INIT_DONE | KILL_ACTIVE | KILL_PIN
    assert await bench.read(KILL_CLEAR) == 0
    access = await bench.write(KILL_CLEAR, 1)
    await bench.cyc()
    assert not bench.snap["rg_kill"]
    assert await bench.read(STATUS) == INIT_DONE

    # Clearing while the pin is high has no lasting effect
    bench.levels["kill_sync"] = 1
    await bench.cyc(3)
    await bench.write(KILL_CLEAR, 1)
    assert await bench.read(STATUS) == INIT_DONE | KILL_ACTIVE | KILL_PIN
    bench.levels["kill_sync"] = 0
    await bench.cyc(3)
    assert await bench.read(STATUS) == INIT_DONE | KILL_ACTIVE | KILL_PIN

    # CTRL.KILL and the pin together, cleared one at a time
    await bench.write(CTRL, 1)
    await bench.write(KILL_CLEAR, 1)
    assert await bench.read(STATUS) == INIT_DONE | KILL_ACTIVE
    await bench.write(CTRL, 0)
    assert await bench.read(STATUS) == INIT_DONE
    assert access.err == 0


@cocotb.test()
async def test_counters(dut):
    """Random increments of every counter, reads, and clear over a same-cycle event."""
    bench = await start(dut, 14)
    counts = [0] * CNT_N
    before = {}
    enable = {"on": True, "force": False}

    def drive(b):
        value = 0
        if enable["on"]:
            for index in range(CNT_N):
                if enable["force"] or random.random() < 0.3:
                    value |= random.randrange(1, 4) << (2 * index)
        b.levels["cnt_inc"] = value

    def model(b):
        before[b.cycle] = list(counts)
        inputs = b.inputs
        clear = (inputs["psel"] and inputs["penable"] and inputs["pwrite"] and b.snap["pready"]
                 and (inputs["paddr"] & ~3) == CTRL and inputs["pwdata"] & 2)
        for index in range(CNT_N):
            if clear:
                counts[index] = 0
            else:
                counts[index] = (counts[index] + ((inputs["cnt_inc"] >> (2 * index)) & 3)) \
                    & 0xFFFFFFFF

    bench.hooks.append(drive)
    bench.monitors.append(model)

    # A read returns the count of its setup cycle, the one before the access cycle
    for _ in range(3):
        await bench.cyc(random.randrange(20, 200))
        for index in random.sample(range(CNT_N), CNT_N):
            access = await bench.apb(CNT_BASE + 4 * index, False)
            assert access.err == 0
            want = before[access.cycle - 1][index]
            assert access.rdata == want, "counter %d: %d, expected %d" % (
                index, access.rdata, want)

    # Clear in a cycle where every counter has an event
    enable["force"] = True
    await bench.cyc(10)
    access = await bench.write(CTRL, 2)
    enable["on"] = False
    enable["force"] = False
    await bench.cyc()
    assert all(value == 0 for value in counts)
    for index in range(CNT_N):
        assert await bench.read(CNT_BASE + 4 * index) == 0, "counter %d not cleared" % index
    assert await bench.read(CTRL) == 0

    # An event in the cycle after the clear counts
    enable["on"] = True
    await bench.cyc(50)
    await bench.write(CTRL, 2)
    bench.hooks.remove(drive)
    bench.levels["cnt_inc"] = 0
    bench.pulse("cnt_inc", (3 << (2 * 23)) | (1 << (2 * 0)))
    await bench.cyc(2)
    assert await bench.read(CNT_BASE + 4 * 23) == 3
    assert await bench.read(CNT_BASE + 0) == 1
    assert await bench.read(CNT_BASE + 4 * 1) == 0

    # CTRL.KILL is written together with the clear
    await bench.write(CTRL, 3)
    assert await bench.read(CTRL) == 1
    await bench.write(CTRL, 0)


@cocotb.test()
async def test_cycle_and_timestamps(dut):
    """CYCLE counts from the end of reset, timestamps latch on tx_ts_valid, low half first."""
    bench = await start(dut, 15)

    # A read returns the count of its setup cycle
    for _ in range(5):
        await bench.cyc(random.randrange(1, 30))
        access = await bench.apb(CYCLE_LO, False)
        assert access.now == access.cycle - bench.release_cycle
        assert access.rdata == access.now - 1
        assert await bench.read(CYCLE_HI) == 0

    rx_first = random.getrandbits(64)
    bench.levels["tx_ts_rx"] = rx_first
    bench.pulse("tx_ts_valid")
    await bench.cyc()
    tx_first = bench.snap["rg_now"]
    bench.levels["tx_ts_rx"] = random.getrandbits(64)
    await bench.cyc(3)
    assert await bench.read(LAST_RX_TS_LO) == rx_first & 0xFFFFFFFF
    assert await bench.read(LAST_TX_TS_LO) == tx_first
    assert await bench.read(LAST_TX_TS_HI) == 0

    # A new timestamp between the two reads leaves the latched high half
    rx_second = random.getrandbits(64)
    bench.levels["tx_ts_rx"] = rx_second
    bench.pulse("tx_ts_valid")
    await bench.cyc()
    tx_second = bench.snap["rg_now"]
    assert await bench.read(LAST_RX_TS_HI) == rx_first >> 32
    assert await bench.read(LAST_RX_TS_LO) == rx_second & 0xFFFFFFFF
    assert await bench.read(LAST_RX_TS_HI) == rx_second >> 32
    assert await bench.read(LAST_TX_TS_LO) == tx_second

    # tx_ts_valid in the access cycle of a low read: the read sees the old pair
    rx_third = random.getrandbits(64)
    bench.schedule(bench.cycle + 2, "tx_ts_valid", 1)
    bench.schedule(bench.cycle + 2, "tx_ts_rx", rx_third)
    access = await bench.apb(LAST_RX_TS_LO, False)
    assert access.rdata == rx_second & 0xFFFFFFFF
    assert await bench.read(LAST_RX_TS_HI) == rx_second >> 32
    assert await bench.read(LAST_RX_TS_LO) == rx_third & 0xFFFFFFFF
    assert await bench.read(LAST_TX_TS_LO) == access.now
    assert await bench.read(LAST_RX_TS_HI) == rx_third >> 32

    # tx_ts_valid in the setup cycle of a low read: the pair loads at the same edge that
    # takes the read data, so the read still sees the old pair
    rx_fourth = random.getrandbits(64)
    bench.schedule(bench.cycle + 1, "tx_ts_valid", 1)
    bench.schedule(bench.cycle + 1, "tx_ts_rx", rx_fourth)
    access = await bench.apb(LAST_RX_TS_LO, False)
    assert access.rdata == rx_third & 0xFFFFFFFF
    assert await bench.read(LAST_RX_TS_HI) == rx_third >> 32
    assert await bench.read(LAST_RX_TS_LO) == rx_fourth & 0xFFFFFFFF
    assert await bench.read(LAST_RX_TS_HI) == rx_fourth >> 32


@cocotb.test()
async def test_host_tx_ctrl(dut):
    """SEND pulses with LEN, and the refused cases."""
    bench = await start(dut, 16)
    sends = []

    def watch(b):
        if b.snap["rg_htx_send"]:
            sends.append((b.cycle, int(b.dut.rg_htx_len.value)))

    bench.monitors.append(watch)
    send = 1 << 31

    await bench.write(HOST_TX_CTRL, 40)
    await bench.write(HOST_TX_CTRL, send | 0, err=1)
    await bench.write(HOST_TX_CTRL, send | 2049, err=1)
    await bench.write(HOST_TX_CTRL, send | 0xFFF, err=1)
    assert await bench.read(HOST_TX_CTRL) == 40
    await bench.cyc(3)
    assert not sends

    access = await bench.write(HOST_TX_CTRL, send | 2048)
    await bench.cyc()
    assert sends == [(access.cycle + 1, 2048)]
    assert await bench.read(HOST_TX_CTRL) == 2048

    # Busy from the pulse onwards
    bench.levels["tx_htx_busy"] = 1
    assert await bench.read(STATUS) == INIT_DONE | HOST_TX_BUSY
    await bench.write(HOST_TX_CTRL, send | 60, err=1)
    await bench.write(HOST_TX_CTRL, 60)
    assert await bench.read(HOST_TX_CTRL) == 60
    bench.levels["tx_htx_busy"] = 0
    assert await bench.read(STATUS) == INIT_DONE

    sends.clear()
    access = await bench.write(HOST_TX_CTRL, send | 1)
    await bench.cyc(2)
    assert sends == [(access.cycle + 1, 1)]


@cocotb.test()
async def test_table_commands(dut):
    """Round trips on every table, index limits, error codes and busy refusals."""
    bench = await start(dut, 17)

    # Every table, written at its last index and read back
    for table, (name, entries, port, banked, bits) in TABLES.items():
        bank = 1 if banked else random.randrange(2)
        index = entries - 1
        if table == TBL_SEQ:
            continue
        value = rand512()
        bench.requests.clear()
        assert await bench.command(table, True, index, bank, value) == ERR_NONE, name
        assert len(bench.requests) == 1, name
        req = bench.requests[0]
        assert req == dict(port=port, table=table, bank=bank, index=index, write=1,
                           wdata=value, cycle=req["cycle"]), name
        await bench.stage(0)
        bench.requests.clear()
        assert await bench.command(table, False, index, bank) == ERR_NONE, name
        assert len(bench.requests) == 1 and bench.requests[0]["port"] == port
        assert bench.requests[0]["write"] == 0
        # Bits above the entry read as zero whatever the unit returns
        assert await bench.staged() == value & ((1 << bits) - 1), name

    # SEQ reads go to the parser, writes are refused
    bench.requests.clear()
    assert await bench.command(TBL_SEQ, False, 63) == ERR_NONE
    assert [r["port"] for r in bench.requests] == [0]
    bench.requests.clear()
    assert await bench.command(TBL_SEQ, True, 5, data=rand512()) == ERR_REFUSED
    assert not bench.requests

    # Index one past the end of every table
    for table, (name, entries, port, banked, _) in TABLES.items():
        if entries >= 8192:
            continue
        for write in (False, True):
            bench.requests.clear()
            err = await bench.command(table, write, entries, 1 if banked else 0)
            assert err == ERR_INDEX, "%s index %d: ERR %d" % (name, entries, err)
            assert not bench.requests
    assert await bench.command(TBL_META, False, 0x1FFF, 1) == ERR_INDEX

    # Unknown tables, checked ahead of the index
    for table in range(11, 16):
        bench.requests.clear()
        assert await bench.command(table, True, 0x1FFF) == ERR_TABLE
        assert await bench.command(table, False, 0) == ERR_TABLE
        assert not bench.requests

    # A failing command ends within two cycles, a good one clears ERR
    await bench.write(TBL_INDEX, 0)
    access = await bench.write(TBL_CMD, 12)
    busy = []
    for _ in range(4):
        await bench.cyc()
        busy.append(bench.snap["ta_busy"])
    assert busy == [1, 0, 0, 0], busy
    assert await bench.read(TBL_STATUS) == ERR_TABLE << 1
    assert await bench.read(TBL_CMD) == 12
    assert await bench.command(0, False, 0) == ERR_NONE
    await bench.write(TBL_CMD, 0xFFFFFFFF)
    assert await bench.wait_idle() == ERR_TABLE
    assert await bench.read(TBL_CMD) == 0x30F

    # Banked tables: the active bank is refused for writes, read is fine
    for table in (TBL_RULE, TBL_TMPL, TBL_META):
        bench.requests.clear()
        assert await bench.command(table, True, 3, 0, rand512()) == ERR_REFUSED
        assert not bench.requests
        assert await bench.command(table, False, 3, 0) == ERR_NONE
        assert await bench.command(table, True, 3, 1, rand512()) == ERR_NONE

    # HOST_TX writes are refused while a host frame is sent
    bench.levels["tx_htx_busy"] = 1
    bench.requests.clear()
    assert await bench.command(TBL_HOST_TX, True, 7, data=rand512()) == ERR_REFUSED
    assert not bench.requests
    assert await bench.command(TBL_HOST_TX, False, 7) == ERR_NONE
    assert await bench.command(0, True, 7, data=rand512()) == ERR_NONE
    bench.levels["tx_htx_busy"] = 0
    assert await bench.command(TBL_HOST_TX, True, 7, data=rand512()) == ERR_NONE


@cocotb.test()
async def test_busy_refusals(dut):
    """Writes to the command, index and staging words are refused while busy."""
    bench = await start(dut, 18)
    value = rand512()
    await bench.stage(value)
    await bench.write(TBL_INDEX, 2)

    # Hold the state port and start a write
    bench.levels["tb_hold"] = 1 << 3
    access = await bench.write(TBL_CMD, 5 | (1 << 8))
    await bench.cyc()
    assert bench.snap["ta_busy"]
    assert await bench.read(TBL_STATUS) == 1
    await bench.write(TBL_CMD, 0, err=1)
    await bench.write(TBL_INDEX, 9, err=1)
    for word in (0, 7, 15):
        await bench.write(TBL_DATA0 + 4 * word, 0xDEADBEEF, err=1)
    await bench.write(TBL_STATUS, 0, err=1)
    await bench.write(BANK_SWAP, 1, err=1)
    await bench.write(HOST_TX_CTRL, (1 << 31) | 64, err=1)
    assert await bench.read(TBL_CMD) == 5 | (1 << 8)
    assert await bench.read(TBL_INDEX) == 2
    assert await bench.staged() == value
    assert await bench.read(STATUS) == INIT_DONE
    assert bench.snap["tb_req"] == 1 << 3
    assert not bench.requests

    bench.levels["tb_hold"] = 0
    assert await bench.wait_idle() == ERR_NONE
    assert len(bench.requests) == 1
    assert bench.requests[0]["wdata"] == value and bench.requests[0]["index"] == 2
    assert bench.requests[0]["cycle"] > access.cycle

    # A held read loads the staging words only at its ack
    await bench.stage(0)
    bench.levels["tb_hold"] = 1 << 3
    await bench.write(TBL_CMD, 5)
    await bench.cyc(30)
    assert await bench.staged() == 0
    bench.levels["tb_hold"] = 0
    assert await bench.wait_idle() == ERR_NONE
    assert await bench.staged() == value & ((1 << 320) - 1)

    # Writes are accepted again once idle
    await bench.write(TBL_INDEX, 9)
    assert await bench.read(TBL_INDEX) == 9

    # Refusal follows BUSY in the setup cycle: a write set up in the command's last busy
    # cycle is refused although BUSY clears at its access edge
    bench.levels["tb_hold"] = 1 << 3
    await bench.write(TBL_CMD, 5)
    await bench.cyc(5)
    bench.levels["tb_hold"] = 0
    await bench.cyc()
    access = await bench.apb(TBL_INDEX, True, 11)
    assert access.err == 1
    assert not bench.snap["ta_busy"]
    assert await bench.read(TBL_INDEX) == 9
    assert await bench.read(TBL_STATUS) == 0


@cocotb.test()
async def test_init_wait(dut):
    """A command waits for initialization to finish."""
    bench = await start(dut, 19, init_done=0)
    assert await bench.read(STATUS) == 0
    await bench.write(TBL_INDEX, 1)
    await bench.write(TBL_CMD, 3)
    for _ in range(50):
        await bench.cyc()
        assert bench.snap["ta_busy"] and not bench.snap["tb_req"]
    assert await bench.read(TBL_STATUS) == 1
    bench.levels["init_done"] = 1
    assert await bench.wait_idle() == ERR_NONE
    assert len(bench.requests) == 1 and bench.requests[0]["port"] == 2

    # Errors do not wait for initialization
    bench.levels["init_done"] = 0
    await bench.write(TBL_CMD, 14)
    await bench.cyc(2)
    assert not bench.snap["ta_busy"]
    assert await bench.read(TBL_STATUS) == ERR_TABLE << 1


@cocotb.test()
async def test_bank_swap(dut):
    """Bank flip timing, SWAP_PENDING with frames and orders in flight, and the /S/ race."""
    bench = await start(dut, 20)
    pending = []

    def watch(b):
        pending.append((b.cycle, b.snap["rg_active_bank"], b.snap["rg_swap_pending"]))

    bench.monitors.append(watch)

    # Idle swap: flips at the end of the access cycle and clears at once
    access = await bench.write(BANK_SWAP, 0)
    await bench.cyc(3)
    trace = {cycle: (bank, pend) for cycle, bank, pend in pending}
    assert trace[access.cycle] == (0, 0)
    assert trace[access.cycle + 1] == (1, 1)
    assert trace[access.cycle + 2] == (1, 0)
    assert await bench.read(STATUS) == INIT_DONE | ACTIVE_BANK
    assert await bench.read(BANK_SWAP) == 0

    # Two frames on bank 1, then a swap: pending until both retire
    bench.pulse("rxm_frame_start")
    bench.levels["rxm_frame_bank"] = 1
    await bench.cyc()
    bench.pulse("rxm_frame_start")
    await bench.cyc()
    bench.levels["rxm_frame_bank"] = 0
    await bench.write(BANK_SWAP, 0)
    assert await bench.read(STATUS) == INIT_DONE | SWAP_PENDING
    await bench.write(BANK_SWAP, 0, err=1)
    assert await bench.read(STATUS) == INIT_DONE | SWAP_PENDING

    # Writes to the old bank are refused while pending, and to the active one too
    assert await bench.command(TBL_RULE, True, 1, 1, rand512()) == ERR_REFUSED
    assert await bench.command(TBL_RULE, True, 1, 0, rand512()) == ERR_REFUSED
    assert await bench.command(TBL_RULE, False, 1, 1) == ERR_NONE

    # Frames on the new bank do not hold the swap
    bench.pulse("rxm_frame_start")
    await bench.cyc(3)
    bench.pulse("cc_frame_retire")
    bench.levels["cc_frame_retire_bank"] = 1
    await bench.cyc(3)
    assert bench.snap["rg_swap_pending"]

    # Retire and a new-bank start in the same cycle, then the last old frame with an order
    bench.levels["cc_bank_busy"] = 0b10
    bench.pulse("cc_frame_retire")
    bench.pulse("rxm_frame_start")
    await bench.cyc(3)
    assert bench.snap["rg_swap_pending"]
    bench.levels["cc_bank_busy"] = 0
    await bench.cyc()
    assert bench.snap["rg_swap_pending"]
    await bench.cyc()
    assert not bench.snap["rg_swap_pending"]
    assert await bench.read(STATUS) == INIT_DONE
    assert await bench.command(TBL_RULE, True, 1, 1, rand512()) == ERR_NONE

    # Retire the bank-0 frames
    bench.levels["cc_frame_retire_bank"] = 0
    bench.pulse("cc_frame_retire")
    await bench.cyc()
    bench.pulse("cc_frame_retire")
    await bench.cyc(2)

    # The race: a /S/ in the swap's access cycle has its start pulse one cycle later
    base = bench.cycle
    bench.schedule(base + 3, "rxm_frame_start", 1)
    bench.schedule(base + 3, "rxm_frame_bank", 0)
    access = await bench.write(BANK_SWAP, 0)
    assert access.cycle == base + 2
    await bench.cyc(20)
    assert bench.snap["rg_active_bank"] == 1 and bench.snap["rg_swap_pending"]
    bench.pulse("cc_frame_retire")
    await bench.cyc(3)
    assert not bench.snap["rg_swap_pending"]

    # Start and retire of the old bank in one cycle keep the count
    bench.pulse("rxm_frame_start")
    bench.levels["rxm_frame_bank"] = 1
    await bench.cyc()
    await bench.write(BANK_SWAP, 0)
    assert bench.snap["rg_active_bank"] == 1
    bench.pulse("rxm_frame_start")
    bench.pulse("cc_frame_retire")
    bench.levels["cc_frame_retire_bank"] = 1
    await bench.cyc(5)
    assert bench.snap["rg_swap_pending"]
    bench.pulse("cc_frame_retire")
    await bench.cyc(3)
    assert not bench.snap["rg_swap_pending"]

    # Refused while a table command is busy
    bench.levels["tb_hold"] = 1 << 4
    await bench.write(TBL_CMD, TBL_RULE)
    await bench.write(BANK_SWAP, 0, err=1)
    bench.levels["tb_hold"] = 0
    assert await bench.wait_idle() == ERR_NONE
    await bench.write(BANK_SWAP, 0)

    # A read right behind the swap has its setup cycle while SWAP_PENDING is still set
    assert await bench.read(STATUS) == INIT_DONE | ACTIVE_BANK | SWAP_PENDING
    assert await bench.read(STATUS) == INIT_DONE | ACTIVE_BANK


@cocotb.test()
async def test_random_registers(dut):
    """Random accesses against a model of the plain registers."""
    bench = await start(dut, 21)
    masks = {CTRL: 0x1, MAX_FRAME: 0x3FFF, RATE_REFILL: 0xFFFF, RATE_BURST: 0xFFFF,
             HASH_SEED0: 0xFFFFFFFF, HASH_SEED1: 0xFFFFFFFF, HOST_TX_CTRL: 0xFFF,
             TBL_INDEX: 0x1FFF}
    model = {CTRL: 0, MAX_FRAME: 1522, RATE_REFILL: 0, RATE_BURST: 16, HASH_SEED0: 0,
             HASH_SEED1: 0, HOST_TX_CTRL: 0, TBL_INDEX: 0}
    stage = [0] * 16
    addrs = list(masks) + [TBL_DATA0 + 4 * word for word in range(16)]
    for _ in range(400):
        addr = random.choice(addrs)
        if random.random() < 0.5:
            value = random.getrandbits(32)
            if addr == CTRL:
                value &= ~2
            if addr == HOST_TX_CTRL:
                value &= ~(1 << 31)
            await bench.write(addr, value)
            if addr >= TBL_DATA0:
                stage[(addr - TBL_DATA0) // 4] = value
            else:
                model[addr] = value & masks[addr]
        else:
            got = await bench.read(addr)
            want = stage[(addr - TBL_DATA0) // 4] if addr >= TBL_DATA0 else model[addr]
            assert got == want, "0x%03x: 0x%x, expected 0x%x" % (addr, got, want)


@cocotb.test()
async def test_random_commands(dut):
    """Random table commands under random port stalls, swaps and refused busy writes."""
    bench = await start(dut, 22)
    state = {"bank": 0, "pending": False, "htx": 0}
    stalls = {"rate": 0.0}

    def stall(b):
        hold = 0
        for port in range(7):
            if random.random() < stalls["rate"]:
                hold |= 1 << port
        b.levels["tb_hold"] = hold

    bench.hooks.append(stall)
    written = {}
    stage = [0] * 16
    index = 0
    errors = [0, 0, 0, 0]
    refusals = 0

    for step in range(200):
        stalls["rate"] = random.choice([0.0, 0.5, 0.9])
        choice = random.random()

        # Swap, held pending by an order of the old bank, or released
        if choice < 0.08 and not state["pending"]:
            await bench.write(BANK_SWAP, 0)
            bench.levels["cc_bank_busy"] = 0b11
            state["bank"] ^= 1
            state["pending"] = True
            continue
        if choice < 0.16 and state["pending"]:
            bench.levels["cc_bank_busy"] = 0
            await bench.cyc(3)
            state["pending"] = False
            continue
        if choice < 0.22:
            state["htx"] ^= 1
            bench.levels["tx_htx_busy"] = state["htx"]
            continue

        status = await bench.read(STATUS)
        assert bool(status & ACTIVE_BANK) == bool(state["bank"])
        assert bool(status & SWAP_PENDING) == state["pending"]

        # Stage some words and pick an index
        for word in random.sample(range(16), random.randrange(0, 5)):
            stage[word] = random.getrandbits(32)
            await bench.write(TBL_DATA0 + 4 * word, stage[word])
        if random.random() < 0.5:
            index = random.choice([random.randrange(0, 8), random.randrange(0, 0x2000)])
            await bench.write(TBL_INDEX, index)

        table = random.choice(list(range(11)) * 3 + [11, 12, 13, 14, 15])
        write = random.random() < 0.5
        bank = random.randrange(2)
        if table in TABLES:
            name, entries, port, banked, bits = TABLES[table]
            if index >= entries:
                want = ERR_INDEX
            elif write and (table == TBL_SEQ or (table == TBL_HOST_TX and state["htx"]) or
                            (banked and (bank == state["bank"] or state["pending"]))):
                want = ERR_REFUSED
            else:
                want = ERR_NONE
        else:
            want = ERR_TABLE
        errors[want] += 1

        # With every port stalled a good command stays busy, so writes must be refused. A
        # failed command may end in the access cycle of the status read that saw it busy.
        rate = stalls["rate"]
        probes = random.randrange(4)
        if want != ERR_NONE:
            probes = 0
        if probes:
            stalls["rate"] = 1.0
        bench.requests.clear()
        await bench.write(TBL_CMD, table | (int(write) << 8) | (bank << 9))
        while True:
            status = await bench.read(TBL_STATUS)
            if not status & 1:
                break
            assert status >> 1 == 0, "ERR set while busy"
            if probes:
                target = random.choice([TBL_CMD, TBL_INDEX, BANK_SWAP,
                                        TBL_DATA0 + 4 * random.randrange(16)])
                await bench.write(target, random.getrandbits(32), err=1)
                refusals += 1
                probes -= 1
            else:
                stalls["rate"] = rate
        assert status >> 1 == want, "step %d table %d write %d bank %d index %d: ERR %d, " \
            "expected %d" % (step, table, write, bank, index, status >> 1, want)

        value = sum(word << (32 * n) for n, word in enumerate(stage))
        row = ((table & 1) << 3) | (bank << 2) | (index & 3)
        if want != ERR_NONE:
            assert not bench.requests
        else:
            assert len(bench.requests) == 1
            req = bench.requests[0]
            assert (req["port"], req["table"], req["bank"], req["index"], req["write"]) == (
                port, table, bank, index, int(write))
            if write:
                assert req["wdata"] == value
                written[(port, row)] = value
            elif (port, row) in written:
                want_value = written[(port, row)] & ((1 << bits) - 1)
                for word in range(16):
                    stage[word] = (want_value >> (32 * word)) & 0xFFFFFFFF
                assert await bench.staged() == want_value
            else:
                stage = [(await bench.read(TBL_DATA0 + 4 * word)) for word in range(16)]
        assert await bench.read(TBL_INDEX) == index

    # Every outcome came up, and refused writes were tried under busy commands
    assert all(count > 5 for count in errors), errors
    assert refusals > 20, refusals
