"""Cocotb tests of the receive path from the XGMII pins to the consumer port."""

import collections
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from tb.xgmii import RxFrame, XgmiiDriver
from tb_oe_parser import default_conns, good_segment, ip_value, patch

CONNS = 16
MOD = 1 << 32
# Connection 9 shares connection 3's addresses and ports, so it never receives
ACTIVE = [0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 11]


def with_fcs(frame):
    return frame + (zlib.crc32(frame) & 0xFFFFFFFF).to_bytes(4, "little")


class RxPathTb:
    def __init__(self, dut):
        self.dut = dut
        self.conns = default_conns()
        self.rcv_nxt = [random.getrandbits(32) for _ in range(CONNS)]
        self.next_seq = list(self.rcv_nxt)
        self.expected = collections.defaultdict(bytearray)
        self.expected_eos = collections.Counter()
        self.got = collections.defaultdict(bytearray)
        self.got_eos = collections.Counter()
        self.events = 0
        self.beats = []
        self.cycle = 0
        self.ready_chance = 1.0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        self.driver = XgmiiDriver(dut.clk, dut.xgmii_rxd, dut.xgmii_rxc)
        dut.cons_ready.value = 0
        dut.init_done.value = 1
        fields = dict(con_state=4, con_snd_max=32, con_send_limit=11, or_peer_ip=32,
                      or_peer_port=16, or_local_port=16, or_rxb_base=13, or_rxb_log2=4,
                      or_rseg_base=9, or_rseg_log2=4)
        values = {name: 0 for name in fields}
        for conn in self.conns:
            c = conn.index
            entry = dict(con_state=conn.state, con_snd_max=0, con_send_limit=1460,
                         or_peer_ip=ip_value(conn.peer_ip), or_peer_port=conn.peer_port,
                         or_local_port=conn.local_port, or_rxb_base=512 * c, or_rxb_log2=9,
                         or_rseg_base=32 * c, or_rseg_log2=5)
            for name, width in fields.items():
                values[name] |= entry[name] << (width * c)
        for name, value in values.items():
            getattr(dut, name).value = value
        self.drive_nxt()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.connection_unit())
        cocotb.start_soon(self.consumer())
        for _ in range(10):
            await RisingEdge(dut.clk)

    def drive_nxt(self):
        value = 0
        for c in range(CONNS):
            value |= self.rcv_nxt[c] << (32 * c)
        self.dut.con_rcv_nxt.value = value

    async def connection_unit(self):
        """Apply each segment event to RCV.NXT in the next cycle, and ACKs to SND.MAX 0."""
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.clk)
            if pending is not None:
                conn, moved = pending
                self.rcv_nxt[conn] = (self.rcv_nxt[conn] + moved) % MOD
                self.drive_nxt()
                pending = None
            await ReadOnly()
            self.cycle += 1
            if int(dut.rcv_ev_valid.value):
                self.events += 1
                pending = (int(dut.rcv_ev_conn.value),
                           int(dut.rcv_ev_taken.value) + int(dut.rcv_ev_fin.value))

    async def consumer(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.cons_ready.value = int(random.random() < self.ready_chance)
            await ReadOnly()
            if int(dut.cons_valid.value) and int(dut.cons_ready.value):
                conn = int(dut.cons_conn.value)
                size = int(dut.cons_bytes.value)
                self.beats.append(self.cycle)
                if int(dut.cons_eos.value):
                    self.got_eos[conn] += 1
                self.got[conn].extend(int(dut.cons_data.value).to_bytes(4, "little")[:size])

    def segment(self, index, payload, fin=False, in_order=True, vlan=None, gap_words=2):
        """Queue one frame of a connection, in order unless asked, and book what it delivers."""
        conn = self.conns[index]
        seq = self.next_seq[index] if in_order else (self.next_seq[index] + 100) % MOD
        frame = good_segment(conn, payload=payload, seq=seq, ack=0,
                             flags="FA" if fin else "PA", vlan=vlan)
        if in_order:
            self.expected[index].extend(payload)
            self.next_seq[index] = (seq + len(payload) + int(fin)) % MOD
            self.expected_eos[index] += int(fin)
        return self.driver.send(RxFrame(with_fcs(frame), gap_words=gap_words))

    def junk(self, frame, gap_words=2):
        return self.driver.send(RxFrame(frame, gap_words=gap_words))

    async def finish(self, limit=100000):
        await self.driver.wait_idle()
        # The last frame commits a few cycles after its last word
        for _ in range(40):
            await RisingEdge(self.dut.clk)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            idle = int(self.dut.dlv_conn_idle.value) == (1 << CONNS) - 1
            if idle and not int(self.dut.cons_valid.value):
                break
        for _ in range(20):
            await RisingEdge(self.dut.clk)

    def check(self):
        for c in range(CONNS):
            assert bytes(self.got[c]) == bytes(self.expected[c]), \
                f"conn {c}: got {len(self.got[c])} bytes, expected {len(self.expected[c])}"
            assert self.got_eos[c] == self.expected_eos[c], f"conn {c}: end of stream"
            assert self.rcv_nxt[c] == self.next_seq[c], f"conn {c}: RCV.NXT"


def random_bytes(length):
    return bytes(random.getrandbits(8) for _ in range(length))


@cocotb.test()
async def stream_with_errors(dut):
    """In-order data reaches the consumer, and bad or out-of-order frames add nothing."""
    random.seed(41)
    tb = RxPathTb(dut)
    await tb.start()
    tb.ready_chance = 0.9
    for _ in range(150):
        index = random.choice(ACTIVE)
        gap = random.choice([2, 2, 10, 40])
        payload = random_bytes(random.choice([1, 5, 8, 17, 64, 200, 1000, 1460]))
        choice = random.random()
        if choice < 0.7:
            tb.segment(index, payload, vlan=random.choice([None, 3]), gap_words=gap)
        elif choice < 0.8:
            tb.segment(index, payload, in_order=False, gap_words=gap)
        else:
            conn = tb.conns[index]
            frame = with_fcs(good_segment(conn, payload=payload, seq=tb.next_seq[index]))
            flip = random.randrange(len(frame))
            tb.junk(patch(frame, flip, bytes([frame[flip] ^ 0x10])), gap_words=gap)
    for index in ACTIVE:
        tb.segment(index, random_bytes(3), fin=True)
    await tb.finish()
    tb.check()
    assert tb.events >= 100


@cocotb.test()
async def minimum_frames_at_line_rate(dut):
    """Minimum-size frames with data, back to back with the shortest legal gap."""
    random.seed(42)
    tb = RxPathTb(dut)
    await tb.start()
    frames = []
    for number in range(300):
        payload = random_bytes(random.randint(1, 6))
        frames.append(tb.segment(ACTIVE[number % 11], payload, gap_words=2))
    await tb.finish()
    tb.check()
    assert tb.events == 300
    first, last = frames[0].start_cycle, frames[-1].start_cycle
    assert last - first <= 299 * 21, f"frames were not back to back: {last - first} cycles"


@cocotb.test()
async def full_frames_at_line_rate(dut):
    """Full-size segments back to back reach a consumer that is always ready without loss."""
    random.seed(43)
    tb = RxPathTb(dut)
    await tb.start()
    for number in range(40):
        tb.segment(number % 3, random_bytes(1460), gap_words=2)
    await tb.finish()
    tb.check()
    assert tb.events == 40


@cocotb.test()
async def short_gaps(dut):
    """Gaps of 5 to 8 idle bytes, under the legal minimum, still lose no frame."""
    random.seed(44)
    tb = RxPathTb(dut)
    await tb.start()
    for number in range(200):
        payload = random_bytes(random.choice([1, 6, 7, 40]))
        tb.segment(ACTIVE[number % 11], payload, vlan=random.choice([None, 8]), gap_words=1)
    await tb.finish()
    tb.check()
    assert tb.events == 200
