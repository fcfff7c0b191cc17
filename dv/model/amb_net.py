"""Frame check sequence, Internet checksums, key hashes and frame building for the model."""

import zlib

ETH_VLAN = 0x8100
ETH_IPV4 = 0x0800
IP_PROTO_UDP = 17


# Frame check sequence
def fcs(data):
    """CRC-32 of the frame bytes as the four FCS bytes in wire order."""
    return (zlib.crc32(bytes(data)) & 0xFFFFFFFF).to_bytes(4, "little")


def with_fcs(data):
    return bytes(data) + fcs(data)


def poisoned_fcs(data):
    """The FCS with every bit inverted, as sent by a poisoned order."""
    return bytes(b ^ 0xFF for b in fcs(data))


def fcs_ok(frame):
    """True when the last four bytes of frame are the FCS of the bytes before them."""
    return len(frame) >= 4 and fcs(frame[:-4]) == bytes(frame[-4:])


# Ones'-complement arithmetic
def oc_add(a, b):
    """16-bit ones'-complement addition with end-around carry."""
    s = a + b
    while s >> 16:
        s = (s & 0xFFFF) + (s >> 16)
    return s


def oc_sum(data, start_odd=False):
    """Ones'-complement sum of bytes taken as big-endian 16-bit words.

    With start_odd the first byte is the low byte of its word, as for a field that
    starts at an odd frame offset.
    """
    data = bytes(data)
    if start_odd:
        data = b"\x00" + data
    if len(data) % 2:
        data += b"\x00"
    s = 0
    for i in range(0, len(data), 2):
        s += (data[i] << 8) | data[i + 1]
    while s >> 16:
        s = (s & 0xFFFF) + (s >> 16)
    return s


def internet_checksum(data):
    """Checksum to place in a header: the complement of the ones'-complement sum."""
    return ~oc_sum(data) & 0xFFFF


def patch_sum(patches):
    """Ones'-complement sum of patched bytes, given as (frame offset, byte) pairs."""
    s = 0
    for offset, value in patches:
        s = oc_add(s, value << 8 if offset % 2 == 0 else value)
    return s


def incremental_checksum(stored, patch_total):
    """RFC 1624 update for bytes that were zero: ~(~C + P)."""
    return ~oc_add(~stored & 0xFFFF, patch_total) & 0xFFFF


# Key hash
_P0 = {0: 0x2B7, 1: 0x1C9}
_ROW_CACHE = {}


def hash_rows(table, seed):
    """The 72 ten-bit rows R_t(i) of table t's hash for one seed."""
    key = (table, seed)
    rows = _ROW_CACHE.get(key)
    if rows is None:
        rows = []
        p = _P0[table]
        for i in range(72):
            q = 0
            for j in range(10):
                q |= ((seed >> ((i + 3 * j) % 32)) & 1) << j
            rows.append(p ^ q)
            p = ((p << 1) & 0x3FF) | (((p >> 9) ^ (p >> 6)) & 1)
        rows = tuple(rows)
        _ROW_CACHE[key] = rows
    return rows


def bucket(table, seed, key72):
    """Bucket h_t(k) of a 72-bit key in key table t."""
    rows = hash_rows(table, seed)
    h = 0
    i = 0
    while key72:
        if key72 & 1:
            h ^= rows[i]
        key72 >>= 1
        i += 1
    return h


# Frame building
def mac_bytes(value):
    if isinstance(value, (bytes, bytearray)):
        return bytes(value)
    return int(value).to_bytes(6, "big")


def ipv4_header(src, dst, payload_len, ident=0, ttl=64, proto=IP_PROTO_UDP, options=b"",
                flags_frag=0x4000, tos=0, total_length=None, checksum=None, version_ihl=None):
    """IPv4 header with a correct checksum unless one is given."""
    ihl = 5 + len(options) // 4
    total = total_length if total_length is not None else 4 * ihl + payload_len
    vi = version_ihl if version_ihl is not None else (0x40 | ihl)
    hdr = bytearray(
        bytes([vi, tos])
        + total.to_bytes(2, "big")
        + ident.to_bytes(2, "big")
        + flags_frag.to_bytes(2, "big")
        + bytes([ttl, proto])
        + b"\x00\x00"
        + int(src).to_bytes(4, "big")
        + int(dst).to_bytes(4, "big")
        + bytes(options)
    )
    csum = internet_checksum(hdr) if checksum is None else checksum
    hdr[10:12] = csum.to_bytes(2, "big")
    return bytes(hdr)


def udp_checksum(src, dst, udp):
    """UDP checksum over the pseudo header and the UDP header and payload (0 sent as 0xFFFF)."""
    pseudo = (int(src).to_bytes(4, "big") + int(dst).to_bytes(4, "big")
              + bytes([0, IP_PROTO_UDP]) + len(udp).to_bytes(2, "big"))
    c = internet_checksum(pseudo + bytes(udp))
    return c or 0xFFFF


def udp_frame(dst_ip, dst_port, payload, src_ip=0x0A000001, src_port=4000,
              dst_mac=None, src_mac=0x020000000001, vlan=None, ip_options=b"",
              ident=0, udp_csum=True, pad=True, fcs_bytes=True, udp_length=None,
              **ip_kwargs):
    """An Ethernet II, optionally 802.1Q tagged, IPv4 and UDP frame, padded to 60 bytes
    and followed by its FCS unless told otherwise."""
    if dst_mac is None:
        dst_mac = 0x01005E000000 | (dst_ip & 0x7FFFFF)
    eth = mac_bytes(dst_mac) + mac_bytes(src_mac)
    if vlan is not None:
        eth += ETH_VLAN.to_bytes(2, "big") + (vlan & 0xFFFF).to_bytes(2, "big")
    eth += ETH_IPV4.to_bytes(2, "big")
    payload = bytes(payload)
    ulen = udp_length if udp_length is not None else 8 + len(payload)
    udp = bytearray(src_port.to_bytes(2, "big") + dst_port.to_bytes(2, "big")
                    + ulen.to_bytes(2, "big") + b"\x00\x00" + payload)
    if udp_csum:
        udp[6:8] = udp_checksum(src_ip, dst_ip, udp).to_bytes(2, "big")
    ip = ipv4_header(src_ip, dst_ip, len(udp), ident=ident, options=ip_options, **ip_kwargs)
    frame = eth + ip + bytes(udp)
    if pad and len(frame) < 60:
        frame += bytes(60 - len(frame))
    return with_fcs(frame) if fcs_bytes else frame


def parse_l2_l3(frame):
    """Offsets of an Ethernet, IPv4 and UDP frame, or None when it is not one."""
    if len(frame) < 14:
        return None
    off = 12
    etype = int.from_bytes(frame[off:off + 2], "big")
    if etype == ETH_VLAN:
        off += 4
        if len(frame) < off + 2:
            return None
        etype = int.from_bytes(frame[off:off + 2], "big")
    ip = off + 2
    if etype != ETH_IPV4 or len(frame) < ip + 20:
        return None
    ihl = frame[ip] & 0xF
    return {"ip": ip, "ihl": ihl, "udp": ip + 4 * ihl}


def check_order_checksums(frame):
    """Recompute the IPv4 header and UDP checksums of a sent frame (without FCS).

    Returns a dict with ip_ok and udp_ok (udp_ok is None when the UDP checksum is 0,
    that is, not used). Returns None when the frame is not IPv4 and UDP.
    """
    info = parse_l2_l3(frame)
    if info is None:
        return None
    ip, udp = info["ip"], info["udp"]
    if frame[ip + 9] != IP_PROTO_UDP or len(frame) < udp + 8:
        return None
    ip_ok = oc_sum(frame[ip:udp]) == 0xFFFF
    ulen = int.from_bytes(frame[udp + 4:udp + 6], "big")
    stored = int.from_bytes(frame[udp + 6:udp + 8], "big")
    udp_ok = None
    if stored != 0:
        src = int.from_bytes(frame[ip + 12:ip + 16], "big")
        dst = int.from_bytes(frame[ip + 16:ip + 20], "big")
        pseudo = (src.to_bytes(4, "big") + dst.to_bytes(4, "big")
                  + bytes([0, IP_PROTO_UDP]) + ulen.to_bytes(2, "big"))
        udp_ok = oc_sum(pseudo + bytes(frame[udp:udp + ulen])) == 0xFFFF
    return {"ip_ok": ip_ok, "udp_ok": udp_ok}
