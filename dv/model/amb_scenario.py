"""A small market-data format, order template and setup sequence that tests share.

Messages of the format are 24 bytes: a 2-byte big-endian length, a 1-byte type, a side
byte, an 8-byte instrument, an 8-byte signed price and a 4-byte quantity. Quotes (type
'Q') carry the side as 'B' or 'S'; trades (type 'T') carry a trade price and quantity.
Packets start with a 4-byte big-endian sequence number.
"""

from . import amb_layout as L
from . import amb_net as N

GROUP = 0xE0000101
PORT = 30001
TYPE_QUOTE = 0x51
TYPE_TRADE = 0x54
SIDE_BID = 0x42
SIDE_ASK = 0x53
MSG_SIZE = 24
HDR_LEN = 4


def feed_entry(group=GROUP, port=PORT, policy=L.POLICY_POISON, key_space=0x12, multiplier=1,
               seq_en=True, valid=True, type_valid=0b11):
    return L.pack_feed(
        group=group, port=port, valid=valid, policy=policy, key_space=key_space,
        multiplier=multiplier, hdr_len=HDR_LEN, seq_offset=0, seq_width_m1=3, seq_en=seq_en,
        len_offset=0, len_w2=1, type_offset=2, type_valid=type_valid,
    )


def types_entry():
    return L.pack_types([TYPE_QUOTE, TYPE_TRADE])


def quote_desc(evaluate=True):
    return L.pack_desc(
        [
            L.desc_field(4, 8, L.ROLE_INSTR),
            L.desc_field(3, 1, L.ROLE_SIDE),
            L.desc_field(12, 8, L.ROLE_SIDE_PX, signed=True),
            L.desc_field(20, 4, L.ROLE_SIDE_QTY),
        ],
        evaluate=evaluate, bid_code=SIDE_BID, ask_code=SIDE_ASK,
    )


def trade_desc():
    return L.pack_desc(
        [
            L.desc_field(4, 8, L.ROLE_INSTR),
            L.desc_field(12, 8, L.ROLE_TRADE_PX, signed=True),
            L.desc_field(20, 4, L.ROLE_TRADE_QTY),
        ],
        evaluate=False,
    )


def quote(instr, side, price, qty, msg_type=TYPE_QUOTE, size=MSG_SIZE):
    """One 24-byte message; side is 'bid', 'ask' or a raw side byte."""
    side_byte = {"bid": SIDE_BID, "ask": SIDE_ASK}.get(side, side)
    body = (size.to_bytes(2, "big") + bytes([msg_type, side_byte])
            + (instr & ((1 << 64) - 1)).to_bytes(8, "big")
            + (price & ((1 << 64) - 1)).to_bytes(8, "big")
            + (qty & 0xFFFFFFFF).to_bytes(4, "big"))
    return body + bytes(max(0, size - len(body)))


def trade(instr, price, qty):
    return quote(instr, 0, price, qty, msg_type=TYPE_TRADE)


def packet(seq, messages, group=GROUP, port=PORT, **kwargs):
    """A whole frame with FCS carrying a sequence number and messages."""
    payload = (seq & 0xFFFFFFFF).to_bytes(4, "big") + b"".join(messages)
    return N.udp_frame(group, port, payload, **kwargs)


ORDER_PRICE_OFFSET = 42
ORDER_QTY_OFFSET = 50
ORDER_OID_OFFSET = 54


def order_template(length=70, dst_ip=0x0A000002, dst_port=9000):
    """An untagged order frame with zeros in every patched byte and its checksums computed
    over them. Returns (bytes, meta entry)."""
    payload = bytes(length - 42)
    frame = N.udp_frame(dst_ip, dst_port, payload, src_ip=0x0A000001, src_port=9001,
                        dst_mac=0x020000000002, pad=False, fcs_bytes=False)
    meta = L.pack_meta(
        length, ipid_offset=18, ipcsum_offset=24, udpcsum_offset=40,
        price=L.meta_patch(ORDER_PRICE_OFFSET, 8),
        qty=L.meta_patch(ORDER_QTY_OFFSET, 4),
        oid=L.meta_patch(ORDER_OID_OFFSET, 8),
    )
    return frame, meta


def setup_writes(instruments, tmpl_bank=1, policy=L.POLICY_POISON, multiplier=1,
                 key_space=0x12, seeds=(0, 0), feed=0):
    """Table writes for one feed of the format and the given instruments.

    instruments maps an instrument value to (index, rule dict for pack_rule). Keys go in
    key table 0 at the first free way of their bucket. Returns a list of
    (table, index, entry, bank) ready for table_write, in order.
    """
    writes = [
        (L.TBL_FEED, feed, feed_entry(policy=policy, multiplier=multiplier,
                                      key_space=key_space), 0),
        (L.TBL_TYPES, feed, types_entry(), 0),
        (L.TBL_DESC, feed * 32, quote_desc(), 0),
        (L.TBL_DESC, feed * 32 + 1, trade_desc(), 0),
    ]
    used = set()
    for value, (index, rule) in instruments.items():
        key72 = (key_space << 64) | value
        b = N.bucket(0, seeds[0], key72) & 0x3FF
        way = next(w for w in range(4) if (b, w) not in used)
        used.add((b, way))
        writes.append((L.TBL_KEY0, b * 4 + way, L.pack_key(value, key_space, index), 0))
        writes.append((L.TBL_RULE, index, L.pack_rule(**rule), tmpl_bank))
    frame, meta = order_template()
    for t in (0, 1):
        for w, word in enumerate(L.bytes_to_words(frame)):
            writes.append((L.TBL_TMPL, t * 32 + w, word, tmpl_bank))
        writes.append((L.TBL_TMPL_META, t, meta, tmpl_bank))
    return writes
