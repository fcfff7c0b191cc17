"""Cocotb tests of amb_rg_parser, driving the receive MAC stream and the pins with scapy
frames."""

import random
import struct
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.layers.inet import ICMP, IP, TCP, UDP
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

TABLE_SESSION = 0
WATCHDOG_CYCLES = 100000

HEADER, IP_CSUM, TRUNCATED = 5, 6, 7
INB = {"ok": 0, "preamble": 1, "init": 2, "abort": 3, "runt": 4, "oversize": 5, "fcs": 6}
EVENT_OF = {"preamble": "preamble_err", "init": "init_drop", "abort": "abort", "runt": "runt",
            "oversize": "oversize", "fcs": "fcs_err"}

GATEWAY = "10.0.0.1"
SOURCE = "10.1.0.7"


# Session entries in the SESSION layout

SESSION_FIELDS = {
    "dst_addr": (0, 32), "dst_port": (32, 16), "src_port": (48, 16), "enable": (64, 1),
    "tcp": (65, 1), "any_src": (66, 1), "unknown_pass": (67, 1), "key_space": (72, 8),
    "multiplier": (80, 16), "first_offset": (96, 9), "len_offset": (112, 3), "len_w2": (115, 1),
    "len_le": (116, 1), "type_offset": (120, 3), "type_w2": (123, 1), "type_le": (124, 1),
    "len_adjust": (128, 10), "buy_code": (144, 16), "sell_code": (160, 16),
    "rate_refill": (176, 16), "rate_burst": (192, 16),
}


def ip_value(text):
    return struct.unpack(">I", bytes(int(p) for p in text.split(".")))[0]


def session_entry(dst_port, src_port=0, dst_addr=GATEWAY, enable=1, tcp=0, any_src=0, **extra):
    values = dict(dst_addr=ip_value(dst_addr), dst_port=dst_port, src_port=src_port,
                  enable=enable, tcp=tcp, any_src=any_src, key_space=0x21, multiplier=3,
                  first_offset=2, len_offset=1, len_w2=1, type_offset=3, len_adjust=0x3FF,
                  buy_code=0x42, sell_code=0x53, rate_refill=100, rate_burst=7)
    values.update(extra)
    entry = 0
    for name, value in values.items():
        lsb, width = SESSION_FIELDS[name]
        entry |= (value & ((1 << width) - 1)) << lsb
    return entry


def session_field(entry, name):
    lsb, width = SESSION_FIELDS[name]
    return (entry >> lsb) & ((1 << width) - 1)


def session_masked(entry):
    out = 0
    for lsb, width in SESSION_FIELDS.values():
        out |= entry & (((1 << width) - 1) << lsb)
    return out


# Frames

def udp_frame(dport, sport=40000, payload=b"", vlan=None, dst=GATEWAY, options=b"", **ip_args):
    pkt = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if vlan is not None:
        pkt = pkt / Dot1Q(vlan=vlan)
    pkt = pkt / IP(src=SOURCE, dst=dst, options=options, **ip_args) / UDP(sport=sport, dport=dport)
    return bytes(pkt / Raw(payload)) if payload else bytes(pkt)


def tcp_frame(dport, sport=40001, payload=b"", seq=1000, flags="PA", vlan=None, dst=GATEWAY,
              tcp_options=None, **ip_args):
    pkt = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if vlan is not None:
        pkt = pkt / Dot1Q(vlan=vlan)
    tcp = TCP(sport=sport, dport=dport, seq=seq, flags=flags, options=tcp_options or [])
    pkt = pkt / IP(src=SOURCE, dst=dst, **ip_args) / tcp
    return bytes(pkt / Raw(payload)) if payload else bytes(pkt)


def pad(frame, size=60):
    return frame + bytes(max(0, size - len(frame)))


def with_fcs(frame):
    return frame + (zlib.crc32(frame) & 0xFFFFFFFF).to_bytes(4, "little")


def patch(frame, offset, data):
    frame = bytearray(frame)
    frame[offset:offset + len(data)] = data
    return bytes(frame)


def ip_checksum(header):
    total = 0
    for i in range(0, len(header), 2):
        total += (header[i] << 8) | header[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return (~total) & 0xFFFF


def fix_ip_checksum(frame, ip_start=14):
    ihl = frame[ip_start] & 0xF
    header = bytearray(frame[ip_start:ip_start + 4 * ihl])
    header[10:12] = b"\x00\x00"
    header[10:12] = struct.pack(">H", ip_checksum(bytes(header)))
    return patch(frame, ip_start, bytes(header))


# Reference model of the parser, from the interface specification

def be16(data, i):
    return (data[i] << 8) | data[i + 1]


def expect(wire, sessions):
    """Header outcome of the bytes the MAC delivers (the frame and its FCS).

    Returns a dict with reason, arp, session (matched index or None), tcp facts,
    pl_len and the payload range in frame offsets.
    """
    n = len(wire) - 4
    out = dict(reason=0, arp=False, session=None, tcp=False, syn=False, rst=False, fin=False,
               seq=0, pl_len=0, pay=None, decide=None)
    if len(wire) < 14:
        return out
    etype, ip_start = be16(wire, 12), 14
    if etype == 0x8100:
        if len(wire) < 18:
            return out
        etype, ip_start = be16(wire, 16), 18
        if etype == 0x8100:
            out["reason"] = HEADER
            return out
    if etype == 0x0806:
        out["arp"] = True
        return out
    if etype != 0x0800:
        return out
    have = lambda count: ip_start + count <= len(wire)  # noqa: E731
    header = False
    if not have(1):
        out["reason"] = HEADER
        return out
    version, ihl = wire[ip_start] >> 4, wire[ip_start] & 0xF
    if version != 4 or ihl < 5 or n < ip_start + 4 * ihl:
        header = True
    total = be16(wire, ip_start + 2) if have(4) else 0
    frag = be16(wire, ip_start + 6) if have(8) else 0
    proto = wire[ip_start + 9] if have(10) else None
    if frag & 0x3FFF or total < 4 * ihl:
        header = True
    rest = total - 4 * ihl
    l4 = ip_start + 4 * ihl
    if proto == 17 and rest < 8:
        header = True
    if proto == 6 and rest < 20:
        header = True
    if proto == 17 and l4 + 6 <= len(wire) and be16(wire, l4 + 4) != rest:
        header = True
    doff = wire[l4 + 12] >> 4 if (proto == 6 and l4 + 13 <= len(wire)) else None
    if doff is not None and (doff < 5 or 4 * doff > rest):
        header = True
    csum_ok = ihl >= 5 and ip_checksum(wire[ip_start:ip_start + 4 * ihl]) == 0 \
        if n >= ip_start + 4 * ihl else False
    if header:
        out["reason"] = HEADER
    elif not csum_ok:
        out["reason"] = IP_CSUM
    elif n < ip_start + total:
        out["reason"] = TRUNCATED

    # Session match and the word that decides it
    if header or not csum_ok or proto not in (6, 17):
        return out
    fields_end = l4 + (14 if proto == 6 else 6)
    if fields_end > len(wire):
        return out
    dst = struct.unpack(">I", wire[ip_start + 16:ip_start + 20])[0]
    sport, dport = be16(wire, l4), be16(wire, l4 + 2)
    index = None
    for i in range(32):
        e = sessions.get(i, 0)
        if not session_field(e, "enable") or session_field(e, "dst_addr") != dst:
            continue
        if session_field(e, "dst_port") != dport or session_field(e, "tcp") != (proto == 6):
            continue
        wildcard = session_field(e, "any_src") and not session_field(e, "tcp")
        if session_field(e, "src_port") != sport and not wildcard:
            continue
        index = i
        break
    if index is None:
        return out
    out["session"] = index
    out["entry"] = sessions.get(index, 0)
    # Frame offset of the last byte of the deciding field
    out["decide"] = l4 + (13 if proto == 6 else 3)
    if proto == 6:
        out["tcp"] = True
        flags = wire[l4 + 13]
        out["fin"], out["syn"], out["rst"] = bool(flags & 1), bool(flags & 2), bool(flags & 4)
        out["seq"] = struct.unpack(">I", wire[l4 + 4:l4 + 8])[0]
        start = l4 + 4 * doff
    else:
        start = l4 + 8
    out["pl_len"] = min(ip_start + total - start, 0x7FF)
    out["pay"] = (start, ip_start + total)
    return out


# Testbench

class ParserTb:

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sessions = {}
        self.pl_words = []
        self.sess = []
        self.facts = []
        self.acks = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self.watchdog())
        for name in ["rxm_valid", "rxm_sof", "rxm_verdict_valid", "rxm_verdict_pass",
                     "rxm_ev_preamble_err", "rxm_ev_init_drop", "rxm_ev_abort", "rxm_ev_runt",
                     "rxm_ev_oversize", "rxm_ev_fcs_err", "rr_rp_req", "rr_tbl_we"]:
            getattr(dut, name).value = 0
        dut.rxm_data.value = 0
        dut.rxm_be.value = 0
        dut.xgmii_rxc.value = 0xF
        dut.rxm_offset.value = 0
        dut.rr_tbl_table.value = 0
        dut.rr_tbl_index.value = 0
        dut.rr_tbl_wdata.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: test ran past {WATCHDOG_CYCLES} cycles")

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rp_pl_valid.value):
                self.pl_words.append(dict(
                    cycle=self.cycle, data=int(dut.rp_pl_data.value), be=int(dut.rp_pl_be.value),
                    offset=int(dut.rp_pl_offset.value), last=int(dut.rp_pl_last.value),
                    trunc=int(dut.rp_pl_trunc.value)))
            if int(dut.rp_sess_valid.value):
                self.sess.append(dict(cycle=self.cycle, index=int(dut.rp_sess_index.value),
                                      entry=int(dut.rp_sess_entry.value),
                                      pl_len=int(dut.rp_sess_pl_len.value)))
            if int(dut.rp_fact_valid.value):
                self.facts.append(dict(
                    cycle=self.cycle, inbound=int(dut.rp_fact_inbound.value),
                    reason=int(dut.rp_fact_reason.value), checked=int(dut.rp_fact_checked.value),
                    arp=int(dut.rp_fact_arp.value), session=int(dut.rp_fact_session.value),
                    tcp=int(dut.rp_fact_tcp.value), syn=int(dut.rp_fact_syn.value),
                    rst=int(dut.rp_fact_rst.value), fin=int(dut.rp_fact_fin.value),
                    seq=int(dut.rp_fact_seq.value), pl_len=int(dut.rp_fact_pl_len.value)))
            if int(dut.rp_tbl_ack.value):
                self.acks.append(dict(cycle=self.cycle, rdata=int(dut.rp_tbl_rdata.value)))

    async def clock(self):
        await RisingEdge(self.dut.clk)
        return self.cycle + 1

    # Host port

    async def table(self, index, entry=None, wait_cycles=None):
        """One SESSION command: the request stays up until the ack. Returns (ack cycle, rdata)."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rr_rp_req.value = 1
        dut.rr_tbl_we.value = int(entry is not None)
        dut.rr_tbl_table.value = TABLE_SESSION
        dut.rr_tbl_index.value = index
        dut.rr_tbl_wdata.value = entry or 0
        seen = len(self.acks)
        while len(self.acks) == seen:
            await RisingEdge(dut.clk)
            await ReadOnly()
        await RisingEdge(dut.clk)
        dut.rr_rp_req.value = 0
        dut.rr_tbl_we.value = 0
        ack = self.acks[seen]
        return ack["cycle"], ack["rdata"]

    async def write_session(self, index, entry):
        await self.table(index, entry)
        refused = session_field(entry, "tcp") and session_field(entry, "any_src")
        if not refused:
            self.sessions[index] = session_masked(entry)

    # Receive MAC stream

    async def send(self, frame, inbound="ok", cut=None, gap=2, verdict_gap=1, host=None):
        """Drive one frame's words (frame bytes and FCS) and its verdict.

        cut stops the words early, as for an abort or an over-length frame.
        host, if given, is started as a coroutine when the first word goes out.
        Returns the record of the frame for checking.
        """
        dut = self.dut
        wire = with_fcs(frame)
        # The MAC drops the word that aborts a frame, so a cut frame ends on a whole word
        words = wire if cut is None else wire[:cut - cut % 4]
        # The four bytes before an abort count as its FCS, but an over-length frame goes on
        # with data on the pins after the MAC has stopped
        ended = inbound != "oversize"
        if cut is None:
            real = frame
        else:
            real = words[:max(0, len(words) - 4)] if ended else words
        rec = dict(frame=frame, wire=wire, delivered=words, real=real, inbound=inbound,
                   word_cycles=[], ended=ended)

        # Control lanes on the pins, two cycles ahead of the MAC words
        pins = [0] * ((len(words) + 3) // 4)
        if cut is None:
            lanes = len(wire) % 4
            if lanes == 0:
                pins.append(0xF)
            else:
                pins[-1] = 0xF & ~((1 << lanes) - 1)
        after = 0xF if ended else 0

        def drive_pins(index):
            dut.xgmii_rxc.value = pins[index] if index < len(pins) else after

        for index in range(2):
            await RisingEdge(dut.clk)
            drive_pins(index)
        for k, offset in enumerate(range(0, len(words), 4)):
            chunk = words[offset:offset + 4]
            await RisingEdge(dut.clk)
            if offset == 0 and host is not None:
                cocotb.start_soon(host)
            dut.rxm_valid.value = 1
            dut.rxm_sof.value = int(offset == 0)
            dut.rxm_offset.value = offset
            dut.rxm_data.value = int.from_bytes(chunk.ljust(4, b"\x00"), "little")
            dut.rxm_be.value = (1 << len(chunk)) - 1
            drive_pins(k + 2)
            rec["word_cycles"].append(self.cycle + 1)
        await RisingEdge(dut.clk)
        dut.rxm_valid.value = 0
        dut.rxm_sof.value = 0
        drive_pins(len(pins))
        for _ in range(verdict_gap - 1):
            await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 1
        dut.rxm_verdict_pass.value = int(inbound == "ok")
        for kind, name in EVENT_OF.items():
            getattr(dut, f"rxm_ev_{name}").value = int(inbound == kind)
        rec["verdict_cycle"] = self.cycle + 1
        await RisingEdge(dut.clk)
        dut.rxm_verdict_valid.value = 0
        dut.rxm_verdict_pass.value = 0
        for name in EVENT_OF.values():
            getattr(dut, f"rxm_ev_{name}").value = 0
        for _ in range(gap):
            await RisingEdge(dut.clk)
        rec["expect"] = expect(words, self.sessions)
        return rec

    async def settle(self):
        for _ in range(4):
            await RisingEdge(self.dut.clk)

    # Checks

    def check(self, recs):
        """Compare every output with the model, frame by frame, cycle by cycle."""
        errors = []
        facts = list(self.facts)
        sess = list(self.sess)
        words = list(self.pl_words)
        if len(facts) != len(recs):
            errors.append(f"{len(facts)} facts for {len(recs)} frames")
        for i, rec in enumerate(recs):
            exp = rec["expect"]
            tag = f"frame {i} ({len(rec['frame'])} bytes)"
            fact = facts[i] if i < len(facts) else None
            if fact is None:
                continue
            if fact["cycle"] != rec["verdict_cycle"] + 1:
                errors.append(f"{tag}: fact in cycle {fact['cycle']}, verdict {rec['verdict_cycle']}")
            checked = exp["session"] is not None and exp["reason"] == 0
            want = dict(inbound=INB[rec["inbound"]], reason=exp["reason"], checked=int(checked),
                        arp=int(exp["arp"]), session=exp["session"] if checked else 0,
                        tcp=int(checked and exp["tcp"]), syn=int(checked and exp["syn"]),
                        rst=int(checked and exp["rst"]), fin=int(checked and exp["fin"]),
                        seq=exp["seq"] if checked and exp["tcp"] else 0,
                        pl_len=exp["pl_len"] if checked else 0)
            for key, value in want.items():
                if fact[key] != value:
                    errors.append(f"{tag}: fact {key} {fact[key]}, expected {value}")

            # Session pulse in the cycle after the deciding word
            last = rec["verdict_cycle"]
            first = rec["word_cycles"][0] if rec["word_cycles"] else last
            mine = [s for s in sess if first <= s["cycle"] <= last + 1]
            if exp["session"] is None:
                if mine:
                    errors.append(f"{tag}: unexpected session pulse {mine}")
            else:
                want_cycle = rec["word_cycles"][exp["decide"] // 4] + 1
                if len(mine) != 1:
                    errors.append(f"{tag}: {len(mine)} session pulses, expected 1")
                else:
                    s = mine[0]
                    if s["cycle"] != want_cycle:
                        errors.append(f"{tag}: session pulse in {s['cycle']}, expected {want_cycle}")
                    if s["index"] != exp["session"]:
                        errors.append(f"{tag}: session {s['index']}, expected {exp['session']}")
                    if s["entry"] != exp["entry"]:
                        errors.append(f"{tag}: session entry differs")
                    if s["pl_len"] != exp["pl_len"]:
                        errors.append(f"{tag}: session payload length {s['pl_len']}, "
                                      f"expected {exp['pl_len']}")

            # Payload words, one cycle after their MAC word
            mine = [w for w in words if first < w["cycle"] <= last + 1]
            errors += self.check_payload(tag, rec, mine)
        assert not errors, "\n".join(errors[:30])

    def check_payload(self, tag, rec, mine):
        exp = rec["expect"]
        errors = []
        if exp["session"] is None or exp["pay"] is None:
            if mine:
                errors.append(f"{tag}: {len(mine)} payload words without a session")
            return errors
        start, end = exp["pay"]
        delivered = rec["real"]
        if end <= start:
            if mine:
                errors.append(f"{tag}: payload words for an empty payload")
            return errors
        got = bytearray()
        for w in mine:
            lanes = [j for j in range(4) if (w["be"] >> j) & 1]
            if lanes and lanes != list(range(lanes[0], lanes[-1] + 1)):
                errors.append(f"{tag}: lanes {w['be']:04b} not contiguous")
            if lanes:
                word_index = rec["word_cycles"].index(w["cycle"] - 1)
                want_offset = word_index * 4 + lanes[0] - start
                if w["offset"] != want_offset:
                    errors.append(f"{tag}: payload offset {w['offset']}, expected {want_offset}")
            got += bytes((w["data"] >> 8 * j) & 0xFF for j in lanes)
        want = delivered[start:min(end, len(delivered))]
        if bytes(got) != want:
            errors.append(f"{tag}: payload {bytes(got).hex()} expected {want.hex()}")
        lasts = [w for w in mine if w["last"]]
        if len(lasts) != 1 or not mine or not mine[-1]["last"]:
            errors.append(f"{tag}: {len(lasts)} last words, not at the end")
        else:
            short = len(delivered) < end
            if lasts[0]["trunc"] != int(short):
                errors.append(f"{tag}: trunc {lasts[0]['trunc']}, expected {int(short)}")
            # A frame cut short ends with the word holding its last byte before the FCS, or
            # with its first payload word, and at its verdict when the MAC sent neither
            word = max((len(delivered) - 1) // 4, start // 4)
            if short and rec["ended"] and delivered and word < len(rec["word_cycles"]):
                want_cycle = rec["word_cycles"][word] + 1
                if lasts[0]["cycle"] != want_cycle:
                    errors.append(f"{tag}: last word in cycle {lasts[0]['cycle']}, "
                                  f"expected {want_cycle}")
        return errors


async def setup(dut, sessions=None):
    tb = ParserTb(dut)
    await tb.start()
    for index, entry in (sessions or {}).items():
        await tb.write_session(index, entry)
    return tb


def default_sessions():
    return {
        0: session_entry(5000, src_port=40000),
        1: session_entry(5001, any_src=1),
        2: session_entry(6000, src_port=40001, tcp=1),
        5: session_entry(5000, any_src=1),
        7: session_entry(5002, src_port=40000, dst_addr="10.0.0.2"),
        31: session_entry(7031, src_port=40031),
    }


def message_bytes(rng, n):
    return bytes(rng.randrange(256) for _ in range(n))


@cocotb.test()
async def headers_match(dut):
    """UDP and TCP frames with and without a tag and options match and stream their payload."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(1)
    frames = [
        udp_frame(5000, payload=message_bytes(rng, 40)),
        udp_frame(5000, payload=message_bytes(rng, 41), vlan=100),
        udp_frame(5001, sport=1234, payload=message_bytes(rng, 42)),
        udp_frame(5000, sport=999, payload=message_bytes(rng, 43)),
        udp_frame(5002, dst="10.0.0.2", payload=message_bytes(rng, 44)),
        udp_frame(7031, sport=40031, payload=message_bytes(rng, 200)),
        udp_frame(5000, payload=message_bytes(rng, 30), options=b"\x01" * 40),
        udp_frame(5000, payload=message_bytes(rng, 1), vlan=7, options=b"\x01" * 4),
        tcp_frame(6000, payload=message_bytes(rng, 50), seq=0xDEADBEEF, flags="PA"),
        tcp_frame(6000, payload=message_bytes(rng, 3), vlan=3, flags="FA",
                  tcp_options=[("NOP", None)] * 12),
        tcp_frame(6000, flags="S", seq=77),
        tcp_frame(6000, flags="R", seq=78),
        tcp_frame(6000, payload=message_bytes(rng, 20), flags="SA"),
        tcp_frame(6000, payload=message_bytes(rng, 10), tcp_options=[("NOP", None)] * 40),
        # The largest payload of a 1518-byte frame, and the largest the 11-bit length holds
        udp_frame(5000, payload=message_bytes(rng, 1472)),
        udp_frame(5000, payload=message_bytes(rng, 2047)),
    ]
    recs = []
    for f in frames:
        recs.append(await tb.send(pad(f)))
    await tb.settle()
    tb.check(recs)
    assert [r["expect"]["session"] for r in recs] == [0, 0, 1, 5, 7, 31, 0, 0, 2, 2, 2, 2, 2, 2, 0, 0]
    assert recs[-1]["expect"]["pl_len"] == 2047


@cocotb.test()
async def forced_rejects(dut):
    """Header faults are rejected whatever the session match says, each at its limit."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(2)
    good = pad(udp_frame(5000, payload=message_bytes(rng, 40)))
    frames = []
    # Second tag, and one tag as the limit
    two_tags = bytes(Ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2) / IP(dst=GATEWAY) / UDP(dport=5000))
    frames.append(pad(two_tags))
    # Fragments: MF, an offset, and DF alone which is fine
    frames.append(pad(udp_frame(5000, payload=b"x" * 20, flags="MF")))
    frames.append(pad(udp_frame(5000, payload=b"x" * 20, frag=1)))
    frames.append(pad(udp_frame(5000, payload=b"x" * 20, flags="DF")))
    # Version and IHL
    frames.append(fix_ip_checksum(patch(good, 14, b"\x65")))
    frames.append(patch(good, 14, b"\x44"))
    # Options that run past the frame: IHL 15 in a frame that ends inside them, one that
    # ends exactly at the header end (so only truncated), and one a byte shorter
    long_opts = udp_frame(5000, payload=b"", options=b"\x01" * 40)
    frames.append(long_opts[:14 + 50])
    frames.append(long_opts[:14 + 60])
    frames.append(long_opts[:14 + 59])
    # Bad checksum
    bad = bytearray(good)
    bad[24] ^= 0x01
    frames.append(bytes(bad))
    # Total length under 4 * IHL
    frames.append(fix_ip_checksum(patch(good, 16, struct.pack(">H", 19))))
    # UDP length one above and one below the IP length, and exactly right
    frames.append(patch(good, 38, struct.pack(">H", 49)))
    frames.append(patch(good, 38, struct.pack(">H", 47)))
    frames.append(patch(good, 38, struct.pack(">H", 48)))
    # UDP header that does not fit the IP length
    tiny = fix_ip_checksum(patch(good, 16, struct.pack(">H", 27)))
    frames.append(tiny)
    # TCP data offset under 5, at the IP length, and one word past it
    t = pad(tcp_frame(6000, payload=b"y" * 8))
    frames.append(patch(t, 46, b"\x40"))
    frames.append(patch(t, 46, b"\x70"))
    frames.append(patch(t, 46, b"\x80"))
    # TRUNCATED: one byte short of the total length, and exactly complete
    u = udp_frame(5000, payload=message_bytes(rng, 40))
    frames.append(u[:-1])
    frames.append(u)
    recs = []
    for f in frames:
        recs.append(await tb.send(f))
    await tb.settle()
    tb.check(recs)
    reasons = [r["expect"]["reason"] for r in recs]
    assert reasons == [HEADER, HEADER, HEADER, 0, HEADER, HEADER, HEADER, TRUNCATED, HEADER, IP_CSUM,
                       HEADER, HEADER, HEADER, 0, HEADER, HEADER, 0, HEADER, TRUNCATED, 0], reasons


@cocotb.test()
async def not_checked(dut):
    """ARP, other EtherTypes, other protocols and unmatched frames are not checked."""
    sessions = default_sessions()
    sessions[3] = session_entry(5003, src_port=40000, enable=0)
    tb = await setup(dut, sessions)
    frames = [
        pad(bytes(Ether() / ARP(pdst=GATEWAY))),
        pad(bytes(Ether() / Dot1Q(vlan=9) / ARP(pdst=GATEWAY))),
        pad(bytes(Ether(type=0x86DD) / Raw(b"\x60" + bytes(50)))),
        pad(bytes(Ether() / IP(dst=GATEWAY) / ICMP())),
        pad(udp_frame(5003)),
        pad(udp_frame(5000, dst="10.0.0.9")),
        pad(udp_frame(5002, sport=40000)),
        pad(tcp_frame(5000, sport=40000)),
        pad(udp_frame(6000, sport=40001)),
        pad(tcp_frame(6000, sport=40002)),
        pad(udp_frame(5000))[:20],
    ]
    recs = [await tb.send(f) for f in frames]
    await tb.settle()
    tb.check(recs)
    assert [r["expect"]["arp"] for r in recs][:2] == [True, True]
    assert all(r["expect"]["session"] is None for r in recs)


@cocotb.test()
async def session_table(dut):
    """Lowest index wins, reads return the written bits, and a TCP wildcard is refused."""
    tb = await setup(dut)
    await tb.write_session(9, session_entry(5000, any_src=1))
    await tb.write_session(4, session_entry(5000, src_port=40000))
    entry = session_entry(5005, src_port=1, rate_burst=0xBEEF) | (0xF << 68) | (1 << 300)
    await tb.write_session(31, entry)
    _, rdata = await tb.table(31)
    assert rdata == session_masked(entry), hex(rdata ^ session_masked(entry))
    before = tb.sessions[9]
    await tb.write_session(9, session_entry(6000, tcp=1, any_src=1))
    _, rdata = await tb.table(9)
    assert rdata == before, "a TCP wildcard write changed the entry"
    # Every index up to the last
    for i in range(32):
        await tb.write_session(i, session_entry(8000 + i, src_port=40000))
    for i in (0, 17, 31):
        _, rdata = await tb.table(i)
        assert session_field(rdata, "dst_port") == 8000 + i
    recs = [await tb.send(pad(udp_frame(8000 + i, payload=b"z" * 12))) for i in (0, 17, 31)]
    await tb.write_session(0, session_entry(8017, src_port=40000))
    recs.append(await tb.send(pad(udp_frame(8017, payload=b"z" * 12))))
    await tb.settle()
    tb.check(recs)
    assert [r["expect"]["session"] for r in recs] == [0, 17, 31, 0]


@cocotb.test()
async def hitless_update(dut):
    """A write during a header walk waits for it, so the frame takes one entry whole."""
    tb = await setup(dut, {2: session_entry(5000, src_port=40000)})
    frame = pad(udp_frame(5000, payload=b"m" * 30))
    result = {}

    async def rewrite():
        for _ in range(3):
            await RisingEdge(dut.clk)
        result["ack"], _ = await tb.table(2, session_entry(5999, src_port=40000))

    rec = await tb.send(frame, host=rewrite())
    # The frame matched on the entry it started with
    rec["expect"] = expect(rec["delivered"], tb.sessions)
    tb.sessions[2] = session_masked(session_entry(5999, src_port=40000))
    rec2 = await tb.send(frame)
    rec3 = await tb.send(pad(udp_frame(5999, payload=b"n" * 30)))
    await tb.settle()
    tb.check([rec, rec2, rec3])
    assert rec["expect"]["session"] == 2 and rec2["expect"]["session"] is None
    decide_cycle = rec["word_cycles"][rec["expect"]["decide"] // 4]
    assert result["ack"] > decide_cycle, (result["ack"], decide_cycle)


@cocotb.test()
async def truncation_and_padding(dut):
    """Frames cut inside the payload flush a truncated last word, padding is never payload."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(3)
    recs = []
    for size in range(0, 9):
        recs.append(await tb.send(pad(udp_frame(5000, payload=message_bytes(rng, size)))))
    for size in (0, 1):
        recs.append(await tb.send(pad(tcp_frame(6000, payload=message_bytes(rng, size)))))
    u = udp_frame(5000, payload=message_bytes(rng, 80))
    for cut in (60, 61, 62, 63, 90):
        recs.append(await tb.send(u[:cut] + bytes(max(0, 60 - cut))))
    # Aborted and failed frames end the stream the same way
    recs.append(await tb.send(u, inbound="abort", cut=70))
    recs.append(await tb.send(u, inbound="fcs"))
    recs.append(await tb.send(u, inbound="oversize", cut=80, verdict_gap=2))
    await tb.settle()
    tb.check(recs)


@cocotb.test()
async def inbound_kinds(dut):
    """The MAC's verdict kind is passed on with every fact."""
    tb = await setup(dut, default_sessions())
    recs = []
    for kind in ["ok", "preamble", "init", "abort", "runt", "oversize", "fcs"]:
        frame = pad(udp_frame(5000, payload=b"k" * 20))
        cut = 0 if kind in ("preamble", "init") else (40 if kind in ("abort", "oversize") else None)
        recs.append(await tb.send(frame, inbound=kind, cut=cut))
    await tb.settle()
    tb.check(recs)


@cocotb.test()
async def random_mix(dut):
    """Random frames, faults, cuts and gaps against the model."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(4)
    recs = []
    for _ in range(150):
        kind = rng.random()
        payload = message_bytes(rng, rng.randrange(0, 120))
        vlan = rng.choice([None, None, 5])
        if kind < 0.4:
            f = udp_frame(rng.choice([5000, 5001, 5002, 7031]), sport=rng.choice([40000, 7]),
                          payload=payload, vlan=vlan,
                          options=b"\x01" * (4 * rng.randrange(0, 3)))
        elif kind < 0.7:
            f = tcp_frame(6000, sport=rng.choice([40001, 40001, 3]), payload=payload,
                          seq=rng.randrange(1 << 32), flags=rng.choice(["PA", "S", "F", "R", "SA"]),
                          vlan=vlan)
        else:
            f = bytes(Ether() / Raw(message_bytes(rng, rng.randrange(20, 90))))
        f = pad(f)
        if rng.random() < 0.2:
            b = bytearray(f)
            pos = rng.randrange(12, min(len(b), 60))
            b[pos] ^= 1 << rng.randrange(8)
            f = bytes(b)
        if rng.random() < 0.1:
            f = f[:rng.randrange(15, len(f))]
        recs.append(await tb.send(f, gap=rng.randrange(0, 3), verdict_gap=rng.choice([1, 2])))
    await tb.settle()
    tb.check(recs)


@cocotb.test()
async def no_session_rejects(dut):
    """Every header fault gets HEADER, IP_CSUM or TRUNCATED on a frame that matches no session."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(5)
    port = 9107
    frames = []
    # TCP data offset 3 and 15 in a 70-byte frame, and in range as the control
    t = tcp_frame(port, payload=message_bytes(rng, 12))
    assert len(with_fcs(t)) == 70
    frames.append(patch(t, 46, b"\x30"))
    frames.append(patch(t, 46, b"\xF0"))
    frames.append(patch(t, 46, b"\x50"))
    # The same with the source port of session 2, whose destination port differs
    frames.append(patch(tcp_frame(port, sport=40001, payload=message_bytes(rng, 12)), 46, b"\x30"))
    # Data offset one word past the IP length, and a bad offset with a bad checksum
    frames.append(patch(t, 46, b"\x90"))
    bad_sum = bytearray(patch(t, 46, b"\x30"))
    bad_sum[24] ^= 0x01
    frames.append(bytes(bad_sum))
    # UDP length one above and one below the IP length
    u = pad(udp_frame(port, payload=message_bytes(rng, 40)))
    frames.append(patch(u, 38, struct.pack(">H", 49)))
    frames.append(patch(u, 38, struct.pack(">H", 47)))
    # L4 header longer than the IP length allows, UDP and TCP
    frames.append(fix_ip_checksum(patch(u, 16, struct.pack(">H", 27))))
    frames.append(fix_ip_checksum(patch(pad(t), 16, struct.pack(">H", 39))))
    # Second tag, fragments, version, IHL and total length under 4 * IHL
    frames.append(pad(bytes(Ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2) / IP(dst=GATEWAY)
                            / UDP(dport=port))))
    frames.append(pad(udp_frame(port, payload=b"x" * 20, flags="MF")))
    frames.append(pad(tcp_frame(port, payload=b"x" * 20, frag=3)))
    frames.append(fix_ip_checksum(patch(u, 14, b"\x65")))
    frames.append(patch(u, 14, b"\x44"))
    frames.append(fix_ip_checksum(patch(u, 16, struct.pack(">H", 19))))
    # Options running past the frame, a bad checksum and a frame one byte short
    frames.append(udp_frame(port, options=b"\x01" * 40)[:14 + 50])
    bad = bytearray(u)
    bad[24] ^= 0x01
    frames.append(bytes(bad))
    frames.append(udp_frame(port, payload=message_bytes(rng, 40))[:-1])
    frames.append(tcp_frame(port, payload=message_bytes(rng, 40))[:-1])
    recs = [await tb.send(f) for f in frames]
    await tb.settle()
    tb.check(recs)
    assert all(r["expect"]["session"] is None for r in recs)
    reasons = [r["expect"]["reason"] for r in recs]
    assert reasons == [HEADER, HEADER, 0, HEADER, HEADER, HEADER, HEADER, HEADER, HEADER, HEADER,
                       HEADER, HEADER, HEADER, HEADER, HEADER, HEADER, HEADER, IP_CSUM,
                       TRUNCATED, TRUNCATED], reasons


@cocotb.test()
async def payload_length_limits(dut):
    """Frames up to 2,048 bytes with any IPv4 total length never wrap the payload length."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(6)
    frames = []
    # The longest payloads of a 2,048-byte frame, UDP and TCP, whole and a byte short
    u = udp_frame(5000, payload=message_bytes(rng, 2048 - 4 - 42))
    t = tcp_frame(6000, payload=message_bytes(rng, 2048 - 4 - 54))
    assert len(with_fcs(u)) == 2048 and len(with_fcs(t)) == 2048
    frames += [u, t, u[:-1], t[:-1]]
    # Total lengths that claim an L4 payload of 2,047, 2,048, 2,049 and the most the field
    # holds, in frames of 2,048 bytes and of 64 bytes
    for body in (len(u), 60):
        for pl_len in (2047, 2048, 2049, 65535 - 28):
            total = 28 + pl_len
            f = patch(u[:body], 16, struct.pack(">H", total))
            f = patch(f, 38, struct.pack(">H", pl_len + 8))
            frames.append(fix_ip_checksum(f))
        for pl_len in (2047, 2048, 65535 - 40):
            f = patch(t[:body], 16, struct.pack(">H", 40 + pl_len))
            frames.append(fix_ip_checksum(f))
    recs = [await tb.send(f) for f in frames]
    await tb.settle()
    tb.check(recs)
    want_pl = [2002, 1990, 2002, 1990] + [2047] * 14
    assert [r["expect"]["pl_len"] for r in recs] == want_pl
    reasons = [r["expect"]["reason"] for r in recs]
    assert reasons == [0, 0] + [TRUNCATED] * 16, reasons
    assert all(r["expect"]["session"] is not None for r in recs)


@cocotb.test()
async def fcs_never_payload(dut):
    """A frame cut short ends its payload with its last byte before the FCS, at every lane
    phase, and its FCS bytes never reach the payload stream."""
    tb = await setup(dut, default_sessions())
    rng = random.Random(7)
    recs = []
    u = udp_frame(5000, payload=message_bytes(rng, 80))
    t = tcp_frame(6000, payload=message_bytes(rng, 80))
    v = udp_frame(5000, payload=message_bytes(rng, 80), vlan=12)
    for frame in (u, t, v):
        header = len(frame) - 80
        for cut in range(header - 2, header + 12):
            recs.append(await tb.send(frame[:cut]))
    # Runts holding the first bytes of the payload, as a 49-byte frame does
    for cut in range(43, 50):
        recs.append(await tb.send(u[:cut]))
    assert all(r["expect"]["reason"] == TRUNCATED for r in recs)
    # Aborts inside the payload, whose last four bytes count as their FCS
    for cut in range(44, 68, 4):
        recs.append(await tb.send(u, inbound="abort", cut=cut))
    await tb.settle()
    tb.check(recs)
