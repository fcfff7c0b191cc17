"""Order frames for the risk gate, built with scapy and closed with a zlib FCS."""

import zlib
from dataclasses import dataclass

from scapy.layers.inet import IP, TCP, UDP, IPOption
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw

MASK32 = 0xFFFFFFFF

PREAMBLE = bytes([0x55] * 6 + [0xD5])
ERROR = 0xFE
IDLE = 0x07
START = 0xFB
SEQUENCE = 0x9C

MIN_FRAME = 64
FCS_LEN = 4
ETH_HDR = 14
VLAN_TAG = 4
IP_HDR = 20
UDP_HDR = 8
TCP_HDR = 20

GATEWAY_MAC = "02:00:00:00:00:10"
SOURCE_MAC = "02:00:00:00:00:20"
SOURCE_IP = "10.0.0.2"


# Fields and messages
def encode(value, width, le=False):
    """value in width bytes, two's complement when negative."""
    raw = value & ((1 << (8 * width)) - 1)
    return raw.to_bytes(width, "little" if le else "big")


@dataclass
class Layout:
    """How a session frames its messages: the length and type fields and the first offset."""
    first_offset: int = 0
    len_offset: int = 0
    len_w2: bool = False
    len_le: bool = False
    type_offset: int = 1
    type_w2: bool = False
    type_le: bool = False
    len_adjust: int = 0

    @classmethod
    def from_fields(cls, fields):
        """From a dict with the SESSION field names (rg_tables.session_fields) or an object
        with those attributes."""
        get = fields.get if isinstance(fields, dict) else lambda name: getattr(fields, name)
        return cls(*(get(name) for name in ("first_offset", "len_offset", "len_w2", "len_le",
                                             "type_offset", "type_w2", "type_le",
                                             "len_adjust")))

    def header_bytes(self):
        """Message offsets taken by the length and type fields."""
        taken = set(range(self.len_offset, self.len_offset + (2 if self.len_w2 else 1)))
        return taken | set(range(self.type_offset, self.type_offset + (2 if self.type_w2 else 1)))

    def length_value(self, size):
        return size - self.len_adjust

    def size_fits(self, size):
        value = self.length_value(size)
        return 0 <= value < (1 << (16 if self.len_w2 else 8))


@dataclass
class Field:
    """One value placed in a message: byte offset, width 1 to 8, value, byte order."""
    offset: int
    width: int
    value: int
    le: bool = False


def message(layout, size, type_code, fields=(), fill=0x00, length=None):
    """One message of size bytes. length overrides the length field value, for framing
    faults. Fields may not overlap each other or the length and type fields."""
    data = bytearray([fill] * size)
    used = {}

    def place(offset, raw, name):
        for i, byte in enumerate(raw):
            if offset + i >= size:
                raise ValueError("%s runs past a %d-byte message" % (name, size))
            if offset + i in used:
                raise ValueError("%s overlaps %s at byte %d" % (name, used[offset + i],
                                                                   offset + i))
            used[offset + i] = name
            data[offset + i] = byte

    value = layout.length_value(size) if length is None else length
    len_width = 2 if layout.len_w2 else 1
    if length is None and not layout.size_fits(size):
        raise ValueError("size %d does not fit the length field" % size)
    place(layout.len_offset, encode(value, len_width, layout.len_le), "length")
    place(layout.type_offset, encode(type_code, 2 if layout.type_w2 else 1, layout.type_le),
          "type")
    for n, field in enumerate(fields):
        place(field.offset, encode(field.value, field.width, field.le), "field %d" % n)
    return bytes(data)


def payload(layout, messages, lead=None, tail=b""):
    """L4 payload: lead bytes up to FIRST_OFFSET, the messages, then tail bytes."""
    if lead is None:
        lead = bytes(layout.first_offset)
    return bytes(lead) + b"".join(messages) + bytes(tail)


# Frames
def with_fcs(body, bad=False):
    crc = zlib.crc32(bytes(body)) & MASK32
    if bad:
        crc ^= 0x80000001
    return bytes(body) + crc.to_bytes(4, "little")


def fcs_good(frame):
    return len(frame) >= 4 and \
        zlib.crc32(frame[:-4]) & MASK32 == int.from_bytes(frame[-4:], "little")


def corrupt_fcs(frame):
    """The same frame with a wrong FCS."""
    return bytes(frame[:-4]) + bytes(b ^ 0x5A for b in frame[-4:])


def _ethernet(vlan, vlans, ethertype=None):
    eth = Ether(dst=GATEWAY_MAC, src=SOURCE_MAC)
    if ethertype is not None and vlan is None and not vlans:
        eth.type = ethertype
    tags = list(vlans) if vlans else ([vlan] if vlan is not None else [])
    for n, tag in enumerate(tags):
        dot1q = Dot1Q(vlan=tag)
        if ethertype is not None and n == len(tags) - 1:
            dot1q.type = ethertype
        eth = eth / dot1q
    return eth


def order_frame(data, dst="10.0.0.1", dport=9000, sport=40000, tcp=False, seq=0, ack=0,
                flags=None, window=1024, vlan=None, vlans=(), src=SOURCE_IP, ident=0,
                ttl=64, ip_options=b"", tcp_options=b"", mf=False, frag_offset=0,
                bad_ip_csum=False, total_length=None, udp_length=None, data_offset=None,
                version=None, ihl=None, proto=None, truncate=0, trailer=b"", pad=True,
                fcs=True, bad_fcs=False):
    """An Ethernet II, IPv4 and UDP or TCP frame carrying data as its L4 payload.

    Returns every byte after the SFD, FCS included. vlan gives one 802.1Q tag, vlans any
    number. ip_options and tcp_options are raw bytes padded to whole words. truncate cuts
    that many bytes off the end of the IPv4 packet, trailer adds bytes after it (before
    any padding). The header override arguments set a field to a value of their own and
    leave the IPv4 checksum correct unless bad_ip_csum is set.
    """
    ip_options = bytes(ip_options) + bytes(-len(ip_options) % 4)
    tcp_options = bytes(tcp_options) + bytes(-len(tcp_options) % 4)
    ip_flags = ("MF" if mf else 0) or "DF"
    ip = IP(src=src, dst=dst, id=ident, ttl=ttl, flags=ip_flags, frag=frag_offset)
    if ip_options:
        ip.options = IPOption(ip_options)
    if total_length is not None:
        ip.len = total_length
    if version is not None:
        ip.version = version
    if ihl is not None:
        ip.ihl = ihl
    if proto is not None:
        ip.proto = proto
    if tcp:
        l4 = TCP(sport=sport, dport=dport, seq=seq & MASK32, ack=ack & MASK32,
                 flags="PA" if flags is None else flags, window=window,
                 dataofs=(TCP_HDR + len(tcp_options)) // 4 if data_offset is None
                 else data_offset)
        body = tcp_options + bytes(data)
    else:
        l4 = UDP(sport=sport, dport=dport)
        if udp_length is not None:
            l4.len = udp_length
        body = bytes(data)
    packet = ip / l4 / Raw(body) if body else ip / l4
    raw_ip = bytearray(bytes(packet))
    if bad_ip_csum:
        raw_ip[10] ^= 0x01
    if truncate:
        raw_ip = raw_ip[:-truncate]
    frame = bytes(_ethernet(vlan, vlans, 0x0800)) + bytes(raw_ip) + bytes(trailer)
    if pad and len(frame) < MIN_FRAME - FCS_LEN:
        frame += bytes(MIN_FRAME - FCS_LEN - len(frame))
    if not fcs:
        return frame
    return with_fcs(frame, bad_fcs)


def l4_payload_offset(vlan_tags=0, ip_options=0, tcp=False, tcp_options=0):
    """Frame offset (after the SFD) of the first L4 payload byte."""
    l4 = ETH_HDR + VLAN_TAG * vlan_tags + IP_HDR + ip_options
    return l4 + (TCP_HDR + tcp_options if tcp else UDP_HDR)


def arp_frame(bad_fcs=False, vlan=None):
    pkt = _ethernet(vlan, ()) / ARP(op=1, psrc=SOURCE_IP, pdst="10.0.0.1")
    pkt[Ether].dst = "ff:ff:ff:ff:ff:ff"
    frame = bytes(pkt)
    frame += bytes(max(0, MIN_FRAME - FCS_LEN - len(frame)))
    return with_fcs(frame, bad_fcs)


def ethertype_frame(ethertype, length=MIN_FRAME, fill=0x11, vlan=None):
    """A frame of any other EtherType (IPv6 0x86DD, for example), length with FCS."""
    header = bytes(_ethernet(vlan, (), ethertype))
    return with_fcs(header + bytes([fill]) * (length - FCS_LEN - len(header)))


# Corruptions
def runt(frame, length):
    """The first length - 4 bytes of a frame with a good FCS, so only the length is wrong."""
    assert 4 <= length < MIN_FRAME
    return with_fcs(frame[:length - FCS_LEN])


def sized_udp_frame(length, **kwargs):
    """A UDP frame of exactly length bytes with FCS (oversize tests, for example)."""
    fixed = len(order_frame(b"", pad=False, **kwargs))
    return order_frame(bytes([0x20]) * (length - fixed), pad=False, **kwargs)


def bad_preamble(position, value=0x54):
    """The preamble and SFD with byte position (0 to 6, 6 is the SFD) replaced."""
    pre = bytearray(PREAMBLE)
    pre[position] = value
    return bytes(pre)


def start_abort_points(length):
    """Cut lengths where an /S/ can abort a frame: the next word boundary on the wire."""
    return [n for n in range(1, length) if (8 + n) % 4 == 0]
