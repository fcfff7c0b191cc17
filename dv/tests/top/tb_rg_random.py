"""Constrained-random risk gate traffic at line rate, every frame checked against the model."""

import json
import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import Event, RisingEdge

from tb import rg_frames as F
from tb import rg_tables as T
from tb.rg_env import start_env
from tb.xgmii import ERROR, IDLE, START, cycle_now

ROOT = Path(__file__).resolve().parents[3]
RESULTS = ROOT / "build" / "sim" / "rg_random"

FRAMES = int(os.environ.get("RG_RANDOM_FRAMES", "520"))
TRACE = os.environ.get("RG_RANDOM_TRACE") == "1"
BURST_FRAMES = 65
INIT_FRAMES = 4
MIN_GAP_SHARE = 0.8
SETTLE = 12
INSTRUMENTS = 44
LATE_INSTRUMENTS = 6
MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1

GATEWAY = "10.0.0.1"
GATEWAY_ADDR = 0x0A000001
OTHER_HOST = "10.0.0.9"
UNUSED_PORT = 7777

FRAME_KINDS = (
    ("ok", 50), ("vlan", 6), ("options", 5), ("dense", 5), ("bad_fcs", 3), ("preamble", 2),
    ("abort", 3), ("runt", 2), ("oversize", 1), ("header", 4), ("ip_csum", 2),
    ("truncated", 2), ("unmatched", 3), ("arp", 1), ("ethertype", 1), ("framing", 4),
    ("cap", 2),
)
TCP_KINDS = (
    ("new", 66), ("retrans", 10), ("bad_seq", 4), ("syn_payload", 4), ("fin", 4),
    ("ack", 5), ("rst", 2), ("syn", 2),
)
MESSAGE_KINDS = (
    ("new", 48), ("replace", 14), ("cancel", 12), ("pass", 8), ("block", 2), ("unknown", 2),
    ("bad_desc", 2),
)
HOST_OPS = (
    ("limit", 8), ("release", 10), ("fill", 6), ("exposure_write", 3), ("exposure_read", 4),
    ("session", 3), ("desc", 2), ("tcp_seq", 3), ("kill_ctrl", 2), ("kill_pin", 1),
    ("key_insert", 2), ("log", 4), ("refused", 2),
)
# A comma-separated list of frame kinds narrows the traffic, when chasing a failure
ONLY_KINDS = os.environ.get("RG_RANDOM_KINDS")
if ONLY_KINDS:
    FRAME_KINDS = tuple((name, weight) for name, weight in FRAME_KINDS
                        if name in ONLY_KINDS.split(","))
HEADER_FAULTS = ("double_vlan", "version", "ihl_low", "ihl_past", "mf", "frag",
                 "total_short", "udp_length", "tcp_doff_low", "tcp_doff_high")
MULTIPLIERS = (1, 1, 1, 2, 3, 10, 25, 100, 65535)
RATE_REFILLS = (150, 400, 1000, 3000)


def weighted(rng, table):
    total = sum(weight for _, weight in table)
    roll = rng.uniform(0, total)
    for name, weight in table:
        roll -= weight
        if roll <= 0:
            return name
    return table[-1][0]


def fits(value, width, signed=False):
    if signed:
        return -(1 << (8 * width - 1)) <= value < (1 << (8 * width - 1))
    return 0 <= value < (1 << (8 * width))


def clamp(value, width, signed):
    low = -(1 << (8 * width - 1)) if signed else 0
    high = (1 << (8 * width - 1)) - 1 if signed else (1 << (8 * width)) - 1
    return max(low, min(high, value))


class Descriptor:
    def __init__(self, type_code, cls, side_mode=T.SIDE_FIELD, roles=None, valid=True,
                 min_size=8, kind="other"):
        self.kind = kind
        self.type_code = type_code
        self.cls = cls
        self.side_mode = side_mode
        self.roles = roles or {}
        self.valid = valid
        ends = [role.offset + role.width for role in self.roles.values()]
        self.min_size = max([min_size] + ends)

    def entry(self):
        return T.desc_entry(self.type_code, self.cls, self.side_mode, valid=self.valid,
                            **self.roles)


class Session:
    def __init__(self, index, tcp, dport, sport, fields, rate):
        self.index = index
        self.tcp = tcp
        self.dport = dport
        self.sport = sport
        self.fields = fields
        self.rate = rate
        self.descs = []
        self.layout = F.Layout(**{name: fields[name] for name in (
            "first_offset", "len_offset", "len_w2", "len_le", "type_offset", "type_w2",
            "type_le", "len_adjust")})
        adjust = fields["len_adjust"]
        self.size_lo = max(8, adjust)
        self.size_hi = min(512, (0xFFFF if fields["len_w2"] else 0xFF) + adjust)

    def entry(self):
        return T.session_entry(**self.fields)

    def by_class(self, classes):
        return [d for d in self.descs if d.valid and d.cls in classes]


class Instrument:
    def __init__(self, value, space, index, limit):
        self.value = value
        self.space = space
        self.index = index
        self.limit = limit


class Stream:
    """What the traffic believes about one TCP session's expected sequence number."""

    def __init__(self):
        self.next_seq = 0
        self.valid = False
        self.history = []
        self.sent = []


class RandomBench:
    """One seed of line-rate traffic with host activity racing it.

    Each seed draws its own sessions (UDP, UDP on any source port, TCP, one rate-limited),
    message layouts over the whole specified range, descriptors of every class, instruments
    with keys placed in both key tables, and limits. Frames go out in bursts, most at the
    minimum gap, with a failure of every kind mixed in. Meanwhile a host coroutine writes
    limits, exposure records, releases and fills, sessions, descriptors, keys and TCP sequence
    state, toggles the kill switch and the kill pin, pops the reject log and issues refused
    table commands. The environment checks every word on xgmii_txd, every rej_valid pulse and
    every register read against the model, and after each burst we read the exposure of every
    instrument back through the table access and compare it with the model.

    Where the specification leaves an outcome open, the traffic stays out of that window:

    - A check whose read cycle falls between a LIMIT, EXPOSURE, RELEASE or FILL command's
      TBL_CMD write and the end of the command may see the record before or after it. We hold
      new frames off the instrument and wait until every check on it has read its records
      before the command starts, and use the instrument again once BUSY has cleared. Commits
      of frames still in flight on that instrument do race the command.
    - A frame between a SESSION or DESC write and the end of the command may use either
      entry, so the session is held off the same way.
    - A new key is used by traffic only after its slot write has ended. Keys moved by a
      cuckoo insert stay in use, since a moved key is always found with the same index.
    - DEFAULT_ACTION is written only between bursts, because the specification does not
      say which frames in flight a write reaches.

    Every counter is compared exactly after each burst. CNT_CLEAR is written while the last
    frames of a burst are still in flight, and between bursts.
    """

    def __init__(self, env, seed):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(seed)
        # Its own generator, so that the clears leave the traffic of every seed as it was
        self.clear_rng = random.Random(seed + 1)
        self.seed = seed
        self.sessions = []
        self.instruments = []
        self.streams = {}
        self.reserved_instr = set()
        self.reserved_session = set()
        self.burst_frames = []
        self.placer = None
        self.max_frame = 1522
        self.ctrl_kill = False
        self.tail_length = 0
        self.sent_segment = None
        self.next_index = 0
        self.stats = {"frames": 0, "min_gap": 0, "kinds": {}, "tcp": {}, "host": {},
                      "exposure_reads": 0}

    # Setup
    def random_layout(self):
        rng = self.rng
        while True:
            len_w2 = rng.random() < 0.55
            type_w2 = rng.random() < 0.35
            len_offset = rng.randint(0, 7 - len_w2)
            type_offset = rng.randint(0, 7 - type_w2)
            taken = set(range(len_offset, len_offset + 1 + len_w2))
            if not taken & set(range(type_offset, type_offset + 1 + type_w2)):
                break
        if len_w2:
            adjust = rng.choice([0, 0, rng.randint(-8, 8), rng.randint(-512, -9)])
        else:
            adjust = rng.choice([0, 0, rng.randint(-40, 8), rng.randint(100, 257)])
        first = rng.choice([0, 0, 0, rng.randint(1, 8), rng.randint(9, 64), rng.randint(65, 300)])
        buy = rng.randint(1, 0x7F)
        sell = rng.choice([c for c in range(1, 0x80) if c != buy])
        return dict(len_offset=len_offset, len_w2=len_w2, len_le=rng.random() < 0.5,
                    type_offset=type_offset, type_w2=type_w2, type_le=rng.random() < 0.5,
                    len_adjust=adjust, first_offset=first, buy_code=buy, sell_code=sell,
                    multiplier=rng.choice(MULTIPLIERS), unknown_pass=rng.random() < 0.3)

    def place_roles(self, session, span, widths, names, far=False):
        """Offsets for role fields inside span bytes, clear of the length and type fields."""
        rng = self.rng
        used = set(session.layout.header_bytes())
        roles = {}
        order = list(names)
        rng.shuffle(order)
        for n, name in enumerate(order):
            width = widths[name]
            spots = [o for o in range(0, span - width + 1)
                     if not used & set(range(o, o + width))]
            if far and n == 0:
                spots = [o for o in spots if o + width > span - 16] or spots
            if not spots:
                return None
            offset = rng.choice(spots)
            used |= set(range(offset, offset + width))
            roles[name] = offset
        return roles

    def random_order_desc(self, session, type_code, cls, kind):
        rng = self.rng
        m = session.fields["multiplier"]
        names = ["instr", "side", "price", "qty"]
        side_mode = T.SIDE_FIELD
        if kind != "compact" and rng.random() < 0.25:
            side_mode = rng.choice([T.SIDE_BUY, T.SIDE_SELL])
            if rng.random() < 0.7:
                names.remove("side")
        if kind == "compact":
            widths = dict(instr=1, side=1, price=1, qty=1)
            span = 8
        else:
            widths = dict(instr=rng.choice([1, 2, 2, 4, 4, 6, 8, 8]),
                          side=rng.choice([1, 1, 1, 2, 4]),
                          price=rng.randint(1 if m >= 25 else 2, 8),
                          qty=rng.choice([1, 2, 2, 4, 4, 5, 8]))
            need = sum(widths[name] for name in names) + 4
            low = max(session.size_lo, need)
            if kind == "far":
                span = session.size_hi
            else:
                span = rng.randint(low, min(session.size_hi, low + rng.choice([0, 4, 24, 80])))
        if span > session.size_hi or span < session.size_lo:
            return None
        offsets = self.place_roles(session, span, widths, names, far=kind == "far")
        if offsets is None:
            return None
        roles = {}
        for name in names:
            signed = {"instr": rng.random() < 0.1, "side": False,
                      "price": rng.random() < 0.85 or kind == "compact",
                      "qty": rng.random() < 0.2}[name]
            roles[name] = T.RoleField(offsets[name], widths[name], le=rng.random() < 0.5,
                                      signed=signed)
        if kind == "bad":
            fault = rng.choice(["no_price", "no_qty", "side_never", "no_side", "short"])
            if fault == "no_price":
                roles.pop("price")
            elif fault == "no_qty":
                roles.pop("qty")
            elif fault == "side_never":
                side_mode = T.SIDE_NEVER
            elif fault == "no_side":
                side_mode = T.SIDE_FIELD
                roles.pop("side", None)
            desc = Descriptor(type_code, cls, side_mode, roles, kind="bad")
            if fault == "short":
                # Messages of this type are shorter than their last role field
                desc.min_size = max(session.size_lo, desc.min_size - 1)
            return desc
        return Descriptor(type_code, cls, side_mode, roles, min_size=session.size_lo, kind=kind)

    def random_descriptors(self, session):
        rng = self.rng
        width = 2 if session.fields["type_w2"] else 1
        codes = rng.sample(range(1, 1 << (8 * width)), 12)
        descs = []
        plan = [("compact", T.NEW), ("normal", T.NEW), ("normal", T.REPLACE),
                ("normal", T.NEW), ("far", T.NEW), ("bad", T.NEW)]
        for kind, cls in plan:
            code = codes.pop()
            desc = None
            for _ in range(20):
                desc = self.random_order_desc(session, code, cls, kind)
                if desc is not None:
                    break
            if desc is not None:
                descs.append(desc)
        descs.append(Descriptor(codes.pop(), T.CANCEL, min_size=session.size_lo))
        descs.append(Descriptor(codes.pop(), T.PASS, min_size=session.size_lo))
        descs.append(Descriptor(codes.pop(), rng.randint(4, 7), min_size=session.size_lo))
        descs.append(Descriptor(codes.pop(), T.NEW, valid=False, min_size=session.size_lo))
        rng.shuffle(descs)
        session.unknown_codes = codes
        return descs

    def random_limit(self, clean=False):
        """Random limits. A clean instrument passes every check of a clean message."""
        rng = self.rng
        ref = rng.randint(-300, 3000)
        if clean:
            return T.limit_fields(T.limit_entry(ref_price=ref, buy_band=5000, sell_band=5000))
        return dict(
            enable=rng.random() > 0.03, ref_valid=rng.random() > 0.02,
            max_qty=rng.choice([MASK32] * 4 + [rng.randint(30, 200)]),
            ref_price=ref, buy_band=rng.randint(150, 2500), sell_band=rng.randint(150, 2500),
            max_notional=rng.choice([MASK64] * 4 + [rng.randint(20000, 400000)]),
            max_open_buy=rng.randint(100, 900), max_open_sell=rng.randint(100, 900),
            max_long=rng.randint(100, 3000), max_short=rng.randint(100, 3000))

    def new_instrument(self, space, clean=False):
        rng = self.rng
        placed = {(i.value, i.space) for i in self.instruments}
        while True:
            nbytes = rng.choice([1, 2, 2, 3, 4, 4, 6, 8])
            value = rng.getrandbits(8 * nbytes)
            if clean:
                # Small enough for any instrument field, signed or not
                value = rng.randint(0, 0x7F)
            if (value, space) not in placed:
                break
        index = self.next_index
        self.next_index += rng.randint(1, 90)
        instrument = Instrument(value, space, index, self.random_limit(clean))
        instrument.clean = clean
        return instrument

    async def add_instrument(self, instrument):
        env = self.env
        await env.table_write(T.LIMIT, instrument.index, T.limit_entry(**instrument.limit))
        for table, slot, entry in self.placer.insert(instrument.value, instrument.space,
                                                     instrument.index):
            await env.table_write(table, slot, entry)
        self.instruments.append(instrument)

    async def setup(self):
        env = self.env
        rng = self.rng
        seeds = (rng.getrandbits(32), rng.getrandbits(32))
        await env.reg_write(T.REG_HASH_SEED0, seeds[0])
        await env.reg_write(T.REG_HASH_SEED1, seeds[1])
        self.placer = T.KeyPlacer(*seeds)
        self.max_frame = rng.choice([1522, 1522, 1000, 800])
        await env.reg_write(T.REG_MAX_FRAME, self.max_frame)
        self.spaces = [rng.getrandbits(8) for _ in range(2)]

        # Sessions: UDP, UDP on any source port, two TCP and one rate-limited UDP
        kinds = [("udp", False), ("udp", False), ("any", False), ("tcp", False),
                 ("tcp", False), ("udp", True)]
        for index, (kind, rate) in enumerate(kinds):
            fields = self.random_layout()
            dport = 9000 + 10 * index
            sport = 40000 + index
            fields.update(dst_addr=GATEWAY_ADDR, dst_port=dport, src_port=sport,
                          enable=True, tcp=kind == "tcp", any_src_port=kind == "any",
                          key_space=self.spaces[index % 2])
            if rate:
                fields.update(rate_refill=rng.choice(RATE_REFILLS), rate_burst=rng.randint(1, 4))
            session = Session(index, kind == "tcp", dport, sport, fields, rate)
            session.descs = self.random_descriptors(session)
            await env.table_write(T.SESSION, index, session.entry())
            for d, desc in enumerate(session.descs):
                await env.table_write(T.DESC, T.desc_index(index, d), desc.entry())
            self.sessions.append(session)
            if session.tcp:
                self.streams[index] = Stream()

        for n in range(INSTRUMENTS):
            instrument = self.new_instrument(self.spaces[n % 2], clean=n < 6)
            if n in (6, 7):
                instrument.limit["enable"] = False
            elif n in (8, 9):
                instrument.limit["max_notional"] = 1000
            elif n in (10, 11):
                instrument.limit.update(max_open_buy=MASK48, max_open_sell=MASK48,
                                        max_long=50, max_short=50)
            elif n in (12, 13):
                instrument.limit.update(max_open_buy=40, max_open_sell=40, max_long=MASK48,
                                        max_short=MASK48)
            await self.add_instrument(instrument)

    # Messages
    def pick_instrument(self, session, role, clean=False):
        rng = self.rng
        if rng.random() < 0.02 and not clean:
            return None
        choices = [i for i in self.instruments if i.space == session.fields["key_space"]
                   and i.index not in self.reserved_instr and (i.clean or not clean)
                   and fits(i.value, role.width, role.signed)]
        if not choices:
            return None
        return rng.choice(choices[:8] if rng.random() < 0.5 else choices)

    def unknown_value(self, session, role):
        placed = {i.value for i in self.instruments if i.space == session.fields["key_space"]}
        for _ in range(100):
            value = self.rng.getrandbits(8 * role.width - (1 if role.signed else 0))
            if value not in placed:
                return value
        return None

    def order_fields(self, session, desc, clean=False):
        """Values of a NEW or REPLACE message's role fields, and its instrument. A clean
        message has valid values on a clean instrument."""
        rng = self.rng
        roles = desc.roles
        fields = []
        instrument = None
        limit = None
        if "instr" in roles:
            role = roles["instr"]
            instrument = self.pick_instrument(session, role, clean)
            if clean and instrument is None:
                return None, None
            value = instrument.value if instrument else self.unknown_value(session, role)
            if value is None:
                return None, None
            fields.append(F.Field(role.offset, role.width, value, role.le))
            limit = instrument.limit if instrument else None
        if "side" in roles:
            role = roles["side"]
            if rng.random() < 0.03 and not clean:
                code = rng.randint(0x80, 0xFF)
            else:
                code = session.fields["buy_code" if rng.random() < 0.5 else "sell_code"]
            fields.append(F.Field(role.offset, role.width, code, role.le))
        if "qty" in roles:
            role = roles["qty"]
            top = (1 << (8 * role.width - (1 if role.signed else 0))) - 1
            roll = 1.0 if clean else rng.random()
            qty = rng.randint(1, min(60, top))
            if roll < 0.03:
                qty = 0
            elif roll < 0.06 and limit and limit["max_qty"] < top:
                qty = limit["max_qty"] + rng.randint(1, 20)
            elif roll < 0.08 and top > MASK32:
                qty = MASK32 + rng.randint(1, 1000)
            elif roll < 0.10 and role.signed:
                qty = -rng.randint(1, 100)
            fields.append(F.Field(role.offset, role.width, min(qty, top), role.le))
        if "price" in roles:
            role = roles["price"]
            m = session.fields["multiplier"]
            ref = limit["ref_price"] if limit else 1000
            target = ref + rng.randint(-140, 140)
            roll = 0.5 if clean else rng.random()
            if roll < 0.05:
                target = ref + rng.choice([-1, 1]) * rng.randint(2600, 9000)
            raw = target // m
            if roll > 0.98:
                # The largest raw price, which the multiplier may saturate
                raw = 1 << (8 * role.width)
            fields.append(F.Field(role.offset, role.width, clamp(raw, role.width, role.signed),
                                  role.le))
        return fields, instrument

    def message(self, session, kind, room, clean=False):
        """One message of a kind, or None when it does not fit room bytes."""
        rng = self.rng
        layout = session.layout
        if kind in ("new", "replace", "bad_desc", "compact"):
            orders = session.by_class((T.NEW, T.REPLACE))
            if kind == "compact":
                descs = [d for d in orders if d.kind == "compact"]
            elif kind == "bad_desc":
                descs = [d for d in orders if d.kind == "bad"]
            else:
                cls = T.NEW if kind == "new" else T.REPLACE
                descs = [d for d in orders if d.cls == cls and d.kind in ("normal", "compact")]
                far = [d for d in orders if d.cls == cls and d.kind == "far"]
                if far and rng.random() < 0.04 and not clean:
                    descs = far
            if not descs:
                return None, None
            desc = rng.choice(descs)
            size = max(session.size_lo, desc.min_size)
            if rng.random() < 0.3:
                size = rng.randint(size, min(session.size_hi, size + 40))
            if size > room:
                return None, None
            fields, instrument = self.order_fields(session, desc, clean)
            if fields is None:
                return None, None
            fields = [f for f in fields if f.offset + f.width <= size]
            return F.message(layout, size, desc.type_code, fields, fill=rng.randint(0, 255)), \
                instrument
        if kind == "unknown":
            code = rng.choice(session.unknown_codes + [d.type_code for d in session.descs
                                                       if not d.valid])
        else:
            cls = {"cancel": (T.CANCEL,), "pass": (T.PASS,), "block": (4, 5, 6, 7)}[kind]
            descs = session.by_class(cls)
            if not descs:
                return None, None
            code = rng.choice(descs).type_code
        size = rng.randint(session.size_lo, min(session.size_hi, session.size_lo + 30))
        if size > room:
            return None, None
        return F.message(layout, size, code, fill=rng.randint(0, 255)), None

    def payload(self, session, budget, kind):
        """L4 payload of a checked frame and the instruments it names."""
        rng = self.rng
        layout = session.layout
        lead = bytes(rng.getrandbits(8) for _ in range(layout.first_offset))
        # Orders on the rate-limited session are mostly clean, so RATE is what fails them
        clean = kind == "cap" or (session.rate and rng.random() < 0.6)
        if kind == "framing" and layout.first_offset and rng.random() < 0.25:
            return lead[:rng.randint(0, layout.first_offset - 1)], set()
        used = len(lead)
        messages = []
        instruments = set()
        if kind == "dense":
            count = rng.randint(6, 12)
        elif kind == "cap":
            count = rng.randint(9, 11)
        else:
            count = rng.choice([1, 1, 1, 1, 2, 2, 2, 3, 3, 4, 5, 8])
        for n in range(count):
            if kind == "cap":
                mkind = "new" if rng.random() < 0.7 else "replace"
            elif kind == "dense":
                mkind = rng.choice(["compact", "compact", "compact", "cancel"])
            else:
                mkind = weighted(rng, MESSAGE_KINDS)
            data, instrument = self.message(session, mkind, budget - used, clean=clean)
            if data is None:
                continue
            messages.append(data)
            used += len(data)
            if instrument is not None:
                instruments.add(instrument.index)
        self.tail_length = 0
        if kind == "truncated":
            # End on a message of any kind, which the frame's end will cut
            tail = rng.choice(["new", "new", "replace", "cancel", "pass"])
            data, _ = self.message(session, tail, budget - used)
            if data is not None:
                messages.append(data)
                self.tail_length = len(data)
        if kind == "framing":
            fault = rng.choice(["short", "long", "past", "tail"])
            type_code = rng.choice(session.descs).type_code
            if fault == "short" and layout.size_fits(7):
                size = rng.randint(max(0, layout.len_adjust), 7)
                bad = F.message(layout, 8, type_code, length=layout.length_value(size))
            elif fault == "long" and layout.size_fits(513):
                bad = F.message(layout, 16, type_code,
                                length=layout.length_value(rng.randint(513, min(
                                    520, (0xFFFF if layout.len_w2 else 0xFF) + layout.len_adjust))))
            elif fault == "past" and messages:
                bad = messages.pop()
                bad = bad[:rng.randint(1, len(bad) - 1)]
            else:
                bad = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 7)))
            if fault == "past":
                messages.append(bad)
            else:
                messages.insert(rng.randint(0, len(messages)), bad)
        return F.payload(layout, messages, lead=lead), instruments

    # Frames
    def header_overhead(self, tcp, vlan, ip_options, tcp_options):
        return F.l4_payload_offset(1 if vlan is not None else 0, len(ip_options), tcp,
                                   len(tcp_options)) + 4

    def pick_session(self):
        choices = [s for s in self.sessions if s.index not in self.reserved_session]
        return self.rng.choice(choices) if choices else None

    def tcp_segment(self, session, payload, instruments, allow_retrans=True):
        """Sequence number and flags of the next segment on a TCP session."""
        rng = self.rng
        stream = self.streams[session.index]
        if all(rx.result is not None and rx.result.decided for rx in stream.sent):
            expected, valid = self.env.model.tcp_state(session.index)
            stream.next_seq, stream.valid = expected, valid
        kind = weighted(rng, TCP_KINDS)
        if kind == "retrans" and not allow_retrans:
            kind = "new"
        if not stream.valid and kind not in ("syn", "syn_payload", "bad_seq"):
            kind = "syn"
        seq = stream.next_seq
        flags = "PA"
        data = payload
        self.sent_segment = None
        if kind == "retrans":
            # Resend a segment that committed, so it lies wholly before E
            old = [entry for entry in stream.history[-20:]
                   if entry["rx"] is not None and entry["rx"].result is not None
                   and entry["rx"].result.committed
                   and ((stream.next_seq - entry["seq"] - len(entry["data"])) & MASK32)
                   < (1 << 31)]
            if old:
                entry = rng.choice(old)
                seq, data, instruments = entry["seq"], entry["data"], entry["instruments"]
            else:
                kind = "new"
        if kind in ("new", "fin"):
            self.sent_segment = {"seq": seq, "data": data, "instruments": instruments,
                                 "rx": None}
            stream.history.append(self.sent_segment)
            stream.next_seq = (seq + len(data) + (kind == "fin")) & MASK32
            flags = "FPA" if kind == "fin" else flags
        elif kind == "bad_seq":
            seq = (seq + rng.randint(1, 1 << 20)) & MASK32
        elif kind == "syn_payload":
            flags = "S"
        elif kind == "ack":
            flags = "A"
            data = b""
        elif kind == "rst":
            flags = "R"
            data = b""
            stream.valid = False
        elif kind == "syn":
            flags = "S"
            data = b""
            seq = rng.choice([rng.getrandbits(32), MASK32 - rng.randint(0, 3000)])
            stream.next_seq = (seq + 1) & MASK32
            stream.valid = True
            stream.history = []
        self.stats["tcp"][kind] = self.stats["tcp"].get(kind, 0) + 1
        return seq, flags, data, instruments

    def build(self, kind):
        """One frame: bytes after the SFD and the driver arguments, plus what it touches."""
        rng = self.rng
        send = {}
        meta = {"session": None, "instruments": set(), "kind": kind}

        if kind == "arp":
            return F.arp_frame(), send, meta
        if kind == "ethertype":
            return F.ethertype_frame(rng.choice([0x86DD, 0x88F7, 0x0801]),
                                     length=rng.randint(64, 200)), send, meta

        session = self.pick_session()
        if kind == "cap":
            session = self.rng.choice([s for s in self.sessions if not s.rate
                                       and s.size_lo <= 64
                                       and s.index not in self.reserved_session] or [None])
        if session is None:
            return F.arp_frame(), send, meta
        vlan = rng.randint(1, 4094) if kind == "vlan" or rng.random() < 0.05 else None
        ip_options = b""
        tcp_options = b""
        if kind == "options":
            ip_options = bytes([0x94, 0x04, 0x00, 0x00]) * rng.randint(1, 2)
            if session.tcp:
                tcp_options = bytes([0x01, 0x01, 0x08, 0x0A]) + bytes(8)
        overhead = self.header_overhead(session.tcp, vlan, ip_options, tcp_options)
        limit = {"oversize": 1522, "runt": 63}.get(kind, self.max_frame)
        budget = limit - overhead
        body, instruments = self.payload(session, budget, kind)
        meta.update(session=session.index, instruments=instruments)

        args = dict(dst=GATEWAY, dport=session.dport, sport=session.sport, vlan=vlan,
                    ip_options=ip_options, ident=rng.getrandbits(16))
        if session.fields["any_src_port"]:
            args["sport"] = rng.randint(1024, 65535)
        if session.tcp:
            seq, flags, body, instruments = self.tcp_segment(session, body, instruments,
                                                             allow_retrans=kind != "truncated")
            meta["instruments"] = set(instruments)
            args.update(tcp=True, seq=seq, flags=flags, ack=rng.getrandbits(32),
                        tcp_options=tcp_options)
        if kind == "unmatched":
            change = rng.choice(["dst", "port", "proto", "sport" if session.tcp else "port"])
            if change == "dst":
                args["dst"] = OTHER_HOST
            elif change == "port":
                args["dport"] = UNUSED_PORT
            elif change == "proto":
                args["tcp"] = not session.tcp
                args.pop("flags", None)
            else:
                args["sport"] = session.sport + 1000
            meta["instruments"] = set()
        if kind == "header":
            is_tcp = bool(args.get("tcp"))
            l4_faults = ("tcp_doff_low", "tcp_doff_high") if is_tcp else ("udp_length",)
            faults = [f for f in HEADER_FAULTS
                      if not f.startswith(("tcp", "udp")) or f in l4_faults]
            fault = rng.choice(faults)
            args.update({
                "double_vlan": dict(vlan=None, vlans=(5, 6)),
                "version": dict(version=6),
                "ihl_low": dict(ihl=4),
                "ihl_past": dict(ihl=15),
                "mf": dict(mf=True),
                "frag": dict(frag_offset=rng.randint(1, 100)),
                "total_short": dict(total_length=rng.randint(0, 19)),
                "udp_length": dict(udp_length=8 + len(body) + rng.choice([-3, -1, 1, 6])),
                "tcp_doff_low": dict(data_offset=rng.randint(0, 4)),
                "tcp_doff_high": dict(data_offset=15),
            }[fault])
            if fault == "ihl_past":
                body = body[:8]
            if rng.random() < 0.3:
                # A header fault wins over the session match, so it also fails without one
                args["dport"] = UNUSED_PORT
                meta["instruments"] = set()
            meta["fault"] = fault
        if kind == "ip_csum":
            args["bad_ip_csum"] = True
        data = F.order_frame(body, **args)
        if kind == "truncated":
            # Cut into the last message, or into the TCP header of a segment without payload
            room = self.tail_length - 1 if self.tail_length and body else 8
            if room < 1 or len(data) - room < 64:
                return None, None, None
            data = F.order_frame(body, truncate=rng.randint(1, room), **args)

        if kind == "bad_fcs":
            data = F.corrupt_fcs(data)
        elif kind == "preamble":
            # Long frames too, whose verdict comes well before their last word
            size = rng.choice([rng.randint(0, 60), rng.randint(60, self.max_frame - 64)])
            data = F.order_frame(bytes(rng.getrandbits(8) for _ in range(size)),
                                 dst=GATEWAY, dport=session.dport, sport=session.sport)
            meta["instruments"] = set()
            position = rng.randint(0, 6)
            value = rng.choice([v for v in (0x54, 0x5D, 0xD5, 0x55) if v != F.PREAMBLE[position]])
            send["preamble"] = F.bad_preamble(position, value)
        elif kind == "abort":
            char = rng.choice([ERROR, ERROR, IDLE, F.SEQUENCE, START])
            if char == START:
                points = F.start_abort_points(len(data))
                send["abort_at"] = rng.choice(points[:3] + points[-3:])
            else:
                send["abort_at"] = rng.randint(1, len(data) - 1)
            send["abort_char"] = char
        elif kind == "runt":
            # Either a short frame of whole messages or one cut inside its headers
            if rng.random() < 0.6:
                data = F.order_frame(body, pad=False, **args)
            else:
                data = F.runt(data, rng.randint(4, 42))
                meta["instruments"] = set()
        elif kind == "oversize":
            data = F.sized_udp_frame(self.max_frame + rng.randint(1, 40), dst=GATEWAY,
                                     dport=session.dport, sport=session.sport)
            meta["instruments"] = set()
        if len(data) > self.max_frame and kind != "oversize":
            return None, None, None
        return data, send, meta

    # Traffic
    async def traffic(self, count, stop):
        env = self.env
        rng = self.rng
        sent = 0
        while sent < count:
            while env.driver.queue:
                await RisingEdge(self.dut.clk)
            kind = weighted(rng, FRAME_KINDS)
            data, send, meta = self.build(kind)
            if data is None:
                continue
            gap = 1 if rng.random() < MIN_GAP_SHARE else rng.randint(2, 24)
            if send.get("abort_char") == START:
                gap = 0
            rx = env.send(data, gap_words=max(gap, 1), **send)
            rx.meta = meta
            if TRACE:
                self.dut._log.info("frame %d queued in cycle %d: %s, session %s, %d bytes, %s, %s",
                                   self.stats["frames"], cycle_now(), kind, meta["session"],
                                   len(data), {k: v for k, v in send.items() if k != "preamble"},
                                   data.hex())
            self.burst_frames.append(rx)
            if meta["session"] is not None and meta["session"] in self.streams:
                self.streams[meta["session"]].sent.append(rx)
                if self.sent_segment is not None:
                    self.sent_segment["rx"] = rx
                    self.sent_segment = None
            self.stats["frames"] += 1
            self.stats["min_gap"] += gap <= 1
            self.stats["kinds"][kind] = self.stats["kinds"].get(kind, 0) + 1
            sent += 1
        stop.set()

    async def wait_clear(self, touches):
        """Wait until every frame sent so far that touches() has read its records."""
        while True:
            now = cycle_now()
            busy = [rx for rx in self.burst_frames if touches(rx.meta)
                    and (not rx.done.is_set() or rx.term_cycle + SETTLE >= now)]
            if not busy:
                return
            await RisingEdge(self.dut.clk)

    # Host
    async def host(self, stop):
        rng = self.rng
        while not stop.is_set():
            await self.env.cycles(rng.randint(30, 300))
            if stop.is_set():
                break
            op = weighted(rng, HOST_OPS)
            self.stats["host"][op] = self.stats["host"].get(op, 0) + 1
            if TRACE:
                self.dut._log.info("host %s from cycle %d", op, cycle_now())
            await getattr(self, "op_" + op)()

    def pick_placed(self):
        choices = [i for i in self.instruments if i.index not in self.reserved_instr]
        return self.rng.choice(choices) if choices else None

    async def hold_instrument(self, instrument, action):
        self.reserved_instr.add(instrument.index)
        await self.wait_clear(lambda meta: instrument.index in meta["instruments"])
        await action()
        self.reserved_instr.discard(instrument.index)

    async def op_limit(self):
        instrument = self.pick_placed()
        if instrument is None:
            return
        instrument.limit = self.random_limit(instrument.clean)

        async def write():
            await self.env.table_write(T.LIMIT, instrument.index,
                                       T.limit_entry(**instrument.limit))
        await self.hold_instrument(instrument, write)

    async def op_release(self, table=T.RELEASE):
        instrument = self.pick_placed()
        if instrument is None:
            return
        side = self.rng.randint(0, 1)
        qty = self.rng.choice([self.rng.randint(1, 300), self.rng.randint(300, 3000)])

        async def command():
            await self.env.table_write(table, instrument.index, T.command_entry(side, qty))
        await self.hold_instrument(instrument, command)

    async def op_fill(self):
        await self.op_release(T.FILL)

    async def op_exposure_write(self):
        instrument = self.pick_placed()
        if instrument is None:
            return
        rng = self.rng
        record = T.exposure_entry(rng.randint(0, 1500), rng.randint(0, 1500),
                                  rng.randint(-1500, 1500))

        async def write():
            await self.env.table_write(T.EXPOSURE, instrument.index, record)
        await self.hold_instrument(instrument, write)

    async def op_exposure_read(self):
        instrument = self.rng.choice(self.instruments)
        await self.read_exposure(instrument.index)

    async def read_exposure(self, index):
        """Read an exposure record through the table access. The environment compares
        every staging word with the model's record at the command's place in order."""
        env = self.env
        await env.command(T.EXPOSURE, index, False)
        words = []
        for word in range(T.ENTRY_WORDS[T.EXPOSURE]):
            words.append(await env.reg_read(T.REG_TBL_DATA0 + 4 * word))
        self.stats["exposure_reads"] += 1
        return T.exposure_fields(T.words_entry(words))

    async def op_session(self):
        rng = self.rng
        choices = [s for s in self.sessions if not s.rate
                   and s.index not in self.reserved_session]
        if not choices:
            return
        session = rng.choice(choices)
        change = rng.choice(["multiplier", "unknown_pass", "enable", "codes"])
        disabled = [s for s in choices if not s.fields["enable"]]
        if disabled and rng.random() < 0.8:
            session, change = rng.choice(disabled), "enable"
        fields = dict(session.fields)
        if change == "multiplier":
            fields["multiplier"] = rng.choice(MULTIPLIERS)
        elif change == "unknown_pass":
            fields["unknown_pass"] = not fields["unknown_pass"]
        elif change == "enable":
            fields["enable"] = not fields["enable"]
        else:
            fields["buy_code"], fields["sell_code"] = fields["sell_code"], fields["buy_code"]
        await self.hold_session(session, lambda: self.write_session(session, fields))

    async def write_session(self, session, fields):
        session.fields = fields
        await self.env.table_write(T.SESSION, session.index, session.entry())

    async def hold_session(self, session, action):
        self.reserved_session.add(session.index)
        await self.wait_clear(lambda meta: meta["session"] == session.index)
        await action()
        self.reserved_session.discard(session.index)

    async def op_desc(self):
        rng = self.rng
        choices = [s for s in self.sessions if s.index not in self.reserved_session]
        if not choices:
            return
        session = rng.choice(choices)
        d = rng.randrange(len(session.descs))
        old = session.descs[d]
        if old.cls in (T.CANCEL, T.PASS):
            new = Descriptor(old.type_code, T.PASS if old.cls == T.CANCEL else T.CANCEL,
                             min_size=old.min_size)
        elif old.cls in (T.NEW, T.REPLACE) and old.valid:
            new = self.random_order_desc(session, old.type_code, old.cls, "normal") or old
        else:
            return

        async def write():
            session.descs[d] = new
            await self.env.table_write(T.DESC, T.desc_index(session.index, d), new.entry())
        await self.hold_session(session, write)

    async def op_tcp_seq(self):
        rng = self.rng
        session = rng.choice([s for s in self.sessions if s.tcp])
        stream = self.streams[session.index]
        env = self.env
        await env.command(T.TCP_SEQ, session.index, False)
        for word in range(T.ENTRY_WORDS[T.TCP_SEQ]):
            await env.reg_read(T.REG_TBL_DATA0 + 4 * word)
        if rng.random() < 0.5:
            expected = stream.next_seq if rng.random() < 0.7 else rng.getrandbits(32)
            await env.table_write(T.TCP_SEQ, session.index, T.tcp_seq_entry(expected))
            stream.next_seq, stream.valid = expected, True

    async def op_kill_ctrl(self):
        self.ctrl_kill = True
        await self.env.reg_write(T.REG_CTRL, T.CTRL_KILL)
        await self.env.cycles(self.rng.randint(20, 250))
        self.ctrl_kill = False
        await self.env.reg_write(T.REG_CTRL, 0)

    async def op_kill_pin(self):
        env = self.env
        await RisingEdge(self.dut.clk)
        self.dut.kill.value = 1
        env.model.kill_pin(1, cycle_now())
        for _ in range(self.rng.randint(1, 60)):
            await RisingEdge(self.dut.clk)
        self.dut.kill.value = 0
        env.model.kill_pin(0, cycle_now())
        await env.cycles(self.rng.randint(4, 120))
        await env.reg_write(T.REG_KILL_CLEAR, 1)

    async def op_key_insert(self):
        if len(self.instruments) >= INSTRUMENTS + LATE_INSTRUMENTS:
            return
        instrument = self.new_instrument(self.rng.choice(self.spaces))
        await self.add_instrument(instrument)

    async def op_log(self):
        env = self.env
        count = await env.reg_read(T.REG_LOG_STATUS) & 0x3F
        for _ in range(min(count, self.rng.randint(1, 4))):
            await self.read_log_head()
            await env.reg_write(T.REG_LOG_POP, 1)

    async def read_log_head(self):
        """Read the oldest log entry and compare it with the model's record of that frame,
        leaving out the fields the model marks as open for the frame."""
        env = self.env
        model = env.model
        names = ("LOG_HEAD0", "LOG_HEAD1", "LOG_SEQ", "LOG_TS_LO", "LOG_TS_HI")
        for word, addr in enumerate((T.REG_LOG_HEAD0, T.REG_LOG_HEAD1, T.REG_LOG_SEQ,
                                     T.REG_LOG_TS_LO, T.REG_LOG_TS_HI)):
            value, err, first, _ = await env.apb.transfer(addr, False)
            model.settle(first - 1)
            head = model._log_head(first)
            want = model.log_words(head)[word] if head is not None else 0
            mask = model.decided_bits(addr, first)
            if err or (value & mask) != (want & mask):
                env.error("%s read 0x%08x (pslverr %d), model 0x%08x under mask 0x%08x" % (
                    names[word], value, err, want, mask))

    async def op_refused(self):
        rng = self.rng
        env = self.env
        case = rng.choice(["tcp_any", "table", "index", "write_only"])
        if case == "tcp_any":
            session = rng.choice(self.sessions)
            fields = dict(session.fields, tcp=True, any_src_port=True)
            await env.table_write(T.SESSION, session.index, T.session_entry(**fields),
                                  expect_err=T.ERR_ENTRY)
        elif case == "table":
            await env.command(rng.randint(9, 15), 0, rng.random() < 0.5,
                              expect_err=T.ERR_TABLE)
        elif case == "index":
            await env.command(T.SESSION, rng.randint(32, 8191), False, expect_err=T.ERR_INDEX)
        else:
            await env.command(rng.choice([T.RELEASE, T.FILL]), 0, False,
                              expect_err=T.ERR_REFUSED)

    # Bursts
    async def compare_exposure(self):
        env = self.env
        for instrument in self.instruments:
            got = await self.read_exposure(instrument.index)
            record = env.model.committed_exposure(instrument.index)
            want = {"open_buy": record.open_buy, "open_sell": record.open_sell,
                    "position": record.position}
            if got != want:
                env.error("instrument %d exposure %s, model %s" % (instrument.index, got, want))

    async def burst(self, count):
        env = self.env
        stop = Event()
        self.burst_frames = []
        # Refill the rate-limited buckets and restart their refill count
        for session in self.sessions:
            if session.rate:
                await env.table_write(T.SESSION, session.index, session.entry())
        host = cocotb.start_soon(self.host(stop))
        await self.traffic(count, stop)
        await host
        clear = cocotb.start_soon(self.clear_in_flight())
        await env.quiet()
        await clear
        await self.compare_exposure()
        await env.check_counters()
        if self.rng.random() < 0.3:
            await env.reg_write(T.REG_DEFAULT_ACTION, self.rng.randint(0, 1))
        if self.rng.random() < 0.2:
            await env.reg_write(T.REG_CTRL, T.CTRL_CNT_CLEAR)

    async def clear_in_flight(self):
        """Clear the counters while the last frames of the burst are still in flight."""
        rng = self.clear_rng
        if rng.random() < 0.5:
            await self.env.cycles(rng.randint(0, 40))
            await self.env.reg_write(T.REG_CTRL, T.CTRL_CNT_CLEAR)
            self.stats["clears_in_flight"] = self.stats.get("clears_in_flight", 0) + 1

    def dump(self, path):
        """Every frame as the model saw it, to chase a failing seed offline."""
        frames = []
        for frame in self.env.model.frames:
            frames.append({
                "number": frame.number, "start": frame.start_cycle, "length": frame.length,
                "verdict": frame.verdict_cycle, "outcome": frame.outcome,
                "reason": frame.reason, "session": frame.session, "mac": frame.mac,
                "messages": [[m.index, m.cls, m.checked, m.cut, m.last_cycle,
                              m.extract_cycle, m.reason()] for m in frame.messages],
                "data": frame.data.hex(),
                "descs": ["%x" % (entry or 0) for entry in getattr(frame, "desc_entries", [])],
                "layout": getattr(frame, "session_entry", None).__dict__
                if getattr(frame, "session_entry", None) else None,
            })
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(json.dumps({"errors": self.env.errors, "frames": frames}, indent=0))

    async def init_frames(self):
        """A few frames while initialization runs, which the receive MAC drops (INIT)."""
        env = self.env
        await env.reset(wait_init=False)
        await env.cycles(self.rng.randint(20, 3000))
        for _ in range(INIT_FRAMES):
            data = F.order_frame(bytes(self.rng.getrandbits(8) for _ in range(30)),
                                 dst=GATEWAY, dport=9000)
            env.send(data, gap_words=1)
        await env.quiet()
        await env.wait_init()


async def run_seed(dut, seed):
    env = await start_env(dut, watchdog_cycles=2000000)
    bench = RandomBench(env, seed)
    await bench.init_frames()
    await bench.setup()
    await env.quiet()
    left = FRAMES
    try:
        while left > 0:
            count = min(BURST_FRAMES, left)
            await bench.burst(count)
            left -= count
        await env.finish(log=False)
        await bench.read_log_head()
        assert not env.errors, "\n".join(env.errors[:30])
    finally:
        bench.dump(RESULTS / ("seed_%d_frames.json" % seed))

    # What the model says happened, for the coverage record
    reasons = {}
    for rec in env.model.records:
        name = T.REASON_NAMES[rec["reason"] - 1]
        reasons[name] = reasons.get(name, 0) + 1
    outcomes = {}
    for frame in env.model.frames:
        outcomes[frame.outcome] = outcomes.get(frame.outcome, 0) + 1
    # From the frames, since a CNT_CLEAR between bursts may have cleared the counter
    retrans = len([frame for frame in env.model.frames
                   if frame.tcp_class == "retrans" and frame.outcome == "pass"])
    summary = dict(bench.stats, seed=seed, reasons=reasons, outcomes=outcomes,
                   cycles=int(cycle_now()), tcp_retrans_passed=retrans)
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / ("seed_%d.json" % seed)).write_text(json.dumps(summary, indent=1, sort_keys=True)
                                                   + "\n")
    dut._log.info("rg random seed %d: %s", seed, json.dumps(summary, sort_keys=True))

    assert bench.stats["frames"] >= FRAMES
    assert bench.stats["min_gap"] > bench.stats["frames"] // 2
    assert retrans > 0, "no TCP retransmission passed"
    if not ONLY_KINDS:
        missing = [name for name in T.REASON_NAMES if name != "LATE" and name not in reasons]
        assert not missing, "no frame rejected with %s" % ", ".join(missing)
    assert outcomes.get("pass", 0) > FRAMES // 5
    assert outcomes.get("inbound", 0) > 0 and outcomes.get("abort", 0) > 0


@cocotb.test()
async def random_line_rate(dut):
    await run_seed(dut, int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
