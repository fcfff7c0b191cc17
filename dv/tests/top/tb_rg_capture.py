"""Risk gate top: role field capture and exposure values at their widest, against the model."""

import random

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb import rg_tables as T
from tb.rg_env import start_env

MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1

GATEWAY_ADDR = 0x0A000001
BASE_PORT = 9600
SOURCE_PORT = 40000
KEY_SPACE = 0x5E
BUY_CODE = 0x42
SELL_CODE = 0x53
SEEDS = (0x0003C3A5, 0x00A55A3C)
FILL = 0xE7
PAD_TYPE = 0xFE
ROLES = ("instr", "side", "price", "qty")
WIDTHS = range(1, 9)

# Fields that are not under test, big-endian and unsigned except the price
REFERENCE = dict(instr=4, side=1, price=4, qty=4)
REF_PRICE = 0x00012345
REF_QTY = 0x0103


def pattern(width, first, top=False, second_high=False):
    """width bytes, most significant first, all different, none zero or FILL."""
    raw = [(first + 0x1D * i) % 0x7F + 1 for i in range(width)]
    if top:
        raw[0] |= 0x80
    if second_high and width > 1:
        raw[1] |= 0x80
    raw = [b ^ 0x08 if b == FILL else b for b in raw]
    assert len(set(raw)) == width and 0 not in raw
    return raw


def number(raw):
    return int.from_bytes(bytes(raw), "big")


def encode(value, width, le):
    return (value & ((1 << (8 * width)) - 1)).to_bytes(width, "little" if le else "big")


def as_signed(value, width):
    bits = 8 * width
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Desc:
    """A descriptor: type code, class, side mode and its role fields (T.RoleField or None)."""

    def __init__(self, label, roles, cls=T.NEW, side_mode=T.SIDE_FIELD):
        self.label = label
        self.roles = dict(roles)
        self.cls = cls
        self.side_mode = side_mode
        self.type_code = None
        self.session = None

    def end(self):
        ends = [role.offset + role.width for role in self.roles.values() if role is not None]
        return max([8] + ends)

    def entry(self):
        return T.desc_entry(self.type_code, self.cls, self.side_mode, **{
            name: role for name, role in self.roles.items() if role is not None})


class Session:
    def __init__(self, index, fields):
        self.index = index
        self.port = BASE_PORT + index
        self.fields = fields
        self.descs = []

    @property
    def header(self):
        f = self.fields
        return [(f["len_offset"], 2 if f["len_w2"] else 1, f["len_le"]),
                (f["type_offset"], 2 if f["type_w2"] else 1, f["type_le"])]


class Message:
    """One message of a frame: its descriptor, role values and the reason we expect."""

    def __init__(self, desc, values, expect=0, size=None, lane=None, raw=None):
        self.desc = desc
        self.values = values
        self.expect = expect
        self.size = size or desc.end()
        self.lane = lane
        self.raw = raw

    def build(self, session, size):
        data = bytearray([FILL] * size)
        length, type_code = size - session.fields["len_adjust"], self.desc.type_code
        (lo, lw, lle), (to, tw, tle) = session.header
        data[lo:lo + lw] = encode(length, lw, lle)
        data[to:to + tw] = encode(type_code, tw, tle)
        for name, value in self.values.items():
            role = self.desc.roles[name]
            if role is not None and role.offset + role.width <= size:
                data[role.offset:role.offset + role.width] = encode(value, role.width, role.le)
        if self.raw:
            for offset, byte in self.raw.items():
                data[offset] = byte
        # The header wins over a role field that overlaps it
        data[lo:lo + lw] = encode(length, lw, lle)
        data[to:to + tw] = encode(type_code, tw, tle)
        return bytes(data)


def pad_message(session, size):
    data = bytearray([FILL] * size)
    (lo, lw, lle), (to, tw, tle) = session.header
    data[lo:lo + lw] = encode(size - session.fields["len_adjust"], lw, lle)
    data[to:to + tw] = encode(PAD_TYPE, tw, tle)
    return bytes(data)


class Bench:
    def __init__(self, env):
        self.env = env
        self.placer = T.KeyPlacer(*SEEDS)
        self.sessions = []
        self.instruments = {}
        self.settings = {}
        self.next_index = 300
        self.sent = []

    async def start(self):
        await self.env.reg_write(T.REG_HASH_SEED0, SEEDS[0])
        await self.env.reg_write(T.REG_HASH_SEED1, SEEDS[1])

    async def session(self, descs, **changes):
        """A UDP session holding up to 16 descriptors, type codes 0x10 up."""
        index = len(self.sessions)
        fields = dict(dst_addr=GATEWAY_ADDR, dst_port=BASE_PORT + index, src_port=SOURCE_PORT,
                      enable=True, unknown_pass=True, key_space=KEY_SPACE, multiplier=1,
                      first_offset=0, len_offset=0, len_w2=False, len_le=False,
                      type_offset=1, type_w2=False, type_le=False, len_adjust=0,
                      buy_code=BUY_CODE, sell_code=SELL_CODE)
        fields.update(changes)
        session = Session(index, fields)
        await self.env.table_write(T.SESSION, index, T.session_entry(**fields))
        assert len(descs) <= 16
        for d, desc in enumerate(descs):
            desc.type_code = 0x10 + d
            desc.session = session
            await self.env.table_write(T.DESC, T.desc_index(index, d), desc.entry())
        session.descs = list(descs)
        self.sessions.append(session)
        return session

    async def sessions_for(self, descs, **changes):
        sessions = []
        for n in range(0, len(descs), 16):
            sessions.append(await self.session(descs[n:n + 16], **changes))
        return sessions

    async def instrument(self, value, price=REF_PRICE, qty=REF_QTY, **limit):
        """An instrument whose checks pass only at exactly this price and below this
        quantity. The key value is the 64-bit raw instrument value."""
        value &= MASK64
        settings = (price, qty, sorted(limit.items()))
        if value in self.instruments:
            assert self.settings[value] == settings, "instrument 0x%x set up twice" % value
            return self.instruments[value]
        self.settings[value] = settings
        index = self.next_index
        self.next_index += 7
        fields = dict(ref_price=price, buy_band=0, sell_band=0,
                      max_notional=min(MASK64, abs(price) * qty), max_qty=min(MASK32, qty))
        fields.update(limit)
        await self.env.table_write(T.LIMIT, index, T.limit_entry(**fields))
        for table, slot, entry in self.placer.insert(value, KEY_SPACE, index):
            await self.env.table_write(table, slot, entry)
        self.instruments[value] = index
        return index

    def frame(self, session, messages):
        """A UDP frame of messages, each starting in its lane. The payload starts in lane 2,
        and a PASS message of 8 to 11 bytes leads, so the first message can start in any."""
        lead = session.fields["first_offset"]
        pos = 42 + lead
        sizes = []
        first_pad = 8 + (messages[0].lane - pos - 8) % 4 if messages[0].lane is not None else 8
        pos += first_pad
        for n, msg in enumerate(messages):
            if msg.lane is not None and n:
                shift = (msg.lane - pos) % 4
                sizes[-1] += shift
                pos += shift
            sizes.append(msg.size)
            pos += msg.size
        payload = bytes([FILL] * lead) + pad_message(session, first_pad)
        for msg, size in zip(messages, sizes):
            payload += msg.build(session, size)
        data = E.udp_frame(payload, dport=session.port)
        assert E.l4_payload_offset(data) == 42
        return data

    def send(self, session, messages, gap_words=1, **kwargs):
        data = self.frame(session, messages, **kwargs)
        rx = self.env.send(data, gap_words=gap_words)
        self.sent.append((rx, messages))
        return rx

    def send_groups(self, session, messages, per_frame=6):
        """Frames of up to per_frame passing messages, and each failing one in its own."""
        group = []
        for msg in messages:
            if msg.expect:
                self.send(session, [msg])
                continue
            group.append(msg)
            if len(group) == per_frame:
                self.send(session, group)
                group = []
        if group:
            self.send(session, group)

    async def finish(self):
        env = self.env
        await env.quiet()
        problems = []
        for rx, messages in self.sent:
            result = rx.result
            want = next((m.expect for m in messages if m.expect), 0)
            got = result.reason if result.outcome == "reject" else 0
            if got != want:
                problems.append("frame %d (%s): model gives %s, expected %s" % (
                    result.number, ", ".join(m.desc.label for m in messages),
                    M.REASONS.get(got, "pass"), M.REASONS.get(want, "pass")))
        for index in sorted(self.instruments.values()):
            await env.exposure(index)

        # Every frame's FCS was compared on xgmii_txd
        seen = {id(tx["frame"]) for tx in env.tx_frames if tx.get("frame") is not None}
        missing = [rx.result.number for rx, _ in self.sent if id(rx.result) not in seen]
        if missing:
            problems.append("frames never seen on xgmii_txd: %s" % missing[:20])
        await env.finish()
        assert not problems, "\n".join(problems[:30])
        env.log.info("%d frames, %d messages, %d instruments", len(self.sent),
                     sum(len(m) for _, m in self.sent), len(self.instruments))


async def start(dut):
    env = await start_env(dut, watchdog_cycles=400000)
    bench = Bench(env)
    await bench.start()
    return bench


# Role sweeps
def sweep_desc(role, width, le, shift, last, signed=None):
    """role at message offset 2 + shift ahead of the other fields, or behind them."""
    signed = role == "price" if signed is None else signed
    others = [name for name in ROLES if name != role]
    roles = {}
    offset = 2 + (0 if last else shift + width)
    for name in others:
        roles[name] = T.RoleField(offset, REFERENCE[name], signed=name == "price")
        offset += REFERENCE[name]
    at = offset + shift if last else 2 + shift
    roles[role] = T.RoleField(at, width, le=le, signed=signed)
    # REPLACE takes its fields as NEW does
    cls = T.REPLACE if (width + shift) % 4 == 0 else T.NEW
    label = "%s %s w%d %s +%d %s" % (("NEW", "REPLACE")[cls], role, width, "LE" if le else "BE",
                                     at, "last" if last else "first")
    return Desc(label, roles, cls=cls)


def sweep_value(role, width):
    """The value a role field of this width holds in the sweeps: every byte different, the
    top bit clear, and a quantity that fits 32 bits."""
    if role == "qty" and width > 4:
        return number(pattern(4, 0x31 + width))
    return number(pattern(width, 0x23 + 3 * width))


async def order_values(bench, role, width, value, buy):
    """Role values of one message whose field under test holds value, and its instrument."""
    price = value if role == "price" else REF_PRICE
    quantity = 1 if role == "price" else value if role == "qty" else REF_QTY
    instr_value = value if role == "instr" else 0x1A2B0000 + 0x100 * ROLES.index(role) + width
    index = await bench.instrument(instr_value, price=price, qty=quantity)
    side = BUY_CODE if buy else SELL_CODE
    return dict(instr=instr_value, side=side, price=price, qty=quantity), index


async def role_sweep(dut, role):
    """Every width, byte order and offset in the word of one role field, ahead of and behind
    the other three, in messages starting in every lane, six to a frame."""
    bench = await start(dut)
    descs = [sweep_desc(role, w, le, shift, last) for w in WIDTHS for le in (False, True)
             for shift in range(4) for last in (False, True)]
    sessions = await bench.sessions_for(descs)
    for session in sessions:
        messages = []
        for d, desc in enumerate(session.descs):
            width = desc.roles[role].width
            for lane in range(4):
                # A price is exact only on a sell, where the collar and the notional meet
                buy = (d + lane) % 2 == 0 and role != "price"
                values, _ = await order_values(bench, role, width, sweep_value(role, width), buy)
                messages.append(Message(desc, values, lane=lane, size=desc.end() + lane % 2))
        bench.send_groups(session, messages)
    await bench.finish()


@cocotb.test()
async def instr_every_lane(dut):
    await role_sweep(dut, "instr")


@cocotb.test()
async def side_every_lane(dut):
    await role_sweep(dut, "side")


@cocotb.test()
async def price_every_lane(dut):
    await role_sweep(dut, "price")


@cocotb.test()
async def qty_every_lane(dut):
    await role_sweep(dut, "qty")


# Sign option
def read_field(data, role):
    """The raw value of a role field in message bytes, as the specification defines it."""
    raw = int.from_bytes(data[role.offset:role.offset + role.width],
                         "little" if role.le else "big")
    if role.signed:
        raw = as_signed(raw, role.width)
    return raw & MASK64


def sign_values(role, width, top, le):
    """The field value for the sign cases. With the top bit clear, the bit below it is set,
    so a sign taken from the wrong byte shows."""
    if role == "side":
        if top:
            return {1: 0xC2, 2: 0x8053}.get(width, (0x80 << (8 * width - 8)) | 0xC2)
        return {1: 0x42, 2: 0x00C2}.get(width, 0x8053 if le else 0xC2)
    if role == "qty" and width > 4:
        raw = pattern(width - 4, 0x41, top=top) + pattern(4, 0x52, top=True)
        if not top:
            raw[:width - 4] = [0] * (width - 4)
        return number(raw)
    return number(pattern(width, 0x19 + 7 * width, top=top, second_high=not top))


@cocotb.test()
async def signed_fields(dut):
    """Every role, width and byte order, signed and unsigned, with the top bit of the field
    set and clear. Instrument keys of the zero- and sign-extended values both exist, on
    instruments of their own, so the exposure shows which one a message found."""
    bench = await start(dut)
    code_changes = dict(buy_code=0xC2, sell_code=0x8053)
    for role in ROLES:
        descs = [sweep_desc(role, w, le, (w + le) % 4, w % 2 == 0, signed=signed)
                 for w in WIDTHS for le in (False, True) for signed in (False, True)]
        changes = code_changes if role == "side" else {}
        sessions = await bench.sessions_for(descs, **changes)
        for session in sessions:
            messages = []
            for d, desc in enumerate(session.descs):
                field = desc.roles[role]
                width = field.width
                for top in (True, False):
                    value = sign_values(role, width, top, field.le)
                    raw = read_field(encode(value, width, False),
                                     T.RoleField(0, width, signed=field.signed))
                    lane = (d + 2 * top) % 4
                    expect = 0
                    if role == "instr":
                        # The other extension on an instrument of its own
                        other = value if field.signed else as_signed(value, width) & MASK64
                        await bench.instrument(other)
                        instr = raw
                        values = dict(instr=instr, side=BUY_CODE if top else SELL_CODE,
                                      price=REF_PRICE, qty=REF_QTY)
                        await bench.instrument(instr)
                    elif role == "side":
                        instr = 0x2B000000 + 0x100 * width + 16 * top
                        await bench.instrument(instr)
                        codes = (0xC2, 0x8053)
                        expect = 0 if raw in codes else R["SIDE"]
                        values = dict(instr=instr, side=value, price=REF_PRICE, qty=REF_QTY)
                    elif role == "price":
                        price = as_signed(raw, 8)
                        instr = 0x2C000000 + 0x100 * width + 16 * top + field.signed
                        await bench.instrument(instr, price=price, qty=1)
                        # The collar and the notional meet on a sell above zero and a buy below
                        side = SELL_CODE if price > 0 else BUY_CODE
                        values = dict(instr=instr, side=side, price=value, qty=1)
                    else:
                        qty = as_signed(raw, 8)
                        instr = 0x2D000000 + 0x100 * width + 16 * top + field.signed
                        ok = 1 <= qty <= MASK32
                        await bench.instrument(instr, qty=qty if ok else REF_QTY)
                        expect = 0 if ok else R["QTY"]
                        values = dict(instr=instr, side=BUY_CODE, price=REF_PRICE, qty=value)
                    messages.append(Message(desc, values, expect=expect, lane=lane))
            bench.send_groups(session, messages)
    await bench.finish()


# Offsets past 255 and deep payloads
def far_desc(role, offset, width):
    """A 512-byte message layout with a 2-byte length, the type at 2 and the role under test
    at offset, the other roles from offset 3 on."""
    roles = {}
    at = 3
    for name in ROLES:
        if name != role:
            roles[name] = T.RoleField(at, REFERENCE[name], signed=name == "price")
            at += REFERENCE[name]
    roles[role] = T.RoleField(offset, width, le=(offset + width) % 2 == 1,
                              signed=role == "price")
    return Desc("%s w%d at %d" % (role, width, offset), roles)


FAR_PLACES = ((253, 4), (255, 2), (256, 1), (257, 8), (383, 4), (504, 8), (509, 3), (511, 1))
FAR_LAYOUT = dict(len_w2=True, type_offset=2)


@cocotb.test()
async def far_offsets(dut):
    """Role fields at offsets 253 to 511 of 512-byte messages, three messages a frame at
    payload offsets up to about 1,800 with MAX_FRAME at 2,048, after FIRST_OFFSET values of
    3, 258 and 511."""
    bench = await start(dut)
    await bench.env.reg_write(T.REG_MAX_FRAME, 2048)
    halves = [[far_desc(role, o, w) for role in pair for o, w in FAR_PLACES]
              for pair in (("instr", "side"), ("price", "qty"))]
    plans = [(halves[0], 3, 3), (halves[1], 258, 3), ([far_desc(r, o, w) for r in ROLES
                                                       for o, w in FAR_PLACES[4:]], 511, 2)]
    for descs, first, per_frame in plans:
        session = await bench.session(descs, first_offset=first, **FAR_LAYOUT)
        count = len(descs)
        for k in range(count):
            messages = []
            for slot in range(per_frame):
                desc = descs[(k + 5 * slot) % count]
                role = next(name for name in ROLES if desc.roles[name].offset > 200)
                width = desc.roles[role].width
                values, _ = await order_values(bench, role, width, sweep_value(role, width),
                                               buy=(k + slot) % 2 == 0 and role != "price")
                messages.append(Message(desc, values, size=512,
                                        lane=k % 4 if slot == 0 else None))
            bench.send(session, messages, gap_words=2)
    await bench.finish()


# Header layouts and fields that share bytes
HEADERS = (
    dict(len_offset=6, len_w2=True, len_le=True, type_offset=0, type_w2=True),
    dict(len_offset=3, len_w2=True, type_offset=1, type_w2=True, type_le=True, len_adjust=-3),
    dict(len_offset=7, type_offset=5, len_adjust=5),
)


def shared_descs():
    """Role fields over the length and type fields, inside the header, and over each other.
    The side field of the last one is the type field, and the session's buy code is its
    type code."""
    field = T.RoleField
    return [
        Desc("instr over the header", dict(instr=field(0, 8), side=field(8, 1),
                                           price=field(9, 4, signed=True), qty=field(13, 2))),
        Desc("price and qty share bytes", dict(instr=field(8, 2), side=field(10, 1),
                                               price=field(11, 4, le=True, signed=True),
                                               qty=field(13, 2, le=True))),
        Desc("instr and qty the same bytes", dict(instr=field(8, 4), side=field(12, 1),
                                                  price=field(13, 3, signed=True),
                                                  qty=field(8, 4))),
        Desc("fields before the header ends", dict(instr=field(2, 1), side=field(3, 1),
                                                   price=field(4, 1, signed=True),
                                                   qty=field(9, 1))),
        Desc("price over the header", dict(instr=field(8, 3, le=True), side=field(11, 1),
                                           price=field(1, 8, signed=True), qty=field(12, 1))),
        Desc("side is the type field", dict(instr=field(8, 4), side=None,
                                            price=field(12, 4, signed=True), qty=field(16, 1))),
    ]


@cocotb.test()
async def shared_bytes(dut):
    """Header layouts with 2-byte and little-endian fields and a length adjustment, and role
    fields that overlap the header or each other. The values come from the bytes as sent."""
    bench = await start(dut)
    for h, header in enumerate(HEADERS):
        descs = shared_descs()
        session = await bench.session(descs, **header)
        type_field = dict(offset=header["type_offset"], width=2 if header.get("type_w2") else 1,
                          le=header.get("type_le", False))
        side_desc = descs[-1]
        side_desc.roles["side"] = T.RoleField(**type_field)
        session.fields["buy_code"] = side_desc.type_code
        await bench.env.table_write(T.SESSION, session.index, T.session_entry(**session.fields))
        await bench.env.table_write(T.DESC, T.desc_index(session.index, len(descs) - 1),
                                    side_desc.entry())
        for d, desc in enumerate(descs):
            for lane in range(4):
                # The same bytes in every lane, so an instrument keeps one set of limits
                size = max(desc.end(), 8 + (h + d) % 5)
                stamp = {offset: (0x35 + 11 * offset + 29 * h + 17 * d) % 0x7F + 1
                         for offset in range(size)}
                message = Message(desc, {}, size=size, lane=lane, raw=stamp)

                # A side code in the side bytes, unless the header holds them
                side = desc.roles["side"]
                if desc is not side_desc:
                    code = session.fields["buy_code" if lane % 2 else "sell_code"]
                    for k, byte in enumerate(encode(code, side.width, side.le)):
                        stamp[side.offset + k] = byte
                data = message.build(session, size)
                fields = {name: read_field(data, role) for name, role in desc.roles.items()}
                price, qty = as_signed(fields["price"], 8), fields["qty"]
                codes = (session.fields["buy_code"], session.fields["sell_code"])
                fails = []
                if fields["side"] not in codes:
                    fails.append(R["SIDE"])
                if not 1 <= qty <= MASK32:
                    fails.append(R["QTY"])
                message.expect = min(fails) if fails else 0
                await bench.instrument(fields["instr"], price=price,
                                       qty=qty if not fails else REF_QTY)
                bench.send(session, [message])
    await bench.finish()


# Fixed side
def side_descs():
    field = T.RoleField
    plain = dict(instr=field(2, 4), side=field(6, 1), price=field(7, 4, signed=True),
                 qty=field(11, 4))
    side_last = dict(instr=field(2, 4), price=field(6, 4, signed=True), qty=field(10, 4),
                     side=field(23, 1))
    return [
        (Desc("fixed buy, side byte ignored", plain, side_mode=T.SIDE_BUY), 0x99, 0),
        (Desc("fixed sell, 8-byte side field ignored",
              dict(instr=field(2, 4), side=field(6, 8, le=True), price=field(14, 4, signed=True),
                   qty=field(18, 4)), side_mode=T.SIDE_SELL), 0xFFFFFFFFFFFF4253, 0),
        (Desc("fixed buy, no side field", dict(plain, side=None), side_mode=T.SIDE_BUY),
         None, 0),
        (Desc("fixed sell, side field past the end", dict(plain, side=field(500, 8)),
              side_mode=T.SIDE_SELL), None, 0),
        (Desc("fixed sell, side field last", side_last, side_mode=T.SIDE_SELL), 0x42, 0),
        (Desc("side field last", side_last), SELL_CODE, 0),
        (Desc("side field missing", dict(plain, side=None)), None, R["DESC"]),
        (Desc("side field past the end", dict(plain, side=field(30, 2))), None, R["DESC"]),
        (Desc("side mode 3", plain, side_mode=T.SIDE_NEVER), BUY_CODE, R["SIDE"]),
        (Desc("fixed buy, sell code in the side byte", plain, side_mode=T.SIDE_BUY),
         SELL_CODE, 0),
        (Desc("buy code in a 3-byte side field", dict(plain, side=field(6, 3, le=True),
                                                      price=field(9, 4, signed=True),
                                                      qty=field(13, 4))), BUY_CODE, 0),
    ]


@cocotb.test()
async def fixed_side(dut):
    """Side modes 1 and 2 with the side field present, missing, past the end or behind every
    other field, where it must neither count nor delay the record, against side mode 0. Each
    layout once at the price that passes and once one step outside the collar, so the
    rejected frames show the verdict cycle."""
    bench = await start(dut)
    cases = side_descs()
    session = await bench.session([desc for desc, _, _ in cases])
    for n, (desc, side_value, reason) in enumerate(cases):
        if desc.side_mode == T.SIDE_BUY:
            buy = True
        elif desc.side_mode == T.SIDE_SELL:
            buy = False
        else:
            buy = side_value == BUY_CODE
        index_value = 0x3A000000 + n
        await bench.instrument(index_value, qty=20)
        for lane in range(4):
            for outside in (False, True):
                step = (1 if buy else -1) if outside else 0
                values = dict(instr=index_value, price=REF_PRICE + step, qty=1 + lane)
                if side_value is not None:
                    values["side"] = side_value
                expect = reason or (R["COLLAR"] if outside else 0)
                size = 24 if desc.end() > 20 else max(desc.end(), 16 + lane)
                bench.send(session, [Message(desc, values, expect=expect, size=size,
                                             lane=lane)])
    await bench.finish()


# Short messages, many to a frame
def dense_descs():
    field = T.RoleField
    return [
        Desc("8 bytes, qty last", dict(instr=field(2, 1), side=field(3, 1),
                                       price=field(4, 2, signed=True), qty=field(6, 2))),
        Desc("8 bytes, instr last LE", dict(qty=field(2, 1), price=field(3, 1, signed=True),
                                            side=field(4, 1), instr=field(5, 3, le=True))),
        Desc("8 bytes, price last LE", dict(side=field(2, 1), instr=field(3, 2, le=True),
                                            qty=field(5, 1), price=field(6, 2, le=True,
                                                                         signed=True))),
        Desc("8 bytes, side last", dict(price=field(2, 3, signed=True), instr=field(5, 1),
                                        qty=field(6, 1), side=field(7, 1))),
        Desc("8 bytes, price in the last byte", dict(instr=field(2, 2), qty=field(4, 2, le=True),
                                                     side=field(6, 1),
                                                     price=field(7, 1, signed=True))),
        Desc("9 bytes", dict(instr=field(2, 4, le=True), side=field(6, 1),
                             price=field(7, 1, signed=True), qty=field(8, 1))),
        Desc("10 bytes", dict(price=field(2, 4, le=True, signed=True), qty=field(6, 1),
                              instr=field(7, 2), side=field(9, 1))),
        Desc("11 bytes", dict(qty=field(2, 3), instr=field(5, 3, le=True), side=field(8, 1),
                              price=field(9, 2, signed=True))),
        Desc("cancel", {}, cls=T.CANCEL),
        Desc("pass", {}, cls=T.PASS),
    ]


@cocotb.test()
async def dense_frames(dut):
    """Frames of eight short NEW messages of different layouts in a shuffled order, with
    CANCEL and PASS messages between them, back to back at the minimum gap, so that records
    and keys share words and start in every lane. Some frames carry a ninth NEW message
    (CAP) or an order with a zero quantity in the middle."""
    rng = random.Random(138)
    bench = await start(dut)
    descs = dense_descs()
    session = await bench.session(descs)
    orders = descs[:8]
    order_values = []
    for n, desc in enumerate(orders):
        instr = 0x40 + 9 * n
        price = 0x21 + n
        qty = 0x11 + 2 * n
        await bench.instrument(instr, price=price, qty=qty)
        order_values.append(dict(instr=instr, price=price, qty=qty))
    for k in range(30):
        picks = list(range(8))
        rng.shuffle(picks)
        if k % 6 == 5:
            picks.append(rng.randrange(8))
        messages = []
        for slot, n in enumerate(picks):
            values = dict(order_values[n], side=SELL_CODE if (k + slot) % 3 else BUY_CODE)
            expect = R["CAP"] if slot == 8 else 0
            if k % 6 == 2 and slot == 4:
                values["qty"] = 0
                expect = R["QTY"]
            messages.append(Message(orders[n], values, expect=expect))
            while rng.random() < 0.3:
                messages.append(Message(descs[rng.choice((8, 9))], {},
                                        size=8 + rng.randrange(4)))
        data = bench.frame(session, messages)
        rx = bench.env.send(data, gap_words=1)
        bench.sent.append((rx, messages))
    await bench.finish()


# Exposure and limits at their widest
WIDE = dict(instr=T.RoleField(2, 4), side=T.RoleField(6, 1),
            price=T.RoleField(7, 8, signed=True), qty=T.RoleField(15, 4))
S47 = 1 << 47
S63 = 1 << 63


def edge_cases():
    """(label, limit fields, exposure, buy, price, quantity, expected reason)."""
    cases = []

    def pair(label, limit, exposure, buy, price, qty, reason):
        cases.append((label, limit, exposure, buy, price, qty, 0))
        cases.append((label + ", one past", limit, exposure, buy, price, qty + 1, reason))

    pair("long from a position of -2^47", dict(max_long=S47 - 94),
         (MASK48 - 100, 0, -S47), True, 100, 7, R["POSITION"])
    pair("short from a position of 2^47-1", dict(max_short=S47 - 43),
         (0, MASK48 - 50, S47 - 1), False, 100, 7, R["POSITION"])
    pair("short past -2^48", dict(), (0, S47 - 5, -S47 + 3), False, 100, 7, R["POSITION"])
    pair("long past 2^48", dict(), (S47 - 7, 0, S47 - 1), True, 100, 7, R["POSITION"])
    pair("open buy across bit 47", dict(max_open_buy=S47 + 4), (S47 - 3, 0, 0), True, 100, 7,
         R["OPEN"])
    pair("open sell with bits 47 and 40", dict(max_open_sell=S47 + (1 << 40) + 9),
         (0, S47 + (1 << 40) + 2, 0), False, 100, 7, R["OPEN"])
    pair("short of 2^46", dict(max_short=(1 << 46) + 3), (0, 0, -(1 << 46)), False, 100, 3,
         R["POSITION"])
    pair("MAX_QTY of 2^32-2", dict(max_qty=MASK32 - 1), (0, 0, 0), True, 100, MASK32 - 1,
         R["QTY"])
    pair("notional of 2^63 + 2", dict(ref_price=(1 << 62) + 1, buy_band=0,
                                      max_notional=2 * ((1 << 62) + 1)),
         (0, 0, 0), True, (1 << 62) + 1, 2, R["NOTIONAL"])
    cases += [
        ("buy band of 2^64-1 over a reference of -2^63+5",
         dict(ref_price=-S63 + 5, buy_band=MASK64), (0, 0, 0), True, S63 - 1, 1, 0),
        ("buy band ending at 2^63-1", dict(ref_price=-5, buy_band=S63 + 4), (0, 0, 0), True,
         S63 - 1, 1, 0),
        ("buy band ending at 2^63-2", dict(ref_price=-6, buy_band=S63 + 4), (0, 0, 0), True,
         S63 - 1, 1, R["COLLAR"]),
        ("sell band of 2^64-1 under a reference of 2^63-6",
         dict(ref_price=S63 - 6, sell_band=MASK64), (0, 0, 0), False, -S63, 1, 0),
        ("sell band ending at -2^63+1", dict(ref_price=5, sell_band=S63 + 4), (0, 0, 0), False,
         -S63, 1, R["COLLAR"]),
        ("notional of -2^63 saturated", dict(ref_price=-S63, buy_band=0), (0, 0, 0), True,
         -S63, 2, 0),
        ("notional of -2^63 over 2^64-2", dict(ref_price=-S63, buy_band=0,
                                               max_notional=MASK64 - 1),
         (0, 0, 0), True, -S63, 2, R["NOTIONAL"]),
    ]
    return cases


@cocotb.test()
async def wide_exposure_and_limits(dut):
    """Exposure records with bit 47 set written and read back across the index range, host
    commands that borrow, carry and saturate, commits that carry into bits 32 and 47, open
    quantities summed past 2^48 from pending charges of the same and an earlier frame, and
    every cumulative and per-order limit at its boundary with its high bits set."""
    bench = await start(dut)
    env = bench.env
    desc = Desc("wide order", WIDE)
    session = await bench.session([desc])

    # Whole records at the ends and middle of the index range
    records = [(0x001, (S47 | 1, S47 - 2, -S47)), (0x7FE, (MASK48, 0x555555555555, S47 - 1)),
               (0x800, (0xAAAAAAAAAAAA, S47 | (1 << 31), 1 << 31)), (0xFFF, (1, MASK48, -1)),
               (0x555, (0, 0, S47 - 1))]
    for index, (open_buy, open_sell, position) in records:
        await env.table_write(T.EXPOSURE, index, T.exposure_entry(open_buy, open_sell, position))
    for index, _ in records:
        await env.exposure(index)

    # Host commands that borrow, carry and saturate
    index = 0x556
    await env.table_write(T.EXPOSURE, index, T.exposure_entry(S47 + 5, 1 << 32, -5))
    steps = [(T.RELEASE, T.BUY, MASK32), (T.RELEASE, T.SELL, MASK32), (T.FILL, T.BUY, MASK32),
             (T.FILL, T.SELL, 3), (T.FILL, T.SELL, MASK32), (T.RELEASE, T.SELL, 9)]
    for table, side, qty in steps:
        await env.table_write(table, index, T.command_entry(side, qty))
        await env.exposure(index)
    for position, side in ((S47 - 10, T.BUY), (-S47 + 5, T.SELL)):
        await env.table_write(T.EXPOSURE, index, T.exposure_entry(30, 30, position))
        await env.table_write(T.FILL, index, T.command_entry(side, 20))
        await env.exposure(index)

    # Commits that carry into bits 32 and 47
    carry = await bench.instrument(0x5A000001, price=100, qty=MASK32, max_notional=MASK64,
                                   buy_band=MASK64, sell_band=MASK64)
    await env.table_write(T.EXPOSURE, carry, T.exposure_entry(MASK32, S47 - 1, -1))
    order = dict(instr=0x5A000001, price=100)
    bench.send(session, [Message(desc, dict(order, side=BUY_CODE, qty=1)),
                         Message(desc, dict(order, side=SELL_CODE, qty=2))])
    await env.quiet()
    await env.exposure(carry)

    # Open quantities summed past 2^48 from pending charges
    for n, buy in enumerate((True, False)):
        value = 0x5B000000 + n
        index = await bench.instrument(value, price=100, qty=MASK32, max_notional=MASK64,
                                       buy_band=MASK64, sell_band=MASK64)
        fill = MASK48 - 4 * MASK32 - 3
        await env.table_write(T.EXPOSURE, index, T.exposure_entry(*(
            (fill, 0, 0) if buy else (0, fill, 0))))
        side = BUY_CODE if buy else SELL_CODE

        def orders(*quantities, fail_at=None):
            return [Message(desc, dict(instr=value, price=100, side=side, qty=q),
                            expect=R["OPEN"] if k == fail_at else 0)
                    for k, q in enumerate(quantities)]

        bench.send(session, orders(MASK32, MASK32))
        bench.send(session, orders(MASK32, MASK32, 3, 1, fail_at=3))
        await env.quiet()
        await env.exposure(index)
        bench.send(session, orders(MASK32, MASK32, 3))
        await env.quiet()
        await env.exposure(index)
        bench.send(session, orders(1, fail_at=0))

    # Every limit at its boundary
    cases = edge_cases()
    indices = []
    for n, (label, limit, exposure, buy, price, qty, reason) in enumerate(cases):
        value = 0x5C000000 + n
        fields = dict(ref_price=0, buy_band=MASK64, sell_band=MASK64, max_notional=MASK64,
                      max_qty=MASK32)
        fields.update(limit)
        index = await bench.instrument(value, price=fields.pop("ref_price"),
                                       qty=fields.pop("max_qty"), **fields)
        await env.table_write(T.EXPOSURE, index, T.exposure_entry(*exposure))
        indices.append(index)
        message = Message(desc, dict(instr=value, side=BUY_CODE if buy else SELL_CODE,
                                     price=price, qty=qty), expect=reason)
        message.desc = Desc(label, WIDE)
        message.desc.type_code = desc.type_code
        bench.send(session, [message], gap_words=2)
    await env.quiet()
    for index in indices:
        await env.table_read(T.LIMIT, index)
    await bench.finish()
