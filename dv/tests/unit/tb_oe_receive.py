"""Cocotb tests of amb_oe_receive, the bench standing for its neighbouring units."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CONNS = 16
MOD = 1 << 32
CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 = 0, 1, 2, 3, 4
CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK = 5, 6, 7, 8
FIN, SYN, RST, PSH, ACK = 0x01, 0x02, 0x04, 0x08, 0x10
DATA_NONE, DATA_IN_ORDER, DATA_AFTER, DATA_OLD = 0, 1, 2, 3
WATCHDOG_CYCLES = 1000000


class ConnModel:
    """What the connection unit and the host would hold for one connection."""

    def __init__(self, index, rxb_base, rxb_log2, rseg_base, rseg_log2):
        self.index = index
        self.state = ESTABLISHED
        self.rcv_nxt = random.getrandbits(32)
        self.snd_max = random.getrandbits(32)
        self.send_limit = 1460
        self.rxb_base, self.rxb_log2 = rxb_base, rxb_log2
        self.rseg_base, self.rseg_log2 = rseg_base, rseg_log2
        self.row_tail = 0
        self.row_head = 0
        self.seg_tail = 0
        self.seg_head = 0
        self.committed = collections.deque()

    def window(self):
        if self.seg_tail - self.seg_head >= (1 << self.rseg_log2):
            return 0
        free = (1 << self.rxb_log2) - (self.row_tail - self.row_head)
        return min(0xFFFF, 8 * free)

    def row_address(self, counter):
        mask = (1 << self.rxb_log2) - 1
        return (self.rxb_base & ~mask) | (counter & mask)

    def seg_index(self, counter):
        mask = (1 << self.rseg_log2) - 1
        return (self.rseg_base & ~mask) | (counter & mask)


def expect_event(model, seq, ack, flags, payload):
    """The segment event of the interface specification's Receive data and Segments."""
    synced = model.state not in (CLOSED, SYN_SENT)
    takes = model.state in (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2)
    length = len(payload)
    wnd = model.window()
    ack_after = (ack - model.snd_max) % MOD
    drop = bool(flags & RST) or (synced and bool(flags & SYN)) or \
        (synced and bool(flags & ACK) and 0 < ack_after < (1 << 31))
    event = dict(data=DATA_NONE, taken=0, fin=0, drop=int(drop), bytes=b"")
    if drop or not synced:
        return event
    ahead = (seq - model.rcv_nxt) % MOD
    after = 0 < ahead < (1 << 31)
    front = (model.rcv_nxt - seq) % MOD
    in_reach = not after and front <= length
    if length:
        if after:
            event["data"] = DATA_AFTER
        elif in_reach and front < length:
            event["data"] = DATA_IN_ORDER
        else:
            event["data"] = DATA_OLD
    if event["data"] == DATA_IN_ORDER and takes:
        taken = min(length - front, wnd)
        event["taken"] = taken
        event["bytes"] = payload[front:front + taken]
    descriptor_free = model.seg_tail - model.seg_head < (1 << model.rseg_log2)
    event["fin"] = int(bool(flags & FIN) and takes and in_reach and length - front <= wnd and
                       descriptor_free)
    return event


class ReceiveTb:
    def __init__(self, dut, regions=None):
        self.dut = dut
        self.cycle = 0
        self.models = []
        for index in range(CONNS):
            rxb = regions[index] if regions else (index * 512, 9, index * 32, 5)
            self.models.append(ConnModel(index, *rxb))
        self.events = []
        self.expected = []
        self.wnd_opens = []
        self.acked_windows = []
        self.delivered = collections.defaultdict(list)
        self.free_allowed = True
        self.deliver_on = True
        self.phase = 0
        self.seg_tail_seen = [0] * CONNS
        self.max_commit_gap = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self.watchdog())
        for name in ("prs_hdr_valid", "prs_pay_valid", "prs_end_valid", "prs_end_pass",
                     "prs_mss_valid", "dlv_rxb_rd_en", "dlv_rseg_rd_en"):
            getattr(dut, name).value = 0
        for name in ("prs_conn", "prs_seq", "prs_ack", "prs_flags", "prs_wnd", "prs_mss",
                     "prs_len", "prs_pay_data", "dlv_rxb_rd_row", "dlv_rseg_rd_idx"):
            getattr(dut, name).value = 0
        self.drive_conns()
        self.drive_heads()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.deliver())
        for _ in range(8):
            await RisingEdge(dut.clk)
        assert int(dut.rcv_init_done.value) == 1, "rcv_init_done low after reset"

    def drive_conns(self):
        fields = dict(con_state=(4, "state"), con_rcv_nxt=(32, "rcv_nxt"),
                      con_snd_max=(32, "snd_max"), con_send_limit=(11, "send_limit"),
                      or_rxb_base=(13, "rxb_base"), or_rxb_log2=(4, "rxb_log2"),
                      or_rseg_base=(9, "rseg_base"), or_rseg_log2=(4, "rseg_log2"))
        for port, (width, name) in fields.items():
            value = 0
            for model in self.models:
                value |= (getattr(model, name) & ((1 << width) - 1)) << (width * model.index)
            getattr(self.dut, port).value = value

    def drive_heads(self):
        rows = segs = 0
        for model in self.models:
            rows |= (model.row_head % (1 << 14)) << (14 * model.index)
            segs |= (model.seg_head % (1 << 10)) << (10 * model.index)
        self.dut.dlv_row_head.value = rows
        self.dut.dlv_seg_head.value = segs

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog expired")

    async def monitor(self):
        """Record events, owed window updates, and the window of each event's connection in
        the cycle after the event, the first in which its acknowledgement can be formed."""
        dut = self.dut
        acked_conn = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            self.phase = int(dut.rcv_phase.value)
            if acked_conn is not None:
                self.acked_windows.append((acked_conn, self.window_of(acked_conn)))
                acked_conn = None
            if int(dut.rcv_ev_valid.value):
                acked_conn = int(dut.rcv_ev_conn.value)
                self.events.append(dict(
                    conn=int(dut.rcv_ev_conn.value), seq=int(dut.rcv_ev_seq.value),
                    ack=int(dut.rcv_ev_ack.value), flags=int(dut.rcv_ev_flags.value),
                    wnd=int(dut.rcv_ev_wnd.value), mss_valid=int(dut.rcv_ev_mss_valid.value),
                    mss=int(dut.rcv_ev_mss.value), len=int(dut.rcv_ev_len.value),
                    taken=int(dut.rcv_ev_taken.value), data=int(dut.rcv_ev_data.value),
                    fin=int(dut.rcv_ev_fin.value), drop=int(dut.rcv_ev_drop.value),
                    segments=int(dut.rcv_ev_segments.value),
                    out_of_order=int(dut.rcv_ev_out_of_order.value),
                    duplicate=int(dut.rcv_ev_duplicate.value)))
            if int(dut.rcv_wnd_open.value):
                self.wnd_opens.append(int(dut.rcv_wnd_open_conn.value))
            tails = int(dut.rcv_seg_tail.value)
            for index in range(CONNS):
                self.seg_tail_seen[index] = (tails >> (10 * index)) & 0x3FF

    def window_of(self, index):
        return (int(self.dut.rcv_wnd.value) >> (16 * index)) & 0xFFFF

    async def deliver(self):
        """Read committed segments in read-phase cycles and free them when allowed."""
        dut = self.dut
        read_ptr = [0] * CONNS
        turn = 0
        while True:
            await RisingEdge(dut.clk)
            if not self.deliver_on:
                continue
            await ReadOnly()
            ready = [i for i in range(CONNS)
                     if (self.seg_tail_seen[i] - read_ptr[i]) % 1024 != 0]
            if not ready:
                continue
            index = min(ready, key=lambda i: (i - turn) % CONNS)
            turn = index + 1
            model = self.models[index]
            desc = await self.read_ram("rseg", model.seg_index(read_ptr[index]))
            row, count, fin = desc & 0x1FFF, (desc >> 13) & 0x7FF, desc >> 24
            want = model.committed[(read_ptr[index] - model.seg_head)]
            assert (row, count, fin) == (want["row"], len(want["bytes"]), want["fin"]), \
                f"conn {index} descriptor {(row, count, fin)} != {want}"
            data = bytearray()
            counter = want["row_ctr"]
            for _ in range((count + 7) // 8):
                value = await self.read_ram("rxb", model.row_address(counter))
                data.extend(value.to_bytes(8, "little"))
                counter += 1
            assert bytes(data[:count]) == want["bytes"], \
                f"conn {index} data {bytes(data[:count]).hex()} != {want['bytes'].hex()}"
            self.delivered[index].append((bytes(data[:count]), fin))
            read_ptr[index] += 1
            await RisingEdge(dut.clk)
            while not self.free_allowed:
                await RisingEdge(dut.clk)
            done = model.committed.popleft()
            model.seg_head += 1
            model.row_head += (len(done["bytes"]) + 7) // 8
            read_ptr[index] = model.seg_head
            self.drive_heads()

    async def read_ram(self, ram, address):
        """One read in the next read cycle, data from the cycle after it."""
        dut = self.dut
        enable = getattr(dut, "dlv_rxb_rd_en" if ram == "rxb" else "dlv_rseg_rd_en")
        port = getattr(dut, "dlv_rxb_rd_row" if ram == "rxb" else "dlv_rseg_rd_idx")
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.rcv_phase.value) == 0:
                break
        await RisingEdge(dut.clk)
        enable.value = 1
        port.value = address
        await RisingEdge(dut.clk)
        enable.value = 0
        await ReadOnly()
        data = dut.rcv_rxb_rdata if ram == "rxb" else dut.rcv_rseg_rdata
        return int(data.value)

    async def segment(self, index, seq=None, payload=b"", flags=ACK | PSH, ack=None,
                      passed=True, wnd=8192, mss=None, end_gap=2, quiet=14, close_at=None):
        """Send one matched segment through the parser port and book its expected event.

        Headers come at least 14 cycles after the last end and ends at least 4 cycles after
        their header, the parser's pace for back-to-back minimum frames."""
        dut = self.dut
        model = self.models[index]
        seq = model.rcv_nxt if seq is None else seq % MOD
        ack = model.snd_max if ack is None else ack % MOD
        self.free_allowed = False
        for _ in range(max(quiet, 14)):
            await RisingEdge(dut.clk)
        event = expect_event(model, seq, ack, flags, payload)
        await RisingEdge(dut.clk)
        dut.prs_hdr_valid.value = 1
        dut.prs_conn.value = index
        dut.prs_seq.value = seq
        dut.prs_ack.value = ack
        dut.prs_flags.value = flags
        dut.prs_wnd.value = wnd
        dut.prs_mss_valid.value = int(mss is not None)
        dut.prs_mss.value = mss or 0
        dut.prs_len.value = len(payload)
        cycles = 0
        for offset in range(0, len(payload), 4):
            await RisingEdge(dut.clk)
            cycles += 1
            if cycles == close_at:
                self.close(model, event)
            dut.prs_hdr_valid.value = 0
            self.free_allowed = True
            word = payload[offset:offset + 4]
            dut.prs_pay_valid.value = 1
            dut.prs_pay_data.value = int.from_bytes(
                word + bytes(random.getrandbits(8) for _ in range(4 - len(word))), "little")
        await RisingEdge(dut.clk)
        cycles += 1
        dut.prs_hdr_valid.value = 0
        dut.prs_pay_valid.value = 0
        self.free_allowed = True
        for _ in range(max(end_gap - 1, 4 - cycles)):
            if close_at is not None and model.state != CLOSED:
                self.close(model, event)
            await RisingEdge(dut.clk)
        if close_at is not None and model.state != CLOSED:
            self.close(model, event)
        dut.prs_end_valid.value = 1
        dut.prs_end_pass.value = int(passed)
        await RisingEdge(dut.clk)
        dut.prs_end_valid.value = 0
        dut.prs_end_pass.value = 0
        if passed:
            self.expected.append(dict(
                conn=index, seq=seq, ack=ack, flags=flags, wnd=wnd,
                mss_valid=int(mss is not None), mss=mss or 0, len=len(payload),
                taken=event["taken"], data=event["data"], fin=event["fin"], drop=event["drop"],
                segments=int(event["taken"] > 0),
                out_of_order=int(event["data"] == DATA_AFTER),
                duplicate=int(event["data"] == DATA_OLD)))
            self.apply(model, event)
        return event

    def close(self, model, event):
        """The connection is aborted while its segment arrives, so nothing is committed."""
        model.state = CLOSED
        event.update(taken=0, fin=0, bytes=b"")
        self.drive_conns()

    def apply(self, model, event):
        """The connection unit's part: move RCV.NXT and record the committed segment."""
        if event["taken"] or event["fin"]:
            model.committed.append(dict(
                row=model.row_address(model.row_tail), row_ctr=model.row_tail,
                bytes=event["bytes"], fin=event["fin"]))
            model.row_tail += (event["taken"] + 7) // 8
            model.seg_tail += 1
        model.rcv_nxt = (model.rcv_nxt + event["taken"] + event["fin"]) % MOD
        if event["fin"]:
            model.state = {ESTABLISHED: CLOSE_WAIT, FIN_WAIT_1: CLOSING,
                           FIN_WAIT_2: TIME_WAIT}[model.state]
        self.drive_conns()

    async def settle(self, cycles=20000):
        """Wait until every committed segment has been delivered and freed."""
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            if all(not model.committed for model in self.models):
                break
        for _ in range(10):
            await RisingEdge(self.dut.clk)

    def check(self):
        assert len(self.events) == len(self.expected), \
            f"{len(self.events)} events, expected {len(self.expected)}"
        for number, (got, want) in enumerate(zip(self.events, self.expected)):
            assert got == want, f"event {number}: {got} != {want}"
        for model in self.models:
            assert not model.committed, f"conn {model.index}: segments not delivered"
            assert self.window_of(model.index) == model.window(), \
                f"conn {model.index}: window {self.window_of(model.index)} != {model.window()}"


def random_bytes(length):
    return bytes(random.getrandbits(8) for _ in range(length))


@cocotb.test()
async def in_order(dut):
    """In-order segments of every length on several connections are delivered whole."""
    random.seed(21)
    tb = ReceiveTb(dut)
    await tb.start()
    for length in list(range(0, 20)) + [63, 64, 65, 511, 1460]:
        for index in (0, 5, 15):
            await tb.segment(index, payload=random_bytes(length))
    await tb.settle()
    tb.check()
    assert sum(event["segments"] for event in tb.events) == 3 * 24


@cocotb.test()
async def trim_and_order(dut):
    """Overlaps are trimmed at the front, later and older segments take nothing."""
    random.seed(22)
    tb = ReceiveTb(dut)
    await tb.start()
    model = tb.models[3]
    for _ in range(3):
        for front in range(1, 12):
            data = random_bytes(20)
            await tb.segment(3, seq=model.rcv_nxt - front, payload=data)
        await tb.segment(3, seq=model.rcv_nxt + 5, payload=random_bytes(10))
        await tb.segment(3, seq=model.rcv_nxt - 30, payload=random_bytes(10))
        await tb.segment(3, seq=model.rcv_nxt - 10, payload=random_bytes(10))
        await tb.segment(3, seq=model.rcv_nxt - (1 << 31) + 1, payload=random_bytes(10))
        await tb.segment(3, seq=model.rcv_nxt + (1 << 31) - 1, payload=random_bytes(10))
        await tb.segment(3, seq=model.rcv_nxt - 3, payload=random_bytes(3))
        await tb.segment(3, seq=model.rcv_nxt - 700, payload=random_bytes(1460))
    await tb.settle()
    tb.check()
    kinds = collections.Counter(event["data"] for event in tb.events)
    assert kinds[DATA_AFTER] == 6 and kinds[DATA_OLD] == 12


@cocotb.test()
async def fin_and_states(dut):
    """A FIN is taken only in order and untrimmed, and data only in the data states."""
    random.seed(23)
    tb = ReceiveTb(dut)
    await tb.start()
    for index, state in enumerate((ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2)):
        tb.models[index].state = state
        tb.drive_conns()
        await tb.segment(index, payload=random_bytes(9))
        await tb.segment(index, seq=tb.models[index].rcv_nxt + 1, payload=b"", flags=FIN | ACK)
        await tb.segment(index, payload=random_bytes(13), flags=FIN | ACK)
        await tb.segment(index, payload=random_bytes(4))
    for index, state in enumerate((CLOSE_WAIT, CLOSING, LAST_ACK, TIME_WAIT, SYN_SENT)):
        model = tb.models[4 + index]
        model.state = state
        tb.drive_conns()
        await tb.segment(4 + index, payload=random_bytes(8), flags=FIN | ACK)
        await tb.segment(4 + index, seq=model.rcv_nxt - 2, payload=random_bytes(8))
    model = tb.models[10]
    await tb.segment(10, payload=b"", flags=FIN | ACK)
    await tb.settle()
    tb.check()
    fins = [(index, fin) for index in range(CONNS) for _, fin in tb.delivered[index] if fin]
    assert [index for index, _ in fins] == [0, 1, 2, 10]


@cocotb.test()
async def closed_mid_segment(dut):
    """A segment whose connection is CLOSED after its header commits nothing."""
    random.seed(27)
    tb = ReceiveTb(dut)
    await tb.start()
    for index, (length, close_at, flags) in enumerate((
            (400, 1, ACK | PSH), (400, 50, ACK | PSH), (1460, 300, ACK | PSH),
            (9, 2, FIN | ACK), (0, 0, FIN | ACK), (64, 16, ACK | PSH))):
        await tb.segment(index, payload=random_bytes(length), flags=flags, close_at=close_at)
        tb.models[index].state = ESTABLISHED
        tb.drive_conns()
        await tb.segment(index, payload=random_bytes(33))
    await tb.settle()
    tb.check()
    closed = tb.events[0::2]
    assert all(event["taken"] == 0 and event["fin"] == 0 for event in closed), closed
    assert all(len(tb.delivered[index]) == 1 for index in range(6)), dict(tb.delivered)


@cocotb.test()
async def drops_and_failures(dut):
    """RST, SYN, ACK of unsent data and failed frames commit nothing."""
    random.seed(24)
    tb = ReceiveTb(dut)
    await tb.start()
    model = tb.models[6]
    await tb.segment(6, payload=random_bytes(30), flags=RST | ACK)
    await tb.segment(6, payload=random_bytes(30), flags=SYN | ACK)
    await tb.segment(6, payload=random_bytes(30), ack=model.snd_max + 1)
    await tb.segment(6, payload=random_bytes(30), ack=model.snd_max + (1 << 31) - 1)
    await tb.segment(6, payload=random_bytes(30), ack=model.snd_max - 5)
    await tb.segment(6, payload=random_bytes(30), ack=model.snd_max + 7, flags=PSH)
    for length in (1, 8, 9, 100):
        await tb.segment(6, payload=random_bytes(length), passed=False)
        await tb.segment(6, payload=random_bytes(length))
    tb.models[7].state = SYN_SENT
    tb.drive_conns()
    await tb.segment(7, payload=random_bytes(5), flags=SYN | ACK, mss=1200)
    await tb.settle()
    tb.check()
    assert [event["drop"] for event in tb.events[:6]] == [1, 1, 1, 1, 0, 0]
    assert tb.events[-1]["mss_valid"] == 1 and tb.events[-1]["mss"] == 1200


@cocotb.test()
async def window_limits(dut):
    """Rows and descriptors fill the window to zero, and freeing them owes an update."""
    random.seed(25)
    regions = [(index * 512, 9, index * 32, 5) for index in range(CONNS)]
    regions[2] = (1024, 4, 64, 5)
    regions[4] = (2048, 9, 128, 2)
    tb = ReceiveTb(dut, regions)
    await tb.start()
    tb.models[2].send_limit = 100
    tb.models[4].send_limit = 1460
    tb.drive_conns()
    tb.deliver_on = False
    await tb.segment(2, payload=random_bytes(50))
    await tb.segment(2, payload=random_bytes(50))
    assert tb.models[2].window() == 8 * (16 - 14)
    await tb.segment(2, payload=random_bytes(40), flags=FIN | ACK | PSH)
    for _ in range(4):
        await tb.segment(4, payload=random_bytes(3))
    await tb.segment(4, payload=random_bytes(3))
    await tb.segment(4, payload=b"", flags=FIN | ACK)
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert tb.window_of(2) == 0 and tb.window_of(4) == 0
    opens_before = len(tb.wnd_opens)
    tb.deliver_on = True
    await tb.settle()
    tb.check()
    opens = tb.wnd_opens[opens_before:]
    assert opens.count(2) == 1 and opens.count(4) == 1, opens
    await tb.segment(2, payload=random_bytes(40), flags=FIN | ACK)
    await tb.settle()
    tb.check()


@cocotb.test()
async def acknowledged_window(dut):
    """The window that goes with a segment's acknowledgement counts that segment, and is 0
    once the segment takes the last descriptor."""
    random.seed(28)
    tb = ReceiveTb(dut)
    await tb.start()
    model = tb.models[1]
    tb.deliver_on = False
    for number in range(1, 33):
        await tb.segment(1, payload=random_bytes(100))
        for _ in range(6):
            await RisingEdge(dut.clk)
        want = 0 if number == 32 else 8 * (512 - 13 * number)
        assert model.window() == want
        assert tb.acked_windows[-1] == (1, want), \
            f"segment {number}: window {tb.acked_windows[-1][1]} with its acknowledgement, " \
            f"expected {want}"
    event = await tb.segment(1, payload=random_bytes(100))
    assert event["taken"] == 0
    tb.deliver_on = True
    await tb.settle()
    tb.check()
    assert len(tb.delivered[1]) == 32


@cocotb.test()
async def small_region_update(dut):
    """A region whose bytes are under the send limit owes a window update once its window
    has opened to half the region."""
    random.seed(29)
    regions = [(index * 512, 9, index * 32, 5) for index in range(CONNS)]
    regions[2] = (1024, 7, 64, 5)
    tb = ReceiveTb(dut, regions)
    await tb.start()
    model = tb.models[2]
    tb.deliver_on = False
    while model.window() >= 128:
        await tb.segment(2, payload=random_bytes(128))
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert tb.window_of(2) == 0 and len(tb.delivered[2]) == 0
    opens_before = len(tb.wnd_opens)
    tb.deliver_on = True
    await tb.settle()
    tb.check()
    assert tb.window_of(2) == 1024
    opens = tb.wnd_opens[opens_before:]
    assert opens.count(2) == 1, opens


@cocotb.test()
async def regions_wrap(dut):
    """One connection owns both whole stores, and its rings wrap behind a slow reader."""
    random.seed(26)
    regions = [(index * 512, 9, index * 32, 5) for index in range(CONNS)]
    regions[0] = (0, 13, 0, 9)
    tb = ReceiveTb(dut, regions)
    for index in range(1, CONNS):
        tb.models[index].state = CLOSED
    await tb.start()
    for _ in range(700):
        length = random.randint(1, 64) if random.random() < 0.7 else random.randint(1, 1460)
        await tb.segment(0, payload=random_bytes(length), quiet=random.choice([14, 20]))
    await tb.settle(300000)
    tb.check()
    assert tb.models[0].row_tail > 8192 and tb.models[0].seg_tail > 512


@cocotb.test()
async def line_rate(dut):
    """Back-to-back segments at the parser's fastest pace are all committed and read."""
    random.seed(27)
    tb = ReceiveTb(dut)
    await tb.start()
    for number in range(200):
        index = random.randrange(CONNS)
        await tb.segment(index, payload=random_bytes(random.choice([0, 1, 6, 30, 90])),
                         end_gap=1, quiet=14)
    await tb.settle(4000)
    tb.check()
