"""Unit test of amb_oe_regs against the register, command, host message, raw frame and
counter rules of the order-entry engine."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ROOT = Path(__file__).resolve().parents[3]
MASK32 = 0xFFFF_FFFF
CONNS = 16

# Registers
ID, VERSION, CTRL, STATUS, IRQ_STATUS, IRQ_MASK = 0x000, 0x004, 0x008, 0x00C, 0x010, 0x014
MAX_FRAME, MSS, TICK_PERIOD, RTO_INIT, RTO_MAX, RETRY_LIMIT = 0x018, 0x01C, 0x020, 0x024, 0x028, 0x02C
PERSIST_TIME, TIME_WAIT, GATE_WINDOW, WAIT_BOUND = 0x030, 0x034, 0x038, 0x03C
LOCAL_MAC_LO, LOCAL_MAC_HI, LOCAL_IP, CNT_CLEAR = 0x040, 0x044, 0x048, 0x04C
CONN_STAGE, CONN_CMD, CONN_SEL, LIVE = 0x100, 0x140, 0x144, 0x180
HMSG_DATA, HMSG_SEND, HMSG_STATUS, HREP_POP, HREP_STATUS = 0x200, 0x204, 0x208, 0x20C, 0x210
RAW_TX_DATA, RAW_TX_SEND, RAW_TX_STATUS = 0x300, 0x304, 0x308
RAW_RX_DATA, RAW_RX_INFO, RAW_RX_DROP = 0x310, 0x314, 0x318
CNT_BASE = 0x400

# Reset value and writable bits of every read-write register
RW = {CTRL: (0, 0x1), IRQ_MASK: (0, 0xF), MAX_FRAME: (1522, 0x7FF), MSS: (1460, 0x7FF),
      TICK_PERIOD: (312, 0xFFFF), RTO_INIT: (200, 0xFFFF), RTO_MAX: (6400, 0xFFFF),
      RETRY_LIMIT: (8, 0xF), PERSIST_TIME: (200, 0xFFFF), TIME_WAIT: (1000, 0xFFFF),
      GATE_WINDOW: (64, 0xFF), WAIT_BOUND: (256, 0xFFF), LOCAL_MAC_LO: (0, MASK32),
      LOCAL_MAC_HI: (0, 0xFFFF), LOCAL_IP: (0, MASK32), CONN_SEL: (0, 0xF)}
READ_ONLY = [ID, VERSION, STATUS, HMSG_STATUS, HREP_POP, HREP_STATUS, RAW_TX_STATUS,
             RAW_RX_DATA, RAW_RX_INFO] + [LIVE + 4 * i for i in range(12)] + \
            [CNT_BASE + 4 * i for i in range(35)]
WRITE_ONLY = [CNT_CLEAR, CONN_CMD, HMSG_DATA, HMSG_SEND, RAW_TX_DATA, RAW_TX_SEND, RAW_RX_DROP]
UNMAPPED = [0x050, 0x0FC, 0x128, 0x13C, 0x148, 0x1B0, 0x214, 0x31C, 0x48C, 0x500, 0xFFFC]

# Outputs seen by the configuration consumers, from the register written
CONFIG_OUT = {CTRL: "or_gate_enable", MAX_FRAME: "or_max_frame", MSS: "or_mss",
              RTO_INIT: "or_rto_init", RTO_MAX: "or_rto_max", RETRY_LIMIT: "or_retry_limit",
              PERSIST_TIME: "or_persist_time", TIME_WAIT: "or_time_wait",
              GATE_WINDOW: "or_gate_window", WAIT_BOUND: "or_wait_bound", LOCAL_IP: "or_local_ip"}

# Connection states and commands
CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 = 0, 1, 2, 3, 4
CLOSING, TIME_WAIT_ST, CLOSE_WAIT, LAST_ACK = 5, 6, 7, 8
WRITE, READ, OPEN, CLOSE, ABORT = 1, 2, 3, 4, 5

# Counter inputs by index; RX_MAC_FAIL counts every receive MAC failure reason
EVENTS = ["otx_ev_frames", "otx_ev_data", "otx_ev_resend", "otx_ev_control", "otx_ev_raw",
          "otx_ev_poisoned", "con_ev_rto", "con_ev_fast_retransmit", "acc_ev_cancelled",
          "acc_ev_resolve_timeout", "acc_ev_gate_reject", "acc_ev_gate_ignored",
          "acc_ev_underrun", "acc_ev_sum_mismatch", "rxm_ev_ok", None, "prs_ev_ip_csum",
          "prs_ev_tcp_csum", "prs_ev_fragment", "prs_ev_malformed", None, None,
          "rcv_ev_segments", "rcv_ev_out_of_order", "rcv_ev_duplicate", "con_ev_ack_unsent",
          "con_ev_rst_drop", "con_ev_syn_drop", "acc_ev_drop_state", "acc_ev_drop_length",
          "acc_ev_drop_buffer", "acc_ev_drop_desc", "acc_ev_drop_spec_busy", "con_ev_aborts",
          "con_ev_dup_acks"]
MAC_FAILS = ["rxm_ev_preamble_err", "rxm_ev_abort", "rxm_ev_runt", "rxm_ev_oversize",
             "rxm_ev_fcs_err", "rxm_ev_init_drop"]
CNT_RX_MAC_FAIL, CNT_RX_RAW, CNT_RX_RAW_DROP = 15, 20, 21

# Live state words and the vectors behind them: name, width
LIVE_SOURCES = [("con_state", 4), ("con_snd_una", 32), ("con_snd_ptr", 32), ("acc_snd_nxt", 32),
                ("con_snd_max", 32), ("con_snd_wnd", 16), ("con_rcv_nxt", 32), ("rcv_wnd", 16),
                ("con_irs", 32), ("con_peer_mss", 16), ("con_timer", 16), ("con_retries", 4)]


def ports():
    """Input and output names of the unit, read from its port declarations."""
    text = (ROOT / "rtl" / "amb_oe_regs.v").read_text()
    inputs = re.findall(r"^\s*input wire (?:\[[^\]]*\] )?(\w+);", text, re.M)
    outputs = re.findall(r"^\s*output (?:wire|reg) (?:\[[^\]]*\] )?(\w+);", text, re.M)
    return inputs, outputs


INPUTS, OUTPUTS = ports()


def idle_inputs():
    values = {name: 0 for name in INPUTS if name != "clk"}
    values.update(acc_init_done=1, rcv_init_done=1, acc_conn_idle=0xFFFF, dlv_conn_idle=0xFFFF)
    return values


def words_of(length):
    return (length + 3) // 4


class Bench:
    """Sets inputs after every rising edge and samples outputs in ReadOnly of that cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.levels = idle_inputs()
        self.levels["rst_n"] = 0
        self.pulses = {}
        self.snap = {}
        self.monitors = []
        self.post = []
        self.raw_left = 0
        self.raw_pop_rate = 1.0

    def pulse(self, name, value=1):
        self.pulses[name] = value

    async def cyc(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            values = dict(self.levels)
            values.update(self.pulses)
            self.pulses = {}
            for monitor in self.monitors:
                monitor(self, values)
            for name, value in values.items():
                getattr(self.dut, name).value = value
            self.inputs = values
            await ReadOnly()
            self.snap = {name: int(getattr(self.dut, name).value) for name in OUTPUTS}
            for hook in self.post:
                hook(self)

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.clk, 3200, unit="ps").start())
        self.levels["rst_n"] = 0
        await self.cyc(3)
        self.levels["rst_n"] = 1
        await self.cyc(2)

    async def apb(self, addr, write, data=0):
        """One transfer; returns (read data, pslverr, access cycles)."""
        self.levels.update(psel=1, penable=0, pwrite=int(write), paddr=addr,
                           pwdata=data & MASK32 if write else 0)
        await self.cyc()
        self.levels["penable"] = 1
        cycles = 0
        while True:
            await self.cyc()
            cycles += 1
            if self.snap["pready"]:
                break
            assert cycles < 4, "APB access to 0x%x did not complete" % addr
        result = (self.snap["prdata"], self.snap["pslverr"], cycles)
        self.levels.update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0)
        return result

    async def write(self, addr, data):
        _, err, cycles = await self.apb(addr, True, data)
        assert cycles == 1, "write to 0x%x took %d access cycles" % (addr, cycles)
        return err

    async def read(self, addr):
        value, err, cycles = await self.apb(addr, False)
        assert cycles == 2, "read of 0x%x took %d access cycles" % (addr, cycles)
        return value, err

    async def read_ok(self, addr):
        value, err = await self.read(addr)
        assert not err, "read of 0x%x refused" % addr
        return value

    async def write_ok(self, addr, data):
        assert not await self.write(addr, data), "write of 0x%x to 0x%x refused" % (data, addr)

    async def write_refused(self, addr, data):
        assert await self.write(addr, data), "write of 0x%x to 0x%x accepted" % (data, addr)

    def set_conn(self, name, conn, value, width):
        vector = self.levels[name]
        mask = ((1 << width) - 1) << (conn * width)
        self.levels[name] = (vector & ~mask) | ((value << (conn * width)) & mask)

    def conn_field(self, name, conn, width):
        return (self.snap[name] >> (conn * width)) & ((1 << width) - 1)


async def start(dut, seed=1):
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def reset_and_map(dut):
    """Fixed values, reset values, refusals by access kind and the APB wait states."""
    bench = await start(dut)
    assert await bench.read_ok(ID) == 0x414D4F45
    assert await bench.read_ok(VERSION) == 0x00000001
    for addr, (reset, _) in RW.items():
        assert await bench.read_ok(addr) == reset, "reset value of 0x%x" % addr
    for i in range(10):
        assert await bench.read_ok(CONN_STAGE + 4 * i) == 0
    assert await bench.read_ok(HMSG_STATUS) == 0
    assert await bench.read_ok(HREP_STATUS) == 0
    assert await bench.read_ok(RAW_TX_STATUS) == 0
    assert await bench.read_ok(RAW_RX_INFO) == 0
    assert await bench.read_ok(HREP_POP) == 0
    for i in range(35):
        assert await bench.read_ok(CNT_BASE + 4 * i) == 0, "counter %d after reset" % i

    # Read-only registers refuse writes and keep their value
    for addr in READ_ONLY:
        await bench.write_refused(addr, MASK32)
    assert await bench.read_ok(ID) == 0x414D4F45

    # Write-only registers and unmapped addresses refuse reads with zero data
    for addr in WRITE_ONLY + UNMAPPED:
        value, err = await bench.read(addr)
        assert err and value == 0, "read of 0x%x: %x err %d" % (addr, value, err)
    for addr in UNMAPPED:
        await bench.write_refused(addr, 0x5A5A5A5A)

    # Outputs after reset
    snap = bench.snap
    assert snap["or_max_frame"] == 1522 and snap["or_mss"] == 1460
    assert snap["or_rto_init"] == 200 and snap["or_rto_max"] == 6400
    assert snap["or_retry_limit"] == 8 and snap["or_gate_window"] == 64
    assert snap["or_wait_bound"] == 256 and snap["or_gate_enable"] == 0
    for conn in range(CONNS):
        assert bench.conn_field("or_txb_base", conn, 13) == conn * 512
        assert bench.conn_field("or_txb_log2", conn, 4) == 9
        assert bench.conn_field("or_mdesc_base", conn, 10) == conn * 64
        assert bench.conn_field("or_mdesc_log2", conn, 4) == 6
        assert bench.conn_field("or_rxb_base", conn, 13) == conn * 512
        assert bench.conn_field("or_rxb_log2", conn, 4) == 9
        assert bench.conn_field("or_rseg_base", conn, 9) == conn * 32
        assert bench.conn_field("or_rseg_log2", conn, 4) == 5
    assert snap["or_peer_ip"] == 0 and snap["or_iss"] == 0 and snap["or_peer_mac"] == 0


@cocotb.test()
async def init_done(dut):
    """INIT_DONE follows both sweeps, and APB works before it."""
    bench = Bench(dut, 2)
    bench.levels.update(acc_init_done=0, rcv_init_done=0)
    await bench.reset()
    assert await bench.read_ok(STATUS) == 0
    await bench.write_ok(MSS, 1000)
    bench.levels["acc_init_done"] = 1
    await bench.cyc(3)
    assert await bench.read_ok(STATUS) == 0 and bench.snap["or_init_done"] == 0
    bench.levels["rcv_init_done"] = 1
    await bench.cyc(1)
    assert bench.snap["or_init_done"] == 0
    await bench.cyc(1)
    assert bench.snap["or_init_done"] == 1
    assert await bench.read_ok(STATUS) == 1
    assert await bench.read_ok(MSS) == 1000


@cocotb.test()
async def rw_fields(dut):
    """Every read-write register keeps its field bits and drives its output; limits refuse."""
    bench = await start(dut, 3)
    for _ in range(3):
        for addr, (_, mask) in RW.items():
            value = bench.rng.getrandbits(32)
            if addr == MAX_FRAME:
                value = (value & ~0x7FF) | bench.rng.randint(64, 1522)
            elif addr == MSS:
                value = (value & ~0x7FF) | bench.rng.randint(64, 1460)
            elif addr in (TICK_PERIOD, RTO_INIT, PERSIST_TIME, TIME_WAIT):
                value = (value & ~0xFFFF) | bench.rng.randint(1, 0xFFFF)
            elif addr == RETRY_LIMIT:
                value = (value & ~0xF) | bench.rng.randint(1, 15)
            await bench.write_ok(addr, value)
            assert await bench.read_ok(addr) == value & mask, "register 0x%x" % addr
            if addr in CONFIG_OUT:
                assert bench.snap[CONFIG_OUT[addr]] == value & mask, CONFIG_OUT[addr]
    lo = await bench.read_ok(LOCAL_MAC_LO)
    hi = await bench.read_ok(LOCAL_MAC_HI)
    assert bench.snap["or_local_mac"] == (hi << 32) | lo

    # Values outside each register's range are refused and change nothing
    refused = [(MAX_FRAME, 63), (MAX_FRAME, 1523), (MAX_FRAME, 0), (MSS, 63), (MSS, 1461),
               (TICK_PERIOD, 0), (TICK_PERIOD, 0x10000), (RTO_INIT, 0), (RETRY_LIMIT, 0),
               (RETRY_LIMIT, 0x10), (PERSIST_TIME, 0), (TIME_WAIT, 0)]
    for addr, value in refused:
        before = await bench.read_ok(addr)
        await bench.write_refused(addr, value)
        assert await bench.read_ok(addr) == before, "0x%x changed by a refused write" % addr
    for addr, value in [(MAX_FRAME, 64), (MAX_FRAME, 1522), (MSS, 64), (MSS, 1460)]:
        await bench.write_ok(addr, value)
        assert await bench.read_ok(addr) == value


@cocotb.test()
async def tick(dut):
    """or_tick pulses once every TICK_PERIOD cycles, restarted by a write."""
    bench = await start(dut, 4)
    for period in (1, 2, 7, 312):
        await bench.write_ok(TICK_PERIOD, period)
        ticks = []
        for _ in range(4 * period + 10):
            await bench.cyc()
            if bench.snap["or_tick"]:
                ticks.append(bench.cycle)
        gaps = {b - a for a, b in zip(ticks, ticks[1:])}
        assert gaps == {period}, "period %d gave gaps %s" % (period, gaps)
        assert len(ticks) >= 4


def random_entry(rng):
    """Staging words of a valid entry with random aligned regions."""
    words = [rng.getrandbits(32) for _ in range(6)]
    regions = []
    for aw in (13, 10, 13, 9):
        log2 = rng.randint(0, aw)
        base = rng.randrange(0, 1 << aw, 1 << log2) if log2 < aw else 0
        regions.append(base | (log2 << 16))
    return words + regions


def entry_readback(words):
    """The staging words a READ gives back for an entry written from these words."""
    back = list(words)
    back[4] = words[4] & 0x1F01
    back[6] = words[6] & 0xF1FFF
    back[7] = words[7] & 0xF03FF
    back[8] = words[8] & 0xF1FFF
    back[9] = words[9] & 0xF01FF
    return back


async def command(bench, conn, cmd):
    """Write CONN_CMD, return pslverr, and let the busy window pass."""
    err = await bench.write(CONN_CMD, conn | (cmd << 8))
    for _ in range(6):
        if not (await bench.read_ok(STATUS)) & 2:
            break
    else:
        raise AssertionError("CMD_BUSY stuck")
    return err


@cocotb.test()
async def conn_entries(dut):
    """WRITE and READ move whole entries, drive the per-connection outputs, and refuse."""
    bench = await start(dut, 5)
    entries = {}

    # The reset entries read back as the equal split
    for conn in (0, 5, 15):
        assert not await command(bench, conn, READ)
        words = [await bench.read_ok(CONN_STAGE + 4 * i) for i in range(10)]
        assert words == [0] * 6 + [conn * 512 | 9 << 16, conn * 64 | 6 << 16,
                                   conn * 512 | 9 << 16, conn * 32 | 5 << 16], words

    for conn in bench.rng.sample(range(CONNS), 8):
        words = random_entry(bench.rng)
        for i, word in enumerate(words):
            await bench.write_ok(CONN_STAGE + 4 * i, word)
        assert not await command(bench, conn, WRITE)
        entries[conn] = words
        snap = bench.snap
        assert bench.conn_field("or_peer_ip", conn, 32) == words[0]
        assert bench.conn_field("or_peer_port", conn, 16) == words[1] & 0xFFFF
        assert bench.conn_field("or_local_port", conn, 16) == words[1] >> 16
        assert bench.conn_field("or_peer_mac", conn, 48) == ((words[3] & 0xFFFF) << 32) | words[2]
        assert bench.conn_field("or_tci", conn, 16) == words[3] >> 16
        assert (snap["or_vlan_en"] >> conn) & 1 == words[4] & 1
        assert bench.conn_field("or_session", conn, 5) == (words[4] >> 8) & 0x1F
        assert bench.conn_field("or_iss", conn, 32) == words[5]
        assert bench.conn_field("or_txb_base", conn, 13) == words[6] & 0x1FFF
        assert bench.conn_field("or_txb_log2", conn, 4) == (words[6] >> 16) & 0xF
        assert bench.conn_field("or_mdesc_base", conn, 10) == words[7] & 0x3FF
        assert bench.conn_field("or_rxb_base", conn, 13) == words[8] & 0x1FFF
        assert bench.conn_field("or_rseg_base", conn, 9) == words[9] & 0x1FF
        assert bench.conn_field("or_rseg_log2", conn, 4) == (words[9] >> 16) & 0xF

    # READ copies each entry back over the staging words
    for conn, words in entries.items():
        assert not await command(bench, conn, READ)
        back = [await bench.read_ok(CONN_STAGE + 4 * i) for i in range(10)]
        assert back == entry_readback(words), "entry %d" % conn

    # A WRITE is refused unless CLOSED, idle on both sides, with aligned regions in range
    conn = 3
    good = random_entry(bench.rng)
    for i, word in enumerate(good):
        await bench.write_ok(CONN_STAGE + 4 * i, word)
    before = bench.conn_field("or_iss", conn, 32)
    for state in (SYN_SENT, ESTABLISHED, CLOSE_WAIT, LAST_ACK):
        bench.set_conn("con_state", conn, state, 4)
        assert await command(bench, conn, WRITE), "WRITE accepted in state %d" % state
    bench.set_conn("con_state", conn, CLOSED, 4)
    for idle in ("acc_conn_idle", "dlv_conn_idle"):
        bench.levels[idle] = 0xFFFF & ~(1 << conn)
        assert await command(bench, conn, WRITE), "WRITE accepted without %s" % idle
        bench.levels[idle] = 0xFFFF
    bad_regions = [(6, 0x100 | 9 << 16), (6, 0 | 14 << 16), (7, 32 | 6 << 16), (7, 0 | 11 << 16),
                   (8, 0x1000 | 13 << 16), (9, 16 | 5 << 16), (9, 0 | 10 << 16)]
    for index, word in bad_regions:
        await bench.write_ok(CONN_STAGE + 4 * index, word)
        assert await command(bench, conn, WRITE), "WRITE accepted with word %d = %x" % (index, word)
        await bench.write_ok(CONN_STAGE + 4 * index, good[index])
    assert bench.conn_field("or_iss", conn, 32) == before
    for index, word in [(6, 0 | 13 << 16), (7, 512 | 9 << 16), (9, 511)]:
        await bench.write_ok(CONN_STAGE + 4 * index, word)
    assert not await command(bench, conn, WRITE)
    assert bench.conn_field("or_iss", conn, 32) == good[5]
    assert bench.conn_field("or_txb_log2", conn, 4) == 13
    assert bench.conn_field("or_mdesc_base", conn, 10) == 512


@cocotb.test()
async def commands(dut):
    """OPEN, CLOSE and ABORT are checked against the state, leave once, and hold CMD_BUSY."""
    bench = await start(dut, 6)
    allowed = {OPEN: {CLOSED}, CLOSE: {ESTABLISHED, CLOSE_WAIT},
               ABORT: set(range(9)) - {CLOSED}}
    seen = []

    def watch(bench_, _values):
        if bench_.snap.get("or_cmd_valid"):
            seen.append((bench_.snap["or_cmd"], bench_.snap["or_cmd_conn"], bench_.cycle - 1))

    bench.monitors.append(watch)
    for state in range(9):
        for cmd in (OPEN, CLOSE, ABORT):
            conn = bench.rng.randrange(CONNS)
            bench.set_conn("con_state", conn, state, 4)
            seen.clear()
            err = await bench.write(CONN_CMD, conn | cmd << 8)
            write_cycle = bench.cycle
            assert (await bench.read_ok(STATUS)) & 2 == (0 if err else 2)
            await bench.cyc(6)
            if state in allowed[cmd]:
                assert not err, "command %d refused in state %d" % (cmd, state)
                assert [(c, n) for c, n, _ in seen] == [(cmd, conn)], seen
                assert seen[0][2] == write_cycle + 1
            else:
                assert err, "command %d accepted in state %d" % (cmd, state)
                assert not seen, seen
            bench.set_conn("con_state", conn, CLOSED, 4)

    # Unknown codes are refused
    for code in (0, 6, 7):
        await bench.write_refused(CONN_CMD, 2 | code << 8)

    # A command while CMD_BUSY is refused; busy lasts four cycles from the write
    bench.set_conn("con_state", 4, ESTABLISHED, 4)
    await bench.write_ok(CONN_CMD, 4 | ABORT << 8)
    await bench.write_refused(CONN_CMD, 4 | ABORT << 8)
    await bench.cyc(2)
    await bench.write_ok(CONN_CMD, 4 | ABORT << 8)
    await bench.cyc(3)
    await bench.write_refused(CONN_CMD, 5 | READ << 8)
    await bench.write_ok(CONN_CMD, 5 | READ << 8)
    await bench.cyc(4)
    busy = []
    await bench.write_ok(CONN_CMD, 5 | READ << 8)
    for _ in range(6):
        await bench.cyc()
        busy.append(int(dut.or_cmd_busy.value))
    assert busy == [1, 1, 1, 1, 0, 0], busy


@cocotb.test()
async def live_state(dut):
    """LIVE words show the connection in CONN_SEL as it stands."""
    bench = await start(dut, 7)
    values = {}
    for name, width in LIVE_SOURCES:
        for conn in range(CONNS):
            value = bench.rng.getrandbits(width)
            values[(name, conn)] = value
            bench.set_conn(name, conn, value, width)
    for conn in bench.rng.sample(range(CONNS), 6) + [15]:
        await bench.write_ok(CONN_SEL, conn | 0xFFF0)
        assert await bench.read_ok(CONN_SEL) == conn
        for word, (name, _) in enumerate(LIVE_SOURCES):
            got = await bench.read_ok(LIVE + 4 * word)
            assert got == values[(name, conn)], "LIVE %d of connection %d" % (word, conn)

    # A value that changes between reads is seen as it stands
    bench.set_conn("con_snd_una", 15, 0x12345678, 32)
    assert await bench.read_ok(LIVE + 4) == 0x12345678


async def push_hmsg(bench, words):
    for word in words:
        await bench.write_ok(HMSG_DATA, word)


@cocotb.test()
async def host_messages(dut):
    """Staging, the send rule, the copy by the accept unit and the host report queue."""
    bench = await start(dut, 8)
    rng = bench.rng

    # Copy model: reads one word every other cycle once a send is seen, then takes it
    state = {"next": 0, "words": 0, "pending": None, "out": []}

    # Read data is on or_hmsg_rdata in the cycle after the read, seen here one cycle later
    def accept(bench_, values):
        values["acc_hmsg_rd_en"] = 0
        values["acc_hmsg_taken"] = 0
        if state["pending"] is not None and bench_.cycle == state["pending"] + 2:
            state["out"].append(bench_.snap["or_hmsg_rdata"])
            state["pending"] = None
        if bench_.snap.get("or_hmsg_valid") and state["words"] is not None:
            if state["next"] < state["words"]:
                if bench_.cycle % 2 == 0:
                    values["acc_hmsg_rd_en"] = 1
                    values["acc_hmsg_rd_addr"] = state["next"]
                    state["pending"] = bench_.cycle
                    state["next"] += 1
            elif state["pending"] is None and bench_.cycle % 2 == 1:
                values["acc_hmsg_taken"] = 1
                state["words"] = None

    bench.monitors.append(accept)

    for length in (1, 4, 5, 64, 1460, 2047):
        words = [rng.getrandbits(32) for _ in range(words_of(length))]
        await push_hmsg(bench, words[:-1])
        assert (await bench.read_ok(HMSG_STATUS)) == len(words) - 1
        send = length | (7 << 12) | (0xBEEF << 16)
        await bench.write_refused(HMSG_SEND, send)
        await push_hmsg(bench, words[-1:])
        state.update(next=0, words=len(words), out=[])
        await bench.write_ok(HMSG_SEND, send)
        await bench.cyc()
        assert bench.snap["or_hmsg_valid"] == 1
        assert bench.snap["or_hmsg_len"] == length and bench.snap["or_hmsg_conn"] == 7
        assert bench.snap["or_hmsg_tag"] == 0xBEEF
        status = await bench.read_ok(HMSG_STATUS)
        if length > 8:
            assert status == 1 << 16, hex(status)
            await bench.write_refused(HMSG_DATA, 1)
            await bench.write_refused(HMSG_SEND, 4)
        for _ in range(3000):
            await bench.cyc()
            if not bench.snap["or_hmsg_valid"]:
                break
        assert state["out"] == words, "host message of %d bytes copied wrong" % length
        assert await bench.read_ok(HMSG_STATUS) == 0
        bench.pulse("acc_hrep_valid")
        bench.pulse("acc_hrep_conn", 7)
        bench.pulse("acc_hrep_tag", length)
        bench.pulse("acc_hrep_reason", 0)
        await bench.cyc()
        assert await bench.read_ok(HREP_POP) == (1 << 31) | (7 << 16) | length
    assert await bench.read_ok(HREP_POP) == 0
    assert await bench.read_ok(HREP_STATUS) == 0

    # A zero-length send needs no words
    state.update(next=0, words=0, out=[])
    await bench.write_ok(HMSG_SEND, 0 | 3 << 12 | 1 << 16)
    await bench.cyc(4)

    # The staging buffer holds 512 words
    await push_hmsg(bench, range(512))
    await bench.write_refused(HMSG_DATA, 1)
    assert await bench.read_ok(HMSG_STATUS) == 512
    bench.pulse("acc_hrep_valid")
    bench.pulse("acc_hrep_tag", 1)
    bench.pulse("acc_hrep_conn", 3)
    bench.pulse("acc_hrep_reason", 9)
    await bench.cyc()

    # Outstanding plus queued reports: a send that would bring them to 16 is refused
    outstanding = 0
    queued = [(3, 1, 9)]
    bench.monitors.remove(accept)
    for n in range(20):
        ok = not await bench.write(HMSG_SEND, 4 | (n % 16) << 12 | (100 + n) << 16)
        assert ok == (outstanding + len(queued) + 1 < 16), "send %d, %d out, %d queued" % (
            n, outstanding, len(queued))
        if ok:
            outstanding += 1
            bench.pulse("acc_hmsg_taken")
            await bench.cyc()
            await push_hmsg(bench, [n])
        if n % 3 == 2 and outstanding:
            conn, tag, reason = rng.randrange(16), rng.getrandbits(16), rng.choice([0, 1, 5, 10])
            bench.pulse("acc_hrep_valid")
            bench.pulse("acc_hrep_conn", conn)
            bench.pulse("acc_hrep_tag", tag)
            bench.pulse("acc_hrep_reason", reason)
            await bench.cyc()
            outstanding -= 1
            queued.append((conn, tag, reason))
        status = await bench.read_ok(HREP_STATUS)
        assert status == len(queued) | outstanding << 8, hex(status)
    for conn, tag, reason in queued:
        assert await bench.read_ok(HREP_POP) == 1 << 31 | reason << 20 | conn << 16 | tag
    assert await bench.read_ok(HREP_POP) == 0
    assert await bench.read_ok(HREP_STATUS) == outstanding << 8

    # HOST_REPORT is a level cause
    await bench.write_ok(IRQ_MASK, 0x8)
    bench.pulse("acc_hrep_valid")
    await bench.cyc(3)
    assert bench.snap["irq"] == 1
    assert (await bench.read_ok(IRQ_STATUS)) & 0x8
    await bench.read_ok(HREP_POP)
    await bench.cyc(2)
    assert bench.snap["irq"] == 0


@cocotb.test()
async def raw_transmit(dut):
    """Raw frames: words in, send rules, pops at one word a cycle, pending until the end."""
    bench = await start(dut, 9)
    rng = bench.rng
    popped = []

    # Transmitter model: pops the head word of a sent frame on most cycles, and the word
    # popped is the one shown in the cycle of the pop
    def transmitter(bench_, values):
        values["otx_raw_pop"] = 0
        if bench_.raw_left and rng.random() < bench_.raw_pop_rate:
            values["otx_raw_pop"] = 1
            bench_.raw_left -= 1

    def taken(bench_):
        if bench_.inputs.get("otx_raw_pop"):
            popped.append(bench_.snap["or_raw_rdata"])

    frames = []
    await bench.write_refused(RAW_TX_SEND, 60)
    for length in (14, 60, 61, 1518, 333):
        words = [rng.getrandbits(32) for _ in range(words_of(length))]
        frames.append((length, words))
    for length, words in frames[:2]:
        for word in words:
            await bench.write_ok(RAW_TX_DATA, word)
    assert await bench.read_ok(RAW_TX_STATUS) == len(frames[0][1]) + len(frames[1][1])
    for bad in (13, 1519, 0, 2047):
        await bench.write_refused(RAW_TX_SEND, bad)

    bench.monitors.append(transmitter)
    bench.post.append(taken)
    expected = []
    pushed = 2
    for index, (length, words) in enumerate(frames):
        bench.raw_pop_rate = 0.7 if index in (1, 2) else 1.0
        if index >= pushed:
            for word in words:
                await bench.write_ok(RAW_TX_DATA, word)
            pushed += 1
        await bench.write_ok(RAW_TX_SEND, length)
        bench.raw_left = len(words)
        await bench.cyc()
        assert bench.snap["or_raw_len"] == length
        expected += words
        # While the frame leaves, the next one is written behind it and sends are refused
        if index + 1 < len(frames) and index + 1 >= pushed:
            for word in frames[index + 1][1]:
                await bench.write_ok(RAW_TX_DATA, word)
            pushed += 1
        if len(words) > 50:
            assert (await bench.read_ok(RAW_TX_STATUS)) & (1 << 16)
            await bench.write_refused(RAW_TX_SEND, 14)
        for _ in range(1000):
            await bench.cyc()
            if not bench.snap["or_raw_pending"]:
                break
        assert popped == expected, "raw frame %d of %d bytes" % (index, length)
    assert (await bench.read_ok(RAW_TX_STATUS)) == 0

    # The FIFO holds 512 words
    bench.monitors.remove(transmitter)
    bench.post.remove(taken)
    for n in range(512):
        await bench.write_ok(RAW_TX_DATA, n)
    await bench.write_refused(RAW_TX_DATA, 512)
    assert await bench.read_ok(RAW_TX_STATUS) == 512


async def raw_frame(bench, words, keep, kind=0, length=None, gap=0):
    """Drive one frame on the parser's raw stream, its end one cycle after its last word."""
    length = length if length is not None else 4 * len(words)
    for i, word in enumerate(words):
        bench.pulse("prs_raw_valid")
        bench.pulse("prs_raw_data", word)
        bench.pulse("prs_raw_sof", int(i == 0))
        await bench.cyc()
    bench.pulse("prs_raw_end")
    bench.pulse("prs_raw_keep", int(keep))
    bench.pulse("prs_raw_kind", kind)
    bench.pulse("prs_raw_len", length)
    await bench.cyc(1 + gap)


async def read_raw_frame(bench):
    info = await bench.read_ok(RAW_RX_INFO)
    if not info >> 31:
        return None
    length, kind = info & 0x7FF, (info >> 16) & 3
    words = [await bench.read_ok(RAW_RX_DATA) for _ in range(words_of(length))]
    return length, kind, words


@cocotb.test()
async def raw_receive(dut):
    """Raw frames are kept or rolled back whole, read in order, dropped, and counted."""
    bench = await start(dut, 10)
    rng = bench.rng
    kept = []
    for n in range(6):
        length = rng.randint(14, 200)
        words = [rng.getrandbits(32) for _ in range(words_of(length))]
        keep = n != 2
        await raw_frame(bench, words, keep, kind=n % 2, length=length, gap=rng.randint(0, 3))
        if keep:
            kept.append((length, n % 2, words))
    await bench.cyc(4)
    assert (await bench.read_ok(IRQ_STATUS)) & 0x4
    for frame in kept[:3]:
        assert await read_raw_frame(bench) == frame

    # A drop discards the rest of the head frame
    length, kind, words = kept[3]
    assert await bench.read_ok(RAW_RX_INFO) == 1 << 31 | kind << 16 | length
    assert await bench.read_ok(RAW_RX_DATA) == words[0]
    await bench.write_ok(RAW_RX_DROP, 0)
    await bench.cyc(4)
    assert await read_raw_frame(bench) == kept[4]
    assert await read_raw_frame(bench) is None
    assert await bench.read_ok(RAW_RX_DATA) == 0
    assert await bench.read_ok(CNT_BASE + 4 * CNT_RX_RAW) == 5

    # Frames arriving while the host reads, then one that does not fit is dropped whole
    big = [[rng.getrandbits(32) for _ in range(380)] for _ in range(2)]
    await raw_frame(bench, big[0], True, length=4 * 380)
    await raw_frame(bench, big[1], True, length=4 * 380)
    small = [rng.getrandbits(32) for _ in range(20)]
    await raw_frame(bench, small, True, length=80)
    await bench.cyc(4)
    assert await bench.read_ok(CNT_BASE + 4 * CNT_RX_RAW_DROP) == 1
    assert await bench.read_ok(CNT_BASE + 4 * CNT_RX_RAW) == 7
    assert await read_raw_frame(bench) == (4 * 380, 0, big[0])
    assert await read_raw_frame(bench) == (80, 0, small)
    assert await read_raw_frame(bench) is None


@cocotb.test()
async def counters(dut):
    """Each event input counts once per pulse into its counter, and CNT_CLEAR clears all."""
    bench = await start(dut, 11)
    rng = bench.rng
    expected = [0] * 35
    for _ in range(200):
        names = rng.sample([e for e in EVENTS if e] + MAC_FAILS, rng.randint(1, 6))
        for name in names:
            bench.pulse(name)
            if name in MAC_FAILS:
                expected[CNT_RX_MAC_FAIL] += 1
            else:
                expected[EVENTS.index(name)] += 1
        await bench.cyc()
    await bench.cyc()
    for index in range(35):
        got = await bench.read_ok(CNT_BASE + 4 * index)
        assert got == expected[index], "counter %d: %d, expected %d" % (index, got, expected[index])

    # A clear wins over an event in the same cycle
    bench.levels["otx_ev_frames"] = 1
    await bench.write_ok(CNT_CLEAR, 0)
    await bench.cyc()
    bench.levels["otx_ev_frames"] = 0
    assert await bench.read_ok(CNT_BASE) == 1
    assert all([await bench.read_ok(CNT_BASE + 4 * i) == 0 for i in range(1, 35)])


@cocotb.test()
async def interrupt(dut):
    """STATE and ABORT latch until cleared by a write of one, causes are masked."""
    bench = await start(dut, 12)
    bench.pulse("con_irq_state")
    await bench.cyc(3)
    assert await bench.read_ok(IRQ_STATUS) == 0x1
    assert bench.snap["irq"] == 0
    await bench.write_ok(IRQ_MASK, 0x2)
    await bench.cyc(2)
    assert bench.snap["irq"] == 0
    bench.pulse("con_abort_valid")
    await bench.cyc(3)
    assert bench.snap["irq"] == 1
    assert await bench.read_ok(IRQ_STATUS) == 0x3
    await bench.write_ok(IRQ_STATUS, 0x1)
    assert await bench.read_ok(IRQ_STATUS) == 0x2
    assert bench.snap["irq"] == 1
    await bench.write_ok(IRQ_STATUS, 0xF)
    await bench.cyc(2)
    assert await bench.read_ok(IRQ_STATUS) == 0
    assert bench.snap["irq"] == 0

    # A set in the cycle of the clear wins
    bench.levels["con_irq_state"] = 1
    await bench.write_ok(IRQ_STATUS, 0x1)
    bench.levels["con_irq_state"] = 0
    assert await bench.read_ok(IRQ_STATUS) == 0x1
