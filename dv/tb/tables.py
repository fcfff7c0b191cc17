"""Table entry packing and the key hash, written from the interface specification."""

# Table identifiers
FEED = 0
TYPES = 1
DESC = 2
KEY0 = 3
KEY1 = 4
STATE = 5
RULE = 6
TMPL = 7
TMPL_META = 8
SEQ = 9
HOST_TX = 10

# Entry widths in staging words
ENTRY_WORDS = {
    FEED: 6,
    TYPES: 16,
    DESC: 10,
    KEY0: 4,
    KEY1: 4,
    STATE: 10,
    RULE: 10,
    TMPL: 1,
    TMPL_META: 5,
    SEQ: 3,
    HOST_TX: 1,
}

# Field roles
ROLE_NONE = 0
ROLE_INSTR = 1
ROLE_BID_PX = 2
ROLE_BID_QTY = 3
ROLE_ASK_PX = 4
ROLE_ASK_QTY = 5
ROLE_TRADE_PX = 6
ROLE_TRADE_QTY = 7
ROLE_SIDE_PX = 8
ROLE_SIDE_QTY = 9
ROLE_SIDE = 10

MASK64 = (1 << 64) - 1


def _put(entry, lsb, width, value):
    mask = (1 << width) - 1
    return entry | ((value & mask) << lsb)


def _get(entry, lsb, width):
    return (entry >> lsb) & ((1 << width) - 1)


def to_signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def feed_entry(group, port, valid=True, policy=0, key_space=0, multiplier=1, hdr_len=8,
               seq_offset=0, seq_width=4, seq_le=False, seq_en=True, len_offset=0,
               len_w2=True, len_le=False, type_offset=2, type_w2=False, type_le=False,
               len_adjust=0, type_valid=0):
    e = 0
    e = _put(e, 0, 32, group)
    e = _put(e, 32, 16, port)
    e = _put(e, 48, 1, int(valid))
    e = _put(e, 49, 1, policy)
    e = _put(e, 56, 8, key_space)
    e = _put(e, 64, 16, multiplier)
    e = _put(e, 80, 9, hdr_len)
    e = _put(e, 96, 9, seq_offset)
    e = _put(e, 105, 3, seq_width - 1)
    e = _put(e, 108, 1, int(seq_le))
    e = _put(e, 109, 1, int(seq_en))
    e = _put(e, 128, 3, len_offset)
    e = _put(e, 131, 1, int(len_w2))
    e = _put(e, 132, 1, int(len_le))
    e = _put(e, 136, 3, type_offset)
    e = _put(e, 139, 1, int(type_w2))
    e = _put(e, 140, 1, int(type_le))
    e = _put(e, 144, 10, len_adjust)
    e = _put(e, 160, 32, type_valid)
    return e


def types_entry(codes):
    """codes: list of up to 32 type codes, descriptor d at position d."""
    e = 0
    for d, code in enumerate(codes):
        e = _put(e, 16 * d, 16, code)
    return e


def desc_entry(fields, evaluate=True, bid_code=0, ask_code=0):
    """fields: up to 8 tuples (offset, width, role[, le[, signed]])."""
    e = _put(0, 0, 1, int(evaluate))
    e = _put(e, 32, 16, bid_code)
    e = _put(e, 48, 16, ask_code)
    for f, field in enumerate(fields):
        offset, width, role = field[:3]
        le = field[3] if len(field) > 3 else False
        signed = field[4] if len(field) > 4 else False
        base = 64 + 32 * f
        e = _put(e, base, 9, offset)
        e = _put(e, base + 9, 3, width - 1)
        e = _put(e, base + 12, 1, int(le))
        e = _put(e, base + 13, 1, int(signed))
        e = _put(e, base + 16, 4, role)
    return e


def key_entry(value, space, index, valid=True):
    e = _put(0, 0, 64, value)
    e = _put(e, 64, 8, space)
    e = _put(e, 96, 12, index)
    return _put(e, 127, 1, int(valid))


def state_entry(bid_px=0, bid_qty=0, ask_px=0, ask_qty=0, trade_px=0, trade_qty=0,
                bid_valid=False, ask_valid=False, trade_valid=False):
    e = _put(0, 0, 64, bid_px)
    e = _put(e, 64, 32, bid_qty)
    e = _put(e, 96, 64, ask_px)
    e = _put(e, 160, 32, ask_qty)
    e = _put(e, 192, 64, trade_px)
    e = _put(e, 256, 32, trade_qty)
    e = _put(e, 288, 1, int(bid_valid))
    e = _put(e, 289, 1, int(ask_valid))
    return _put(e, 290, 1, int(trade_valid))


def state_fields(entry):
    return {
        "bid_px": to_signed64(_get(entry, 0, 64)),
        "bid_qty": _get(entry, 64, 32),
        "ask_px": to_signed64(_get(entry, 96, 64)),
        "ask_qty": _get(entry, 160, 32),
        "trade_px": to_signed64(_get(entry, 192, 64)),
        "trade_qty": _get(entry, 256, 32),
        "bid_valid": _get(entry, 288, 1),
        "ask_valid": _get(entry, 289, 1),
        "trade_valid": _get(entry, 290, 1),
    }


def rule_entry(buy_en=False, sell_en=False, spread_en=False, buy_limit=0, sell_limit=0,
               max_spread=0, min_qty=0, order_qty=0, buy_tmpl=0, sell_tmpl=0):
    e = _put(0, 0, 1, int(buy_en))
    e = _put(e, 1, 1, int(sell_en))
    e = _put(e, 2, 1, int(spread_en))
    e = _put(e, 32, 64, buy_limit)
    e = _put(e, 96, 64, sell_limit)
    e = _put(e, 160, 64, max_spread)
    e = _put(e, 224, 32, min_qty)
    e = _put(e, 256, 32, order_qty)
    e = _put(e, 288, 8, buy_tmpl)
    return _put(e, 296, 8, sell_tmpl)


def _patch(offset, width, le, en):
    p = _put(0, 0, 8, offset)
    p = _put(p, 8, 3, width - 1)
    p = _put(p, 11, 1, int(le))
    return _put(p, 12, 1, int(en))


def meta_entry(length, ipid=None, ipcsum=None, udpcsum=None, price=None, qty=None, oid=None):
    """Checksum and IPID arguments are offsets or None; patches are (offset, width, le)."""
    e = _put(0, 0, 8, length)
    if ipid is not None:
        e = _put(e, 8, 8, ipid)
        e = _put(e, 16, 1, 1)
    if ipcsum is not None:
        e = _put(e, 32, 8, ipcsum)
        e = _put(e, 40, 1, 1)
    if udpcsum is not None:
        e = _put(e, 48, 8, udpcsum)
        e = _put(e, 56, 1, 1)
    for lsb, patch in ((64, price), (96, qty), (128, oid)):
        if patch is not None:
            e = _put(e, lsb, 13, _patch(patch[0], patch[1], patch[2], True))
    return e


def word_entries(data):
    """Split frame bytes into 32-bit TMPL or HOST_TX words, byte 4w in bits 7:0."""
    padded = bytes(data) + bytes(-len(data) % 4)
    return [int.from_bytes(padded[i:i + 4], "little") for i in range(0, len(padded), 4)]


def seq_fields(entry):
    return {"expected": _get(entry, 0, 64), "valid": _get(entry, 64, 1)}


# Key hash
def hash_row(table, seed, bit):
    p = 0x2B7 if table == 0 else 0x1C9
    for _ in range(bit):
        p = ((p << 1) & 0x3FF) | (((p >> 9) ^ (p >> 6)) & 1)
    q = 0
    for j in range(10):
        q |= ((seed >> ((bit + 3 * j) % 32)) & 1) << j
    return p ^ q


def hash_bucket(table, seed, key72):
    h = 0
    for i in range(72):
        if (key72 >> i) & 1:
            h ^= hash_row(table, seed, i)
    return h
