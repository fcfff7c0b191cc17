"""Model self-tests: field values, roles, side resolution, saturation and framing."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import amb_extract as X  # noqa: E402
from model import amb_layout as L  # noqa: E402

M64 = (1 << 64) - 1


@pytest.mark.parametrize(
    "data, width, le, signed, expected",
    [
        (b"\x7f", 1, False, False, 0x7F),
        (b"\x80", 1, False, True, M64 - 0x7F),
        (b"\x80", 1, False, False, 0x80),
        (b"\x80\x01", 2, False, True, (-0x7FFF) & M64),
        (b"\x80\x01", 2, True, False, 0x0180),
        (b"\x80\x01", 2, True, True, 0x0180),
        (b"\x01\x02\x03", 3, False, False, 0x010203),
        (b"\x01\x02\x03", 3, True, False, 0x030201),
        (b"\xff\xff\xfe", 3, False, True, (-2) & M64),
        (b"\xfe\xff\xff", 3, True, True, (-2) & M64),
        (b"\x12\x34\x56\x78", 4, False, False, 0x12345678),
        (b"\x12\x34\x56\x78", 4, True, False, 0x78563412),
        (b"\x00\x00\x00\x00\x80", 5, True, True, (-(1 << 39)) & M64),
        (b"\x00\x00\x00\x00\x80", 5, True, False, 1 << 39),
        (b"\x01\x02\x03\x04\x05\x06", 6, False, False, 0x010203040506),
        (b"\xff\x02\x03\x04\x05\x06\x07", 7, False, True, (0xFF020304050607 - (1 << 56)) & M64),
        (b"\x01\x02\x03\x04\x05\x06\x07\x08", 8, False, False, 0x0102030405060708),
        (b"\x01\x02\x03\x04\x05\x06\x07\x08", 8, True, False, 0x0807060504030201),
        (b"\xff" * 8, 8, False, False, M64),
        (b"\xff" * 8, 8, False, True, M64),
    ],
)
def test_field_raw(data, width, le, signed, expected):
    padded = b"\xaa\xbb" + data + b"\xcc"
    assert X.field_raw(padded, 2, width, le, signed) == expected


def test_quantity_saturation():
    assert X.sat_qty(0xFFFFFFFF, False) == 0xFFFFFFFF
    assert X.sat_qty(0x100000000, False) == 0xFFFFFFFF
    assert X.sat_qty(M64, False) == 0xFFFFFFFF
    assert X.sat_qty(M64, True) == 0
    assert X.sat_qty((-5) & M64, True) == 0
    assert X.sat_qty(0x7FFFFFFFFFFFFFFF, True) == 0xFFFFFFFF
    assert X.sat_qty(1234, True) == 1234


def test_price_scaling():
    assert X.scale_price(10150, 100) == 1015000
    assert X.scale_price((-3) & M64, 7) == -21
    assert X.scale_price(1 << 62, 2) == (1 << 63) - 1
    assert X.scale_price((-(1 << 62)) & M64, 2) == -(1 << 63)
    assert X.scale_price((-(1 << 62)) & M64, 3) == -(1 << 63)
    assert X.scale_price(M64, 0xFFFF) == -0xFFFF
    assert X.scale_price(1 << 63, 1) == -(1 << 63)
    assert X.scale_price(123, 0) == 0


def test_type_match_lowest_valid():
    codes = [0] * 32
    codes[3] = 0x0041
    codes[5] = 0x0041
    codes[7] = 0x4100
    assert X.type_match(0x41, codes, (1 << 3) | (1 << 5)) == 3
    assert X.type_match(0x41, codes, 1 << 5) == 5
    assert X.type_match(0x41, codes, 0) is None
    assert X.type_match(0x4100, codes, 0xFFFFFFFF) == 7
    # code 0 in an unused but valid slot matches a zero type
    assert X.type_match(0, codes, 1 << 1) == 1


def unpacked(fields, **kwargs):
    return L.unpack_desc(L.pack_desc(fields, **kwargs))


def feed(**overrides):
    values = dict(hdr_len=0, len_offset=0, len_w2=0, len_le=0, type_offset=1, type_w2=0,
                  type_le=0, len_adjust=0, type_valid=1)
    values.update(overrides)
    return L.unpack(L.FEED_LAYOUT, L.pack_feed(**values))


def test_side_resolution():
    desc = unpacked(
        [
            L.desc_field(2, 1, L.ROLE_SIDE),
            L.desc_field(3, 1, L.ROLE_BID_PX),
            L.desc_field(4, 1, L.ROLE_SIDE_PX),
            L.desc_field(5, 1, L.ROLE_SIDE_QTY),
            L.desc_field(6, 1, L.ROLE_ASK_QTY),
        ],
        bid_code=0x31, ask_code=0x32,
    )
    used = X.resolve_roles(desc["fields"])
    bid = X.build_record(bytes([8, 0, 0x31, 10, 20, 30, 40, 0]), desc, used)
    assert bid["side"] == "bid"
    assert (bid["bid_px"], bid["bid_qty"], bid["ask_qty"]) == (20, 30, 40)
    assert bid["present"] == L.PRES_BID_PX | L.PRES_BID_QTY | L.PRES_ASK_QTY
    ask = X.build_record(bytes([8, 0, 0x32, 10, 20, 30, 40, 0]), desc, used)
    assert ask["side"] == "ask"
    assert (ask["bid_px"], ask["ask_px"], ask["ask_qty"]) == (10, 20, 30)
    assert ask["present"] == L.PRES_BID_PX | L.PRES_ASK_PX | L.PRES_ASK_QTY
    neither = X.build_record(bytes([8, 0, 0x33, 10, 20, 30, 40, 0]), desc, used)
    assert neither["side"] is None
    assert neither["present"] == L.PRES_BID_PX | L.PRES_ASK_QTY
    assert (neither["bid_px"], neither["ask_qty"]) == (10, 40)


def test_signed_side_never_matches_high_code():
    desc = unpacked([L.desc_field(2, 1, L.ROLE_SIDE, signed=True),
                     L.desc_field(3, 1, L.ROLE_SIDE_PX)], bid_code=0xFF, ask_code=0x7F)
    used = X.resolve_roles(desc["fields"])
    rec = X.build_record(bytes([8, 0, 0xFF, 5, 0, 0, 0, 0]), desc, used)
    assert rec["side"] is None and rec["present"] == 0
    rec = X.build_record(bytes([8, 0, 0x7F, 5, 0, 0, 0, 0]), desc, used)
    assert rec["side"] == "ask" and rec["ask_px"] == 5


def test_duplicate_role_uses_highest_field():
    desc = unpacked([L.desc_field(2, 1, L.ROLE_BID_PX), L.desc_field(4, 1, L.ROLE_NONE),
                     L.desc_field(3, 1, L.ROLE_BID_PX), L.desc_field(5, 1, 12)])
    used = X.resolve_roles(desc["fields"])
    assert used == {L.ROLE_BID_PX: 2}
    rec = X.build_record(bytes([8, 0, 1, 2, 3, 4, 0, 0]), desc, used)
    assert rec["bid_px"] == 2


def run(payload, fd, descs, codes=None, plen=None):
    codes = codes if codes is not None else [0x41] + [0] * 31
    return X.extract_packet(payload, len(payload) if plen is None else plen, fd, codes,
                            lambda d: descs[d])


KEYED = unpacked([L.desc_field(2, 4, L.ROLE_INSTR), L.desc_field(6, 2, L.ROLE_BID_QTY)])


def test_framing_good_and_bad_sizes():
    fd = feed()
    msgs, ev = run(bytes([8, 0x41, 0, 0, 0, 9, 0, 7]) * 2, fd, [KEYED])
    assert [m.outcome for m in msgs] == ["record", "record"]
    assert msgs[0].key == 9 and msgs[0].record["bid_qty"] == 7 and msgs[0].kind == L.REC_NORMAL
    assert ev == {"msg": 2, "malformed": 0, "unknown_type": 0}

    # size under 8, then the rest of the packet is skipped
    msgs, ev = run(bytes([7, 0x41] + [0] * 6) + bytes([8, 0x41] + [0] * 6), fd, [KEYED])
    assert [m.outcome for m in msgs] == ["malformed_size"]
    assert ev == {"msg": 0, "malformed": 1, "unknown_type": 0}

    # size over 512 (2-byte little-endian length 513)
    fd2 = feed(len_w2=1, len_le=1, type_offset=2)
    body = bytes([0x01, 0x02, 0x41]) + bytes(600)
    msgs, ev = run(body, fd2, [KEYED])
    assert msgs[0].size == 513 and ev["malformed"] == 1

    # size past the end of the payload
    msgs, ev = run(bytes([8, 0x41, 0, 0, 0, 9, 0, 7, 10, 0x41] + [0] * 7), fd, [KEYED])
    assert [m.outcome for m in msgs] == ["record", "malformed_size"]
    assert ev == {"msg": 1, "malformed": 1, "unknown_type": 0}

    # trailing bytes that cannot hold a message
    msgs, ev = run(bytes([8, 0x41, 0, 0, 0, 9, 0, 7, 1, 2, 3]), fd, [KEYED])
    assert [m.outcome for m in msgs] == ["record", "malformed_size"]
    assert ev["malformed"] == 1

    # payload shorter than the packet header
    msgs, ev = run(bytes(3), feed(hdr_len=4), [KEYED])
    assert ev == {"msg": 0, "malformed": 1, "unknown_type": 0}

    # empty payload after the header is fine
    msgs, ev = run(bytes(4), feed(hdr_len=4), [KEYED])
    assert msgs == [] and ev["malformed"] == 0


def test_length_adjust_and_unknown_type():
    fd = feed(len_adjust=-2, len_offset=7, type_offset=0, type_w2=1, type_le=1)
    # length 12 - 2 = 10 bytes, type 0x0141 little-endian at 0
    msg = bytes([0x41, 0x01, 0, 0, 0, 5, 0, 12, 0, 3])
    codes = [0x0141] + [0] * 31
    msgs, ev = run(msg + msg, fd, [KEYED], codes=codes)
    assert [m.size for m in msgs] == [10, 10]
    # the quantity field overlaps the length byte
    assert msgs[0].key == 5 and msgs[0].record["bid_qty"] == 12
    codes = [0x4101] + [0] * 31
    msgs, ev = run(msg, fd, [KEYED], codes=codes)
    assert msgs[0].outcome == "unknown_type"
    assert ev == {"msg": 1, "malformed": 0, "unknown_type": 1}


def test_field_past_end_and_no_key():
    fd = feed()
    past = unpacked([L.desc_field(2, 4, L.ROLE_INSTR), L.desc_field(6, 4, L.ROLE_BID_PX)])
    ignored = unpacked([L.desc_field(2, 4, L.ROLE_INSTR), L.desc_field(6, 4, L.ROLE_NONE),
                        L.desc_field(5, 8, 13)])
    nokey = unpacked([L.desc_field(6, 2, L.ROLE_ASK_PX)])
    body = bytes([8, 0x41, 0, 0, 0, 9, 1, 2])
    msgs, ev = run(body + body, fd, [past])
    assert [m.outcome for m in msgs] == ["malformed_field", "malformed_field"]
    assert ev == {"msg": 2, "malformed": 2, "unknown_type": 0}
    msgs, ev = run(body, fd, [ignored])
    assert msgs[0].outcome == "record" and ev["malformed"] == 0
    msgs, ev = run(body, fd, [nokey])
    assert msgs[0].kind == L.REC_NOKEY and msgs[0].record["ask_px"] == 0x0102
    assert not msgs[0].key_sent


def test_cut_packet():
    fd = feed()
    body = bytes([16, 0x41, 0, 0, 0, 9, 0, 7] + [0] * 8)
    # key arrived, cut before the last role field: abandon record
    msgs, ev = run(body[:7], fd, [KEYED], plen=16)
    assert msgs[0].outcome == "cut" and msgs[0].kind == L.REC_ABANDON and msgs[0].key == 9
    assert ev["msg"] == 1
    # cut after the last role field: the record is whole
    msgs, ev = run(body[:8], fd, [KEYED], plen=16)
    assert msgs[0].outcome == "record" and msgs[0].cut and msgs[0].kind == L.REC_NORMAL
    assert msgs[0].record["bid_qty"] == 7
    # cut before the key
    msgs, ev = run(body[:4], fd, [KEYED], plen=16)
    assert msgs[0].outcome == "cut" and not msgs[0].key_sent and msgs[0].kind is None
    # cut before the length field: nothing framed
    msgs, ev = run(b"", fd, [KEYED], plen=16)
    assert msgs == [] and ev == {"msg": 0, "malformed": 0, "unknown_type": 0}
