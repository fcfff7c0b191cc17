"""Random feed layouts, messages, rules and order templates over the specified ranges."""

from scapy.layers.inet import IP, UDP, IPOption
from scapy.layers.l2 import Dot1Q, Ether

from tb import frames as F
from tb import tables as T

MSG_MIN = 8
MSG_MAX = 512

PRICE_ROLES = (T.ROLE_BID_PX, T.ROLE_ASK_PX, T.ROLE_TRADE_PX, T.ROLE_SIDE_PX)
QTY_ROLES = (T.ROLE_BID_QTY, T.ROLE_ASK_QTY, T.ROLE_TRADE_QTY, T.ROLE_SIDE_QTY)
VALUE_ROLES = PRICE_ROLES + QTY_ROLES


def field_range(width, signed):
    bits = 8 * width
    if signed:
        return -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return 0, (1 << bits) - 1


def encode(value, width, le):
    data = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "big")
    return data[::-1] if le else data


class Field:
    def __init__(self, offset, width, role, le, signed):
        self.offset = offset
        self.width = width
        self.role = role
        self.le = le
        self.signed = signed

    @property
    def end(self):
        return self.offset + self.width

    def tuple(self):
        return (self.offset, self.width, self.role, self.le, self.signed)


class MessageType:
    """One descriptor: its code, its fields and the sizes its messages take."""

    def __init__(self, code, fields, evaluate, bid_code, ask_code, size):
        self.code = code
        self.fields = fields
        self.evaluate = evaluate
        self.bid_code = bid_code
        self.ask_code = ask_code
        self.size = size

    def entry(self):
        return T.desc_entry([f.tuple() for f in self.fields], evaluate=self.evaluate,
                            bid_code=self.bid_code, ask_code=self.ask_code)

    def role_field(self, role):
        """Field that the extractor uses for a role (the highest-numbered one)."""
        found = None
        for f in self.fields:
            if f.role == role:
                found = f
        return found

    @property
    def need(self):
        """Smallest size that holds every role field."""
        ends = [f.end for f in self.fields if T.ROLE_INSTR <= f.role <= T.ROLE_SIDE]
        return max([MSG_MIN] + ends)


class FeedLayout:
    """A feed with its own framing, types, key space and instrument keys."""

    def __init__(self, rng, index, group, port, key_space, policy):
        self.index = index
        self.group = group
        self.port = port
        self.key_space = key_space
        self.policy = policy
        self.multiplier = rng.choice([1, 1, 2, 3, 7, 10, 25, 100, rng.randint(1, 400),
                                      rng.randint(1, 0xFFFF)])
        if rng.random() < 0.03:
            self.multiplier = 0
        self.hdr_len = rng.choice([0, rng.randint(1, 16), rng.randint(1, 48),
                                   rng.randint(40, 160), rng.randint(0, 511)])

        # Length and type fields inside the first 8 bytes, not overlapping
        while True:
            self.len_w2 = rng.random() < 0.6
            self.type_w2 = rng.random() < 0.5
            len_width = 2 if self.len_w2 else 1
            type_width = 2 if self.type_w2 else 1
            self.len_offset = rng.randint(0, 8 - len_width)
            self.type_offset = rng.randint(0, 8 - type_width)
            a = set(range(self.len_offset, self.len_offset + len_width))
            b = set(range(self.type_offset, self.type_offset + type_width))
            if not a & b:
                break
        self.len_le = rng.random() < 0.5
        self.type_le = rng.random() < 0.5
        if self.len_w2:
            self.len_adjust = rng.choice([0, 0, rng.randint(-300, 8)])
            top = 0xFFFF
        else:
            self.len_adjust = rng.choice([0, rng.randint(-8, 40), rng.randint(100, 300)])
            top = 0xFF
        self.size_lo = max(MSG_MIN, self.len_adjust)
        self.size_hi = min(MSG_MAX, top + self.len_adjust)
        self.header_bytes = a | b

        # Sequence number somewhere in the packet header, or off
        self.seq_en = rng.random() < 0.7
        self.seq_width = rng.randint(1, 8)
        self.seq_le = rng.random() < 0.5
        if self.hdr_len >= self.seq_width:
            self.seq_offset = rng.randint(0, self.hdr_len - self.seq_width)
        else:
            self.seq_offset = rng.randint(0, 40)
        self.seq = rng.getrandbits(8 * self.seq_width)

        # Keys fit the narrowest instrument field, with the sign bit clear
        self.key_bytes = rng.choice([1, 2, 2, 4, 4, 8, 8, 8])
        self.types = []
        n_types = rng.choice([1, 2, 4, rng.randint(1, 32), 32])
        codes = set()
        for _ in range(n_types):
            if self.type_w2:
                code = rng.getrandbits(16)
            elif rng.random() < 0.1:
                code = rng.randint(0x100, 0xFFFF)
            else:
                code = rng.getrandbits(8)
            if codes and rng.random() < 0.05:
                code = rng.choice(sorted(codes))
            codes.add(code)
            self.types.append(self._make_type(rng, code))
        self.type_valid = 0
        for d in range(n_types):
            if rng.random() < 0.85:
                self.type_valid |= 1 << d
        if not self.type_valid:
            self.type_valid = 1
        self.keys = {}
        self.instr_keys = {}

    def _make_type(self, rng, code):
        lo, hi = self.size_lo, self.size_hi
        size = rng.choice([rng.randint(lo, max(lo, min(hi, 40))),
                           rng.randint(lo, max(lo, min(hi, 96))),
                           rng.randint(lo, hi)])
        used = set(self.header_bytes)
        fields = []
        pool = [T.ROLE_BID_PX, T.ROLE_BID_QTY, T.ROLE_ASK_PX, T.ROLE_ASK_QTY,
                T.ROLE_TRADE_PX, T.ROLE_TRADE_QTY, T.ROLE_SIDE, T.ROLE_SIDE_PX,
                T.ROLE_SIDE_QTY, T.ROLE_NONE, rng.randint(11, 15)]
        roles = []
        if rng.random() < 0.85:
            roles += rng.choice([[T.ROLE_ASK_PX, T.ROLE_ASK_QTY], [T.ROLE_BID_PX],
                                 [T.ROLE_BID_PX, T.ROLE_BID_QTY],
                                 [T.ROLE_SIDE, T.ROLE_SIDE_PX, T.ROLE_SIDE_QTY]])
        for _ in range(rng.randint(0, 5)):
            roles.append(rng.choice(pool))
        rng.shuffle(roles)

        # The instrument goes first, so it finds room
        if rng.random() < 0.92:
            roles.insert(0, T.ROLE_INSTR)
            key_width = rng.randint(self.key_bytes, 8)
            size = max(size, min(hi, 8 + key_width + rng.randint(0, 8)))
        at_end = rng.random() < 0.35
        for role in roles[:8]:
            if role == T.ROLE_INSTR:
                width = key_width
            else:
                width = rng.randint(1, 8)
            width = min(width, size)
            spot = None
            if at_end and T.ROLE_INSTR <= role <= T.ROLE_SIDE:
                spot = size - width
                if used & set(range(spot, spot + width)):
                    spot = None
                at_end = False
            for _ in range(30):
                if spot is not None:
                    break
                trial = rng.randint(0, size - width)
                if not used & set(range(trial, trial + width)):
                    spot = trial
            if spot is None and T.ROLE_INSTR <= role <= T.ROLE_SIDE:
                continue
            if spot is None:
                spot = rng.randint(0, size - width)
            if T.ROLE_INSTR <= role <= T.ROLE_SIDE:
                used |= set(range(spot, spot + width))
            fields.append(Field(spot, width, role, rng.random() < 0.5, rng.random() < 0.4))
        rng.shuffle(fields)

        # Side codes that the side field can carry
        side = None
        for f in fields:
            if f.role == T.ROLE_SIDE:
                side = f
        if side is not None:
            low, high = field_range(side.width, side.signed)
            high = min(high, 0xFFFF)
            low = max(low, 0)
            bid_code = rng.randint(low, high)
            ask_code = rng.randint(low, high)
        else:
            bid_code = rng.getrandbits(16)
            ask_code = rng.getrandbits(16)
        return MessageType(code, fields, rng.random() < 0.8, bid_code, ask_code, size)

    def valid_types(self):
        return [d for d in range(len(self.types)) if (self.type_valid >> d) & 1]

    def entry(self):
        return T.feed_entry(
            self.group, self.port, policy=self.policy, key_space=self.key_space,
            multiplier=self.multiplier, hdr_len=self.hdr_len, seq_offset=self.seq_offset,
            seq_width=self.seq_width, seq_le=self.seq_le, seq_en=self.seq_en,
            len_offset=self.len_offset, len_w2=self.len_w2, len_le=self.len_le,
            type_offset=self.type_offset, type_w2=self.type_w2, type_le=self.type_le,
            len_adjust=self.len_adjust, type_valid=self.type_valid)

    def codes(self):
        return [t.code for t in self.types]

    def add_instrument(self, rng, index):
        key = self.new_key(rng)
        self.keys[key] = index
        self.instr_keys[index] = key
        return key

    def new_key(self, rng):
        # An 8-byte key has no sign extension to avoid, so it takes any value
        top = (1 << (8 * self.key_bytes - 1)) - 1
        if self.key_bytes == 8:
            top = (1 << 64) - 1
        while True:
            key = rng.randint(1, top)
            if key not in self.keys:
                return key

    def header(self, rng):
        """Packet header with the next sequence number, sometimes repeated or skipped."""
        hdr = bytearray(rng.getrandbits(8) for _ in range(self.hdr_len))
        roll = rng.random()
        if roll < 0.05:
            seq = self.seq - rng.randint(1, 3)
        elif roll < 0.1:
            seq = self.seq + rng.randint(1, 3)
        else:
            seq = self.seq
        self.seq = (max(seq, self.seq) + 1) & ((1 << (8 * self.seq_width)) - 1)
        if self.seq_offset + self.seq_width <= self.hdr_len:
            hdr[self.seq_offset:self.seq_offset + self.seq_width] = encode(
                seq, self.seq_width, self.seq_le)
        return bytes(hdr)

    def message(self, rng, d, values, size=None):
        """Message of type d with raw field values by role; other bytes random."""
        mtype = self.types[d]
        if size is None:
            size = mtype.size
        msg = bytearray(rng.getrandbits(8) for _ in range(size))

        # Fields without a role may overlap the others, so they go first
        ordered = sorted(mtype.fields, key=lambda f: T.ROLE_INSTR <= f.role <= T.ROLE_SIDE)
        for f in ordered:
            if f.end > size:
                continue
            if f.role in values:
                value = values[f.role]
            else:
                value = rng.getrandbits(8 * f.width)
            msg[f.offset:f.end] = encode(value, f.width, f.le)
        len_width = 2 if self.len_w2 else 1
        type_width = 2 if self.type_w2 else 1
        msg[self.len_offset:self.len_offset + len_width] = encode(
            size - self.len_adjust, len_width, self.len_le)
        msg[self.type_offset:self.type_offset + type_width] = encode(
            mtype.code, type_width, self.type_le)
        return bytes(msg)

    def unknown_message(self, rng):
        """A message whose type code matches no valid descriptor."""
        type_width = 2 if self.type_w2 else 1
        valid = {self.types[d].code for d in self.valid_types()}
        while True:
            code = rng.getrandbits(8 * type_width)
            if code not in valid:
                break
        size = rng.randint(self.size_lo, max(self.size_lo, min(self.size_hi, 64)))
        msg = bytearray(rng.getrandbits(8) for _ in range(size))
        len_width = 2 if self.len_w2 else 1
        msg[self.len_offset:self.len_offset + len_width] = encode(
            size - self.len_adjust, len_width, self.len_le)
        msg[self.type_offset:self.type_offset + type_width] = encode(code, type_width,
                                                                     self.type_le)
        return bytes(msg)


def price_raw(rng, field, target, multiplier):
    """Raw field value whose scaled price lands near target, clamped to the field."""
    low, high = field_range(field.width, field.signed)
    if rng.random() < 0.02:
        return rng.choice([low, high])
    raw = target // max(multiplier, 1)
    return max(low, min(high, raw))


def qty_raw(rng, field):
    low, high = field_range(field.width, field.signed)
    roll = rng.random()
    if roll < 0.03:
        return low
    if roll < 0.06:
        return high
    return max(low, min(high, rng.choice([0, rng.randint(1, 60), rng.randint(1, 600)])))


def message_values(rng, feed, d, key, center, spread):
    """Raw values by role for one message on an instrument whose prices sit at center."""
    mtype = feed.types[d]
    values = {T.ROLE_INSTR: key}
    for role in VALUE_ROLES:
        f = mtype.role_field(role)
        if f is None:
            continue
        if role in PRICE_ROLES:
            target = center + rng.randint(-spread, spread)
            values[role] = price_raw(rng, f, target, feed.multiplier)
        else:
            values[role] = qty_raw(rng, f)
    side = mtype.role_field(T.ROLE_SIDE)
    if side is not None:
        roll = rng.random()
        if roll < 0.45:
            values[T.ROLE_SIDE] = mtype.bid_code
        elif roll < 0.9:
            values[T.ROLE_SIDE] = mtype.ask_code
        else:
            values[T.ROLE_SIDE] = rng.getrandbits(8 * side.width)
    return values


def random_rule(rng, center, spread, templates):
    return T.rule_entry(
        buy_en=rng.random() < 0.75,
        sell_en=rng.random() < 0.75,
        spread_en=rng.random() < 0.25,
        buy_limit=center + rng.randint(-spread, spread),
        sell_limit=center + rng.randint(-spread, spread),
        max_spread=rng.randint(-spread // 4, 2 * spread),
        min_qty=rng.choice([0, 0, 5, 50]),
        order_qty=rng.choice([1, 25, 100, rng.getrandbits(32)]),
        buy_tmpl=rng.choice(templates),
        sell_tmpl=rng.choice(templates),
    )


def random_template(rng, tag):
    """An order frame of at most 128 bytes with zero patch fields, and its TMPL_META."""
    vlan = rng.random() < 0.3
    eth = 18 if vlan else 14
    room = 128 - eth - 28
    patches = {}
    widths = {name: rng.randint(1, 8) for name in ("price", "qty", "oid")
              if rng.random() < 0.85}
    ipid = rng.random() < 0.7

    # The order ID in the IPID or the payload makes every order differ from the last,
    # so a dropped poisoned order cannot be mistaken for the one behind it
    if not ipid:
        widths["oid"] = rng.randint(2, 8)
    need = sum(widths.values())
    size = rng.randint(max(need, 1), room)
    order = list(widths)
    rng.shuffle(order)
    spots = sorted(rng.randint(0, size - need) for _ in order)
    shift = 0
    for name, spot in zip(order, spots):
        patches[name] = (eth + 28 + spot + shift, widths[name], rng.random() < 0.5)
        shift += widths[name]
    body = bytearray(rng.getrandbits(8) for _ in range(size))
    for offset, width, _ in patches.values():
        body[offset - eth - 28:offset - eth - 28 + width] = bytes(width)
    udp_csum = rng.random() < 0.8
    pkt = Ether(dst="02:00:00:00:30:%02x" % tag, src="02:00:00:00:30:fe")
    if vlan:
        pkt = pkt / Dot1Q(vlan=rng.randint(1, 4094))
    pkt = pkt / IP(src="10.4.0.1", dst="10.5.0.%d" % (tag % 250 + 1), id=0, ttl=64) / UDP(
        sport=41000 + tag, dport=9100, chksum=None if udp_csum else 0) / bytes(body)
    data = bytes(pkt)
    meta = T.meta_entry(len(data), ipid=eth + 4 if ipid else None, ipcsum=eth + 10,
                        udpcsum=eth + 26 if udp_csum else None, **patches)
    return data, meta


def packet(feed, rng, payload, vlan=None, options=0, trailer=b""):
    """Frame bytes without FCS, built with scapy."""
    eth = Ether(dst=F.feed_mac(feed.group), src=F.SRC_MAC)
    if vlan is not None:
        eth = eth / Dot1Q(vlan=vlan)
    kwargs = {}
    if options:
        kwargs["options"] = [IPOption(bytes([1]) * (4 * options))]
    pkt = eth / IP(src=F.SRC_IP, dst=F.ip_str(feed.group), ttl=8, **kwargs) / UDP(
        sport=rng.randint(1024, 65535), dport=feed.port) / payload
    return bytes(pkt) + trailer


def payload_start(vlan, options):
    return 14 + (4 if vlan is not None else 0) + 20 + 4 * options + 8

