"""Directed tests of amb_hdr_parser, driving the receive MAC stream directly."""

import random
import struct
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

FEED_TABLE = 0
SEQ_TABLE = 9
WATCHDOG_CYCLES = 60000
EVENTS = ["not_udp", "ip_err", "ip_csum_err", "no_feed", "truncated", "packet", "seq_gap",
          "seq_repeat"]
HEADER_EVENTS = ["not_udp", "ip_err", "ip_csum_err", "no_feed", "packet"]


# Table entries

def feed_entry(group, port, valid=True, policy=0, key_space=0, multiplier=1, hdr_len=8,
               seq_offset=0, seq_width=4, seq_le=False, seq_en=False, len_offset=0,
               len_w2=True, len_le=False, type_offset=2, type_w2=False, type_le=False,
               len_adjust=0, type_valid=0):
    fields = [
        (0, 32, group), (32, 16, port), (48, 1, int(valid)), (49, 1, policy),
        (56, 8, key_space), (64, 16, multiplier), (80, 9, hdr_len), (96, 9, seq_offset),
        (105, 3, seq_width - 1), (108, 1, int(seq_le)), (109, 1, int(seq_en)),
        (128, 3, len_offset), (131, 1, int(len_w2)), (132, 1, int(len_le)),
        (136, 3, type_offset), (139, 1, int(type_w2)), (140, 1, int(type_le)),
        (144, 10, len_adjust), (160, 32, type_valid),
    ]
    entry = 0
    for lsb, width, value in fields:
        entry |= (value & ((1 << width) - 1)) << lsb
    return entry


# Frames

def ones_sum(data):
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def build_frame(group, port, payload, vlan=False, ihl=5, ethertype=0x0800, version=4,
                proto=17, flags_frag=0, total_adjust=0, udp_len=None, bad_csum=False,
                pad_to=60):
    """Frame bytes with four dummy FCS bytes; the parser never looks at the FCS."""
    eth = bytes.fromhex("01005e000001") + bytes.fromhex("020000001001")
    if vlan:
        eth += struct.pack(">HH", 0x8100, 0x0064)
    eth += struct.pack(">H", ethertype)
    options = bytes((i * 7 + 3) & 0xFF for i in range(4 * ihl - 20)) if ihl > 5 else b""
    hdr_bytes = 4 * ihl
    if udp_len is None:
        udp_len = 8 + len(payload)
    total = hdr_bytes + 8 + len(payload) + total_adjust
    ip = struct.pack(">BBHHHBBH", (version << 4) | (ihl & 0xF), 0, total & 0xFFFF, 0x1234,
                     flags_frag, 8, proto, 0)
    ip += struct.pack(">II", 0x0A010001, group) + options
    if ihl < 5:
        ip = ip[:max(hdr_bytes, 0)] + ip[max(hdr_bytes, 0):]
    csum = (~ones_sum(ip[:hdr_bytes] if ihl >= 5 else ip)) & 0xFFFF
    if bad_csum:
        csum ^= 0x0100
    ip = ip[:10] + struct.pack(">H", csum) + ip[12:]
    udp = struct.pack(">HHHH", 31000, port, udp_len & 0xFFFF, 0)
    frame = eth + ip + udp + payload
    if len(frame) < pad_to:
        frame += bytes(pad_to - len(frame))
    return frame + b"\xAA\xBB\xCC\xDD"


def with_fcs(data):
    return bytes(data) + zlib.crc32(bytes(data)).to_bytes(4, "little")


def expect_frame(frame, feeds):
    """Header outcome of a frame against {index: entry fields}.

    The last four bytes are the FCS, and a header field that reaches into them is absent.
    The parser raises hp_match on a UDP length that it later finds absent, and then only
    closes the stream with an empty cut word ("withdrawn").
    """
    n = len(frame)
    end = n - 4
    frame = bytes(frame) + bytes(128)
    absent = {"event": None, "withdrawn": False}

    def be16(i):
        return (frame[i] << 8) | frame[i + 1]

    if end <= 13:
        return absent
    off = 14
    etype = be16(12)
    if etype == 0x8100:
        if end <= 17:
            return absent
        etype = be16(16)
        off = 18
    if etype != 0x0800:
        return {"event": "not_udp"}
    if end <= off + 9:
        return absent
    version, ihl = frame[off] >> 4, frame[off] & 0xF
    total, frag, proto = be16(off + 2), be16(off + 6), frame[off + 9]
    if proto != 17:
        return {"event": "not_udp"}
    if version != 4 or ihl < 5 or frag & 0x3FFF or total < 4 * ihl + 8:
        return {"event": "ip_err"}
    udp = off + 4 * ihl
    port, udp_len = be16(udp + 2), be16(udp + 4)
    group = struct.unpack(">I", frame[off + 16:off + 20])[0]
    index = None
    for i in sorted(feeds):
        f = feeds[i]
        if f["valid"] and f["group"] == group and f["port"] == port:
            index = i
            break
    length_bad = udp_len < 8 or udp_len > total - 4 * ihl
    csum_bad = ones_sum(frame[off:udp]) != 0xFFFF
    if end <= udp + 5:
        # Lanes that the MAC did not forward are driven as zero
        absent["withdrawn"] = (n > udp + 2 and not length_bad and not csum_bad
                               and index is not None)
        return absent
    if length_bad:
        return {"event": "ip_err"}
    if csum_bad:
        return {"event": "ip_csum_err"}
    if index is None:
        return {"event": "no_feed"}
    pay_start, pay_end = udp + 8, udp + udp_len
    return {
        "event": "packet", "feed": index, "plen": udp_len - 8,
        "payload": frame[pay_start:min(pay_end, n)],
        "truncated": n - 4 < pay_end, "cut": n < pay_end,
    }


def seq_of(payload, fields):
    width, offset = fields["seq_width"], fields["seq_offset"]
    if not fields["seq_en"] or offset + width > len(payload):
        return None
    raw = payload[offset:offset + width]
    return int.from_bytes(raw, "little" if fields["seq_le"] else "big")


# Testbench

class ParserTb:

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.words = []
        self.matches = []
        self.verdicts = []
        self.events = {name: 0 for name in EVENTS}
        self.feeds = {}
        self.seq_state = {}
        self.ts = 1000

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self.watchdog())
        for name in ["rxm_valid", "rxm_sof", "rxm_verdict_valid", "rxm_verdict_pass",
                     "rxm_verdict_bank", "rxm_bank", "ta_hp_req", "ta_we"]:
            getattr(dut, name).value = 0
        dut.rxm_data.value = 0
        dut.rxm_be.value = 0
        dut.rxm_offset.value = 0
        dut.rxm_ts.value = 0
        dut.ta_table.value = 0
        dut.ta_index.value = 0
        dut.ta_wdata.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past %d cycles" % WATCHDOG_CYCLES)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.hp_valid.value):
                self.words.append(dict(
                    cycle=self.cycle, data=int(dut.hp_data.value), be=int(dut.hp_be.value),
                    sop=int(dut.hp_sop.value), eop=int(dut.hp_eop.value),
                    cut=int(dut.hp_cut.value)))
                assert not int(dut.hp_verdict_valid.value), "verdict shares a data cycle"
            if int(dut.hp_match.value):
                self.matches.append(dict(
                    cycle=self.cycle, feed=int(dut.hp_ctx_feed.value),
                    bank=int(dut.hp_ctx_bank.value), ts=int(dut.hp_ctx_ts.value),
                    plen=int(dut.hp_ctx_plen.value), policy=int(dut.hp_ctx_policy.value),
                    mult=int(dut.hp_ctx_mult.value), keyspace=int(dut.hp_ctx_keyspace.value),
                    hdr_len=int(dut.hp_ctx_hdr_len.value),
                    len_adj=int(dut.hp_ctx_len_adj.value),
                    type_valid=int(dut.hp_ctx_type_valid.value)))
            if int(dut.hp_verdict_valid.value):
                self.verdicts.append(dict(cycle=self.cycle, passed=int(dut.hp_verdict_pass.value),
                                          bank=int(dut.hp_verdict_bank.value)))
            for name in EVENTS:
                self.events[name] += int(getattr(dut, "hp_ev_" + name).value)

    def clear(self):
        self.words, self.matches, self.verdicts = [], [], []
        self.events = {name: 0 for name in EVENTS}

    async def host(self, table, index, write=False, wdata=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.ta_hp_req.value = 1
        dut.ta_we.value = int(write)
        dut.ta_table.value = table
        dut.ta_index.value = index
        dut.ta_wdata.value = wdata
        for _ in range(2000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.hp_ta_ack.value):
                rdata = int(dut.hp_ta_rdata.value)
                break
        else:
            raise AssertionError("no host ack")
        await RisingEdge(dut.clk)
        dut.ta_hp_req.value = 0
        dut.ta_we.value = 0
        return rdata

    async def write_feed(self, index, **fields):
        full = dict(valid=True, policy=0, key_space=0, multiplier=1, hdr_len=8, seq_offset=0,
                    seq_width=4, seq_le=False, seq_en=False, len_adjust=0, type_valid=0)
        full.update(fields)
        self.feeds[index] = full
        self.seq_state.pop(index, None)
        entry = feed_entry(**full)
        await self.host(FEED_TABLE, index, write=True, wdata=entry)
        return entry

    async def reset(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.feeds, self.seq_state = {}, {}

    async def send(self, frame, mac_pass=True, bank=0, verdict_gap=1, gap=3, cut_at=None):
        """Drive one frame's words, then its verdict; cut_at drops the bytes from there on."""
        dut = self.dut
        data = frame if cut_at is None else frame[:cut_at]
        self.ts += 97
        for offset in range(0, len(data), 4):
            chunk = data[offset:offset + 4]
            await RisingEdge(dut.clk)
            dut.rxm_valid.value = 1
            dut.rxm_sof.value = int(offset == 0)
            dut.rxm_offset.value = offset
            dut.rxm_data.value = int.from_bytes(chunk + bytes(4 - len(chunk)), "little")
            dut.rxm_be.value = (1 << len(chunk)) - 1
            dut.rxm_bank.value = bank
            dut.rxm_ts.value = self.ts
        for _ in range(verdict_gap):
            await RisingEdge(dut.clk)
            dut.rxm_valid.value = 0
            dut.rxm_sof.value = 0
        await RisingEdge(dut.clk)
        dut.rxm_valid.value = 0
        dut.rxm_verdict_valid.value = 1
        dut.rxm_verdict_pass.value = int(mac_pass)
        dut.rxm_verdict_bank.value = bank
        await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 0
        for _ in range(gap):
            await RisingEdge(dut.clk)

    async def verdict_only(self, bank=0):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 1
        dut.rxm_verdict_pass.value = 0
        dut.rxm_verdict_bank.value = bank
        await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 0

    async def settle(self, cycles=8):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def check(self, frame, mac_pass=True, bank=0, cut_at=None, verdict_gap=1, label=""):
        """Send one frame and compare every parser output with the expected outcome."""
        self.clear()
        sent = frame if cut_at is None else frame[:cut_at]
        exp = expect_frame(sent, self.feeds)
        await self.send(frame, mac_pass=mac_pass, bank=bank, cut_at=cut_at,
                        verdict_gap=verdict_gap)
        await self.settle()
        ts = self.ts
        header = {name: self.events[name] for name in HEADER_EVENTS}
        want = {name: int(name == exp["event"]) for name in HEADER_EVENTS}
        assert header == want, "%s: header events %s, expected %s" % (label, header, want)
        assert len(self.verdicts) == 1, "%s: %d verdicts" % (label, len(self.verdicts))
        verdict = self.verdicts[0]
        assert verdict["bank"] == bank, label
        if exp["event"] != "packet":
            assert self.events["truncated"] == 0, label
            if exp.get("withdrawn"):
                assert len(self.matches) == 1, "%s: %d matches" % (label, len(self.matches))
                assert [(w["sop"], w["eop"], w["cut"], w["be"]) for w in self.words] == \
                    [(1, 1, 1, 0)], "%s: withdrawn match words %s" % (label, self.words)
                assert verdict["passed"] == 0, label
                return exp
            assert not self.matches and not self.words, "%s: unexpected payload" % label
            assert verdict["passed"] == int(mac_pass), label
            return exp
        assert len(self.matches) == 1, label
        match = self.matches[0]
        fields = self.feeds[exp["feed"]]
        assert match["feed"] == exp["feed"], "%s: feed %d" % (label, match["feed"])
        assert match["plen"] == exp["plen"], "%s: plen %d" % (label, match["plen"])
        assert match["bank"] == bank and match["ts"] == ts, label
        assert match["mult"] == fields["multiplier"], label
        assert match["keyspace"] == fields["key_space"], label
        assert match["policy"] == fields["policy"], label
        assert match["hdr_len"] == fields["hdr_len"], label
        assert match["type_valid"] == fields["type_valid"], label
        assert self.words, "%s: no payload words" % label
        assert match["cycle"] == self.words[0]["cycle"] - 1, \
            "%s: hp_match at %d, first payload word at %d" % (
                label, match["cycle"], self.words[0]["cycle"])
        got = b""
        for i, word in enumerate(self.words):
            assert word["sop"] == int(i == 0), "%s: sop on word %d" % (label, i)
            assert word["eop"] == int(i == len(self.words) - 1), "%s: eop on word %d" % (label, i)
            be = word["be"]
            assert be in (0, 1, 2, 3, 4, 6, 7, 8, 12, 14, 15), "%s: be %x" % (label, be)
            raw = word["data"].to_bytes(4, "little")
            got += bytes(raw[lane] for lane in range(4) if be >> lane & 1)
        assert got == exp["payload"], "%s: payload\n%s\n%s" % (
            label, got.hex(), exp["payload"].hex())
        assert self.words[-1]["cut"] == int(exp["cut"]), "%s: cut" % label
        assert self.events["truncated"] == int(exp["truncated"]), "%s: truncated" % label
        assert verdict["passed"] == int(mac_pass and not exp["truncated"]), label
        assert verdict["cycle"] > self.words[-1]["cycle"], label
        self.update_seq(exp, mac_pass)
        return exp

    def update_seq(self, exp, mac_pass):
        """Sequence model: returns the events it expects and checks the counted ones."""
        want = {"seq_gap": 0, "seq_repeat": 0}
        fields = self.feeds[exp["feed"]]
        seq = seq_of(exp["payload"], fields) if len(exp["payload"]) == exp["plen"] else None
        if seq is not None and mac_pass and not exp["truncated"]:
            modulus = 1 << (8 * fields["seq_width"])
            state = self.seq_state.get(exp["feed"])
            if state is None or seq == state:
                self.seq_state[exp["feed"]] = (seq + 1) % modulus
            elif (seq - state) % modulus < modulus // 2:
                want["seq_gap"] = 1
                self.seq_state[exp["feed"]] = (seq + 1) % modulus
            else:
                want["seq_repeat"] = 1
        got = {"seq_gap": self.events["seq_gap"], "seq_repeat": self.events["seq_repeat"]}
        assert got == want, "sequence events %s, expected %s" % (got, want)

    async def check_seq_table(self, index):
        entry = await self.host(SEQ_TABLE, index)
        state = self.seq_state.get(index)
        want = 0 if state is None else state | (1 << 64)
        assert entry == want, "SEQ[%d] = %x, expected %x" % (index, entry, want)


GROUP_A = 0xE0000001
GROUP_B = 0xEF010203


async def setup(dut):
    tb = ParserTb(dut)
    await tb.start()
    await tb.write_feed(0, group=GROUP_A, port=5000, multiplier=3, key_space=0x21,
                        hdr_len=12, type_valid=0x0000_00FF, len_adjust=0x3F0)
    await tb.write_feed(1, group=GROUP_B, port=6000, policy=1, multiplier=7, key_space=0x42,
                        seq_en=True, seq_offset=0, seq_width=4)
    await tb.write_feed(5, group=GROUP_B, port=6001, seq_en=True, seq_offset=3, seq_width=8,
                        seq_le=True)
    return tb


def payload_bytes(n, seed=0):
    rng = random.Random(seed)
    return bytes(rng.randrange(256) for _ in range(n))


@cocotb.test()
async def headers_match(dut):
    """Untagged and tagged frames, IHL 5 and 15, and every payload end lane."""
    tb = await setup(dut)
    for vlan in (False, True):
        for ihl in (5, 6, 15):
            for plen in (0, 1, 2, 3, 4, 5, 17, 64, 301):
                frame = build_frame(GROUP_A, 5000, payload_bytes(plen, plen), vlan=vlan, ihl=ihl)
                exp = await tb.check(frame, bank=plen & 1,
                                     label="vlan %d ihl %d plen %d" % (vlan, ihl, plen))
                assert exp["event"] == "packet"
    frame = build_frame(GROUP_B, 6000, struct.pack(">I", 77) + payload_bytes(40, 1), vlan=True)
    await tb.check(frame, label="second feed")
    assert tb.matches[0]["policy"] == 1 and tb.matches[0]["mult"] == 7


@cocotb.test()
async def header_errors(dut):
    """Each header counter, taken by the first failing check in header order."""
    tb = await setup(dut)
    body = payload_bytes(30, 2)
    cases = [
        ("ethertype", dict(ethertype=0x86DD), "not_udp"),
        ("protocol", dict(proto=6), "not_udp"),
        ("protocol before version", dict(proto=6, version=6), "not_udp"),
        ("version", dict(version=6), "ip_err"),
        ("ihl", dict(ihl=4), "ip_err"),
        ("more fragments", dict(flags_frag=0x2000), "ip_err"),
        ("fragment offset", dict(flags_frag=0x0010), "ip_err"),
        ("dont fragment", dict(flags_frag=0x4000), "packet"),
        ("total length", dict(total_adjust=-(len(body) + 1)), "ip_err"),
        ("udp length short", dict(udp_len=7), "ip_err"),
        ("udp length long", dict(udp_len=8 + len(body) + 1), "ip_err"),
        ("udp length shorter than total", dict(udp_len=8 + len(body) - 6), "packet"),
        ("checksum", dict(bad_csum=True), "ip_csum_err"),
        ("length before checksum", dict(udp_len=7, bad_csum=True), "ip_err"),
        ("checksum with options", dict(bad_csum=True, ihl=9), "ip_csum_err"),
    ]
    for label, kwargs, event in cases:
        for vlan in (False, True):
            frame = build_frame(GROUP_A, 5000, body, vlan=vlan, **kwargs)
            exp = await tb.check(frame, label=label)
            assert exp["event"] == event, "%s: model says %s" % (label, exp["event"])
    exp = await tb.check(build_frame(GROUP_A, 5001, body), label="port")
    assert exp["event"] == "no_feed"
    for group, port in [(GROUP_A, 5000 ^ 0x8000), (0xE0000002, 5000), (0x60000001, 5000)]:
        exp = await tb.check(build_frame(group, port, body), label="%x:%d" % (group, port))
        assert exp["event"] == "no_feed"


@cocotb.test()
async def feed_table(dut):
    """Lowest index wins, invalid entries never match, and entries read back."""
    tb = await setup(dut)
    body = payload_bytes(20, 3)
    entry = await tb.write_feed(9, group=GROUP_A, port=7000, multiplier=9, policy=1,
                                key_space=0x99, len_adjust=0x155, type_valid=0xDEADBEEF)
    await tb.write_feed(3, group=GROUP_A, port=7000, multiplier=4)
    await tb.check(build_frame(GROUP_A, 7000, body), label="two matches")
    assert tb.matches[0]["feed"] == 3
    await tb.write_feed(3, group=GROUP_A, port=7000, valid=False)
    await tb.check(build_frame(GROUP_A, 7000, body), label="lower entry invalid")
    assert tb.matches[0]["feed"] == 9 and tb.matches[0]["type_valid"] == 0xDEADBEEF
    read = await tb.host(FEED_TABLE, 9)
    assert read == entry, "FEED[9] reads %x, wrote %x" % (read, entry)
    junk = (1 << 192) - 1
    await tb.host(FEED_TABLE, 10, write=True, wdata=junk)
    read = await tb.host(FEED_TABLE, 10)
    mask = feed_entry((1 << 32) - 1, 0xFFFF, True, 1, 0xFF, 0xFFFF, 0x1FF, 0x1FF, 8, True, True,
                      7, True, True, 7, True, True, 0x3FF, 0xFFFFFFFF)
    assert read == mask, "FEED[10] reads %x, expected %x" % (read, mask)


@cocotb.test()
async def truncation(dut):
    """Frames that end inside the payload or run the payload into the FCS."""
    tb = await setup(dut)
    body = payload_bytes(80, 4)
    frame = build_frame(GROUP_A, 5000, body)
    for cut_at in range(50, 60):
        exp = await tb.check(frame, cut_at=cut_at, label="cut at %d" % cut_at)
        if exp["event"] == "packet":
            assert exp["truncated"]
    for cut_at in range(len(frame) - 12, len(frame)):
        exp = await tb.check(frame, cut_at=cut_at, label="cut at %d" % cut_at)
        assert exp["truncated"]
    short = build_frame(GROUP_A, 5000, body[:40], udp_len=8 + 42, total_adjust=2, pad_to=0)
    exp = await tb.check(short, label="payload into FCS")
    assert exp["truncated"] and not exp["cut"]
    exp = await tb.check(frame, mac_pass=False, cut_at=62, label="aborted in payload")
    assert exp["cut"]
    exp = await tb.check(frame, mac_pass=False, label="MAC fail")
    assert tb.verdicts[0]["passed"] == 0


@cocotb.test()
async def sequence_numbers(dut):
    """Gaps and repeats count only on a passing verdict, and a feed write clears them."""
    tb = await setup(dut)

    def seq_frame(seq, port=6000, extra=20):
        return build_frame(GROUP_B, port, struct.pack(">I", seq) + payload_bytes(extra, seq))

    for seq, mac_pass in [(10, True), (11, True), (15, True), (12, True), (16, False),
                          (17, True), (17, True), (18, False), (2, False), (18, True)]:
        await tb.check(seq_frame(seq), mac_pass=mac_pass, label="seq %d" % seq)
        await tb.check_seq_table(1)
    await tb.check(seq_frame(25), cut_at=50, label="truncated seq")
    await tb.check_seq_table(1)
    await tb.write_feed(1, group=GROUP_B, port=6000, seq_en=True, seq_offset=0, seq_width=4)
    await tb.check_seq_table(1)
    await tb.check(seq_frame(3), label="after clear")
    await tb.check_seq_table(1)
    await tb.check(seq_frame(5), label="gap after clear")
    await tb.check_seq_table(1)
    await tb.check(build_frame(GROUP_B, 6000, b"\x00\x01"), label="too short for seq")
    await tb.check_seq_table(1)

    def wide(seq, pad=3):
        return build_frame(GROUP_B, 6001, bytes(pad) + seq.to_bytes(8, "little")
                           + payload_bytes(9, 5))

    for seq in [2 ** 64 - 2, 2 ** 64 - 1, 0, 5, 3]:
        await tb.check(wide(seq), label="wide seq %x" % seq)
        await tb.check_seq_table(5)
    for offset, width, le in [(1, 1, False), (6, 2, True), (2, 3, False), (5, 5, True),
                              (0, 7, False), (7, 6, False)]:
        await tb.write_feed(5, group=GROUP_B, port=6001, seq_en=True, seq_offset=offset,
                            seq_width=width, seq_le=le)
        for seq in [0x0102030405060708, 0x0102030405060709, 0x0102030405060700]:
            value = seq & ((1 << (8 * width)) - 1)
            raw = value.to_bytes(width, "little" if le else "big")
            frame = build_frame(GROUP_B, 6001, payload_bytes(offset, 6) + raw
                                + payload_bytes(5, 7))
            await tb.check(frame, label="seq offset %d width %d" % (offset, width))
        await tb.check_seq_table(5)


@cocotb.test()
async def verdict_stream(dut):
    """Frames with no data and back-to-back frames keep their verdicts in order."""
    tb = await setup(dut)
    tb.clear()
    await tb.verdict_only(bank=1)
    await tb.verdict_only(bank=0)
    await tb.settle()
    assert [v["bank"] for v in tb.verdicts] == [1, 0]
    assert not any(v["passed"] for v in tb.verdicts)
    tb.clear()
    frames = [build_frame(GROUP_A, 5000, payload_bytes(18, i)) for i in range(6)]
    for i, frame in enumerate(frames):
        await tb.send(frame, bank=i & 1, verdict_gap=1, gap=0)
    await tb.settle()
    assert len(tb.verdicts) == 6 and all(v["passed"] for v in tb.verdicts)
    assert [v["bank"] for v in tb.verdicts] == [i & 1 for i in range(6)]
    assert len(tb.matches) == 6 and tb.events["packet"] == 6
    assert sum(w["eop"] for w in tb.words) == 6


@cocotb.test()
async def host_during_frame(dut):
    """A feed write waits out the header walk and never changes a matched frame."""
    tb = await setup(dut)
    frame = build_frame(GROUP_A, 5000, payload_bytes(200, 8))
    for delay, label in [(5, "header"), (20, "payload")]:
        tb.clear()
        sender = cocotb.start_soon(tb.send(frame))
        for _ in range(delay):
            await RisingEdge(dut.clk)
        new_mult = 100 + delay
        await tb.write_feed(0, group=GROUP_A, port=5000, multiplier=new_mult)
        ack_cycle = tb.cycle
        await sender
        await tb.settle()
        assert len(tb.matches) == 1 and tb.events["packet"] == 1, label
        assert tb.matches[0]["mult"] != new_mult, "%s: matched frame saw the new entry" % label
        assert ack_cycle > tb.matches[0]["cycle"], "%s: write landed inside the header" % label
        await tb.check(frame, label="after write in " + label)
        assert tb.matches[0]["mult"] == new_mult


@cocotb.test()
async def fields_past_frame_end(dut):
    """Frames that end before their EtherType, protocol or UDP length count nothing."""
    tb = await setup(dut)
    frame = build_frame(GROUP_A, 5000, payload_bytes(40, 9))
    for n, label in [(18, "protocol in the idle lanes"), (12, "EtherType in the FCS"),
                     (36, "UDP length in the FCS")]:
        exp = await tb.check(with_fcs(frame[:n]), mac_pass=False, label=label)
        assert exp["event"] is None, "%s: model says %s" % (label, exp["event"])
        assert not any(tb.events.values()), "%s: events %s" % (label, tb.events)
    exp = await tb.check(frame, mac_pass=False, cut_at=40, verdict_gap=0, label="aborted")
    assert exp["event"] is None and exp["withdrawn"]
    assert not any(tb.events.values()), "aborted: events %s" % tb.events

    # Every frame end around the header fields, with and without a tag
    for vlan in (False, True):
        for ihl in (5, 6):
            frame = build_frame(GROUP_A, 5000, payload_bytes(40, 10), vlan=vlan, ihl=ihl)
            other = build_frame(GROUP_A, 5000, payload_bytes(40, 10), vlan=vlan, ihl=ihl,
                                ethertype=0x86DD)
            udp_port = len(frame) - 4 - 40 - 6
            for n in range(10, udp_port + 10):
                label = "vlan %d ihl %d n %d" % (vlan, ihl, n)
                exp = await tb.check(with_fcs(frame[:n]), mac_pass=False, label=label)
                assert (exp["event"] == "packet") == (n >= udp_port + 4), label
                if n <= 17 + 4 * vlan:
                    await tb.check(with_fcs(other[:n]), mac_pass=False, label=label + " IPv6")
            # The UDP length's own bytes taken as FCS, the next word absent or partial
            for n in range(udp_port + 4, udp_port + 9):
                label = "vlan %d ihl %d cut %d" % (vlan, ihl, n)
                exp = await tb.check(frame, mac_pass=False, cut_at=n, verdict_gap=0,
                                     label=label)
                assert bool(exp.get("withdrawn")) == (n < udp_port + 8), label
    exp = await tb.check(with_fcs(build_frame(GROUP_A, 5000, b"")[:42]), label="no payload")
    assert exp["event"] == "packet" and not exp["truncated"]


@cocotb.test()
async def type_valid_reset(dut):
    """After reset every feed entry is invalid with no TYPE_VALID bit, whatever it held."""
    tb = ParserTb(dut)
    await tb.start()

    async def read_back(label):
        for index in range(64):
            entry = await tb.host(FEED_TABLE, index)
            assert not entry >> 48 & 1, "%s: FEED[%d] valid" % (label, index)
            assert entry >> 160 == 0, "%s: FEED[%d] TYPE_VALID %08x" % (
                label, index, entry >> 160)
            assert await tb.host(SEQ_TABLE, index) == 0, "%s: SEQ[%d]" % (label, index)

    await read_back("power-up")
    for index in range(64):
        await tb.host(FEED_TABLE, index, write=True, wdata=(1 << 192) - 1)
    await tb.write_feed(1, group=GROUP_B, port=6000, seq_en=True, type_valid=0xFFFFFFFF)
    await tb.check(build_frame(GROUP_B, 6000, struct.pack(">I", 40) + payload_bytes(20, 11)),
                   label="before reset")
    await tb.check_seq_table(1)
    await tb.reset()
    await read_back("second reset")


@cocotb.test()
async def sequence_wrap(dut):
    """Narrow sequence numbers wrap, and gaps and repeats are judged in the field's width."""
    tb = await setup(dut)
    for width in (1, 2, 8):
        await tb.write_feed(5, group=GROUP_B, port=6001, seq_en=True, seq_offset=2,
                            seq_width=width, seq_le=width == 2)
        top = 1 << (8 * width)
        half = top >> 1
        steps = [
            (top - 2, None), (top - 1, None), (0, None), (1, None), (2, None),
            (top - 1, "seq_repeat"), (top - 3, "seq_repeat"), (5, "seq_gap"),
            (5 + half, "seq_gap"), (6, "seq_repeat"), (half + 5, "seq_repeat"),
            (top - 2, "seq_gap"), (1, "seq_gap"), (top - 1, "seq_repeat"), (2, None),
        ]
        for seq, event in steps:
            raw = seq.to_bytes(width, "little" if width == 2 else "big")
            frame = build_frame(GROUP_B, 6001, payload_bytes(2, 12) + raw + payload_bytes(9, 13))
            label = "width %d seq %x" % (width, seq)
            await tb.check(frame, label=label)
            got = [name for name in ("seq_gap", "seq_repeat") if tb.events[name]]
            assert got == ([event] if event else []), "%s: %s" % (label, got)
            await tb.check_seq_table(5)
