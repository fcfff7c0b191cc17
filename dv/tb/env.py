"""Top-level testbench environment: clock, reset, watchdog, tables and the order scoreboard."""

import collections
import copy
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.eth import XgmiiSink

from model.amb_model import AmbModel
from model import amb_layout as L
from tb import frames as F
from tb import tables as T
from tb.apb import ApbMaster
from tb import xgmii
from tb.xgmii import CLK_PERIOD_PS, RxFrame, XgmiiDriver, XgmiiMonitor, cycle_now

# Registers
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_BANK_SWAP = 0x010
REG_KILL_CLEAR = 0x014
REG_MAX_FRAME = 0x018
REG_RATE_REFILL = 0x01C
REG_RATE_BURST = 0x020
REG_ORDER_ID_LO = 0x024
REG_ORDER_ID_HI = 0x028
REG_HASH_SEED0 = 0x02C
REG_HASH_SEED1 = 0x030
REG_HOST_TX_CTRL = 0x034
REG_CYCLE_LO = 0x038
REG_CYCLE_HI = 0x03C
REG_LAST_RX_TS_LO = 0x040
REG_LAST_RX_TS_HI = 0x044
REG_LAST_TX_TS_LO = 0x048
REG_LAST_TX_TS_HI = 0x04C
REG_TBL_CMD = 0x050
REG_TBL_INDEX = 0x054
REG_TBL_STATUS = 0x058
REG_TBL_DATA0 = 0x080
REG_CNT_BASE = 0x100

STATUS_INIT_DONE = 1 << 0
STATUS_ACTIVE_BANK = 1 << 1
STATUS_SWAP_PENDING = 1 << 2
STATUS_KILL_ACTIVE = 1 << 3
STATUS_KILL_PIN = 1 << 4
STATUS_HOST_TX_BUSY = 1 << 5

HOST_TX_SEND = 1 << 31

TBL_CMD_WRITE = 1 << 8
TBL_CMD_BANK = 1 << 9

COUNTERS = (
    "RX_FRAMES", "RX_OK", "RX_PREAMBLE_ERR", "RX_ABORT", "RX_RUNT", "RX_OVERSIZE",
    "RX_FCS_ERR", "RX_INIT_DROP", "RX_NOT_UDP", "RX_IP_ERR", "RX_IP_CSUM_ERR", "RX_NO_FEED",
    "RX_TRUNCATED", "RX_PACKETS", "SEQ_GAP", "SEQ_REPEAT", "MSG_COUNT", "MSG_MALFORMED",
    "MSG_UNKNOWN_TYPE", "MSG_NO_INSTR", "FIRES", "ORD_QUEUED", "ORD_SENT", "ORD_POISONED",
    "ORD_KILLED", "ORD_RATE_LIMITED", "ORD_QUEUE_FULL", "ORD_CHECK_FAILED", "TX_HOST_FRAMES",
)

# Registers whose value depends on time, so the model is not asked about them
TIMED_REGS = {REG_CYCLE_LO, REG_CYCLE_HI, REG_LAST_RX_TS_LO, REG_LAST_RX_TS_HI,
              REG_LAST_TX_TS_LO, REG_LAST_TX_TS_HI, REG_TBL_STATUS}
STATUS_TIMED = STATUS_SWAP_PENDING | STATUS_HOST_TX_BUSY

# Templates of the main setup
TMPL_BUY = 0
TMPL_SELL = 1
TMPL_SHORT_BUY = 2
TMPL_SHORT_SELL = 3

MASK32 = 0xFFFFFFFF


class Feed:
    def __init__(self, index, group, port, policy=0, key_space=0x11, multiplier=1, **layout):
        self.index = index
        self.group = group
        self.port = port
        self.policy = policy
        self.key_space = key_space
        self.multiplier = multiplier
        self.layout = layout
        self.seq = 1000 + 17 * index

    def entry(self, type_valid):
        return T.feed_entry(self.group, self.port, policy=self.policy, key_space=self.key_space,
                            multiplier=self.multiplier, type_valid=type_valid, **self.layout)

    def packet(self, messages, seq=None, **kwargs):
        if seq is None:
            seq = self.seq
            self.seq += 1
        return F.packet(self.group, self.port, seq, messages, **kwargs)

    def frame(self, messages, bad_fcs=False, **kwargs):
        return F.with_fcs(self.packet(messages, **kwargs), bad=bad_fcs)


class Expected:
    """One queued order the scoreboard waits for."""

    def __init__(self, order, policy, capped=False):
        self.order = order
        self.policy = policy
        self.capped = capped


class OrderScoreboard:
    """Matches every transmitted frame against the model's queued orders, in order."""

    def __init__(self, log):
        self.log = log
        self.expected = collections.deque()
        self.errors = []
        self.sent = []
        self.dropped_poisoned = 0
        self.received = []
        self.host_expected = collections.deque()
        self.host_sent = []
        self.on_host = None

    def expect(self, order, policy, capped=False):
        if order.outcome != "queued" or order.fate not in ("sent", "poisoned"):
            return
        self.expected.append(Expected(order, policy, capped))

    def _frame_problems(self, exp, frame):
        problems = list(frame.errors)
        want = exp.order.data
        got = frame.data
        if got[:len(want)] != want:
            diff = next(i for i in range(min(len(got), len(want)) + 1)
                        if i >= len(got) or i >= len(want) or got[i] != want[i])
            problems.append("data differs from byte %d (got %s, want %s)" % (
                diff, got[diff:diff + 8].hex(), want[diff:diff + 8].hex()))
        extra = got[len(want):]
        if extra and exp.policy == L.POLICY_WAIT:
            problems.append("wait-for-check order padded by %d bytes" % len(extra))
        if any(extra):
            problems.append("verdict padding not zero")
        fcs = frame.fcs_state()
        if exp.capped:
            if len(got) + 4 != 1518:
                problems.append("capped order of %d bytes" % (len(got) + 4))
            if fcs != "inverted":
                problems.append("capped order FCS %s" % fcs)
        elif exp.order.fate == "sent" and fcs != "good":
            problems.append("sent order FCS %s" % fcs)
        elif exp.order.fate == "poisoned" and fcs != "inverted":
            problems.append("poisoned order FCS %s" % fcs)
        if len(got) + 4 > 1518:
            problems.append("order of %d bytes" % (len(got) + 4))
        problems += ["checksum: " + p for p in F.check_ipv4_udp(got)]
        return problems

    def expect_host(self, data):
        self.host_expected.append(bytes(data))

    def on_frame(self, frame):
        self.received.append(frame)
        if (self.host_expected and frame.data == self.host_expected[0] and not frame.errors
                and frame.fcs_state() == "good"):
            self.host_expected.popleft()
            self.host_sent.append(frame)
            if self.on_host is not None:
                self.on_host(frame)
            return
        while self.expected:
            exp = self.expected[0]
            problems = self._frame_problems(exp, frame)
            if not problems:
                self.expected.popleft()
                self.sent.append((exp, frame))
                return
            if exp.order.fate == "poisoned" and frame.data[:len(exp.order.data)] != exp.order.data:
                # A poisoned order may be dropped before it starts
                self.expected.popleft()
                self.dropped_poisoned += 1
                continue
            self.expected.popleft()
            self.errors.append("order oid %s: %s" % (exp.order.oid, "; ".join(problems)))
            return
        self.errors.append("unexpected frame at cycle %d: %s" % (frame.start_cycle,
                                                                  frame.data[:48].hex()))

    def finish(self):
        while self.host_expected:
            data = self.host_expected.popleft()
            self.errors.append("host frame of %d bytes never sent" % len(data))
        while self.expected:
            exp = self.expected.popleft()
            if exp.order.fate == "poisoned":
                self.dropped_poisoned += 1
            else:
                self.errors.append("order oid %s (%s) never sent" % (exp.order.oid,
                                                                     exp.order.fate))


class Env:
    def __init__(self, dut, watchdog_cycles=200000, seed=1):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.watchdog_cycles = watchdog_cycles
        self.model = AmbModel()
        self.scoreboard = OrderScoreboard(self.log)
        self.scoreboard.on_host = lambda frame: self.model.host_tx_done()
        self.staging = [None] * 16
        self.staging_index = None
        self.key_slots = {}
        self.seeds = (0, 0)
        self.feeds = {}
        self.active_bank = 0
        self.frames_sent = []
        self.adjust = collections.Counter()

    # Clock, reset and watchdog
    async def start(self):
        dut = self.dut
        dut.kill.value = 0
        self.apb = ApbMaster(dut)
        self.driver = XgmiiDriver(dut.clk, dut.xgmii_rxd, dut.xgmii_rxc)
        self.monitor = XgmiiMonitor(dut.clk, dut.xgmii_txd, dut.xgmii_txc)
        self.monitor.enabled = False
        self.monitor.callbacks.append(self.scoreboard.on_frame)
        cocotb.start_soon(self._watchdog())

        # Power on with rst_n high and the clock running, then give rst_n a falling edge
        # so the reset synchronizer and the assertion arming both see it
        dut.rst_n.value = 1
        xgmii.clock_origin_ps = get_sim_time("ps")
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        self.eth_sink = XgmiiSink(dut.xgmii_txd, dut.xgmii_txc, dut.clk, dut.rst_n,
                                  reset_active_level=False)

    async def _watchdog(self):
        await Timer(self.watchdog_cycles * CLK_PERIOD_PS, unit="ps")
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def reset(self, hold=4, wait_init=True):
        self.dut.rst_n.value = 0
        self.monitor.enabled = False
        await self.cycles(hold)
        await ReadOnly()
        assert int(self.dut.xgmii_txd.value) == 0x07070707, "txd not idle in reset"
        assert int(self.dut.xgmii_txc.value) == 0xF, "txc not idle in reset"
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.release_cycle = cycle_now()
        self.model.reset(init_done=False)
        self.scoreboard.expected.clear()
        self.scoreboard.host_expected.clear()
        self.staging = [None] * 16
        self.staging_index = None
        self.key_slots = {}
        await self.cycles(2)
        self.monitor.enabled = True
        if wait_init:
            await self.wait_init()

    async def wait_init(self, limit=6000):
        for _ in range(limit):
            value, err = await self.apb.read(REG_STATUS)
            assert not err
            if value & STATUS_INIT_DONE:
                self.model.finish_init()
                return
            await self.cycles(16)
        raise AssertionError("INIT_DONE never rose")

    # Registers, mirrored in the model
    async def reg_write(self, addr, value, model=True, expect_err=None, setup_now=False):
        err = await self.apb.write(addr, value, setup_now)
        want = None
        if model:
            want = int(self.model.reg_write(addr, value))
        if expect_err is not None:
            want = int(expect_err)
        if want is not None:
            assert err == want, "write 0x%03x = 0x%x: pslverr %d, expected %d" % (
                addr, value, err, want)
        return err

    async def reg_read(self, addr, model=True, mask=MASK32, setup_now=False):
        value, err = await self.apb.read(addr, setup_now)
        if model:
            want, want_err = self.model.reg_read(addr)
            assert err == int(want_err), "read 0x%03x: pslverr %d, expected %d" % (
                addr, err, want_err)
            if addr == REG_STATUS:
                mask &= ~STATUS_TIMED
            if want is not None and addr not in TIMED_REGS:
                assert (value & mask) == (want & mask), (
                    "read 0x%03x: 0x%08x, model 0x%08x" % (addr, value, want))
        return value

    async def read64(self, lo_addr):
        lo = await self.reg_read(lo_addr)
        hi = await self.reg_read(lo_addr + 4)
        return (hi << 32) | lo

    # Table access through the TBL registers
    async def _stage(self, entry, words):
        for w in range(words):
            word = (entry >> (32 * w)) & MASK32
            if self.staging[w] != word:
                await self.reg_write(REG_TBL_DATA0 + 4 * w, word)
                self.staging[w] = word

    async def _index(self, index):
        if self.staging_index != index:
            await self.reg_write(REG_TBL_INDEX, index)
            self.staging_index = index

    async def wait_table(self, limit=20000):
        for _ in range(limit):
            status, err = await self.apb.read(REG_TBL_STATUS)
            assert not err
            if not status & 1:
                want, _ = self.model.reg_read(REG_TBL_STATUS)
                err_code = (status >> 1) & 3
                if want is not None:
                    assert err_code == (want >> 1) & 3, "TBL_STATUS.ERR %d, model %d" % (
                        err_code, (want >> 1) & 3)
                return err_code
        raise AssertionError("table command stayed busy")

    async def table_write(self, table, index, entry, bank=0, expect_err=0):
        await self._stage(entry, T.ENTRY_WORDS[table])
        await self._index(index)
        await self.reg_write(REG_TBL_CMD, table | TBL_CMD_WRITE | (bank << 9))
        err = await self.wait_table()
        if expect_err is not None:
            assert err == expect_err, "table %d[%d] bank %d write: ERR %d" % (
                table, index, bank, err)
        return err

    async def table_read(self, table, index, bank=0):
        await self._index(index)
        await self.reg_write(REG_TBL_CMD, table | (bank << 9))
        err = await self.wait_table()
        entry = 0
        for w in range(T.ENTRY_WORDS[table]):
            word = await self.reg_read(REG_TBL_DATA0 + 4 * w)
            self.staging[w] = word
            entry |= word << (32 * w)
        return err, entry

    async def raw_table_cmd(self, cmd):
        """Issue a command the model is not told about and return its ERR."""
        assert not await self.apb.write(REG_TBL_CMD, cmd)
        for _ in range(20000):
            status, _ = await self.apb.read(REG_TBL_STATUS)
            if not status & 1:
                return (status >> 1) & 3
        raise AssertionError("table command stayed busy")

    async def raw_table_read(self, table, index):
        """Read an entry without telling the model, for races the model resolves later."""
        if self.staging_index != index:
            assert not await self.apb.write(REG_TBL_INDEX, index)
            self.model.reg_write(REG_TBL_INDEX, index)
            self.staging_index = index
        assert not await self.apb.write(REG_TBL_CMD, table)
        for _ in range(20000):
            status, _ = await self.apb.read(REG_TBL_STATUS)
            if not status & 1:
                break
        assert not status & 7, "table read of %d[%d]: status 0x%x" % (table, index, status)
        entry = 0
        for w in range(T.ENTRY_WORDS[table]):
            word, _ = await self.apb.read(REG_TBL_DATA0 + 4 * w)
            entry |= word << (32 * w)
        self.staging = [None] * 16
        return entry

    async def check_state(self, indices):
        for index in sorted(set(indices)):
            err, entry = await self.table_read(T.STATE, index)
            assert err == 0
            got = T.state_fields(entry)
            want = self.model.state(index)
            diff = {k: (got[k], want[k]) for k in got if k in want and got[k] != want[k]}
            assert not diff, "instrument %d state differs (block, model): %s" % (index, diff)

    async def check_counters(self, names=COUNTERS):
        bad = []
        for name in names:
            index = COUNTERS.index(name)
            value, err = await self.apb.read(REG_CNT_BASE + 4 * index)
            assert not err
            want = (self.model.counter(name) + self.adjust[name]) & MASK32
            if value != want:
                bad.append("%s %d, model %d" % (name, value, want))
        assert not bad, "counters differ: " + ", ".join(bad)

    # Setup of the main layout
    async def set_seeds(self, seed0, seed1):
        await self.reg_write(REG_HASH_SEED0, seed0)
        await self.reg_write(REG_HASH_SEED1, seed1)
        self.seeds = (seed0, seed1)

    async def add_feed(self, feed, codes=None, descriptors=None):
        if codes is None:
            codes = F.MAIN_TYPES
            descriptors = F.main_descriptors()
        await self.table_write(T.FEED, feed.index, feed.entry((1 << len(codes)) - 1))
        await self.table_write(T.TYPES, feed.index, T.types_entry(codes))
        for d, desc in enumerate(descriptors):
            await self.table_write(T.DESC, feed.index * 32 + d, desc)
        self.feeds[feed.index] = feed

    async def add_key(self, value, space, index):
        key72 = (space << 64) | value
        for table in (0, 1):
            bucket = T.hash_bucket(table, self.seeds[table], key72)
            assert bucket == self.model.hash_bucket(table, key72), "hash differs from model"
            for way in range(4):
                slot = (table, bucket * 4 + way)
                if slot not in self.key_slots:
                    self.key_slots[slot] = key72
                    await self.table_write(T.KEY0 + table, bucket * 4 + way,
                                           T.key_entry(value, space, index))
                    return
        raise AssertionError("no free slot for key 0x%x" % key72)

    # Host frames
    async def host_load(self, data):
        for w, word in enumerate(T.word_entries(data)):
            await self.table_write(T.HOST_TX, w, word)

    async def host_send(self, length, expect_err=None):
        """Write HOST_TX_CTRL with SEND; an accepted frame is expected on the pins."""
        err, access = await self.apb.write_timed(REG_HOST_TX_CTRL, HOST_TX_SEND | length)
        want = int(self.model.reg_write(REG_HOST_TX_CTRL, HOST_TX_SEND | length))
        assert err == want, "SEND with LEN %d: pslverr %d, model %d" % (length, err, want)
        if expect_err is not None:
            assert err == int(expect_err), "SEND with LEN %d: pslverr %d" % (length, err)
        if not err:
            self.scoreboard.expect_host(self.model.host_frames[-1])
        return err, access

    async def read_status(self):
        return await self.reg_read(REG_STATUS)

    async def wait_swap_done(self, limit=5000):
        for _ in range(limit):
            status = await self.reg_read(REG_STATUS)
            if not status & STATUS_SWAP_PENDING:
                return status
            await self.cycles(8)
        raise AssertionError("SWAP_PENDING never cleared")

    async def swap(self):
        await self.reg_write(REG_BANK_SWAP, 1)
        status = await self.wait_swap_done()
        self.active_bank = (status >> 1) & 1
        return self.active_bank

    async def write_banked(self, writes):
        """writes: list of (table, index, entry); written to both banks around one swap."""
        status = await self.reg_read(REG_STATUS)
        self.active_bank = (status >> 1) & 1
        for table, index, entry in writes:
            await self.table_write(table, index, entry, bank=1 - self.active_bank)
        await self.swap()
        for table, index, entry in writes:
            await self.table_write(table, index, entry, bank=1 - self.active_bank)

    @staticmethod
    def template_writes(tmpl, data, meta):
        writes = [(T.TMPL, tmpl * 32 + w, word) for w, word in enumerate(T.word_entries(data))]
        writes.append((T.TMPL_META, tmpl, meta))
        return writes

    @staticmethod
    def main_templates():
        writes = []
        for tmpl, side, short in ((TMPL_BUY, 0x42, False), (TMPL_SELL, 0x53, False),
                                  (TMPL_SHORT_BUY, 0x62, True), (TMPL_SHORT_SELL, 0x73, True)):
            data, meta = F.order_template(tmpl, side, short)
            writes += Env.template_writes(tmpl, data, meta)
        return writes

    async def setup_main(self, feeds, instruments, rules, seeds=None, extra_banked=()):
        """instruments: list of (value, space, index); rules: {index: rule entry}."""
        if seeds is None:
            seeds = (self.rng.getrandbits(32), self.rng.getrandbits(32))
        await self.set_seeds(*seeds)
        for feed in feeds:
            await self.add_feed(feed)
        for value, space, index in instruments:
            await self.add_key(value, space, index)
        writes = self.main_templates() + list(extra_banked)
        writes += [(T.RULE, index, rule) for index, rule in rules.items()]
        await self.write_banked(writes)

    # Traffic
    def send(self, frame, model=True, capped=False, gap_words=1, abort_at=None,
             abort_char=None, start_at=None, **model_kwargs):
        """Queue one frame (FCS included) and register its orders with the scoreboard."""
        kwargs = {"start_at": start_at}
        if abort_char is not None:
            kwargs["abort_char"] = abort_char
        rx = RxFrame(frame, gap_words=gap_words, abort_at=abort_at, **kwargs)
        outcome = None
        if model:
            seen = frame if abort_at is None else frame[:abort_at]
            outcome = self.model.rx_frame(bytes(seen), aborted=abort_at is not None,
                                          **model_kwargs)
            for order in outcome.orders:
                self.scoreboard.expect(order, order.fire.policy, capped=capped)
        rx.outcome = outcome
        self.driver.send(rx)
        self.frames_sent.append(rx)
        return rx

    async def wait_verdict(self, rx, margin=32):
        await rx.done.wait()
        while cycle_now() < rx.term_cycle + margin:
            await RisingEdge(self.dut.clk)

    async def wait_tx_idle(self, quiet=48, limit=20000):
        """Wait until the receive pins are idle and no order started for quiet cycles."""
        await self.driver.wait_idle()
        last = cycle_now()
        count = len(self.monitor.frames)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.monitor.current is not None or len(self.monitor.frames) != count:
                count = len(self.monitor.frames)
                last = cycle_now()
            elif cycle_now() - last >= quiet:
                return
        raise AssertionError("transmit never went idle")

    def touched(self, outcome):
        return [m.instr for m in outcome.messages if m.instr is not None]

    async def finish(self, counters=True):
        await self.wait_tx_idle()
        self.scoreboard.finish()
        errors = list(self.monitor.errors) + list(self.scoreboard.errors)
        # The cocotbext-eth sink decodes the same pins as a second opinion. It puts a
        # preamble byte in place of /S/, so its frames are one byte longer than ours.
        sink_frames = []
        while not self.eth_sink.empty():
            sink_frames.append(bytes(self.eth_sink.recv_nowait().data)[1:])
        mine = [bytes(f.raw) for f in self.monitor.frames]
        if sink_frames != mine[len(mine) - len(sink_frames):]:
            errors.append("cocotbext-eth sink frames differ (%d frames, monitor %d)" % (
                len(sink_frames), len(mine)))
        assert not errors, "\n".join(errors[:20])
        if counters:
            await self.check_counters()

    def snapshot(self):
        return copy.deepcopy(self.model)


async def start_env(dut, seed=1, watchdog_cycles=200000):
    env = Env(dut, watchdog_cycles=watchdog_cycles, seed=seed)
    await env.start()
    await env.reset()
    return env
