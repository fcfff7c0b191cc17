"""Order builder and transmit MAC: orders and host frames in, XGMII out."""

import random
import struct
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

TBL_TMPL = 7
TBL_TMPL_META = 8
TBL_HOST_TX = 10

IDLE_WORD = 0x07070707
START_WORD = 0x555555FB
PREAMBLE_WORD = 0xD5555555
TERM = 0xFD
IDLE = 0x07
MIN_GAP = 12
MIN_DATA = 60
ORDER_CAP = 1518
TMPL_BYTES = 128


# Ones'-complement arithmetic, written from RFC 1071 and RFC 1624

def ones_add(a, b):
    s = a + b
    while s > 0xFFFF:
        s = (s & 0xFFFF) + (s >> 16)
    return s


def ones_sum(data, start=0):
    """Sum of 16-bit big-endian words of data placed at frame offset start."""
    total = 0
    for i, b in enumerate(data):
        total = ones_add(total, b << 8 if (start + i) % 2 == 0 else b)
    return total


def inet_checksum(data):
    return ~ones_sum(data) & 0xFFFF


# Templates

class Patch:
    def __init__(self, offset=0, wm1=0, le=0, en=0):
        self.offset, self.wm1, self.le, self.en = offset, wm1, le, en

    def bits(self):
        return self.offset | self.wm1 << 8 | self.le << 11 | self.en << 12


class Template:
    """A template's bytes (128, garbage past LEN) and its metadata fields."""

    def __init__(self, data, length):
        self.data = bytearray(data) + bytearray(TMPL_BYTES - len(data))
        self.length = length
        self.ipid_off = 0
        self.ipid_en = 0
        self.ipcsum_off = 0
        self.ipcsum_en = 0
        self.udpcsum_off = 0
        self.udpcsum_en = 0
        self.price = Patch()
        self.qty = Patch()
        self.oid = Patch()

    def meta_bits(self):
        return (self.length | self.ipid_off << 8 | self.ipid_en << 16
                | self.ipcsum_off << 32 | self.ipcsum_en << 40
                | self.udpcsum_off << 48 | self.udpcsum_en << 56
                | self.price.bits() << 64 | self.qty.bits() << 96 | self.oid.bits() << 128)

    def words(self):
        return [int.from_bytes(self.data[4 * w:4 * w + 4], "little") for w in range(32)]

    def sent_len(self):
        return min(max(self.length, 1), TMPL_BYTES)


def patch_bytes(value, patch):
    width = patch.wm1 + 1
    raw = (value & ((1 << (8 * width)) - 1)).to_bytes(8, "little")[:width]
    return raw if patch.le else raw[::-1]


def build_order(tmpl, price, qty, oid):
    """The frame the builder should send, from the interface rules."""
    frame = bytearray(tmpl.data)
    udp_p = 0
    ip_p = 0
    for value, patch in ((price, tmpl.price), (qty, tmpl.qty), (oid, tmpl.oid)):
        if patch.en:
            seq = patch_bytes(value, patch)
            frame[patch.offset:patch.offset + len(seq)] = seq
            udp_p = ones_add(udp_p, ones_sum(seq, patch.offset))
    if tmpl.ipid_en:
        seq = (oid & 0xFFFF).to_bytes(2, "big")
        frame[tmpl.ipid_off:tmpl.ipid_off + 2] = seq
        ip_p = ones_sum(seq, tmpl.ipid_off)
    for en, off, p, udp in ((tmpl.ipcsum_en, tmpl.ipcsum_off, ip_p, False),
                            (tmpl.udpcsum_en, tmpl.udpcsum_off, udp_p, True)):
        if en:
            stored = frame[off] << 8 | frame[off + 1]
            new = ~ones_add(~stored & 0xFFFF, p) & 0xFFFF
            if udp and new == 0:
                new = 0xFFFF
            frame[off:off + 2] = new.to_bytes(2, "big")
    return bytes(frame[:tmpl.sent_len()])


def random_raw_template(rng, length=None):
    """Any bytes, patches anywhere (word 0 included), checksum fields at any even offset."""
    length = length if length is not None else rng.randint(1, TMPL_BYTES)
    tmpl = Template(bytes(rng.getrandbits(8) for _ in range(TMPL_BYTES)), length)
    used = set()
    for name in ("ipcsum", "udpcsum"):
        if length >= 14 and rng.random() < 0.6:
            for _ in range(20):
                off = 2 * rng.randint(6, (length - 2) // 2)
                if not {off, off + 1} & used:
                    used |= {off, off + 1}
                    setattr(tmpl, name + "_off", off)
                    setattr(tmpl, name + "_en", 1)
                    break
    for name in ("price", "qty", "oid", "ipid"):
        if rng.random() < 0.7:
            width = 2 if name == "ipid" else rng.randint(1, 8)
            for _ in range(20):
                off = rng.randint(0, max(0, length - width))
                span = set(range(off, off + width))
                if off + width <= length and not span & used:
                    used |= span
                    if name == "ipid":
                        tmpl.ipid_off, tmpl.ipid_en = off, 1
                    else:
                        setattr(tmpl, name, Patch(off, width - 1, rng.randint(0, 1), 1))
                    break
    return tmpl


def random_udp_template(rng, vlan=None, payload_len=None, zero_udp=None):
    """Ethernet, IPv4 and UDP with zeros in every patch and valid checksums.

    With zero_udp = (price, qty, oid), two payload bytes are chosen so that the order's
    UDP checksum comes out as zero and must be sent as 0xFFFF.
    """
    vlan = rng.random() < 0.3 if vlan is None else vlan
    l2 = 18 if vlan else 14
    max_payload = TMPL_BYTES - l2 - 28
    payload_len = min(payload_len, max_payload) if payload_len is not None else \
        rng.randint(26, max_payload)
    payload = bytearray(rng.getrandbits(8) for _ in range(payload_len))

    # Patch places in the payload, no overlaps
    widths = [rng.randint(1, 8) for _ in range(3)]
    cursor = rng.randint(0, 2)
    places = []
    for w in widths:
        places.append((cursor, w))
        cursor += w + rng.randint(0, 1)
    assert cursor <= payload_len - 2
    adjust_at = payload_len - 2
    rng.shuffle(places)
    patches = []
    for place, w in places:
        payload[place:place + w] = bytes(w)
        patches.append(Patch(l2 + 28 + place, w - 1, rng.randint(0, 1), rng.randint(0, 4) > 0))

    eth = bytes(rng.getrandbits(8) for _ in range(12))
    if vlan:
        eth += struct.pack(">HH", 0x8100, rng.getrandbits(16))
    eth += struct.pack(">H", 0x0800)
    src = bytes([10, 0, 0, rng.randint(1, 254)])
    dst = bytes([192, 168, 1, rng.randint(1, 254)])
    udp_len = 8 + payload_len
    ip = bytearray(struct.pack(">BBHHHBBH4s4s", 0x45, 0, 20 + udp_len, 0, 0x4000, 64, 17, 0,
                               src, dst))
    ip[10:12] = inet_checksum(ip).to_bytes(2, "big")
    udp = bytearray(struct.pack(">HHHH", rng.getrandbits(16), rng.getrandbits(16), udp_len, 0))

    def udp_sum():
        pseudo = src + dst + struct.pack(">BBH", 0, 17, udp_len)
        return ones_add(ones_sum(pseudo), ones_sum(bytes(udp) + bytes(payload)))

    tmpl_probe = None
    if zero_udp is not None:
        # Make the template's sum the complement of the patch sum
        payload[adjust_at:adjust_at + 2] = bytes(2)
        tmpl_probe = Template(eth + bytes(ip) + bytes(udp) + bytes(payload), l2 + 28 + payload_len)
        tmpl_probe.price, tmpl_probe.qty, tmpl_probe.oid = patches
        for p in patches:
            p.en = 1
        price, qty, oid = zero_udp
        p_sum = 0
        for value, patch in zip((price, qty, oid), patches):
            p_sum = ones_add(p_sum, ones_sum(patch_bytes(value, patch), patch.offset))
        want = ~p_sum & 0xFFFF
        rest = udp_sum()
        adjust = ones_add(want, ~rest & 0xFFFF)
        if (l2 + 28 + adjust_at) % 2:
            adjust = ((adjust & 0xFF) << 8) | (adjust >> 8)
        payload[adjust_at:adjust_at + 2] = adjust.to_bytes(2, "big")
    csum = inet_checksum_from_sum(udp_sum())
    udp[6:8] = (csum or 0xFFFF).to_bytes(2, "big")

    frame = eth + bytes(ip) + bytes(udp) + bytes(payload)
    tmpl = Template(frame + bytes(rng.getrandbits(8) for _ in range(TMPL_BYTES - len(frame))),
                    len(frame))
    tmpl.ipid_off, tmpl.ipid_en = l2 + 4, 1
    tmpl.ipcsum_off, tmpl.ipcsum_en = l2 + 10, 1
    tmpl.udpcsum_off, tmpl.udpcsum_en = l2 + 26, 1
    tmpl.price, tmpl.qty, tmpl.oid = patches
    tmpl.l2 = l2
    return tmpl


def inet_checksum_from_sum(s):
    return ~s & 0xFFFF


def check_ip_udp(frame, l2):
    """Both checksums verified over the sent frame, as a receiver would."""
    ip = frame[l2:l2 + 20]
    assert ones_sum(ip) == 0xFFFF, "IPv4 header checksum does not verify"
    udp_len = int.from_bytes(frame[l2 + 24:l2 + 26], "big")
    udp = frame[l2 + 20:l2 + 20 + udp_len]
    assert len(udp) == udp_len
    assert udp[6:8] != b"\x00\x00", "UDP checksum sent as zero"
    pseudo = ip[12:20] + struct.pack(">BBH", 0, 17, udp_len)
    assert ones_add(ones_sum(pseudo), ones_sum(udp)) == 0xFFFF, "UDP checksum does not verify"


def fcs_of(data, poisoned):
    fcs = zlib.crc32(data).to_bytes(4, "little")
    return bytes(b ^ 0xFF for b in fcs) if poisoned else fcs


# Testbench

class Order:
    def __init__(self, tmpl_index, bank, price, qty, oid, ts, verdict=True, delay=1,
                 not_before=0):
        self.tmpl_index, self.bank = tmpl_index, bank
        self.price, self.qty, self.oid, self.ts = price, qty, oid, ts
        self.verdict = verdict
        self.delay = delay          # cycles after the handover that the verdict is known, None for never
        self.not_before = not_before
        self.handover = None
        self.frame = None


class Env:
    """Drives and samples on falling edges, so every input is settled at the rising edge."""

    def __init__(self, dut, seed, max_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.max_cycles = max_cycles
        self.templates = {}
        self.host_buf = bytearray(2048)
        self.orders = []
        self.inflight = None
        self.done_orders = []
        self.frames = []
        self.rx_words = []
        self.mon_state = "idle"
        self.mon_bytes = None
        self.mon_gap = 64
        self.mon_start = None
        self.ev_sent = 0
        self.ev_poisoned = 0
        self.ev_host = 0
        self.ord_done = 0
        self.ts_pulses = []
        self.busy_trace = []
        self.ta_op = None
        self.ta_result = None
        self.htx_send_at = None

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 3.2, unit="ns").start()
        for name in ("cc_ord_valid", "cc_ord_tmpl", "cc_ord_bank", "cc_ord_price", "cc_ord_qty",
                     "cc_ord_oid", "cc_ord_ts", "cc_inflight_known", "cc_inflight_pass",
                     "rg_htx_send", "rg_htx_len", "ta_we", "ta_table", "ta_bank", "ta_index",
                     "ta_wdata", "ta_ob_req", "ta_tx_req"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await FallingEdge(dut.clk)
            self.check_idle_in_reset()
        dut.rst_n.value = 1

    def check_idle_in_reset(self):
        assert int(self.dut.xgmii_txd.value) == IDLE_WORD
        assert int(self.dut.xgmii_txc.value) == 0xF

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < self.max_cycles, "testbench cycle bound reached"
        self.sample()
        self.drive()

    # Sampling

    def sample(self):
        dut = self.dut
        txd = int(dut.xgmii_txd.value)
        txc = int(dut.xgmii_txc.value)
        self.monitor(txd, txc)
        if int(dut.tx_ts_valid.value):
            self.ts_pulses.append((self.cycle, int(dut.tx_ts_rx.value)))
        self.ev_sent += int(dut.tx_ev_sent.value)
        self.ev_poisoned += int(dut.tx_ev_poisoned.value)
        self.ev_host += int(dut.tx_ev_host.value)
        self.busy_trace.append(int(dut.tx_htx_busy.value))
        if int(dut.tx_ord_done.value):
            self.ord_done += 1
            assert self.inflight is not None, "order done with no order in flight"
            self.done_orders.append(self.inflight)
            self.inflight = None
        if self.ta_op is not None and self.ta_op["issued"]:
            ack = int(dut.ob_ta_ack.value) if self.ta_op["unit"] == "ob" else int(dut.tx_ta_ack.value)
            if ack:
                rdata = dut.ob_ta_rdata if self.ta_op["unit"] == "ob" else dut.tx_ta_rdata
                self.ta_result = int(rdata.value)
                self.ta_op["acked"] = True

    def monitor(self, txd, txc):
        lanes = [((txd >> (8 * i)) & 0xFF, (txc >> i) & 1) for i in range(4)]
        if self.mon_state == "idle":
            if lanes[0] == (0xFB, 1):
                assert txd == START_WORD and txc == 0x1, f"bad /S/ word {txd:08x}/{txc:x}"
                assert self.mon_gap >= MIN_GAP, f"gap of {self.mon_gap} bytes"
                self.mon_state = "pre"
                self.mon_start = self.cycle
                self.mon_bytes = bytearray()
                return
            assert txd == IDLE_WORD and txc == 0xF, f"not idle between frames: {txd:08x}/{txc:x}"
            self.mon_gap += 4
        elif self.mon_state == "pre":
            assert txd == PREAMBLE_WORD and txc == 0, f"bad preamble word {txd:08x}/{txc:x}"
            self.mon_state = "data"
        else:
            for i, (byte, ctl) in enumerate(lanes):
                if not ctl:
                    self.mon_bytes.append(byte)
                    continue
                assert byte == TERM, f"control {byte:02x} inside a frame"
                for b, c in lanes[i + 1:]:
                    assert (b, c) == (IDLE, 1), "no idle after /T/"
                self.frames.append({"start": self.mon_start, "term": self.cycle,
                                    "bytes": bytes(self.mon_bytes), "gap_before": None})
                self.mon_gap = 4 - i
                self.mon_state = "idle"
                return

    # Driving

    def drive(self):
        dut = self.dut
        ready = int(dut.tx_ord_ready.value)
        valid = 0
        if self.orders and self.inflight is None and self.cycle >= self.orders[0].not_before:
            order = self.orders[0]
            valid = 1
            dut.cc_ord_tmpl.value = order.tmpl_index
            dut.cc_ord_bank.value = order.bank
            dut.cc_ord_price.value = order.price
            dut.cc_ord_qty.value = order.qty
            dut.cc_ord_oid.value = order.oid
            dut.cc_ord_ts.value = order.ts
            if ready:
                order.handover = self.cycle
                self.inflight = order
                self.orders.pop(0)
        else:
            dut.cc_ord_tmpl.value = self.rng.getrandbits(8)
            dut.cc_ord_bank.value = self.rng.getrandbits(1)
        dut.cc_ord_valid.value = valid

        # Verdict of the order in flight, from the cycle after its handover
        known = 0
        passed = self.rng.getrandbits(1)
        cur = self.inflight
        if cur is not None and cur.delay is not None:
            if self.cycle >= cur.handover + max(cur.delay, 1):
                known = 1
                passed = int(cur.verdict)
        dut.cc_inflight_known.value = known
        dut.cc_inflight_pass.value = passed

        # Host send pulse
        dut.rg_htx_send.value = 0
        if self.htx_send_at is not None and self.htx_send_at["cycle"] <= self.cycle:
            dut.rg_htx_send.value = 1
            dut.rg_htx_len.value = self.htx_send_at["len"]
            self.htx_send_at["sent"] = self.cycle
            self.htx_send_at = None

        # Table port
        op = self.ta_op
        if op is not None and op.get("acked"):
            dut.ta_ob_req.value = 0
            dut.ta_tx_req.value = 0
            self.ta_op = None
        elif op is not None and not op["issued"]:
            dut.ta_we.value = op["we"]
            dut.ta_table.value = op["table"]
            dut.ta_bank.value = op["bank"]
            dut.ta_index.value = op["index"]
            dut.ta_wdata.value = op["wdata"]
            if op["unit"] == "ob":
                dut.ta_ob_req.value = 1
            else:
                dut.ta_tx_req.value = 1
            op["issued"] = True

    # Helpers

    async def run_until(self, cond, limit=100000):
        start = self.cycle
        while not cond():
            await self.step()
            assert self.cycle - start < limit, "timed out waiting"

    async def table(self, table, index, wdata=0, we=1, bank=0):
        unit = "tx" if table == TBL_HOST_TX else "ob"
        await self.run_until(lambda: self.ta_op is None)
        self.ta_result = None
        self.ta_op = {"unit": unit, "we": we, "table": table, "bank": bank, "index": index,
                      "wdata": wdata | (self.rng.getrandbits(480) << 32 if table != TBL_TMPL_META
                                        else 0), "issued": False}
        await self.run_until(lambda: self.ta_op is None)
        return self.ta_result

    async def load_template(self, index, bank, tmpl):
        for w, word in enumerate(tmpl.words()):
            await self.table(TBL_TMPL, index * 32 + w, word, bank=bank)
        # Bits outside the metadata fields are garbage and must be ignored
        junk = self.rng.getrandbits(512) & ~FIELD_MASK_META
        await self.table(TBL_TMPL_META, index, tmpl.meta_bits() | junk, bank=bank)
        self.templates[(bank, index)] = tmpl

    async def load_host(self, data):
        words = (len(data) + 3) // 4
        padded = bytes(data) + bytes(self.rng.getrandbits(8) for _ in range(4 * words - len(data)))
        for w in range(words):
            await self.table(TBL_HOST_TX, w, int.from_bytes(padded[4 * w:4 * w + 4], "little"))
        self.host_buf[:len(data)] = data

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    def expected_order(self, order):
        """Frame bytes, FCS polarity and length from the verdict timing."""
        tmpl = self.templates[(order.bank, order.tmpl_index)]
        content = build_order(tmpl, order.price, order.qty, order.oid)
        total = max(len(content), MIN_DATA)
        last_word = (total - 1) // 4
        end_bytes = total - 4 * last_word
        # Word k is chosen in cycle handover + 2 + k and sees the verdict known from then on
        known_from = None if order.delay is None else order.handover + max(order.delay, 1)
        cap = False
        if end_bytes < 4 and known_from is not None and order.handover + 2 + last_word >= known_from:
            length = total
        else:
            fcs_word = last_word + 1
            if known_from is not None:
                fcs_word = max(fcs_word, known_from - order.handover - 2)
            if known_from is None or fcs_word > (ORDER_CAP - 6) // 4:
                cap = True
                length = ORDER_CAP - 4
            else:
                length = 4 * fcs_word
        data = content + bytes(length - len(content))
        poisoned = cap or not order.verdict
        return data, poisoned, tmpl

    def check_orders(self, orders):
        order_frames = {f["start"]: f for f in self.frames}
        for order in orders:
            assert order.handover is not None, "order never handed over"
            frame = order_frames.get(order.handover + 1)
            assert frame is not None, f"no /S/ the cycle after the handover at {order.handover}"
            data, poisoned, tmpl = self.expected_order(order)
            got = frame["bytes"]
            assert got[:-4] == data, (
                f"order frame differs: len {len(got) - 4} want {len(data)}\n"
                f"got  {got[:-4].hex()}\nwant {data.hex()}")
            assert got[-4:] == fcs_of(data, poisoned), "wrong FCS"
            if poisoned:
                assert zlib.crc32(got) != 0x2144DF1C
            else:
                assert zlib.crc32(got) == 0x2144DF1C, "FCS residue"
            if hasattr(tmpl, "l2") and tmpl.ipcsum_en and tmpl.udpcsum_en:
                check_ip_udp(got, tmpl.l2)
            assert (order.handover + 1, order.ts) in self.ts_pulses, "no timestamp at the /S/"
            order.frame = frame
            order.poisoned = poisoned


FIELD_MASK_META = ((0xFF) | (0xFF << 8) | (1 << 16) | (0xFF << 32) | (1 << 40) | (0xFF << 48)
                   | (1 << 56) | (0x1FFF << 64) | (0x1FFF << 96) | (0x1FFF << 128))


async def watchdog(dut, cycles):
    await ClockCycles(dut.clk, cycles)
    assert False, f"watchdog: test still running after {cycles} cycles"


async def setup(dut, seed, max_cycles=200000):
    cocotb.start_soon(watchdog(dut, max_cycles + 1000))
    env = Env(dut, seed, max_cycles)
    await env.start()
    await env.idle(3)
    return env


def random_order(env, bank, index, verdict=True, delay=1):
    rng = env.rng
    return Order(index, bank, rng.getrandbits(64), rng.getrandbits(32), rng.getrandbits(64),
                 rng.getrandbits(64), verdict=verdict, delay=delay)


@cocotb.test()
async def test_reset_idle(dut):
    """Idle on the pins during reset, whatever the inputs do."""
    cocotb.start_soon(watchdog(dut, 2000))
    rng = random.Random(11)
    Clock(dut.clk, 3.2, unit="ns").start()
    dut.rst_n.value = 0
    for _ in range(200):
        await FallingEdge(dut.clk)
        assert int(dut.xgmii_txd.value) == IDLE_WORD and int(dut.xgmii_txc.value) == 0xF
        assert int(dut.tx_ord_ready.value) == 0
        assert int(dut.tx_htx_busy.value) == 0
        for name, width in (("cc_ord_valid", 1), ("cc_ord_tmpl", 8), ("cc_ord_bank", 1),
                            ("cc_inflight_known", 1), ("cc_inflight_pass", 1),
                            ("rg_htx_send", 1), ("rg_htx_len", 12), ("ta_ob_req", 1),
                            ("ta_tx_req", 1), ("ta_we", 1)):
            getattr(dut, name).value = rng.getrandbits(width)
    for name in ("cc_ord_valid", "rg_htx_send", "ta_ob_req", "ta_tx_req"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 1
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert int(dut.xgmii_txd.value) == IDLE_WORD and int(dut.xgmii_txc.value) == 0xF
    assert int(dut.tx_ord_ready.value) == 1


@cocotb.test()
async def test_order_frames(dut):
    """Random templates in both banks, verdict known at the handover."""
    env = await setup(dut, 21)
    rng = env.rng
    slots = []
    for i in range(24):
        bank = i % 2
        index = rng.randrange(256)
        while (bank, index) in env.templates:
            index = rng.randrange(256)
        kind = i % 3
        if kind == 0:
            tmpl = random_udp_template(rng)
        elif kind == 1:
            tmpl = random_raw_template(rng)
        else:
            tmpl = random_raw_template(rng, length=rng.choice([1, 2, 3, 4, 5, 56, 57, 59, 60,
                                                               61, 62, 63, 64, 127, 128]))
        await env.load_template(index, bank, tmpl)
        slots.append((bank, index))
        if i < 4 and (1 - bank, index) not in env.templates:
            await env.load_template(index, 1 - bank, random_raw_template(rng))
            slots.append((1 - bank, index))
    # Edge lengths outside 1 to 128
    for length in (0, 129, 255):
        tmpl = random_raw_template(rng, length=min(length, 128) or 1)
        tmpl.length = length
        await env.load_template(200 + length % 50, 0, tmpl)
        slots.append((0, 200 + length % 50))

    orders = []
    for i in range(120):
        bank, index = rng.choice(slots)
        order = random_order(env, bank, index)
        if i % 7 == 0:
            order.not_before = env.cycle + rng.randint(0, 60)
        orders.append(order)
    env.orders = list(orders)
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(10)
    env.check_orders(orders)
    assert env.ev_sent == len(orders) and env.ev_poisoned == 0
    assert env.ord_done == len(orders)
    assert len(env.ts_pulses) == len(orders)


@cocotb.test()
async def test_poison_padding(dut):
    """Verdicts arriving before, at and after the end of the template, passing and failing."""
    env = await setup(dut, 31)
    rng = env.rng
    lengths = [1, 20, 59, 60, 61, 62, 63, 64, 65, 100, 101, 127, 128]
    for i, length in enumerate(lengths):
        tmpl = random_raw_template(rng, length=length) if i % 2 else None
        if tmpl is None:
            tmpl = random_udp_template(rng, payload_len=max(26, min(86, length - 42)))
        await env.load_template(i, i % 2, tmpl)
    orders = []
    for i in range(150):
        index = rng.randrange(len(lengths))
        delay = rng.choice([1, 2, 5, 10, 14, 15, 16, 17, 18, 19, 20, 25, 30, 34, 35, 36, 40,
                            60, 100, 200])
        orders.append(random_order(env, index % 2, index, verdict=rng.random() < 0.6, delay=delay))
    env.orders = list(orders)
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(10)
    env.check_orders(orders)
    poisoned = sum(o.poisoned for o in orders)
    assert env.ev_poisoned == poisoned and env.ev_sent == len(orders) - poisoned
    # Every way an order can end is seen
    ends = {"mid-word FCS": 0, "verdict padding": 0, "fail": 0, "plain": 0}
    for order in orders:
        sent = len(order.frame["bytes"]) - 4
        content = max(MIN_DATA, env.templates[(order.bank, order.tmpl_index)].sent_len())
        if not order.verdict:
            ends["fail"] += 1
        if sent > content:
            ends["verdict padding"] += 1
        elif sent % 4:
            ends["mid-word FCS"] += 1
        else:
            ends["plain"] += 1
    assert all(count >= 5 for count in ends.values()), ends


@cocotb.test()
async def test_order_cap(dut):
    """A verdict that never comes, or comes too late, ends the order at 1,518 bytes."""
    env = await setup(dut, 41)
    rng = env.rng
    await env.load_template(5, 1, random_udp_template(rng))
    await env.load_template(6, 0, random_raw_template(rng, length=61))
    cap_word = (ORDER_CAP - 6) // 4
    orders = [
        random_order(env, 1, 5, verdict=True, delay=None),
        random_order(env, 0, 6, verdict=True, delay=None),
        random_order(env, 1, 5, verdict=True, delay=cap_word + 2),      # FCS word at 1,512
        random_order(env, 1, 5, verdict=True, delay=cap_word + 3),      # one cycle too late
        random_order(env, 0, 6, verdict=False, delay=cap_word + 2),
        random_order(env, 0, 6, verdict=True, delay=cap_word + 1),
        random_order(env, 1, 5, verdict=False, delay=900),
    ]
    env.orders = list(orders)
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(10)
    env.check_orders(orders)
    lengths = [len(o.frame["bytes"]) for o in orders]
    assert lengths[0] == ORDER_CAP and lengths[1] == ORDER_CAP and lengths[3] == ORDER_CAP
    assert lengths[2] == ORDER_CAP - 2 and not orders[2].poisoned
    assert lengths[6] == ORDER_CAP and orders[6].poisoned
    assert [o.poisoned for o in orders] == [True, True, False, True, True, False, True]


@cocotb.test()
async def test_udp_zero_checksum(dut):
    """An order whose UDP checksum works out to zero sends 0xFFFF."""
    env = await setup(dut, 51)
    rng = env.rng
    orders = []
    for i in range(6):
        price, qty, oid = rng.getrandbits(64), rng.getrandbits(32), rng.getrandbits(64)
        tmpl = random_udp_template(rng, vlan=bool(i % 2), zero_udp=(price, qty, oid))
        await env.load_template(i, 0, tmpl)
        frame = build_order(tmpl, price, qty, oid)
        off = tmpl.udpcsum_off
        assert frame[off:off + 2] == b"\xff\xff", "test template does not reach zero"
        orders.append(Order(i, 0, price, qty, oid, rng.getrandbits(64)))
    env.orders = list(orders)
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(10)
    env.check_orders(orders)
    for order in orders:
        tmpl = env.templates[(0, order.tmpl_index)]
        got = order.frame["bytes"]
        assert got[tmpl.udpcsum_off:tmpl.udpcsum_off + 2] == b"\xff\xff"


async def send_host(env, data):
    await env.load_host(data)
    env.htx_send_at = {"cycle": env.cycle, "len": len(data)}
    req = env.htx_send_at
    await env.step()
    return req


def expected_host(data):
    body = bytes(data) + bytes(max(0, MIN_DATA - len(data)))
    return body + fcs_of(body, False)


@cocotb.test()
async def test_host_frames(dut):
    """Host frames of every awkward length, with padding, FCS and the busy flag."""
    env = await setup(dut, 61)
    rng = env.rng
    lengths = [1, 2, 3, 4, 5, 59, 60, 61, 62, 63, 64, 100, 1500, 1514, 1517, 1518, 2047, 2048]
    for length in lengths:
        data = bytes(rng.getrandbits(8) for _ in range(length))
        nframes = len(env.frames)
        req = await send_host(env, data)
        sent = req["sent"]
        await env.run_until(lambda: len(env.frames) > nframes)
        frame = env.frames[-1]
        assert frame["bytes"] == expected_host(data), f"host frame of {length} bytes differs"
        # Busy from the cycle after the send through the cycle before the /T/
        trace = env.busy_trace
        base = env.cycle - len(trace)
        for cyc in range(sent + 1, frame["term"]):
            assert trace[cyc - base - 1], f"busy dropped early at {cyc}"
        await env.step()
        assert not trace[frame["term"] - base - 1], "busy still set at /T/"
        assert frame["start"] <= sent + 2, "idle transmitter was slow to start the host frame"
    assert env.ev_host == len(lengths)
    await env.idle(5)


@cocotb.test()
async def test_arbitration(dut):
    """Orders go first at frame boundaries, a started frame finishes, gaps stay at 12 to 15."""
    env = await setup(dut, 71)
    rng = env.rng
    for i in range(4):
        await env.load_template(i, i % 2, random_udp_template(rng))
    host_data = bytes(rng.getrandbits(8) for _ in range(300))

    # Host frame first, then orders arriving while it runs wait for its end
    req = await send_host(env, host_data)
    await env.run_until(lambda: env.mon_state == "data")
    mid = [random_order(env, i % 2, i) for i in range(3)]
    env.orders = list(mid)
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(10)
    host = [f for f in env.frames if f["start"] >= req["sent"]][0]
    assert host["bytes"] == expected_host(host_data)
    for order in mid:
        assert order.handover + 1 > host["term"], "order cut into a started host frame"
    env.check_orders(mid)

    # A host frame waiting behind a stream of orders goes out only when they stop
    burst = [random_order(env, i % 2, i % 4) for i in range(6)]
    env.orders = list(burst)
    await env.step()
    req = await send_host(env, host_data[:64])
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(60)
    env.check_orders(burst)
    host = [f for f in env.frames if f["start"] >= req["sent"] and len(f["bytes"]) == 68][-1]
    assert host["start"] > burst[-1].frame["term"], "host frame went ahead of queued orders"

    # Back-to-back frames keep the minimum gap and no more than a word over it
    frames = sorted(env.frames, key=lambda f: f["start"])
    for prev, nxt in zip(frames, frames[1:]):
        tail_bytes = len(prev["bytes"]) % 4
        gap = (4 - tail_bytes) + 4 * (nxt["start"] - prev["term"] - 1)
        assert gap >= MIN_GAP
    for prev, nxt in zip(burst, burst[1:]):
        tail_bytes = len(prev.frame["bytes"]) % 4
        gap = (4 - tail_bytes) + 4 * (nxt.frame["start"] - prev.frame["term"] - 1)
        assert gap <= MIN_GAP + 3, f"back-to-back orders left a gap of {gap} bytes"


@cocotb.test()
async def test_table_port(dut):
    """Template, metadata and host buffer read back, also while orders stream."""
    env = await setup(dut, 81)
    rng = env.rng
    for i in range(4):
        await env.load_template(10 + i, i % 2, random_udp_template(rng))
    for (bank, index), tmpl in env.templates.items():
        for w in rng.sample(range(32), 6):
            got = await env.table(TBL_TMPL, index * 32 + w, we=0, bank=bank)
            assert got == tmpl.words()[w], "template word read back wrong"
        got = await env.table(TBL_TMPL_META, index, we=0, bank=bank)
        assert got == tmpl.meta_bits(), f"metadata read back {got:x} want {tmpl.meta_bits():x}"
    data = bytes(rng.getrandbits(8) for _ in range(64))
    await env.load_host(data)
    for w in range(16):
        got = await env.table(TBL_HOST_TX, w, we=0)
        assert got == int.from_bytes(data[4 * w:4 * w + 4], "little")

    # Reads of the same RAMs while orders stream wait for free cycles and stay correct
    orders = [random_order(env, i % 2, 10 + i % 4) for i in range(12)]
    env.orders = list(orders)
    reads = 0
    while env.orders or env.inflight is not None:
        bank, index = rng.choice(list(env.templates))
        w = rng.randrange(32)
        got = await env.table(TBL_TMPL, index * 32 + w, we=0, bank=bank)
        assert got == env.templates[(bank, index)].words()[w]
        reads += 1
    await env.idle(10)
    env.check_orders(orders)
    assert reads > 10

    # Writes to other templates and host buffer reads while orders and a host frame run
    orders = [random_order(env, i % 2, 10 + i % 4) for i in range(8)]
    env.orders = list(orders)
    host_data = bytes(rng.getrandbits(8) for _ in range(64))
    fresh = random_udp_template(rng)
    for w, word in enumerate(fresh.words()):
        await env.table(TBL_TMPL, 20 * 32 + w, word, bank=1)
        if w == 8:
            await env.load_host(host_data)
            env.htx_send_at = {"cycle": env.cycle, "len": len(host_data)}
    await env.table(TBL_TMPL_META, 20, fresh.meta_bits(), bank=1)
    env.templates[(1, 20)] = fresh
    while env.busy_trace[-1] or env.htx_send_at is not None:
        w = rng.randrange(16)
        got = await env.table(TBL_HOST_TX, w, we=0)
        assert got == int.from_bytes(host_data[4 * w:4 * w + 4], "little")
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(20)
    env.check_orders(orders)
    assert any(f["bytes"] == expected_host(host_data) for f in env.frames)
    more = [random_order(env, 1, 20) for _ in range(3)]
    env.orders = list(more)
    await env.run_until(lambda: not env.orders and env.inflight is None)
    await env.idle(10)
    env.check_orders(more)
