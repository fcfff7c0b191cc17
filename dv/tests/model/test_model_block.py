"""Model self-tests: registers, tables, headers, rules, sequence, speculation, banks,
kill, rate limit and counters, against hand-worked cases."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import AmbModel  # noqa: E402
from model import amb_layout as L  # noqa: E402
from model import amb_net as N  # noqa: E402
from model import amb_scenario as S  # noqa: E402

INSTR = 0x1111
INDEX = 5
BASE_RULE = dict(buy_en=1, sell_en=1, buy_limit=200, sell_limit=100, min_qty=1, order_qty=10,
                 buy_tmpl=0, sell_tmpl=1)


def setup(rule=None, policy=L.POLICY_POISON, multiplier=1, swap=True):
    model = AmbModel()
    instruments = {INSTR: (INDEX, dict(BASE_RULE if rule is None else rule))}
    for write in S.setup_writes(instruments, policy=policy, multiplier=multiplier):
        assert model.table_write(*write) == L.ERR_NONE, write
    if swap:
        assert not model.bank_swap()
    return model


def test_register_reset_values_and_errors():
    m = AmbModel()
    assert m.reg_read(L.REG_ID) == (0x414D4254, False)
    assert m.reg_read(L.REG_VERSION) == (0x00010000, False)
    assert m.reg_read(L.REG_MAX_FRAME) == (1522, False)
    assert m.reg_read(L.REG_RATE_BURST) == (16, False)
    assert m.reg_read(L.REG_STATUS) == (L.STATUS_INIT_DONE, False)
    for addr in (0x05C, 0x07C, 0x0C0, 0x0FC, 0x174, 0x200, 0xFFFC):
        assert m.reg_read(addr) == (0, True)
        assert m.reg_write(addr, 1) is True
    for addr in (L.REG_ID, L.REG_STATUS, L.REG_CYCLE_LO, L.REG_TBL_STATUS, 0x100, 0x170):
        assert m.reg_write(addr, 1) is True
    assert m.reg_read(L.REG_BANK_SWAP) == (0, False)
    assert m.reg_read(L.REG_KILL_CLEAR) == (0, False)
    # bits 1:0 of the address are ignored
    assert m.reg_read(L.REG_ID + 3) == (0x414D4254, False)
    assert not m.reg_write(L.REG_MAX_FRAME, 0xFFFFFFFF)
    assert m.reg_read(L.REG_MAX_FRAME) == (0x3FFF, False)
    assert not m.reg_write(L.REG_CTRL, 3)
    assert m.reg_read(L.REG_CTRL) == (1, False)


def test_order_id_low_first():
    m = AmbModel()
    assert not m.reg_write(L.REG_ORDER_ID_LO, 0xFFFFFFFF)
    # the held low half is not visible until the high half is written
    assert m.reg_read(L.REG_ORDER_ID_LO) == (0, False)
    assert not m.reg_write(L.REG_ORDER_ID_HI, 0x00000007)
    assert m.next_oid == 0x7FFFFFFFF
    assert m.reg_read(L.REG_ORDER_ID_LO) == (0xFFFFFFFF, False)
    m.next_oid = 0x800000000
    # the high half is the one latched by the low read
    assert m.reg_read(L.REG_ORDER_ID_HI) == (7, False)
    assert m.reg_read(L.REG_ORDER_ID_LO) == (0, False)
    assert m.reg_read(L.REG_ORDER_ID_HI) == (8, False)


def test_host_tx_ctrl_refusals():
    m = AmbModel()
    for w in range(3):
        assert m.table_write(L.TBL_HOST_TX, w, 0x11223344 + w) == 0
    assert m.reg_write(L.REG_HOST_TX_CTRL, L.HTX_CTRL_SEND | 0) is True
    assert m.reg_write(L.REG_HOST_TX_CTRL, L.HTX_CTRL_SEND | 2049) is True
    assert not m.reg_write(L.REG_HOST_TX_CTRL, L.HTX_CTRL_SEND | 10)
    assert m.reg_read(L.REG_HOST_TX_CTRL) == (10, False)
    assert m.reg_read(L.REG_STATUS)[0] & L.STATUS_HOST_TX_BUSY
    assert m.reg_write(L.REG_HOST_TX_CTRL, L.HTX_CTRL_SEND | 10) is True
    assert m.table_write(L.TBL_HOST_TX, 0, 0) == L.ERR_REFUSED
    frame = m.host_tx_done()
    assert frame[:10] == bytes([0x44, 0x33, 0x22, 0x11, 0x45, 0x33, 0x22, 0x11, 0x46, 0x33])
    assert len(frame) == 60 and not any(frame[10:])
    assert m.counter("TX_HOST_FRAMES") == 1
    assert not m.reg_read(L.REG_STATUS)[0] & L.STATUS_HOST_TX_BUSY


def test_table_errors_and_masks():
    m = AmbModel()
    assert m.table_write(11, 0, 0) == L.ERR_TABLE
    assert m.table_write(15, 0, 0) == L.ERR_TABLE
    sizes = {L.TBL_FEED: 64, L.TBL_TYPES: 64, L.TBL_DESC: 2048, L.TBL_KEY0: 4096,
             L.TBL_KEY1: 4096, L.TBL_STATE: 4096, L.TBL_RULE: 4096, L.TBL_TMPL: 8192,
             L.TBL_TMPL_META: 256, L.TBL_SEQ: 64, L.TBL_HOST_TX: 512}
    for table, size in sizes.items():
        assert m.table_read(table, size, bank=1)[0] == L.ERR_INDEX
        assert m.table_read(table, size - 1, bank=1)[0] == L.ERR_NONE
    assert m.table_write(L.TBL_SEQ, 0, 1) == L.ERR_REFUSED
    assert m.table_write(L.TBL_RULE, 0, 1, bank=0) == L.ERR_REFUSED
    assert m.table_write(L.TBL_TMPL, 0, 1, bank=0) == L.ERR_REFUSED
    assert m.table_write(L.TBL_TMPL_META, 0, 1, bank=0) == L.ERR_REFUSED
    assert m.table_write(L.TBL_RULE, 0, (1 << 320) - 1, bank=1) == L.ERR_NONE
    rule = m.table_read(L.TBL_RULE, 0, bank=1)[1]
    assert rule == L.layout_mask(L.RULE_LAYOUT)
    assert (rule >> 3) & 0x1FFFFFFF == 0
    assert m.table_write(L.TBL_KEY0, 7, (1 << 128) - 1) == 0
    assert m.table_read(L.TBL_KEY0, 7)[1] == ((1 << 72) - 1) | (0xFFF << 96) | (1 << 127)
    # after initialization: state zero, keys empty, rules off, descriptors undefined
    assert m.table_read(L.TBL_STATE, 3) == (0, 0)
    assert m.table_read(L.TBL_KEY1, 3) == (0, 0)
    assert m.table_read(L.TBL_RULE, 3, bank=0) == (0, 0)
    assert m.table_read(L.TBL_DESC, 3) == (0, None)


def test_table_access_through_registers():
    m = AmbModel()
    assert not m.reg_write(L.REG_TBL_DATA0, 0x01020304)
    assert not m.reg_write(L.REG_TBL_DATA0 + 4, 0xFFFF0000)
    assert not m.reg_write(L.REG_TBL_INDEX, 0x2002)
    assert m.reg_read(L.REG_TBL_INDEX) == (2, False)
    assert not m.reg_write(L.REG_TBL_CMD, L.TBL_CMD_WRITE | L.TBL_FEED)
    assert m.reg_read(L.REG_TBL_STATUS) == (0, False)
    for i in range(16):
        m.reg_write(L.REG_TBL_DATA0 + 4 * i, 0xFFFFFFFF)
    assert not m.reg_write(L.REG_TBL_CMD, L.TBL_FEED)
    assert m.reg_read(L.REG_TBL_DATA0) == (0x01020304, False)
    # bits 55:50 are not part of the feed entry
    assert m.reg_read(L.REG_TBL_DATA0 + 4) == (0xFF030000, False)
    assert m.reg_read(L.REG_TBL_DATA0 + 8) == (0, False)
    assert not m.reg_write(L.REG_TBL_CMD, 12)
    assert m.reg_read(L.REG_TBL_STATUS) == (L.ERR_TABLE << 1, False)


def test_commands_wait_for_initialization():
    m = AmbModel()
    m.reset(init_done=False)
    assert m.reg_read(L.REG_STATUS) == (0, False)
    assert not m.reg_write(L.REG_TBL_DATA0, 0xABCD)
    assert not m.reg_write(L.REG_TBL_CMD, L.TBL_CMD_WRITE | L.TBL_HOST_TX)
    assert m.reg_read(L.REG_TBL_STATUS) == (1, False)
    assert m.reg_write(L.REG_TBL_DATA0, 0) is True
    assert m.reg_write(L.REG_TBL_INDEX, 1) is True
    assert m.reg_write(L.REG_TBL_CMD, 0) is True
    assert m.reg_write(L.REG_BANK_SWAP, 1) is True
    out = m.rx_frame(S.packet(1, []))
    assert out.drop_reason == "RX_INIT_DROP" and m.counter("RX_INIT_DROP") == 1
    assert m.counter("RX_FRAMES") == 0
    m.finish_init()
    assert m.reg_read(L.REG_TBL_STATUS) == (0, False)
    assert m.table_read(L.TBL_HOST_TX, 0) == (0, 0xABCD)


def test_counter_clear_and_wrap():
    m = AmbModel()
    m.counters[L.COUNTER_INDEX["RX_FRAMES"]] = 0xFFFFFFFF
    m.rx_frame(S.packet(1, []))
    assert m.counter("RX_FRAMES") == 0
    assert m.reg_read(L.REG_CNT_BASE + 4 * L.COUNTER_INDEX["RX_OK"]) == (1, False)
    assert not m.reg_write(L.REG_CTRL, L.CTRL_CNT_CLEAR)
    assert all(v == 0 for v in m.counters)
    assert m.reg_read(L.REG_CTRL) == (0, False)


def test_mac_checks_and_precedence():
    m = setup()
    good = S.packet(1, [S.quote(INSTR, "ask", 150, 5)])
    assert m.rx_frame(good).drop_reason is None
    bad_fcs = good[:-1] + bytes([good[-1] ^ 0x80])
    assert m.rx_frame(bad_fcs).drop_reason == "RX_FCS_ERR"
    short = S.packet(2, [])[:60]
    assert m.rx_frame(short).drop_reason == "RX_RUNT"
    assert m.rx_frame(short[:30], aborted=True).drop_reason == "RX_ABORT"
    assert m.rx_frame(good, preamble_ok=False).drop_reason == "RX_PREAMBLE_ERR"
    m.reg_write(L.REG_MAX_FRAME, 64)
    out = m.rx_frame(good)
    assert out.drop_reason == "RX_OVERSIZE" and out.truncated
    c = m.counters_dict()
    assert c["RX_FRAMES"] == 5 and c["RX_OK"] == 1 and c["RX_FCS_ERR"] == 1
    assert c["RX_RUNT"] == 1 and c["RX_ABORT"] == 1 and c["RX_OVERSIZE"] == 1
    assert c["RX_PREAMBLE_ERR"] == 1
    # the runt packet still matched its feed, and the short aborted one did not
    assert c["RX_PACKETS"] == 4 and c["RX_TRUNCATED"] == 1


def with_ip(frame, offset, value):
    """Change one IPv4 header byte (untagged frame) and fix the header checksum."""
    f = bytearray(frame[:-4])
    f[14 + offset] = value
    f[24:26] = b"\x00\x00"
    f[24:26] = N.internet_checksum(f[14:34]).to_bytes(2, "big")
    return N.with_fcs(bytes(f))


def test_header_checks_in_order():
    m = setup()
    good = S.packet(1, [S.quote(INSTR, "ask", 150, 5)])
    cases = [
        (with_ip(good, 9, 6), "RX_NOT_UDP"),
        (with_ip(with_ip(good, 9, 6), 0, 0x65), "RX_NOT_UDP"),
        (with_ip(good, 0, 0x65), "RX_IP_ERR"),
        (with_ip(good, 0, 0x44), "RX_IP_ERR"),
        (with_ip(good, 6, 0x60), "RX_IP_ERR"),
        (with_ip(good, 7, 0x01), "RX_IP_ERR"),
        (with_ip(good, 3, 27), "RX_IP_ERR"),
        (with_ip(good, 3, 20 + 36 - 1), "RX_IP_ERR"),
        (with_ip(good, 19, 0x02), "RX_NO_FEED"),
    ]
    for frame, reason in cases:
        assert m.rx_frame(frame).header_result == reason, reason
    f = bytearray(good[:-4])
    f[25] ^= 1
    assert m.rx_frame(N.with_fcs(bytes(f))).header_result == "RX_IP_CSUM_ERR"
    # an IP error is reported ahead of a bad checksum
    f[14] = 0x65
    assert m.rx_frame(N.with_fcs(bytes(f))).header_result == "RX_IP_ERR"
    f = bytearray(good[:-4])
    f[12:14] = b"\x86\xdd"
    assert m.rx_frame(N.with_fcs(bytes(f))).header_result == "RX_NOT_UDP"
    # DF is allowed, one VLAN tag is accepted and a second one is not
    assert m.rx_frame(with_ip(good, 6, 0x40)).header_result == "ok"
    tagged = S.packet(1, [S.quote(INSTR, "ask", 150, 5)], vlan=5)
    assert m.rx_frame(tagged).header_result == "ok"
    f = bytearray(tagged[:-4])
    f[16:18] = b"\x81\x00"
    assert m.rx_frame(N.with_fcs(bytes(f))).header_result == "RX_NOT_UDP"
    # IPv4 options are skipped
    opt = S.packet(1, [S.quote(INSTR, "ask", 150, 5)], ip_options=bytes(8))
    assert m.rx_frame(opt).header_result == "ok"
    c = m.counters_dict()
    assert (c["RX_NOT_UDP"], c["RX_IP_ERR"], c["RX_IP_CSUM_ERR"], c["RX_NO_FEED"]) == (4, 7, 1, 1)
    assert c["RX_PACKETS"] == 3


def test_lowest_matching_feed():
    m = setup()
    assert m.table_write(L.TBL_FEED, 7, S.feed_entry(key_space=0x99)) == 0
    assert m.rx_frame(S.packet(1, [])).feed == 0
    assert m.table_write(L.TBL_FEED, 0, S.feed_entry(valid=False)) == 0
    assert m.rx_frame(S.packet(1, [])).feed == 7


def test_truncated_frame():
    m = setup()
    full = S.packet(1, [S.quote(INSTR, "ask", 150, 5), S.quote(INSTR, "ask", 120, 5)],
                    fcs_bytes=False)
    # UDP length claims 10 more bytes than the frame carries
    f = bytearray(full)
    f[38:40] = (int.from_bytes(f[38:40], "big") + 10).to_bytes(2, "big")
    f[16:18] = (int.from_bytes(f[16:18], "big") + 10).to_bytes(2, "big")
    f[24:26] = b"\x00\x00"
    f[24:26] = N.internet_checksum(f[14:34]).to_bytes(2, "big")
    out = m.rx_frame(N.with_fcs(bytes(f)))
    assert out.truncated and not out.verdict_pass and out.drop_reason == "RX_TRUNCATED"
    assert m.counter("RX_OK") == 1 and m.counter("RX_TRUNCATED") == 1
    # the FCS bytes are seen as payload after the two messages
    assert [x.outcome for x in out.messages][:2] == ["hit", "hit"]
    assert [o.fate for o in out.orders] == ["poisoned", "poisoned"]
    assert m.state(INDEX)["ask_valid"] == 0


def test_prices_scaled_and_state_updated():
    m = setup(multiplier=100)
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "bid", 10150, 7), S.trade(INSTR, -3, 2)]))
    assert out.messages[0].record["bid_px_scaled"] == 1015000
    st = m.state(INDEX)
    assert (st["bid_px"], st["bid_qty"], st["bid_valid"]) == (1015000, 7, 1)
    assert (st["trade_px"], st["trade_qty"], st["trade_valid"]) == (-300, 2, 1)
    assert st["ask_valid"] == 0
    assert m.table_read(L.TBL_STATE, INDEX)[1] == L.pack_state(**st)


def test_no_instrument_and_unknown_type():
    m = setup()
    out = m.rx_frame(S.packet(1, [S.quote(0x2222, "ask", 150, 5),
                                  S.quote(INSTR, "ask", 150, 5, msg_type=0x99)]))
    assert [x.outcome for x in out.messages] == ["no_instr", "unknown_type"]
    c = m.counters_dict()
    assert (c["MSG_COUNT"], c["MSG_NO_INSTR"], c["MSG_UNKNOWN_TYPE"], c["FIRES"]) == (2, 1, 1, 0)


def test_key_space_is_part_of_key():
    m = setup()
    assert m.table_write(L.TBL_FEED, 0, S.feed_entry(key_space=0x13)) == 0
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 150, 5)]))
    assert out.messages[0].outcome == "no_instr"
    assert out.messages[0].key == (0x13 << 64) | INSTR


def test_key_in_table_one():
    m = setup()
    key = (0x12 << 64) | 0x3333
    bucket = m.hash_bucket(1, key)
    assert m.table_write(L.TBL_KEY1, bucket * 4 + 3, L.pack_key(0x3333, 0x12, 9)) == 0
    assert m.lookup(key) == 9
    # table 0 comes first when both hold the key
    bucket0 = m.hash_bucket(0, key)
    assert m.table_write(L.TBL_KEY0, bucket0 * 4 + 2, L.pack_key(0x3333, 0x12, 9)) == 0
    assert m.table_write(L.TBL_KEY0, bucket0 * 4 + 1, L.pack_key(0x3333, 0x12, 11)) == 0
    assert m.lookup(key) == 11


def test_buy_sell_and_limits():
    m = setup()
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 201, 50), S.quote(INSTR, "ask", 200, 50),
                                  S.quote(INSTR, "bid", 99, 3)]))
    assert [x.fired for x in out.messages] == [None, "buy", "buy"]
    assert [(f.price, f.qty, f.tmpl) for f in out.fires] == [(200, 10, 0), (200, 10, 0)]
    m.rx_frame(S.packet(2, [S.quote(INSTR, "ask", 500, 50)]))
    out = m.rx_frame(S.packet(3, [S.quote(INSTR, "bid", 100, 3)]))
    assert [(f.side, f.price, f.qty, f.tmpl) for f in out.fires] == [("sell", 100, 3, 1)]
    # quantity below MIN_QTY stops the fire
    m2 = setup(rule=dict(BASE_RULE, min_qty=4))
    out = m2.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 150, 3), S.quote(INSTR, "ask", 150, 4)]))
    assert [x.fired for x in out.messages] == [None, "buy"]


def test_both_sides_qualify_buy_wins():
    m = setup()
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "bid", 150, 5), S.quote(INSTR, "ask", 160, 5)]))
    assert [x.fired for x in out.messages] == ["sell", "buy"]


def test_spread_at_saturation_limits():
    rule = dict(BASE_RULE, sell_en=0, spread_en=1, max_spread=50)
    m = setup(rule=rule, multiplier=2)
    # bid -2^62 - 1 times 2 saturates to -2^63; ask 50 * 2 = 100
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "bid", -(1 << 62) - 1, 5),
                                  S.quote(INSTR, "ask", 50, 5)]))
    st = m.state(INDEX)
    assert st["bid_px"] == -(1 << 63) and st["ask_px"] == 100
    assert out.fires == []
    # the same book with the spread check off buys
    m2 = setup(rule=dict(rule, spread_en=0), multiplier=2)
    out = m2.rx_frame(S.packet(1, [S.quote(INSTR, "bid", -(1 << 62) - 1, 5),
                                   S.quote(INSTR, "ask", 50, 5)]))
    assert [f.side for f in out.fires] == ["buy"]
    # spread check on with only one side valid never fires
    m3 = setup(rule=rule)
    assert m3.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 100, 5)])).fires == []
    # exactly MAX_SPREAD fires, one more does not
    out = m3.rx_frame(S.packet(2, [S.quote(INSTR, "bid", 50, 5), S.quote(INSTR, "bid", 49, 5)]))
    assert [x.fired for x in out.messages] == ["buy", None]
    # ask at the top of the range against a bid at the bottom
    m4 = setup(rule=dict(rule, buy_limit=(1 << 63) - 1, max_spread=(1 << 63) - 1), multiplier=2)
    out = m4.rx_frame(S.packet(1, [S.quote(INSTR, "bid", -(1 << 62) - 1, 5),
                                   S.quote(INSTR, "ask", 1 << 62, 5)]))
    assert out.fires == []


def test_sequence_only_on_pass():
    m = setup()
    seqs = []
    for seq, good in ((10, True), (11, True), (15, False), (13, True), (5, True), (14, True)):
        frame = S.packet(seq, [])
        if not good:
            frame = frame[:-1] + bytes([frame[-1] ^ 1])
        seqs.append(m.rx_frame(frame).seq_result)
    assert seqs == ["first", "in_order", None, "gap", "repeat", "in_order"]
    assert m.counter("SEQ_GAP") == 1 and m.counter("SEQ_REPEAT") == 1
    assert m.table_read(L.TBL_SEQ, 0) == (0, (1 << 64) | 15)
    assert m.table_write(L.TBL_FEED, 0, S.feed_entry()) == 0
    assert m.table_read(L.TBL_SEQ, 0) == (0, 0)


def test_sequence_wraps_and_short_payload():
    m = AmbModel()
    feed = L.pack_feed(group=S.GROUP, port=S.PORT, valid=1, seq_en=1, seq_offset=2,
                       seq_width_m1=7, seq_le=1)
    assert m.table_write(L.TBL_FEED, 0, feed) == 0
    payload = bytes(2) + ((1 << 64) - 1).to_bytes(8, "little")
    assert m.rx_frame(N.udp_frame(S.GROUP, S.PORT, payload)).seq_result == "first"
    assert m.table_read(L.TBL_SEQ, 0) == (0, 1 << 64)
    out = m.rx_frame(N.udp_frame(S.GROUP, S.PORT, payload[:9]))
    assert out.seq is None and m.table_read(L.TBL_SEQ, 0) == (0, 1 << 64)
    assert m.rx_frame(N.udp_frame(S.GROUP, S.PORT, bytes(10))).seq_result == "in_order"


def _seq_feed(width):
    m = AmbModel()
    feed = L.pack_feed(group=S.GROUP, port=S.PORT, valid=1, seq_en=1, seq_offset=1,
                       seq_width_m1=width - 1)
    assert m.table_write(L.TBL_FEED, 0, feed) == 0
    return m


def _seq_frame(seq, width):
    return N.udp_frame(S.GROUP, S.PORT, bytes(1) + seq.to_bytes(width, "big") + bytes(8))


def test_sequence_in_field_width():
    # One byte: 0 follows 255, and differences are taken modulo 256
    m = _seq_feed(1)
    steps = [(254, "first", 255), (255, "in_order", 0), (0, "in_order", 1),
             (1, "in_order", 2), (2, "in_order", 3), (1, "repeat", 3), (130, "gap", 131),
             (2, "gap", 3), (131, "repeat", 3), (3 + 127, "gap", 131), (3, "repeat", 131)]
    for seq, result, expected in steps:
        assert m.rx_frame(_seq_frame(seq, 1)).seq_result == result, seq
        assert m.table_read(L.TBL_SEQ, 0) == (0, (1 << 64) | expected), seq
    assert (m.counter("SEQ_GAP"), m.counter("SEQ_REPEAT")) == (3, 3)

    # E + 128 is below E and E + 127 above it, whatever E is
    for expected in (0, 100, 128, 200, 255):
        for ahead, result in ((127, "gap"), (128, "repeat"), (255, "repeat"), (1, "gap")):
            m = _seq_feed(1)
            m.rx_frame(_seq_frame((expected - 1) % 256, 1))
            got = m.rx_frame(_seq_frame((expected + ahead) % 256, 1)).seq_result
            assert got == result, (expected, ahead)

    # Two bytes wrap at 65,536
    m = _seq_feed(2)
    for seq, result in ((65534, "first"), (65535, "in_order"), (0, "in_order"),
                        (65535, "repeat"), (2, "gap"), (32770, "gap"), (3, "repeat")):
        assert m.rx_frame(_seq_frame(seq, 2)).seq_result == result, seq
    assert m.table_read(L.TBL_SEQ, 0) == (0, (1 << 64) | 32771)


def test_failed_frame_leaves_no_trace():
    m = setup()
    m.rx_frame(S.packet(1, [S.quote(INSTR, "bid", 90, 5)]))
    before = m.state(INDEX)
    # the second message sees the first one's ask and fires as a buy
    frame = S.packet(2, [S.quote(INSTR, "ask", 150, 6), S.quote(INSTR, "bid", 95, 6)])
    bad = frame[:-1] + bytes([frame[-1] ^ 1])
    out = m.rx_frame(bad)
    assert [x.fired for x in out.messages] == ["buy", "buy"]
    assert [o.fate for o in out.orders] == ["poisoned", "poisoned"]
    assert [o.oid for o in out.orders] == [0, 1]
    assert m.state(INDEX) == before
    assert m.counter("ORD_POISONED") == 2
    out = m.rx_frame(frame)
    assert [o.oid for o in out.orders] == [2, 3]
    assert [o.fate for o in out.orders] == ["sent", "sent"]


def test_wait_for_check_policy():
    m = setup(policy=L.POLICY_WAIT)
    frame = S.packet(1, [S.quote(INSTR, "ask", 150, 6)])
    out = m.rx_frame(frame[:-1] + bytes([frame[-1] ^ 1]))
    assert out.orders[0].fate == "check_failed" and m.counter("ORD_CHECK_FAILED") == 1
    out = m.rx_frame(frame)
    assert out.orders[0].fate == "sent"


def test_order_bytes():
    m = setup()
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", -2, 7)]))
    data = out.orders[0].data
    assert len(data) == 70
    assert data[S.ORDER_PRICE_OFFSET:S.ORDER_PRICE_OFFSET + 8] == b"\xff" * 7 + b"\xfe"
    assert data[S.ORDER_QTY_OFFSET:S.ORDER_QTY_OFFSET + 4] == bytes([0, 0, 0, 7])
    assert data[S.ORDER_OID_OFFSET:S.ORDER_OID_OFFSET + 8] == bytes(8)
    assert N.check_order_checksums(data) == {"ip_ok": True, "udp_ok": True}
    assert data == m.expected_order_bytes(0, 1, -2, 7, 0)
    wide = m.expected_order_bytes(0, 1, 0x0102030405060708, 0xA0B0C0D0, 0x1122334455667788)
    assert wide[18:20] == bytes([0x77, 0x88])
    assert N.check_order_checksums(wide) == {"ip_ok": True, "udp_ok": True}


def test_order_patch_widths_le_and_padding():
    m = AmbModel()
    m.bank_swap()
    tmpl = bytearray(20)
    tmpl[10:12] = (0x0100).to_bytes(2, "big")
    meta = L.pack_meta(20, udpcsum_offset=10, price=L.meta_patch(2, 3, le=True),
                       qty=L.meta_patch(6, 2), oid=L.meta_patch(13, 1))
    for w, word in enumerate(L.bytes_to_words(tmpl)):
        assert m.table_write(L.TBL_TMPL, 3 * 32 + w, word, bank=0) == 0
    assert m.table_write(L.TBL_TMPL_META, 3, meta, bank=0) == 0
    data = m.expected_order_bytes(3, 0, 0x0A0B0C0D, 0x12345, 0x1FF)
    assert data[2:5] == bytes([0x0D, 0x0C, 0x0B])
    assert data[6:8] == bytes([0x23, 0x45])
    assert data[13] == 0xFF
    assert len(data) == 60 and not any(data[20:])
    # patched sum 0x0D0C + 0x0B00 + 0x2345 + 0x00FF = 0x3C50; ~0x0100 + 0x3C50 = 0x3B50
    assert data[10:12] == (~0x3B50 & 0xFFFF).to_bytes(2, "big")


def test_udp_checksum_zero_sent_as_ffff():
    m = AmbModel()
    m.bank_swap()
    tmpl = bytearray(8)
    tmpl[0:2] = (0x0100).to_bytes(2, "big")
    meta = L.pack_meta(8, udpcsum_offset=0, ipcsum_offset=4, qty=L.meta_patch(2, 1))
    tmpl[4:6] = (0x0100).to_bytes(2, "big")
    for w, word in enumerate(L.bytes_to_words(tmpl)):
        m.table_write(L.TBL_TMPL, w, word, bank=0)
    m.table_write(L.TBL_TMPL_META, 0, meta, bank=0)
    data = m.expected_order_bytes(0, 0, 0, 0x01, 0)
    # ~0x0100 + 0x0100 = 0xFFFF, complement 0; UDP sends 0xFFFF, IPv4 (no patches) keeps it
    assert data[0:2] == b"\xff\xff"
    assert data[4:6] == b"\x01\x00"


def test_bank_swaps():
    m = setup()
    assert m.reg_read(L.REG_STATUS)[0] & L.STATUS_ACTIVE_BANK
    # bank 0 rules are off, so a frame on bank 0 does not fire
    assert not m.bank_swap()
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 150, 5)]))
    assert out.bank == 0 and out.fires == []
    assert not m.bank_swap()
    out = m.rx_frame(S.packet(2, [S.quote(INSTR, "ask", 150, 5)]), drain=False)
    assert out.bank == 1 and len(out.fires) == 1
    assert not m.bank_swap()
    assert m.reg_read(L.REG_STATUS)[0] & L.STATUS_SWAP_PENDING
    assert m.bank_swap() is True
    assert m.reg_write(L.REG_BANK_SWAP, 0) is True
    assert m.table_write(L.TBL_RULE, INDEX, 0, bank=1) == L.ERR_REFUSED
    assert m.table_write(L.TBL_RULE, INDEX, 0, bank=0) == L.ERR_REFUSED
    m.drain()
    assert out.orders[0].fate == "sent"
    assert not m.reg_read(L.REG_STATUS)[0] & L.STATUS_SWAP_PENDING
    assert m.table_write(L.TBL_RULE, INDEX, 0, bank=1) == L.ERR_NONE


def test_kill_register_and_pin():
    m = setup()
    m.kill(True)
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 150, 5)]))
    assert [o.outcome for o in out.orders] == ["killed"]
    assert m.counter("ORD_KILLED") == 1 and m.counter("ORD_QUEUED") == 0
    m.kill(False)
    m.set_kill_pin(True)
    m.set_kill_pin(False)
    assert m.reg_read(L.REG_STATUS)[0] & (L.STATUS_KILL_ACTIVE | L.STATUS_KILL_PIN) == \
        L.STATUS_KILL_ACTIVE | L.STATUS_KILL_PIN
    assert m.rx_frame(S.packet(2, [S.quote(INSTR, "ask", 150, 5)])).orders[0].outcome == "killed"
    m.set_kill_pin(True)
    assert not m.reg_write(L.REG_KILL_CLEAR, 1)
    assert m.reg_read(L.REG_STATUS)[0] & L.STATUS_KILL_PIN
    m.set_kill_pin(False)
    assert not m.reg_write(L.REG_KILL_CLEAR, 1)
    assert not m.reg_read(L.REG_STATUS)[0] & L.STATUS_KILL_ACTIVE
    out = m.rx_frame(S.packet(3, [S.quote(INSTR, "ask", 150, 5)]))
    assert out.orders[0].oid == 0 and out.orders[0].fate == "sent"


def test_kill_discards_queued_orders():
    m = setup()
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 150, 5)] * 3), drain=False)
    m.drain(1)
    assert not m.reg_write(L.REG_CTRL, L.CTRL_KILL)
    assert [o.fate for o in out.orders] == ["sent", "killed", "killed"]
    c = m.counters_dict()
    assert (c["FIRES"], c["ORD_QUEUED"], c["ORD_SENT"], c["ORD_KILLED"]) == (3, 3, 1, 2)
    # the killed orders' IDs are not reused
    m.kill(False)
    assert m.rx_frame(S.packet(2, [S.quote(INSTR, "ask", 150, 5)])).orders[0].oid == 3


def test_rate_limit_and_queue_full():
    m = setup()
    assert not m.reg_write(L.REG_RATE_BURST, 2)
    assert not m.reg_write(L.REG_RATE_REFILL, 100)
    out = m.rx_frame(S.packet(1, [S.quote(INSTR, "ask", 150, 5)] * 3))
    assert [o.outcome for o in out.orders] == ["queued", "queued", "rate_limited"]
    m.advance_cycles(99)
    assert m.rx_frame(S.packet(2, [S.quote(INSTR, "ask", 150, 5)])).orders[0].outcome == \
        "rate_limited"
    m.advance_cycles(1)
    out = m.rx_frame(S.packet(3, [S.quote(INSTR, "ask", 150, 5)] * 2))
    assert [o.outcome for o in out.orders] == ["queued", "rate_limited"]
    m.advance_cycles(100000)
    assert m.tokens == 2
    out = m.rx_frame(S.packet(4, [S.quote(INSTR, "ask", 150, 5)] * 3), queue_free=1)
    assert [o.outcome for o in out.orders] == ["queued", "queue_full", "queue_full"]
    assert not m.reg_write(L.REG_RATE_REFILL, 0)
    out = m.rx_frame(S.packet(5, [S.quote(INSTR, "ask", 150, 5)] * 3), queue_full=[1])
    assert [o.outcome for o in out.orders] == ["queued", "queue_full", "queued"]
    c = m.counters_dict()
    fates = ("ORD_SENT", "ORD_POISONED", "ORD_KILLED", "ORD_RATE_LIMITED", "ORD_QUEUE_FULL",
             "ORD_CHECK_FAILED")
    assert sum(c[n] for n in fates) == c["FIRES"] == 12
    assert (c["ORD_RATE_LIMITED"], c["ORD_QUEUE_FULL"]) == (3, 3)


def test_init_drop_comes_before_preamble():
    m = AmbModel()
    m.reset(init_done=False)
    assert m.rx_frame(S.packet(1, []), preamble_ok=False).drop_reason == "RX_INIT_DROP"
    assert m.counter("RX_PREAMBLE_ERR") == 0


def test_short_frames_and_header_counters():
    m = setup()
    good = S.packet(1, [S.quote(INSTR, "ask", 150, 5)])
    body = good[:-4]
    # The last four bytes forwarded before an abort are the FCS, so a cut at 28 ends the
    # frame at 24, past the protocol byte: a wrong protocol counts, a bad UDP length cannot
    assert m.rx_frame(with_ip(good, 9, 6)[:28], aborted=True).header_result == "RX_NOT_UDP"
    assert m.rx_frame(with_ip(good, 0, 0x44)[:28], aborted=True).header_result == "RX_IP_ERR"
    assert m.rx_frame(good[:28], aborted=True).header_result is None
    assert m.rx_frame(with_ip(good, 9, 6)[:24], aborted=True).header_result is None
    # the UDP length (bytes 38 and 39) decides the feed
    assert m.rx_frame(good[:44], aborted=True).header_result == "ok"
    assert m.rx_frame(good[:47], aborted=True).header_result == "ok"
    assert m.rx_frame(good[:43], aborted=True).header_result is None
    c = m.counters_dict()
    assert (c["RX_NOT_UDP"], c["RX_IP_ERR"], c["RX_PACKETS"], c["RX_TRUNCATED"]) == (1, 1, 2, 2)

    # Runts with a good FCS over a cut frame: header bytes among the FCS are absent
    for end in (12, 13, 18, 23, 36, 39):
        out = m.rx_frame(N.with_fcs(body[:end]))
        assert out.mac_result == "RX_RUNT" and out.header_result is None, end
    ipv6 = bytearray(body)
    ipv6[12:14] = b"\x86\xdd"
    assert m.rx_frame(N.with_fcs(ipv6[:14])).header_result == "RX_NOT_UDP"
    tagged = S.packet(1, [], vlan=5)[:-4]
    assert m.rx_frame(N.with_fcs(tagged[:17])).header_result is None
    assert m.rx_frame(N.with_fcs(with_ip(good, 9, 6)[:24])).header_result == "RX_NOT_UDP"
    assert m.rx_frame(N.with_fcs(body[:40])).header_result == "ok"
    c = m.counters_dict()
    assert (c["RX_NOT_UDP"], c["RX_IP_ERR"], c["RX_PACKETS"], c["RX_TRUNCATED"]) == (3, 1, 3, 3)


def test_oversize_stops_before_its_word():
    m = setup()
    frame = S.packet(1, [S.quote(INSTR, "ask", 150, 5)] * 4)
    m.reg_write(L.REG_MAX_FRAME, 78)
    out = m.rx_frame(frame)
    # bytes 0 to 75 are forwarded, so the first message (payload 4 to 27, frame 46 to 69)
    # is whole and the second is cut before its fields
    assert out.mac_result == "RX_OVERSIZE" and out.truncated
    assert [x.outcome for x in out.messages] == ["hit", "cut"]
    assert [o.fate for o in out.orders] == ["poisoned"]
