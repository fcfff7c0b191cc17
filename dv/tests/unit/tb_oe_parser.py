"""Cocotb tests of amb_oe_parser on scapy frames, against a Python model of its checks."""

import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

CONNS = 16
CLOSED, ESTABLISHED = 0, 2
NOT_TCP, NO_CONN = 0, 1
WATCHDOG_CYCLES = 200000
LOCAL_IP = "10.0.0.2"
PEER_MAC, LOCAL_MAC = "02:00:00:00:00:10", "02:00:00:00:00:01"


def ip_value(text):
    return struct.unpack(">I", bytes(int(p) for p in text.split(".")))[0]


class Conn:
    def __init__(self, index, state, peer_ip, peer_port, local_port):
        self.index = index
        self.state = state
        self.peer_ip = peer_ip
        self.peer_port = peer_port
        self.local_port = local_port


def default_conns():
    conns = []
    for index in range(CONNS):
        state = ESTABLISHED if index < 12 else CLOSED
        conns.append(Conn(index, state, f"10.1.0.{index % 5 + 1}", 30000 + index, 5000 + index))
    # Two entries with the same tuple, the lower one wins
    conns[9].peer_ip, conns[9].peer_port, conns[9].local_port = "10.1.0.4", 30003, 5003
    return conns


# Frames

def tcp_frame(conn, payload=b"", flags="PA", seq=1000, ack=2000, window=4096, options=None,
              vlan=None, ip_options=None, src=None, sport=None, dport=None, **ip_args):
    pkt = Ether(dst=LOCAL_MAC, src=PEER_MAC)
    if vlan is not None:
        pkt = pkt / Dot1Q(vlan=vlan)
    ip = IP(src=src or conn.peer_ip, dst=LOCAL_IP, options=ip_options or [], **ip_args)
    tcp = TCP(sport=conn.peer_port if sport is None else sport,
              dport=conn.local_port if dport is None else dport, seq=seq, ack=ack,
              flags=flags, window=window, options=options or [])
    pkt = pkt / ip / tcp
    if payload:
        pkt = pkt / Raw(payload)
    return pad(bytes(pkt))


def pad(frame):
    return frame + bytes(max(0, 60 - len(frame)))


def ones_sum(data):
    if len(data) % 2:
        data = data + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def patch(frame, offset, data):
    frame = bytearray(frame)
    frame[offset:offset + len(data)] = data
    return bytes(frame)


def ip_offset(frame):
    return 18 if frame[12:14] == b"\x81\x00" else 14


def fix_ip_checksum(frame):
    off = ip_offset(frame)
    ihl = frame[off] & 0xF
    header = bytearray(frame[off:off + 4 * ihl])
    header[10:12] = b"\x00\x00"
    header[10:12] = struct.pack(">H", (~ones_sum(bytes(header))) & 0xFFFF)
    return patch(frame, off, bytes(header))


def fix_tcp_checksum(frame):
    off = ip_offset(frame)
    ihl = frame[off] & 0xF
    total = struct.unpack(">H", frame[off + 2:off + 4])[0]
    tcp = bytearray(frame[off + 4 * ihl:off + total])
    tcp[16:18] = b"\x00\x00"
    pseudo = frame[off + 12:off + 20] + bytes([0, 6]) + struct.pack(">H", len(tcp))
    tcp[16:18] = struct.pack(">H", (~ones_sum(pseudo + bytes(tcp))) & 0xFFFF)
    return patch(frame, off + 4 * ihl, bytes(tcp))


# Reference model of the parser, from the interface specification

def walk_mss(options):
    """MSS of the option list: kinds 0 and 1, others length-coded, last MSS wins."""
    index, mss = 0, None
    while index < len(options):
        kind = options[index]
        if kind == 0:
            break
        if kind == 1:
            index += 1
            continue
        if index + 1 >= len(options):
            break
        length = options[index + 1]
        if length < 2:
            break
        if kind == 2 and length == 4 and index + 3 < len(options):
            mss = (options[index + 2] << 8) | options[index + 3]
        index += length
    return mss


def predict(frame, mac_pass, conns):
    """Expected header, payload, end, raw and counter outputs of one frame (FCS excluded)."""
    out = dict(hdr=None, payload=None, end_pass=None, keep=False, kind=NOT_TCP,
               raw_len=len(frame), event=None)
    off = 14
    etype = struct.unpack(">H", frame[12:14])[0]
    if etype == 0x8100:
        off = 18
        etype = struct.unpack(">H", frame[16:18])[0]
    if etype != 0x0800:
        out["keep"] = mac_pass
        return out
    ip = frame[off:]
    version, ihl = ip[0] >> 4, ip[0] & 0xF
    total = struct.unpack(">H", ip[2:4])[0]
    ip_err = (version != 4 or ihl < 5 or total < 4 * max(ihl, 5) or len(ip) < 4 * max(ihl, 5)
              or ones_sum(ip[:4 * ihl]) != 0xFFFF)
    if ip_err:
        out["event"] = "ip_csum" if mac_pass else None
        return out
    flags_frag = struct.unpack(">H", ip[6:8])[0]
    if flags_frag & 0x3FFF:
        out["event"] = "fragment" if mac_pass else None
        return out
    if ip[9] != 6:
        out["keep"] = mac_pass
        return out
    out["kind"] = NO_CONN
    tcp_total = total - 4 * ihl
    tcp = ip[4 * ihl:]
    doff = tcp[12] >> 4
    doff_ok = doff >= 5 and 4 * doff <= tcp_total
    malformed = not doff_ok or total > len(ip)
    csum_ok = (not malformed) and ones_sum(
        ip[12:20] + bytes([0, 6]) + struct.pack(">H", tcp_total) + ip[4 * ihl:total]) == 0xFFFF
    sport, dport = struct.unpack(">HH", tcp[0:4])
    src = struct.unpack(">I", ip[12:16])[0]
    match = None
    for conn in conns:
        if conn.state != CLOSED and ip_value(conn.peer_ip) == src and \
                conn.peer_port == sport and conn.local_port == dport:
            match = conn.index
            break
    if malformed:
        out["event"] = "malformed" if mac_pass else None
    elif not csum_ok:
        out["event"] = "tcp_csum" if mac_pass else None
    if match is None:
        out["keep"] = mac_pass and out["event"] is None
        return out
    if not doff_ok or 4 * ihl + 4 * doff > len(ip):
        return out
    seq, ack = struct.unpack(">II", tcp[4:12])
    flags = tcp[13] & 0x3F
    window = struct.unpack(">H", tcp[14:16])[0]
    mss = walk_mss(tcp[20:4 * doff]) if flags & 0x02 else None
    length = (tcp_total - 4 * doff) & 0x7FF
    out["hdr"] = dict(conn=match, seq=seq, ack=ack, flags=flags, wnd=window,
                      mss_valid=int(mss is not None), mss=mss, len=length)
    out["payload"] = ip[4 * ihl + 4 * doff:total]
    out["end_pass"] = int(mac_pass and out["event"] is None)
    return out


# Testbench

class ParserTb:
    def __init__(self, dut, conns=None):
        self.dut = dut
        self.conns = conns or default_conns()
        self.cycle = 0
        self.hdrs, self.ends, self.raws, self.events = [], [], [], []
        self.payloads = []
        self.raw_words = []
        self.frames = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self.watchdog())
        for name in ("rxm_valid", "rxm_sof", "rxm_verdict_valid", "rxm_verdict_pass"):
            getattr(dut, name).value = 0
        dut.rxm_data.value = 0
        dut.rxm_be.value = 0
        dut.rxm_offset.value = 0
        self.apply_conns()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    def apply_conns(self):
        state = peer_ip = peer_port = local_port = 0
        for conn in self.conns:
            state |= conn.state << (4 * conn.index)
            peer_ip |= ip_value(conn.peer_ip) << (32 * conn.index)
            peer_port |= conn.peer_port << (16 * conn.index)
            local_port |= conn.local_port << (16 * conn.index)
        self.dut.con_state.value = state
        self.dut.or_peer_ip.value = peer_ip
        self.dut.or_peer_port.value = peer_port
        self.dut.or_local_port.value = local_port

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog expired")

    async def monitor(self):
        dut = self.dut
        segment = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.prs_hdr_valid.value):
                segment = bytearray()
                self.payloads.append(segment)
                self.hdrs.append(dict(
                    conn=int(dut.prs_conn.value), seq=int(dut.prs_seq.value),
                    ack=int(dut.prs_ack.value), flags=int(dut.prs_flags.value),
                    wnd=int(dut.prs_wnd.value), mss_valid=int(dut.prs_mss_valid.value),
                    mss=int(dut.prs_mss.value) if int(dut.prs_mss_valid.value) else None,
                    len=int(dut.prs_len.value)))
            if int(dut.prs_pay_valid.value):
                assert segment is not None, "payload word outside a segment"
                data = int(dut.prs_pay_data.value).to_bytes(4, "little")
                be = int(dut.prs_pay_be.value)
                segment.extend(data[lane] for lane in range(4) if be >> lane & 1)
            if int(dut.prs_end_valid.value):
                self.ends.append(int(dut.prs_end_pass.value))
                segment = None
            if int(dut.prs_raw_valid.value):
                if int(dut.prs_raw_sof.value):
                    self.raw_words = []
                self.raw_words.append(int(dut.prs_raw_data.value).to_bytes(4, "little"))
            if int(dut.prs_raw_end.value):
                length = int(dut.prs_raw_len.value)
                self.raws.append(dict(keep=int(dut.prs_raw_keep.value),
                                      kind=int(dut.prs_raw_kind.value), len=length,
                                      data=b"".join(self.raw_words)[:length],
                                      words=len(self.raw_words)))
                self.raw_words = []
            for name in ("ip_csum", "tcp_csum", "fragment", "malformed"):
                if int(getattr(dut, f"prs_ev_{name}").value):
                    self.events.append(name)

    async def send(self, frame, mac_pass=True, gap=4):
        """Drive one frame as the receive MAC presents it: FCS included, verdict after."""
        dut = self.dut
        self.frames.append((frame, mac_pass))
        stream = frame + bytes(random.getrandbits(8) for _ in range(4))
        words = [stream[i:i + 4] for i in range(0, len(stream), 4)]
        for index, word in enumerate(words):
            await RisingEdge(dut.clk)
            dut.rxm_valid.value = 1
            dut.rxm_sof.value = int(index == 0)
            dut.rxm_offset.value = 4 * index
            dut.rxm_be.value = (1 << len(word)) - 1
            dut.rxm_data.value = int.from_bytes(word.ljust(4, b"\x00"), "little")
        await RisingEdge(dut.clk)
        dut.rxm_valid.value = 0
        dut.rxm_sof.value = 0
        # The MAC's verdict comes one cycle after a short last word, two after a full one
        if len(words[-1]) == 4:
            await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 1
        dut.rxm_verdict_pass.value = int(mac_pass)
        await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 0
        dut.rxm_verdict_pass.value = 0
        for _ in range(gap - 1):
            await RisingEdge(dut.clk)

    async def drain(self, cycles=20):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    def check(self):
        """Compare everything seen with the model, frame by frame in order."""
        hdrs, ends, raws, events = [], [], [], []
        payloads = []
        for frame, mac_pass in self.frames:
            want = predict(frame, mac_pass, self.conns)
            if want["hdr"] is not None:
                hdrs.append(want["hdr"])
                payloads.append(want["payload"])
                ends.append(want["end_pass"])
            if len(frame) + 4 > 4:
                raws.append(dict(keep=int(want["keep"]), kind=want["kind"],
                                 len=want["raw_len"], data=frame,
                                 words=(want["raw_len"] + 3) // 4))
            if want["event"]:
                events.append(want["event"])
        assert len(self.hdrs) == len(hdrs), f"{len(self.hdrs)} headers, expected {len(hdrs)}"
        for index, (got, want) in enumerate(zip(self.hdrs, hdrs)):
            assert got == want, f"header {index}: {got} != {want}"
        assert self.ends == ends, f"ends {self.ends} != {ends}"
        for index, (got, want, passed) in enumerate(zip(self.payloads, payloads, ends)):
            if passed:
                assert bytes(got) == want, f"payload {index}: {bytes(got).hex()} != {want.hex()}"
        assert len(self.raws) == len(raws), f"{len(self.raws)} raw frames, expected {len(raws)}"
        for index, (got, want) in enumerate(zip(self.raws, raws)):
            for key in ("keep", "len", "words", "data"):
                assert got[key] == want[key], f"raw {index} {key}: {got[key]} != {want[key]}"
            if want["keep"]:
                assert got["kind"] == want["kind"], f"raw {index} kind"
        assert self.events == events, f"events {self.events} != {events}"


def good_segment(conn, **args):
    return fix_tcp_checksum(fix_ip_checksum(tcp_frame(conn, **args)))


def random_payload(limit=200):
    return bytes(random.getrandbits(8) for _ in range(random.randint(0, limit)))


@cocotb.test()
async def matched_segments(dut):
    """Segments of open connections, with and without a tag, options and padding."""
    random.seed(11)
    tb = ParserTb(dut)
    await tb.start()
    for length in list(range(0, 13)) + [40, 63, 64, 65, 500, 1460]:
        conn = tb.conns[length % 9]
        payload = bytes(random.getrandbits(8) for _ in range(length))
        await tb.send(tcp_frame(conn, payload=payload, seq=random.getrandbits(32),
                                ack=random.getrandbits(32), window=random.getrandbits(16)))
        await tb.send(tcp_frame(conn, payload=payload, vlan=5, flags="FA"))
    await tb.drain()
    tb.check()
    assert len(tb.hdrs) == 38 and all(tb.ends)


@cocotb.test()
async def options_and_mss(dut):
    """TCP and IPv4 options: the MSS of a SYN is found past NOPs and other options."""
    random.seed(12)
    tb = ParserTb(dut)
    await tb.start()
    conn = tb.conns[3]
    option_sets = [
        [("MSS", 1400)],
        [("NOP", None), ("NOP", None), ("MSS", 536)],
        [("WScale", 7), ("MSS", 1460), ("SAckOK", b"")],
        [("Timestamp", (1, 2)), ("NOP", None), ("MSS", 9000)],
        [("SAckOK", b""), ("Timestamp", (5, 6)), ("NOP", None), ("WScale", 2), ("MSS", 1200)],
        [("NOP", None), ("NOP", None), ("NOP", None), ("MSS", 777)],
        [("Timestamp", (7, 8))],
        [("EOL", None), ("MSS", 1000)],
    ]
    for options in option_sets:
        await tb.send(tcp_frame(conn, flags="SA", options=options))
        await tb.send(tcp_frame(conn, flags="A", options=options, payload=b"abc"))
        await tb.send(tcp_frame(conn, flags="S", options=options, vlan=9,
                                ip_options=[IPOption(b"\x01\x01\x01\x00")]))
    await tb.send(tcp_frame(conn, flags="SA", ip_options=[IPOption(b"\x01" * 8)], payload=b"xyz12"))
    await tb.drain()
    tb.check()
    found = [hdr["mss"] for hdr in tb.hdrs if hdr["mss_valid"]]
    assert 1400 in found and 777 in found and 1000 not in found


@cocotb.test()
async def raw_frames(dut):
    """Frames of no connection and frames that are not IPv4 TCP go to the raw port."""
    random.seed(13)
    tb = ParserTb(dut)
    await tb.start()
    conn = tb.conns[1]
    closed = tb.conns[13]
    await tb.send(pad(bytes(Ether(dst=LOCAL_MAC, src=PEER_MAC) / ARP(pdst=LOCAL_IP))))
    await tb.send(pad(bytes(Ether(dst=LOCAL_MAC, src=PEER_MAC) / IP(src="10.9.9.9", dst=LOCAL_IP)
                            / UDP(sport=1, dport=2) / Raw(b"hello"))))
    await tb.send(pad(bytes(Ether(dst=LOCAL_MAC, src=PEER_MAC) / Dot1Q(vlan=3)
                            / IP(src="10.9.9.9", dst=LOCAL_IP) / ICMP())))
    await tb.send(pad(bytes(Ether(dst=LOCAL_MAC, src=PEER_MAC, type=0x86DD) / Raw(bytes(70)))))
    await tb.send(tcp_frame(closed, payload=b"closed"))
    await tb.send(tcp_frame(conn, payload=b"wrong port", dport=1))
    await tb.send(tcp_frame(conn, payload=b"wrong addr", src="10.7.7.7"))
    await tb.send(tcp_frame(conn, payload=b"wrong sport", sport=2, vlan=100))
    await tb.send(tcp_frame(conn, payload=bytes(300)))
    await tb.send(tcp_frame(closed, payload=b"failed"), mac_pass=False)
    await tb.drain()
    tb.check()
    kept = [raw for raw in tb.raws if raw["keep"]]
    assert len(kept) == 8 and [raw["kind"] for raw in kept][-4:] == [NO_CONN] * 4


@cocotb.test()
async def receive_errors(dut):
    """Each check drops the frame and counts its reason, the first failure only."""
    random.seed(14)
    tb = ParserTb(dut)
    await tb.start()
    conn = tb.conns[2]
    good = good_segment(conn, payload=b"0123456789")
    ip_csum = patch(good, 24, bytes([good[24] ^ 0x40]))
    tcp_csum = patch(good, 14 + 20 + 16, bytes([good[50] ^ 0x01]))
    data_flip = patch(good, 14 + 40 + 3, bytes([good[57] ^ 0x80]))
    fragment = fix_ip_checksum(tcp_frame(conn, payload=b"frag", flags="A", frag=10))
    more = fix_ip_checksum(patch(tcp_frame(conn, payload=b"more"), 20, b"\x20\x00"))
    doff_small = fix_ip_checksum(patch(tcp_frame(conn, payload=b"doff"), 14 + 32, b"\x40"))
    doff_big = fix_ip_checksum(patch(tcp_frame(conn, payload=b"doff"), 14 + 32, b"\xF0"))
    too_long = fix_ip_checksum(patch(tcp_frame(conn, payload=b"long"), 16, b"\x05\xDC"))
    ihl_small = fix_ip_checksum(patch(tcp_frame(conn, payload=b"ihl"), 14, b"\x44"))
    version = fix_ip_checksum(patch(tcp_frame(conn, payload=b"ver"), 14, b"\x65"))
    udp_bad = patch(pad(bytes(Ether() / IP(src="1.2.3.4", dst=LOCAL_IP) / UDP())), 24, b"\x00")
    for frame in (good, ip_csum, tcp_csum, data_flip, fragment, more, doff_small, doff_big,
                  too_long, ihl_small, version, udp_bad):
        await tb.send(frame)
    await tb.send(good, mac_pass=False)
    await tb.send(ip_csum, mac_pass=False)
    await tb.drain()
    tb.check()
    assert tb.events == ["ip_csum", "tcp_csum", "tcp_csum", "fragment", "fragment", "malformed",
                         "malformed", "malformed", "ip_csum", "ip_csum", "ip_csum"]
    assert not any(raw["keep"] for raw in tb.raws[1:])


@cocotb.test()
async def line_rate(dut):
    """Minimum-size frames back to back with the shortest gap are all processed."""
    random.seed(15)
    tb = ParserTb(dut)
    await tb.start()
    for index in range(60):
        conn = tb.conns[index % 12]
        kind = index % 4
        if kind == 0:
            frame = good_segment(conn, payload=b"", flags="A", seq=index)
        elif kind == 1:
            frame = good_segment(conn, payload=bytes([index] * 6), seq=index, vlan=1)
        elif kind == 2:
            frame = pad(bytes(Ether(dst=LOCAL_MAC, src=PEER_MAC) / ARP()))
        else:
            frame = good_segment(conn, payload=b"z", flags="FA", seq=index)
        await tb.send(frame, gap=3)
    await tb.drain()
    tb.check()
    assert len(tb.hdrs) == 45 and len(tb.raws) == 60


@cocotb.test()
async def random_mix(dut):
    """Random segments, raw frames and errors with random gaps and MAC verdicts."""
    random.seed(16)
    tb = ParserTb(dut)
    await tb.start()
    for _ in range(300):
        conn = random.choice(tb.conns)
        choice = random.random()
        vlan = random.choice([None, None, 7])
        if choice < 0.6:
            options = random.choice([[], [("NOP", None), ("MSS", random.randint(1, 65535))],
                                     [("Timestamp", (1, 2))]])
            frame = tcp_frame(conn, payload=random_payload(300), vlan=vlan, options=options,
                              flags=random.choice(["A", "PA", "SA", "S", "FA", "RA"]),
                              seq=random.getrandbits(32), ack=random.getrandbits(32),
                              window=random.getrandbits(16))
        elif choice < 0.75:
            frame = pad(bytes(Ether(dst=LOCAL_MAC, src=PEER_MAC) / IP(src="10.3.3.3", dst=LOCAL_IP)
                              / UDP() / Raw(random_payload(100))))
        else:
            frame = tcp_frame(conn, payload=random_payload(100), vlan=vlan)
            offset = random.randrange(14, len(frame))
            frame = patch(frame, offset, bytes([frame[offset] ^ (1 << random.randrange(8))]))
        await tb.send(frame, mac_pass=random.random() > 0.1, gap=random.choice([4, 4, 5, 9]))
    await tb.drain()
    tb.check()
    assert len(tb.hdrs) > 100
