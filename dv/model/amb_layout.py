"""Register addresses, table identifiers and table entry layouts of Amber-T2T."""

# Registers
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_BANK_SWAP = 0x010
REG_KILL_CLEAR = 0x014
REG_MAX_FRAME = 0x018
REG_RATE_REFILL = 0x01C
REG_RATE_BURST = 0x020
REG_ORDER_ID_LO = 0x024
REG_ORDER_ID_HI = 0x028
REG_HASH_SEED0 = 0x02C
REG_HASH_SEED1 = 0x030
REG_HOST_TX_CTRL = 0x034
REG_CYCLE_LO = 0x038
REG_CYCLE_HI = 0x03C
REG_LAST_RX_TS_LO = 0x040
REG_LAST_RX_TS_HI = 0x044
REG_LAST_TX_TS_LO = 0x048
REG_LAST_TX_TS_HI = 0x04C
REG_TBL_CMD = 0x050
REG_TBL_INDEX = 0x054
REG_TBL_STATUS = 0x058
REG_TBL_DATA0 = 0x080
REG_CNT_BASE = 0x100

ID_VALUE = 0x414D4254
VERSION_VALUE = 0x00010000

CTRL_KILL = 1 << 0
CTRL_CNT_CLEAR = 1 << 1

STATUS_INIT_DONE = 1 << 0
STATUS_ACTIVE_BANK = 1 << 1
STATUS_SWAP_PENDING = 1 << 2
STATUS_KILL_ACTIVE = 1 << 3
STATUS_KILL_PIN = 1 << 4
STATUS_HOST_TX_BUSY = 1 << 5

HTX_CTRL_SEND = 1 << 31
TBL_CMD_WRITE = 1 << 8
TBL_CMD_BANK = 1 << 9

# Table command outcomes (TBL_STATUS.ERR)
ERR_NONE = 0
ERR_TABLE = 1
ERR_INDEX = 2
ERR_REFUSED = 3

# Tables
TBL_FEED = 0
TBL_TYPES = 1
TBL_DESC = 2
TBL_KEY0 = 3
TBL_KEY1 = 4
TBL_STATE = 5
TBL_RULE = 6
TBL_TMPL = 7
TBL_TMPL_META = 8
TBL_SEQ = 9
TBL_HOST_TX = 10

TABLE_NAMES = {
    TBL_FEED: "FEED",
    TBL_TYPES: "TYPES",
    TBL_DESC: "DESC",
    TBL_KEY0: "KEY0",
    TBL_KEY1: "KEY1",
    TBL_STATE: "STATE",
    TBL_RULE: "RULE",
    TBL_TMPL: "TMPL",
    TBL_TMPL_META: "TMPL_META",
    TBL_SEQ: "SEQ",
    TBL_HOST_TX: "HOST_TX",
}
BANKED_TABLES = (TBL_RULE, TBL_TMPL, TBL_TMPL_META)

# Counters, in index order (address REG_CNT_BASE + 4 * index)
COUNTER_NAMES = (
    "RX_FRAMES",
    "RX_OK",
    "RX_PREAMBLE_ERR",
    "RX_ABORT",
    "RX_RUNT",
    "RX_OVERSIZE",
    "RX_FCS_ERR",
    "RX_INIT_DROP",
    "RX_NOT_UDP",
    "RX_IP_ERR",
    "RX_IP_CSUM_ERR",
    "RX_NO_FEED",
    "RX_TRUNCATED",
    "RX_PACKETS",
    "SEQ_GAP",
    "SEQ_REPEAT",
    "MSG_COUNT",
    "MSG_MALFORMED",
    "MSG_UNKNOWN_TYPE",
    "MSG_NO_INSTR",
    "FIRES",
    "ORD_QUEUED",
    "ORD_SENT",
    "ORD_POISONED",
    "ORD_KILLED",
    "ORD_RATE_LIMITED",
    "ORD_QUEUE_FULL",
    "ORD_CHECK_FAILED",
    "TX_HOST_FRAMES",
)
COUNTER_INDEX = {name: i for i, name in enumerate(COUNTER_NAMES)}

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

# Record kinds and presence bits, as on fx_rec_kind and fx_rec_present
REC_NORMAL = 0
REC_NOKEY = 1
REC_ABANDON = 2
PRES_BID_PX = 1 << 0
PRES_BID_QTY = 1 << 1
PRES_ASK_PX = 1 << 2
PRES_ASK_QTY = 1 << 3
PRES_TRADE_PX = 1 << 4
PRES_TRADE_QTY = 1 << 5

POLICY_POISON = 0
POLICY_WAIT = 1

# Entry layouts: (name, lsb, width, signed)
FEED_LAYOUT = (
    ("group", 0, 32, False),
    ("port", 32, 16, False),
    ("valid", 48, 1, False),
    ("policy", 49, 1, False),
    ("key_space", 56, 8, False),
    ("multiplier", 64, 16, False),
    ("hdr_len", 80, 9, False),
    ("seq_offset", 96, 9, False),
    ("seq_width_m1", 105, 3, False),
    ("seq_le", 108, 1, False),
    ("seq_en", 109, 1, False),
    ("len_offset", 128, 3, False),
    ("len_w2", 131, 1, False),
    ("len_le", 132, 1, False),
    ("type_offset", 136, 3, False),
    ("type_w2", 139, 1, False),
    ("type_le", 140, 1, False),
    ("len_adjust", 144, 10, True),
    ("type_valid", 160, 32, False),
)

DESC_HEAD_LAYOUT = (
    ("evaluate", 0, 1, False),
    ("bid_code", 32, 16, False),
    ("ask_code", 48, 16, False),
)
DESC_FIELD_LSB = 64
DESC_FIELD_STRIDE = 32
DESC_FIELD_LAYOUT = (
    ("offset", 0, 9, False),
    ("width_m1", 9, 3, False),
    ("le", 12, 1, False),
    ("signed", 13, 1, False),
    ("role", 16, 4, False),
)
N_FIELDS = 8

KEY_LAYOUT = (
    ("value", 0, 64, False),
    ("space", 64, 8, False),
    ("index", 96, 12, False),
    ("valid", 127, 1, False),
)

STATE_LAYOUT = (
    ("bid_px", 0, 64, True),
    ("bid_qty", 64, 32, False),
    ("ask_px", 96, 64, True),
    ("ask_qty", 160, 32, False),
    ("trade_px", 192, 64, True),
    ("trade_qty", 256, 32, False),
    ("bid_valid", 288, 1, False),
    ("ask_valid", 289, 1, False),
    ("trade_valid", 290, 1, False),
)

RULE_LAYOUT = (
    ("buy_en", 0, 1, False),
    ("sell_en", 1, 1, False),
    ("spread_en", 2, 1, False),
    ("buy_limit", 32, 64, True),
    ("sell_limit", 96, 64, True),
    ("max_spread", 160, 64, True),
    ("min_qty", 224, 32, False),
    ("order_qty", 256, 32, False),
    ("buy_tmpl", 288, 8, False),
    ("sell_tmpl", 296, 8, False),
)

META_HEAD_LAYOUT = (
    ("len", 0, 8, False),
    ("ipid_offset", 8, 8, False),
    ("ipid_en", 16, 1, False),
    ("ipcsum_offset", 32, 8, False),
    ("ipcsum_en", 40, 1, False),
    ("udpcsum_offset", 48, 8, False),
    ("udpcsum_en", 56, 1, False),
)
META_PATCH_LSB = {"price": 64, "qty": 96, "oid": 128}
META_PATCH_LAYOUT = (
    ("offset", 0, 8, False),
    ("width_m1", 8, 3, False),
    ("le", 11, 1, False),
    ("en", 12, 1, False),
)

SEQ_LAYOUT = (
    ("expected", 0, 64, False),
    ("valid", 64, 1, False),
)

WORD_LAYOUT = (("data", 0, 32, False),)


def _flatten(layout, base=0, prefix=""):
    return tuple((prefix + n, base + lsb, w, s) for n, lsb, w, s in layout)


def desc_layout():
    """Flat DESC layout with field f's members named f<f>_offset, f<f>_role and so on."""
    out = list(DESC_HEAD_LAYOUT)
    for f in range(N_FIELDS):
        out += _flatten(DESC_FIELD_LAYOUT, DESC_FIELD_LSB + DESC_FIELD_STRIDE * f, f"f{f}_")
    return tuple(out)


def meta_layout():
    """Flat TMPL_META layout with patch members named price_offset, qty_en and so on."""
    out = list(META_HEAD_LAYOUT)
    for name, lsb in META_PATCH_LSB.items():
        out += _flatten(META_PATCH_LAYOUT, lsb, f"{name}_")
    return tuple(out)


DESC_LAYOUT = desc_layout()
META_LAYOUT = meta_layout()


def layout_mask(layout):
    """Mask of every bit that a layout defines."""
    mask = 0
    for _, lsb, width, _ in layout:
        mask |= ((1 << width) - 1) << lsb
    return mask


def pack(layout, **values):
    """Build an entry from named values; negative values of signed fields are allowed."""
    names = {n for n, _, _, _ in layout}
    for n in values:
        if n not in names:
            raise KeyError(f"no field {n} in layout")
    entry = 0
    for name, lsb, width, _ in layout:
        v = int(values.get(name, 0))
        entry |= (v & ((1 << width) - 1)) << lsb
    return entry


def unpack(layout, entry):
    """Split an entry into a dict of named values, signed fields as Python ints."""
    out = {}
    for name, lsb, width, signed in layout:
        v = (entry >> lsb) & ((1 << width) - 1)
        if signed and width > 1 and v >> (width - 1):
            v -= 1 << width
        out[name] = v
    return out


def pack_feed(**values):
    """FEED entry. Names as in FEED_LAYOUT, for example group, port, valid, type_valid."""
    return pack(FEED_LAYOUT, **values)


def pack_types(codes):
    """TYPES entry from a list of up to 32 type codes (descriptor d at 16 * d)."""
    entry = 0
    for d, code in enumerate(codes):
        if code is not None:
            entry |= (code & 0xFFFF) << (16 * d)
    return entry


def unpack_types(entry):
    return [(entry >> (16 * d)) & 0xFFFF for d in range(32)]


def desc_field(offset, width, role, le=False, signed=False):
    """One descriptor field as a dict for pack_desc (width in bytes, 1 to 8)."""
    return {"offset": offset, "width": width, "role": role, "le": le, "signed": signed}


def pack_desc(fields, evaluate=False, bid_code=0, ask_code=0):
    """DESC entry from up to eight fields made by desc_field (missing ones have role none)."""
    entry = pack(DESC_HEAD_LAYOUT, evaluate=evaluate, bid_code=bid_code, ask_code=ask_code)
    for f, fld in enumerate(fields):
        if fld is None:
            continue
        sub = pack(
            DESC_FIELD_LAYOUT,
            offset=fld["offset"],
            width_m1=fld["width"] - 1,
            le=fld.get("le", False),
            signed=fld.get("signed", False),
            role=fld["role"],
        )
        entry |= sub << (DESC_FIELD_LSB + DESC_FIELD_STRIDE * f)
    return entry


def unpack_desc(entry):
    """DESC entry as a dict with a list of eight field dicts (width in bytes)."""
    out = unpack(DESC_HEAD_LAYOUT, entry)
    fields = []
    for f in range(N_FIELDS):
        sub = unpack(DESC_FIELD_LAYOUT, entry >> (DESC_FIELD_LSB + DESC_FIELD_STRIDE * f))
        fields.append(
            {
                "offset": sub["offset"],
                "width": sub["width_m1"] + 1,
                "le": bool(sub["le"]),
                "signed": bool(sub["signed"]),
                "role": sub["role"],
            }
        )
    out["fields"] = fields
    return out


def pack_key(value, space, index, valid=True):
    return pack(KEY_LAYOUT, value=value, space=space, index=index, valid=valid)


def pack_state(**values):
    return pack(STATE_LAYOUT, **values)


def pack_rule(**values):
    return pack(RULE_LAYOUT, **values)


def meta_patch(offset, width, le=False, en=True):
    """One order patch descriptor as a dict for pack_meta (width in bytes, 1 to 8)."""
    return {"offset": offset, "width": width, "le": le, "en": en}


def pack_meta(length, ipid_offset=None, ipcsum_offset=None, udpcsum_offset=None,
              price=None, qty=None, oid=None):
    """TMPL_META entry; an offset or patch left as None is disabled."""
    entry = pack(
        META_HEAD_LAYOUT,
        len=length,
        ipid_offset=ipid_offset or 0,
        ipid_en=ipid_offset is not None,
        ipcsum_offset=ipcsum_offset or 0,
        ipcsum_en=ipcsum_offset is not None,
        udpcsum_offset=udpcsum_offset or 0,
        udpcsum_en=udpcsum_offset is not None,
    )
    for name, patch in (("price", price), ("qty", qty), ("oid", oid)):
        if patch is None:
            continue
        sub = pack(
            META_PATCH_LAYOUT,
            offset=patch["offset"],
            width_m1=patch["width"] - 1,
            le=patch.get("le", False),
            en=patch.get("en", True),
        )
        entry |= sub << META_PATCH_LSB[name]
    return entry


def unpack_meta(entry):
    """TMPL_META entry as a dict with price, qty and oid patch dicts (width in bytes)."""
    out = unpack(META_HEAD_LAYOUT, entry)
    for name, lsb in META_PATCH_LSB.items():
        sub = unpack(META_PATCH_LAYOUT, entry >> lsb)
        out[name] = {
            "offset": sub["offset"],
            "width": sub["width_m1"] + 1,
            "le": bool(sub["le"]),
            "en": bool(sub["en"]),
        }
    return out


def words_to_entry(words):
    """Staging words TBL_DATA0.. to one entry (bit b is bit b % 32 of word b // 32)."""
    entry = 0
    for i, w in enumerate(words):
        entry |= (w & 0xFFFFFFFF) << (32 * i)
    return entry


def entry_to_words(entry, count=16):
    return [(entry >> (32 * i)) & 0xFFFFFFFF for i in range(count)]


def bytes_to_words(data):
    """Frame bytes to 32-bit table words, byte 4w in bits 7:0, zero-filled at the end."""
    data = bytes(data) + bytes(-len(data) % 4)
    return [int.from_bytes(data[i:i + 4], "little") for i in range(0, len(data), 4)]
