"""Message framing, type match and field extraction, as the field extractor does them."""

from dataclasses import dataclass
from typing import Optional

from . import amb_layout as L

MASK64 = (1 << 64) - 1
QTY_MAX = (1 << 32) - 1
INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1
MSG_MIN = 8
MSG_MAX = 512


def to_s64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def field_raw(data, offset, width, le=False, signed=False):
    """Raw value of a field as a 64-bit pattern (zero- or sign-extended)."""
    chunk = bytes(data[offset:offset + width])
    value = int.from_bytes(chunk, "little" if le else "big")
    if signed and value >> (8 * width - 1):
        value -= 1 << (8 * width)
    return value & MASK64


def sat_qty(raw, signed):
    """Quantity from a raw field value, saturated to 32 bits unsigned."""
    value = to_s64(raw) if signed else raw & MASK64
    return max(0, min(QTY_MAX, value))


def scale_price(price, multiplier):
    """Signed price times the unsigned multiplier, saturated to signed 64 bits."""
    return max(INT64_MIN, min(INT64_MAX, to_s64(price) * (multiplier & 0xFFFF)))


def type_match(type_value, codes, type_valid):
    """Lowest valid descriptor whose code equals the zero-extended type, or None."""
    for d in range(32):
        if (type_valid >> d) & 1 and codes[d] == type_value:
            return d
    return None


def resolve_roles(fields):
    """Field index used for each role (the highest-numbered field wins)."""
    used = {}
    for f, fld in enumerate(fields):
        role = fld["role"]
        if L.ROLE_INSTR <= role <= L.ROLE_SIDE:
            used[role] = f
    return used


def build_record(msg, desc, used):
    """Record values of a whole message: present bits, raw prices and saturated quantities."""
    fields = desc["fields"]

    def raw(role):
        fld = fields[used[role]]
        return field_raw(msg, fld["offset"], fld["width"], fld["le"], fld["signed"])

    def qty(role):
        return sat_qty(raw(role), fields[used[role]]["signed"])

    rec = {"present": 0, "bid_px": None, "bid_qty": None, "ask_px": None,
           "ask_qty": None, "trade_px": None, "trade_qty": None, "side": None}
    direct = (
        (L.ROLE_BID_PX, "bid_px", L.PRES_BID_PX, False),
        (L.ROLE_BID_QTY, "bid_qty", L.PRES_BID_QTY, True),
        (L.ROLE_ASK_PX, "ask_px", L.PRES_ASK_PX, False),
        (L.ROLE_ASK_QTY, "ask_qty", L.PRES_ASK_QTY, True),
        (L.ROLE_TRADE_PX, "trade_px", L.PRES_TRADE_PX, False),
        (L.ROLE_TRADE_QTY, "trade_qty", L.PRES_TRADE_QTY, True),
    )
    for role, name, bit, is_qty in direct:
        if role in used:
            rec[name] = qty(role) if is_qty else to_s64(raw(role))
            rec["present"] |= bit

    if L.ROLE_SIDE in used:
        side_value = raw(L.ROLE_SIDE)
        if side_value == desc["bid_code"]:
            rec["side"] = "bid"
        elif side_value == desc["ask_code"]:
            rec["side"] = "ask"
    if rec["side"] is not None:
        px_name, qty_name = ("bid_px", "bid_qty") if rec["side"] == "bid" else ("ask_px", "ask_qty")
        px_bit, qty_bit = ((L.PRES_BID_PX, L.PRES_BID_QTY) if rec["side"] == "bid"
                           else (L.PRES_ASK_PX, L.PRES_ASK_QTY))
        if L.ROLE_SIDE_PX in used:
            rec[px_name] = to_s64(raw(L.ROLE_SIDE_PX))
            rec["present"] |= px_bit
        if L.ROLE_SIDE_QTY in used:
            rec[qty_name] = qty(L.ROLE_SIDE_QTY)
            rec["present"] |= qty_bit
    return rec


@dataclass
class Extracted:
    """One message as the extractor sees it.

    outcome: 'record' (every role field arrived, record of kind kind), 'unknown_type',
    'malformed_size', 'malformed_field' or 'cut' (the packet ended before the last role
    field). cut is also set on a record whose message was cut after its last role field. key is the 64-bit instrument value
    when a key went out (key_sent), and kind is REC_NORMAL, REC_NOKEY or REC_ABANDON
    for messages that produce a record.
    """

    offset: int
    size: Optional[int]
    type_code: Optional[int]
    desc: Optional[int]
    outcome: str
    kind: Optional[int] = None
    key: Optional[int] = None
    key_sent: bool = False
    evaluate: bool = False
    record: Optional[dict] = None
    cut: bool = False


def extract_packet(payload, plen, feed, codes, desc_of):
    """Frame and extract every message of one UDP payload.

    payload holds the payload bytes that arrived (fewer than plen when the packet was
    cut short). feed is an unpacked FEED entry, codes the 32 type codes (None when never
    written), and desc_of(d) returns descriptor d unpacked by amb_layout.unpack_desc.
    Returns (messages, events) with events counting msg, malformed and unknown_type.
    """
    visible = min(len(payload), plen)
    events = {"msg": 0, "malformed": 0, "unknown_type": 0}
    messages = []
    hdr_len = feed["hdr_len"]
    len_width = 2 if feed["len_w2"] else 1
    type_width = 2 if feed["type_w2"] else 1

    if plen < hdr_len:
        events["malformed"] += 1
        messages.append(Extracted(0, None, None, None, "malformed_size"))
        return messages, events

    pos = hdr_len
    while pos < plen and pos < visible:
        remaining = plen - pos
        if remaining < MSG_MIN:
            events["malformed"] += 1
            messages.append(Extracted(pos, None, None, None, "malformed_size"))
            break

        len_end = pos + feed["len_offset"] + len_width
        if len_end > visible:
            break
        length = field_raw(payload, pos + feed["len_offset"], len_width, feed["len_le"])
        size = length + feed["len_adjust"]
        if size < MSG_MIN or size > MSG_MAX or size > remaining:
            events["malformed"] += 1
            messages.append(Extracted(pos, size, None, None, "malformed_size"))
            break
        events["msg"] += 1

        type_end = pos + feed["type_offset"] + type_width
        if type_end > visible:
            messages.append(Extracted(pos, size, None, None, "cut"))
            break
        type_code = field_raw(payload, pos + feed["type_offset"], type_width, feed["type_le"])
        if codes is None:
            if feed["type_valid"]:
                raise ValueError("type codes of a feed with valid descriptors were never written")
            d = None
        else:
            d = type_match(type_code, codes, feed["type_valid"])
        if d is None:
            events["unknown_type"] += 1
            messages.append(Extracted(pos, size, type_code, None, "unknown_type"))
            pos += size
            continue

        desc = desc_of(d)
        fields = desc["fields"]
        past_end = any(
            L.ROLE_INSTR <= fld["role"] <= L.ROLE_SIDE and fld["offset"] + fld["width"] > size
            for fld in fields
        )
        if past_end:
            events["malformed"] += 1
            messages.append(Extracted(pos, size, type_code, d, "malformed_field"))
            pos += size
            continue

        used = resolve_roles(fields)
        msg = payload[pos:pos + size]
        ext = Extracted(pos, size, type_code, d, "record", evaluate=bool(desc["evaluate"]))
        if L.ROLE_INSTR in used:
            fld = fields[used[L.ROLE_INSTR]]
            if pos + fld["offset"] + fld["width"] <= visible:
                ext.key = field_raw(msg, fld["offset"], fld["width"], fld["le"], fld["signed"])
                ext.key_sent = True

        if pos + size > visible:
            # The record goes out once the last role field is in, so a cut after that
            # point still gives a whole record. Every role field counts, also one that
            # a higher-numbered field of the same role overrides.
            ext.cut = True
            deciding_end = max([f["offset"] + f["width"] for f in fields
                                if L.ROLE_INSTR <= f["role"] <= L.ROLE_SIDE] + [0])
            if pos + deciding_end > visible:
                ext.outcome = "cut"
                ext.kind = L.REC_ABANDON if ext.key_sent else None
                messages.append(ext)
                break

        ext.kind = L.REC_NORMAL if L.ROLE_INSTR in used else L.REC_NOKEY
        ext.record = build_record(msg, desc, used)
        messages.append(ext)
        if ext.cut:
            break
        pos += size
    return messages, events
