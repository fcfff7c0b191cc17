"""Market data and order frames for the fixed feed layout, built with scapy."""

import struct
import zlib

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Dot1Q, Ether

from tb import tables as T

# Message types of the main layout
TYPE_QUOTE = 0x51
TYPE_TRADE = 0x54
TYPE_BID8 = 0x42
TYPE_SIDE = 0x53
TYPE_HEARTBEAT = 0x48
TYPE_LONG = 0x4C
MAIN_TYPES = [TYPE_QUOTE, TYPE_TRADE, TYPE_BID8, TYPE_SIDE, TYPE_HEARTBEAT, TYPE_LONG]

SIDE_BID = 0x4231
SIDE_ASK = 0x5332

QUOTE_SIZE = 36
TRADE_SIZE = 24
BID8_SIZE = 8
SIDE_SIZE = 28
HEARTBEAT_SIZE = 8
LONG_SIZE = 512

HDR_LEN = 8
SRC_MAC = "02:00:00:00:10:01"
SRC_IP = "10.1.0.1"


def main_descriptors():
    """Descriptors 0 to 5 of a main-layout feed, in MAIN_TYPES order."""
    quote = T.desc_entry([
        (4, 8, T.ROLE_INSTR),
        (12, 8, T.ROLE_BID_PX, False, True),
        (20, 4, T.ROLE_BID_QTY),
        (24, 8, T.ROLE_ASK_PX, False, True),
        (32, 4, T.ROLE_ASK_QTY),
    ])
    trade = T.desc_entry([
        (4, 8, T.ROLE_INSTR),
        (12, 8, T.ROLE_TRADE_PX, False, True),
        (20, 4, T.ROLE_TRADE_QTY),
    ])
    bid8 = T.desc_entry([
        (3, 1, T.ROLE_INSTR),
        (4, 4, T.ROLE_BID_PX, False, True),
    ])
    side = T.desc_entry([
        (4, 8, T.ROLE_INSTR),
        (12, 2, T.ROLE_SIDE),
        (16, 8, T.ROLE_SIDE_PX, False, True),
        (24, 4, T.ROLE_SIDE_QTY),
    ], bid_code=SIDE_BID, ask_code=SIDE_ASK)
    heartbeat = T.desc_entry([], evaluate=False)
    long_quote = T.desc_entry([
        (4, 8, T.ROLE_INSTR),
        (496, 8, T.ROLE_BID_PX, False, True),
        (504, 4, T.ROLE_BID_QTY),
    ])
    return [quote, trade, bid8, side, heartbeat, long_quote]


def _px(value):
    return struct.pack(">q", value)


def _qty(value):
    return struct.pack(">I", value)


def _instr(value):
    return struct.pack(">Q", value)


def quote(instr, bid_px, bid_qty, ask_px, ask_qty):
    return (struct.pack(">HBB", QUOTE_SIZE, TYPE_QUOTE, 0) + _instr(instr) + _px(bid_px)
            + _qty(bid_qty) + _px(ask_px) + _qty(ask_qty))


def trade(instr, px, qty):
    return struct.pack(">HBB", TRADE_SIZE, TYPE_TRADE, 0) + _instr(instr) + _px(px) + _qty(qty)


def bid8(instr, px):
    assert 0 <= instr < 256
    return struct.pack(">HBBi", BID8_SIZE, TYPE_BID8, instr, px)


def side_msg(instr, side_code, px, qty):
    return (struct.pack(">HBB", SIDE_SIZE, TYPE_SIDE, 0) + _instr(instr)
            + struct.pack(">HH", side_code, 0) + _px(px) + _qty(qty))


def heartbeat():
    return struct.pack(">HBB", HEARTBEAT_SIZE, TYPE_HEARTBEAT, 0) + bytes(4)


def long_quote(instr, bid_px, bid_qty, fill=0xA5):
    body = struct.pack(">HBB", LONG_SIZE, TYPE_LONG, 0) + _instr(instr)
    body += bytes([fill]) * (496 - len(body))
    return body + _px(bid_px) + _qty(bid_qty) + bytes(4)


def feed_mac(group):
    return "01:00:5e:%02x:%02x:%02x" % ((group >> 16) & 0x7F, (group >> 8) & 0xFF, group & 0xFF)


def ip_str(addr):
    return ".".join(str((addr >> s) & 0xFF) for s in (24, 16, 8, 0))


def packet(group, port, seq, messages, hdr=None, vlan=None, sport=31000, trailer=b"",
           ip_kwargs=None):
    """Frame bytes without FCS: header of HDR_LEN bytes with a 4-byte sequence number."""
    if hdr is None:
        hdr = struct.pack(">I", seq & 0xFFFFFFFF) + bytes(HDR_LEN - 4)
    payload = hdr + b"".join(messages)
    eth = Ether(dst=feed_mac(group), src=SRC_MAC)
    if vlan is not None:
        eth = eth / Dot1Q(vlan=vlan)
    pkt = eth / IP(src=SRC_IP, dst=ip_str(group), ttl=8, **(ip_kwargs or {})) / UDP(
        sport=sport, dport=port) / payload
    return bytes(pkt) + trailer


def with_fcs(frame, bad=False):
    frame = bytes(frame)
    if len(frame) < 60:
        frame += bytes(60 - len(frame))
    crc = zlib.crc32(frame)
    if bad:
        crc ^= 0x00000001
    return frame + struct.pack("<I", crc)


def raw_with_fcs(frame, bad=False):
    """FCS appended without padding, for runts."""
    crc = zlib.crc32(bytes(frame)) ^ (1 if bad else 0)
    return bytes(frame) + struct.pack("<I", crc)


def payload_offset(vlan=False):
    return 14 + (4 if vlan else 0) + 20 + 8


# Order templates
ORDER_DST_MAC = "02:00:00:00:20:01"
ORDER_SRC_MAC = "02:00:00:00:20:02"


def order_template(tag, side, short=False):
    """Template bytes with zero patch fields and its TMPL_META entry."""
    if short:
        body = bytes([0x4F, side, tag, 0]) + bytes(4) + bytes(2) + bytes(2) + bytes(4)
        meta_patches = dict(price=(46, 4, True), qty=(50, 2, True), oid=(52, 4, True))
        ipid = None
    else:
        body = (b"NEWO" + bytes([side, tag, 0, 0]) + bytes(8) + bytes(4) + bytes(8)
                + bytes(4))
        meta_patches = dict(price=(50, 8, False), qty=(58, 4, False), oid=(62, 8, False))
        ipid = 18
    pkt = Ether(dst=ORDER_DST_MAC, src=ORDER_SRC_MAC) / IP(
        src="10.2.0.1", dst="10.3.0.%d" % (tag + 1), id=0, ttl=64) / UDP(
        sport=40000 + tag, dport=9000) / body
    data = bytes(pkt)
    meta = T.meta_entry(len(data), ipid=ipid, ipcsum=24, udpcsum=40, **meta_patches)
    return data, meta


# Independent checks of transmitted frames
def ones_sum(data):
    if len(data) % 2:
        data = bytes(data) + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def check_ipv4_udp(frame):
    """Return a list of problems with the IPv4 and UDP checksums of frame (no FCS)."""
    problems = []
    off = 14
    if frame[12:14] == b"\x81\x00":
        off = 18
    if frame[off - 2:off] != b"\x08\x00":
        return ["not IPv4"]
    ihl = (frame[off] & 0xF) * 4
    header = frame[off:off + ihl]
    if ones_sum(header) != 0xFFFF:
        problems.append("IPv4 header checksum wrong (sum 0x%04x)" % ones_sum(header))
    if frame[off + 9] != 17:
        return problems + ["not UDP"]
    total = int.from_bytes(frame[off + 2:off + 4], "big")
    udp = frame[off + ihl:off + total]
    udp_len = int.from_bytes(udp[4:6], "big")
    udp = udp[:udp_len]
    stored = int.from_bytes(udp[6:8], "big")
    if stored != 0:
        pseudo = frame[off + 12:off + 20] + bytes([0, 17]) + udp_len.to_bytes(2, "big")
        total_sum = ones_sum(pseudo + udp)
        if total_sum != 0xFFFF:
            problems.append("UDP checksum wrong (sum 0x%04x)" % total_sum)
    return problems
