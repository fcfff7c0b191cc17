"""Cocotb tests of amb_oe_deliver, with the bench standing for the receive unit and its RAMs."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CONNS = 16
WATCHDOG_CYCLES = 400000


class DeliverTb:
    def __init__(self, dut, regions=None):
        self.dut = dut
        self.regions = regions or [(c * 512, 9, c * 32, 5) for c in range(CONNS)]
        self.rows = {}
        self.descs = {}
        self.row_tail = [0] * CONNS
        self.seg_tail = [0] * CONNS
        self.sent = collections.defaultdict(list)
        self.bursts = []
        self.beats = []
        self.ready_chance = 1.0
        self.cycle = 0
        self.phase = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self.watchdog())
        dut.rcv_seg_tail.value = 0
        dut.rcv_rxb_rdata.value = 0
        dut.rcv_rseg_rdata.value = 0
        dut.rcv_phase.value = 0
        dut.rcv_seg_busy.value = 0
        dut.rcv_ev_conn.value = 0
        dut.cons_ready.value = 0
        log2 = base = 0
        seg_log2 = 0
        for index, (_, rxb_log2, rseg_base, rseg_log2) in enumerate(self.regions):
            log2 |= rxb_log2 << (4 * index)
            base |= rseg_base << (9 * index)
            seg_log2 |= rseg_log2 << (4 * index)
        dut.or_rxb_log2.value = log2
        dut.or_rseg_base.value = base
        dut.or_rseg_log2.value = seg_log2
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.receive_side())
        cocotb.start_soon(self.consumer())

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog expired")

    async def receive_side(self):
        """Phase flop and the two RAMs' read ports, sampled in the read cycle."""
        dut = self.dut
        row_data = desc_data = None
        while True:
            await RisingEdge(dut.clk)
            self.phase ^= 1
            dut.rcv_phase.value = self.phase
            if row_data is not None:
                dut.rcv_rxb_rdata.value = row_data
            if desc_data is not None:
                dut.rcv_rseg_rdata.value = desc_data
            row_data = desc_data = None
            await ReadOnly()
            self.cycle += 1
            if int(dut.dlv_rxb_rd_en.value):
                assert self.phase == 1, "row read outside a read cycle"
                row_data = self.rows.get(int(dut.dlv_rxb_rd_row.value), random.getrandbits(64))
            if int(dut.dlv_rseg_rd_en.value):
                assert self.phase == 1, "descriptor read outside a read cycle"
                desc_data = self.descs.get(int(dut.dlv_rseg_rd_idx.value), random.getrandbits(25))

    async def consumer(self):
        dut = self.dut
        burst = None
        while True:
            await RisingEdge(dut.clk)
            dut.cons_ready.value = int(random.random() < self.ready_chance)
            await ReadOnly()
            if int(dut.cons_valid.value) and int(dut.cons_ready.value):
                conn = int(dut.cons_conn.value)
                size = int(dut.cons_bytes.value)
                data = int(dut.cons_data.value).to_bytes(4, "little")[:size]
                eos = int(dut.cons_eos.value)
                self.beats.append(self.cycle)
                if burst is None:
                    burst = dict(conn=conn, data=bytearray(), eos=eos)
                assert burst["conn"] == conn, "bursts interleaved"
                burst["data"].extend(data)
                if int(dut.cons_last.value):
                    self.bursts.append(burst)
                    burst = None

    def commit(self, conn, data, fin=False):
        """Write a segment's rows and descriptor as the receive unit does."""
        rxb_base, rxb_log2, rseg_base, rseg_log2 = self.regions[conn]
        row_mask, seg_mask = (1 << rxb_log2) - 1, (1 << rseg_log2) - 1
        first = (rxb_base & ~row_mask) | (self.row_tail[conn] & row_mask)
        padded = data + bytes(random.getrandbits(8) for _ in range(-len(data) % 8))
        for offset in range(0, len(padded), 8):
            row = (rxb_base & ~row_mask) | ((self.row_tail[conn] + offset // 8) & row_mask)
            self.rows[row] = int.from_bytes(padded[offset:offset + 8], "little")
        index = (rseg_base & ~seg_mask) | (self.seg_tail[conn] & seg_mask)
        self.descs[index] = (int(fin) << 24) | (len(data) << 13) | first
        self.row_tail[conn] += (len(data) + 7) // 8
        self.seg_tail[conn] += 1
        self.sent[conn].append((bytes(data), fin))

    async def publish(self):
        await RisingEdge(self.dut.clk)
        value = 0
        for conn in range(CONNS):
            value |= (self.seg_tail[conn] % 1024) << (10 * conn)
        self.dut.rcv_seg_tail.value = value

    def used(self, conn):
        heads = int(self.dut.dlv_seg_head.value)
        rows = int(self.dut.dlv_row_head.value)
        return ((self.seg_tail[conn] - (heads >> (10 * conn))) % 1024,
                (self.row_tail[conn] - (rows >> (14 * conn))) % 16384)

    async def drain(self, limit=50000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.dlv_conn_idle.value) == (1 << CONNS) - 1 and \
                    all(self.used(conn) == (0, 0) for conn in range(CONNS)):
                return
        raise AssertionError("delivery did not drain")

    def check(self):
        """Per connection, data bursts and end-of-stream beats in commit order."""
        got = collections.defaultdict(list)
        for burst in self.bursts:
            got[burst["conn"]].append(burst)
        for conn in range(CONNS):
            want = []
            for data, fin in self.sent[conn]:
                if data:
                    want.append((data, 0))
                if fin:
                    want.append((b"", 1))
            seen = [(bytes(burst["data"]), burst["eos"]) for burst in got[conn]]
            assert seen == want, f"conn {conn}: {len(seen)} bursts, expected {len(want)}"


def random_bytes(length):
    return bytes(random.getrandbits(8) for _ in range(length))


@cocotb.test()
async def segments_in_order(dut):
    """Committed segments of every size come out whole, in order, one burst each."""
    random.seed(31)
    tb = DeliverTb(dut)
    await tb.start()
    tb.ready_chance = 0.6
    for length in list(range(1, 20)) + [63, 64, 65, 700, 1460]:
        for conn in (0, 7, 15):
            tb.commit(conn, random_bytes(length))
        await tb.publish()
    await tb.drain()
    tb.check()


@cocotb.test()
async def end_of_stream(dut):
    """A FIN is a one-beat burst after its data, or alone."""
    random.seed(32)
    tb = DeliverTb(dut)
    await tb.start()
    tb.ready_chance = 0.5
    tb.commit(1, random_bytes(10), fin=True)
    tb.commit(2, b"", fin=True)
    tb.commit(3, random_bytes(8))
    tb.commit(3, random_bytes(16), fin=True)
    await tb.publish()
    await tb.drain()
    tb.check()
    eos = [burst for burst in tb.bursts if burst["eos"]]
    assert len(eos) == 3 and all(not burst["data"] for burst in eos)


@cocotb.test()
async def round_robin(dut):
    """Connections with data waiting take turns a segment at a time."""
    random.seed(33)
    tb = DeliverTb(dut)
    await tb.start()
    for _ in range(4):
        for conn in range(CONNS):
            tb.commit(conn, random_bytes(12))
    await tb.publish()
    await tb.drain()
    tb.check()
    order = [burst["conn"] for burst in tb.bursts]
    assert order[:CONNS] == list(range(CONNS)), order
    assert order[CONNS:2 * CONNS] == list(range(CONNS)), order


@cocotb.test()
async def line_rate(dut):
    """A consumer that is always ready gets 4 bytes a cycle inside a segment and keeps up
    with minimum-size segments."""
    random.seed(34)
    tb = DeliverTb(dut)
    await tb.start()
    tb.commit(4, random_bytes(1460))
    await tb.publish()
    await tb.drain()
    assert tb.beats[-1] - tb.beats[0] == 364, f"{tb.beats[-1] - tb.beats[0]} cycles for 365 beats"
    tb.beats.clear()
    for number in range(64):
        tb.commit(number % 4, random_bytes(6))
    await tb.publish()
    await tb.drain()
    tb.check()
    span = tb.beats[-1] - tb.beats[0]
    assert span <= 64 * 5, f"64 short segments took {span} cycles"
    tb.beats.clear()
    for number in range(32):
        tb.commit(number % 3, random_bytes(64))
    await tb.publish()
    await tb.drain()
    tb.check()
    span = tb.beats[-1] - tb.beats[0]
    assert span <= 32 * 16 + 8, f"32 segments of 64 bytes took {span} cycles"


@cocotb.test()
async def regions_wrap(dut):
    """Odd regions, wrapping rings and random commits under a random consumer."""
    random.seed(35)
    regions = [(c * 512, 9, c * 32, 5) for c in range(CONNS)]
    regions[0] = (0, 12, 0, 8)
    regions[1] = (4096, 3, 256, 1)
    tb = DeliverTb(dut, regions)
    await tb.start()
    tb.ready_chance = 0.8
    for _ in range(400):
        conn = random.choice([0, 1])
        rows_free = (1 << regions[conn][1]) - tb.used(conn)[1]
        segs_free = (1 << regions[conn][3]) - tb.used(conn)[0]
        length = random.randint(1, min(1460, 8 * rows_free)) if rows_free else 0
        if length and segs_free:
            tb.commit(conn, random_bytes(length))
            await tb.publish()
        for _ in range(random.randint(1, 40)):
            await RisingEdge(dut.clk)
    await tb.drain()
    tb.check()
    assert len(tb.bursts) > 150


@cocotb.test()
async def busy_receive(dut):
    """A connection with a segment in the receive unit is not idle, and is again after it."""
    random.seed(36)
    tb = DeliverTb(dut)
    await tb.start()
    await tb.drain()
    for conn in (0, 6, 15):
        await FallingEdge(dut.clk)
        dut.rcv_seg_busy.value = 1
        dut.rcv_ev_conn.value = conn
        for _ in range(2):
            await RisingEdge(dut.clk)
        for _ in range(20):
            await ReadOnly()
            idle = int(dut.dlv_conn_idle.value)
            assert idle == ((1 << CONNS) - 1) & ~(1 << conn), f"idle {idle:#06x} busy on {conn}"
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rcv_seg_busy.value = 0
        tb.commit(conn, random_bytes(20))
        await tb.publish()
        await tb.drain()
    tb.check()
