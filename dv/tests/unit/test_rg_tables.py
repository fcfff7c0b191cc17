"""Risk gate table encoders against the register include file, and the key placer."""

import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv"))

from tb import rg_tables as T  # noqa: E402

REGMAP = ROOT / "rtl" / "include" / "amb_rg_regmap.vh"


def regmap():
    text = REGMAP.read_text()
    values = {}
    for match in re.finditer(r"localparam\s+(?:integer|\[\d+:0\])\s+(AMB_RG_\w+)\s*=\s*"
                             r"(?:\d+'h([0-9A-Fa-f_]+)|\d+'d(\d+)|(\d+));", text):
        name, hexval, decval, plain = match.groups()
        if hexval is not None:
            values[name] = int(hexval.replace("_", ""), 16)
        else:
            values[name] = int(decval if decval is not None else plain)
    return values


def lsb(entry):
    """Position of the single set bit of an entry built with one field at value 1."""
    assert entry and entry & (entry - 1) == 0, hex(entry)
    return entry.bit_length() - 1


def test_register_addresses():
    rm = regmap()
    for name in ("ID", "CTRL", "STATUS", "MAX_FRAME", "DEFAULT_ACTION", "HASH_SEED0",
                 "TBL_CMD", "TBL_INDEX", "TBL_STATUS", "LOG_STATUS", "LOG_POP", "LOG_HEAD0",
                 "LOG_HEAD1", "LOG_SEQ", "LOG_TS_LO", "TBL_DATA0", "CNT_BASE"):
        assert getattr(T, "REG_" + name) == rm["AMB_RG_REG_" + name], name
    for name in T.COUNTERS[:25]:
        assert T.COUNTER_INDEX[name] == rm["AMB_RG_CNT_" + name], name
    assert len(T.COUNTERS) == rm["AMB_RG_CNT_N"]
    for table, name in enumerate(T.TABLE_NAMES):
        assert table == rm["AMB_RG_TBL_" + name], name


def test_session_layout():
    rm = regmap()
    flags = {"enable": "ENABLE", "tcp": "TCP", "any_src_port": "ANY_SRC_PORT",
             "unknown_pass": "UNKNOWN_PASS", "len_w2": "LEN_W2", "len_le": "LEN_LE",
             "type_w2": "TYPE_W2", "type_le": "TYPE_LE"}
    base = dict(dst_addr=0, dst_port=0, enable=False, multiplier=0, type_offset=0)
    for arg, name in flags.items():
        entry = T.session_entry(**dict(base, **{arg: True}))
        assert lsb(entry) == rm["AMB_RG_SESSION_" + name], name
    fields = ("dst_addr", "dst_port", "src_port", "key_space", "multiplier", "first_offset",
              "len_offset", "type_offset", "len_adjust", "buy_code", "sell_code",
              "rate_refill", "rate_burst")
    for arg in fields:
        entry = T.session_entry(**dict(base, **{arg: 1}))
        assert lsb(entry) == rm["AMB_RG_SESSION_%s_LSB" % arg.upper()], arg
    entry = T.session_entry(0, 0, len_adjust=-1, enable=False, multiplier=0, type_offset=0)
    assert entry >> 128 == (1 << rm["AMB_RG_SESSION_LEN_ADJUST_WIDTH"]) - 1
    assert T.session_fields(entry)["len_adjust"] == -1
    assert T.session_entry("10.0.0.1", 0, enable=False, multiplier=0,
                           type_offset=0) == 0x0A000001


def test_desc_layout():
    rm = regmap()
    assert lsb(T.desc_entry(0, valid=True) ^ T.desc_entry(0, valid=False)) == \
        rm["AMB_RG_DESC_VALID"]
    assert lsb(T.desc_entry(0, cls=1, valid=False)) == rm["AMB_RG_DESC_CLASS_LSB"]
    assert lsb(T.desc_entry(0, side_mode=1, valid=False)) == rm["AMB_RG_DESC_SIDE_MODE_LSB"]
    base = rm["AMB_RG_DESC_FIELD_BASE"]
    stride = rm["AMB_RG_DESC_FIELD_STRIDE"]
    for f, role in enumerate(T.ROLE_NAMES):
        start = base + stride * f
        cases = {
            "OFFSET_LSB": T.RoleField(1, 1, enable=False),
            "WIDTH_LSB": T.RoleField(0, 2, enable=False),
            "LE": T.RoleField(0, 1, le=True, enable=False),
            "SIGNED": T.RoleField(0, 1, signed=True, enable=False),
            "EN": T.RoleField(0, 1),
        }
        for name, field in cases.items():
            entry = T.desc_entry(0, valid=False, **{role: field})
            assert lsb(entry) == start + rm["AMB_RG_DESC_FIELD_" + name], (role, name)
    entry = T.desc_entry(7, T.REPLACE, T.SIDE_SELL, price=T.RoleField(511, 8, True, True))
    fields = T.desc_fields(entry)
    assert fields["price"] == T.RoleField(511, 8, True, True, True)
    assert (fields["type_code"], fields["cls"], fields["side_mode"]) == (7, 1, 2)


def test_limit_exposure_key_layouts():
    rm = regmap()
    zero = dict(enable=False, ref_valid=False, max_qty=0, ref_price=0, buy_band=0,
                sell_band=0, max_notional=0, max_open_buy=0, max_open_sell=0, max_long=0,
                max_short=0)
    assert lsb(T.limit_entry(**dict(zero, enable=True))) == rm["AMB_RG_LIMIT_ENABLE"]
    assert lsb(T.limit_entry(**dict(zero, ref_valid=True))) == rm["AMB_RG_LIMIT_REF_VALID"]
    for arg in ("max_qty", "ref_price", "buy_band", "sell_band", "max_notional",
                "max_open_buy", "max_open_sell", "max_long", "max_short"):
        entry = T.limit_entry(**dict(zero, **{arg: 1}))
        assert lsb(entry) == rm["AMB_RG_LIMIT_%s_LSB" % arg.upper()], arg
    assert T.limit_fields(T.limit_entry(**dict(zero, ref_price=-2)))["ref_price"] == -2
    assert T.limit_entry().bit_length() <= rm["AMB_RG_LIMIT_ENTRY_WIDTH"]

    assert lsb(T.exposure_entry(open_sell=1)) == rm["AMB_RG_EXPOSURE_OPEN_SELL_LSB"]
    assert lsb(T.exposure_entry(position=1)) == rm["AMB_RG_EXPOSURE_POSITION_LSB"]
    assert T.exposure_fields(T.exposure_entry(1, 2, -3)) == {
        "open_buy": 1, "open_sell": 2, "position": -3}
    assert T.exposure_entry(position=-1) >> 128 == (1 << 48) - 1

    assert lsb(T.key_entry(0, 1, 0, valid=False)) == rm["AMB_RG_KEY_SPACE_LSB"]
    assert lsb(T.key_entry(0, 0, 1, valid=False)) == rm["AMB_RG_KEY_INDEX_LSB"]
    assert lsb(T.key_entry(0, 0, 0)) == rm["AMB_RG_KEY_VALID"]
    assert lsb(T.command_entry(0, 1)) == rm["AMB_RG_CMD_QTY_LSB"]
    assert lsb(T.command_entry(1, 0)) == rm["AMB_RG_CMD_SIDE"]
    assert lsb(T.tcp_seq_entry(0)) == rm["AMB_RG_TCP_SEQ_VALID"]


def test_hash_matches_written_definition():
    # Rows 0 of both tables with seed 0 are the starting patterns, and a shift step follows
    assert T.hash_rows(0, 0)[0] == 0x2B7 and T.hash_rows(1, 0)[0] == 0x1C9
    assert T.hash_rows(0, 0)[1] == ((0x2B7 << 1) & 0x3FF) | (((0x2B7 >> 9) ^ (0x2B7 >> 6)) & 1)
    # Seed bit j lands in row 0 bit j / 3 when j is a multiple of 3
    assert T.hash_rows(0, 1 << 3)[0] == 0x2B7 ^ (1 << 1)
    assert T.hash_bucket(0, 0, 0) == 0 and T.hash_bucket(1, 0x1234, 0) == 0
    key = (0x5A << 64) | 0x0102030405060708
    assert T.hash_bucket(0, 7, key) == T.hash_bucket(0, 7, key ^ (1 << 3)) ^ T.hash_rows(0, 7)[3]


def test_key_placer_half_load():
    rng = random.Random(5)
    placer = T.KeyPlacer(0x0BADF00D, 0x13572468)
    keys = {}
    writes = 0
    for index in range(T.INSTRUMENTS):
        value, space = rng.getrandbits(64), rng.getrandbits(8)
        slot_writes = placer.insert(value, space, index)
        writes += len(slot_writes)
        keys[(value, space)] = index
        # A moved key is written before the slot it left is reused
        assert slot_writes[-1][2] == T.key_entry(value, space, index)
    assert writes > T.INSTRUMENTS
    for (value, space), index in keys.items():
        assert placer.find(value, space) == index
    for (t, slot), (key, _) in placer.slots.items():
        assert T.hash_bucket(t, placer.seeds[t], key) == slot // T.KEY_WAYS
