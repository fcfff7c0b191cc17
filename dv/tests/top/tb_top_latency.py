"""Pin-to-pin latency over the message layout range."""

import hashlib
import itertools
import json
import random
from dataclasses import dataclass
from pathlib import Path

import cocotb

from tb import frames as F
from tb import tables as T
from tb.env import TMPL_BUY, TMPL_SELL, TMPL_SHORT_BUY, TMPL_SHORT_SELL, Feed, start_env

LATENCY_TARGET = 14
GROUPS = 6
RESULTS = Path(__file__).resolve().parents[3] / "build" / "sim" / "latency"

INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1
QTY_MAX = (1 << 32) - 1
MESSAGE_MAX = 512
PAYLOAD_MAX = 1518 - 4 - 14 - 20 - 8
LONG_GAP = 300

# Sweep dimensions
GAPS = (8, 9, 16, 40, 300, 495)
FORMATS = ("1", "2be", "2le")
CLAUSES = ("buy", "sell", "min_qty", "spread", "side")
POSITIONS = ("first", "middle", "last")
PLACEMENTS = ("front", "after", "spread")
HEADERS = ("short", "normal", "long")
FACTORS = (
    ("decide_width", tuple(range(1, 9))),
    ("instr_width", tuple(range(1, 9))),
    ("decide_le", (False, True)),
    ("decide_signed", (False, True)),
    ("instr_le", (False, True)),
    ("instr_signed", (False, True)),
    ("gap", GAPS),
    ("lane", (0, 1, 2, 3)),
    ("type_offset", tuple(range(8))),
    ("type_format", FORMATS),
    ("len_offset", tuple(range(8))),
    ("len_format", FORMATS),
    ("multiplier", (1, 3, 100, 1000)),
    ("clause", CLAUSES),
    ("position", POSITIONS),
    ("placement", PLACEMENTS),
    ("header", HEADERS),
)
NAMES = tuple(name for name, _ in FACTORS)
DESIGN_SEED = 1406
TRIES = 40

# Pairs that no layout can hold, because a 2-byte field must end in the first 8 bytes
# and the length and type fields never share a byte
EXPECTED_IMPOSSIBLE = (
    {("type_offset", 7, "type_format", f) for f in ("2be", "2le")}
    | {("len_offset", 7, "len_format", f) for f in ("2be", "2le")}
    | {("type_offset", o, "len_offset", o) for o in range(8)}
)

PRICE_ROLES = {"bid": T.ROLE_BID_PX, "ask": T.ROLE_ASK_PX}
QTY_ROLES = {"bid": T.ROLE_BID_QTY, "ask": T.ROLE_ASK_QTY}
ROLE_NAMES = {
    T.ROLE_INSTR: "instrument", T.ROLE_BID_PX: "bid price", T.ROLE_BID_QTY: "bid quantity",
    T.ROLE_ASK_PX: "ask price", T.ROLE_ASK_QTY: "ask quantity", T.ROLE_SIDE_PX: "side price",
    T.ROLE_SIDE_QTY: "side quantity", T.ROLE_SIDE: "side",
}


@dataclass
class Field:
    name: str
    role: int
    width: int
    le: bool = False
    signed: bool = False
    offset: int = 0

    @property
    def end(self):
        return self.offset + self.width - 1

    def desc(self):
        return (self.offset, self.width, self.role, self.le, self.signed)

    def put(self, body, value):
        value &= (1 << (8 * self.width)) - 1
        body[self.offset:self.offset + self.width] = value.to_bytes(
            self.width, "little" if self.le else "big")

    def text(self):
        return "%d byte%s %s%s" % (self.width, "" if self.width == 1 else "s",
                                   "LE" if self.le else "BE",
                                   " signed" if self.signed else "")


def value_range(width, signed, multiplier=1):
    """Raw values a field can carry whose scaled price stays clear of saturation."""
    if signed:
        lo, hi = -(1 << (8 * width - 1)), (1 << (8 * width - 1)) - 1
    else:
        lo, hi = 0, (1 << (8 * width)) - 1
    bound = (1 << 62) // multiplier
    return max(lo, -bound), min(hi, bound)


def pick_price(rng, field, multiplier):
    """A raw price with room for one step either way, with its top bit set half the time."""
    lo, hi = value_range(field.width, field.signed, multiplier)
    lo, hi = lo + 1, hi - 1
    top = 1 << (8 * field.width - 1)
    if rng.random() < 0.5:
        if field.signed and lo < 0:
            return rng.randint(lo, -1)
        if not field.signed and hi >= top:
            return rng.randint(top, hi)
    return rng.randint(max(lo, 0), hi)


def pick_any(rng, field):
    lo, hi = value_range(field.width, field.signed)
    return rng.randint(lo, hi)


class LatencyCase:
    """One measured layout: feed, descriptor, rule, state and the packet that fires."""

    def __init__(self, params):
        self.params = dict(params)
        self.rng = random.Random("latency/" + json.dumps(self.params, sort_keys=True))
        self.ok = self._layout()
        if self.ok:
            self._values()
            self.ok = self._packet()

    # Message layout
    def _layout(self):
        p, rng = self.params, self.rng
        self.len_width = 1 if p["len_format"] == "1" else 2
        self.type_width = 1 if p["type_format"] == "1" else 2
        lo, to = p["len_offset"], p["type_offset"]
        if lo + self.len_width > 8 or to + self.type_width > 8:
            return False
        self.used = set(range(lo, lo + self.len_width))
        type_bytes = set(range(to, to + self.type_width))
        if self.used & type_bytes:
            return False
        self.used |= type_bytes
        self.header_bytes = set(self.used)

        iw, dw, gap = p["instr_width"], p["decide_width"], p["gap"]
        first = 8 if p["placement"] == "after" else 0
        limit = MESSAGE_MAX - iw - gap + 1
        if p["placement"] == "spread" and gap < LONG_GAP:
            limit = min(limit, 41)
        starts = []
        for start in range(first, limit):
            if self._free(start, iw) and self._free(start + iw - 1 + gap - dw + 1, dw):
                starts.append(start)
                if p["placement"] != "spread":
                    break
        if not starts:
            return False
        start = starts[0] if p["placement"] != "spread" else rng.choice(starts)
        self.instr = Field("instrument", T.ROLE_INSTR, iw, p["instr_le"], p["instr_signed"],
                           start)
        self._take(self.instr)
        self.decide = Field("decide", 0, dw, p["decide_le"], p["decide_signed"],
                            self.instr.end + gap - dw + 1)
        self._take(self.decide)
        self.fields = [self.instr, self.decide]
        if not self._clause_fields():
            return False

        if gap >= LONG_GAP:
            self.size = MESSAGE_MAX
        else:
            self.size = max(8, self.decide.end + 1 + rng.randint(0, 7))
        if rng.random() < 0.3:
            # A field of role none or a reserved role may end after the deciding field
            decoy = Field("decoy", rng.choice([T.ROLE_NONE, 11, 15]), rng.randint(1, 8))
            spots = [s for s in range(self.size - decoy.width + 1) if self._free(s, decoy.width)]
            if spots:
                decoy.offset = rng.choice(spots)
                self._take(decoy)
                self.fields.append(decoy)
        rng.shuffle(self.fields)
        for field in self.fields:
            if field.role != T.ROLE_NONE and field.role < 11 and field is not self.decide:
                assert field.end < self.decide.end
        assert self.decide.end - self.instr.end == gap

        if self.len_width == 1:
            if self.size > 255:
                self.adjust = self.size - rng.randint(200, 255)
            else:
                self.adjust = rng.choice([0, 0, -rng.randint(1, 255 - self.size)]) \
                    if self.size < 255 else 0
            self.size_range = (max(8, self.adjust), min(MESSAGE_MAX, 255 + self.adjust))
        else:
            self.adjust = rng.choice([0, 0, rng.randint(-8, 8)])
            self.size_range = (max(8, self.adjust), MESSAGE_MAX)
        return True

    def _free(self, start, width):
        return start >= 0 and start + width <= MESSAGE_MAX and self.used.isdisjoint(
            range(start, start + width))

    def _take(self, field):
        self.used |= set(range(field.offset, field.end + 1))

    def _place(self, field, required):
        spots = [s for s in range(self.decide.offset - field.width + 1)
                 if self._free(s, field.width)]
        if not spots:
            return not required
        field.offset = self.rng.choice(spots)
        self._take(field)
        self.fields.append(field)
        return True

    def _clause_fields(self):
        p, rng = self.params, self.rng
        clause = p["clause"]

        def aux(name, role, width):
            return Field(name, role, width, rng.random() < 0.5)

        self.price_field = None
        self.side_field = None
        if clause in ("buy", "sell"):
            self.book = "ask" if clause == "buy" else "bid"
            self.decide.role = PRICE_ROLES[self.book]
            self.price_field = self.decide
            return self._place(aux("quantity", QTY_ROLES[self.book], rng.randint(1, 4)), False)
        if clause == "min_qty":
            self.book = rng.choice(("ask", "bid"))
            self.decide.role = QTY_ROLES[self.book]
            return self._place(aux("price", PRICE_ROLES[self.book], rng.randint(1, 8)), False)
        if clause == "spread":
            # The deciding price is the side that does not trade
            self.book = rng.choice(("ask", "bid"))
            other = "bid" if self.book == "ask" else "ask"
            self.decide.role = PRICE_ROLES[other]
            self.price_field = self.decide
            return self._place(aux("quantity", QTY_ROLES[other], rng.randint(1, 4)), False)
        self.book = rng.choice(("ask", "bid"))
        self.side_last = rng.random() < 0.4
        if self.side_last:
            self.decide.role = T.ROLE_SIDE
            self.side_field = self.decide
            self.price_field = Field("price", T.ROLE_SIDE_PX, rng.randint(1, 8),
                                     rng.random() < 0.5, rng.random() < 0.5)
            if not self._place(self.price_field, True):
                return False
        else:
            self.decide.role = T.ROLE_SIDE_PX
            self.price_field = self.decide
            self.side_field = aux("side", T.ROLE_SIDE, rng.randint(1, 2))
            if not self._place(self.side_field, True):
                return False
        return self._place(aux("quantity", T.ROLE_SIDE_QTY, rng.randint(1, 4)), False)

    # Values, rule and state
    def _values(self):
        p, rng = self.params, self.rng
        m = p["multiplier"]
        clause = p["clause"]
        self.key_raw, self.key = self._key()
        step = 1 if self.book == "ask" else -1
        self.bid_code = self.ask_code = 0
        rule = dict(order_qty=rng.choice([1, 10, 1000, QTY_MAX]))
        short = rng.random() < 0.4
        rule["buy_tmpl"] = TMPL_SHORT_BUY if short else TMPL_BUY
        rule["sell_tmpl"] = TMPL_SHORT_SELL if short else TMPL_SELL
        buy = self.book == "ask"
        state = dict(bid_px=rng.randint(-10**6, 10**6) * m, ask_px=rng.randint(-10**6, 10**6) * m,
                     bid_qty=500, ask_qty=500, bid_valid=True, ask_valid=True)
        decide, before, after = {}, {}, {}

        if clause in ("buy", "sell", "side"):
            raw = pick_price(rng, self.price_field, m)
            price = raw * m
            rule.update(buy_en=buy, sell_en=not buy)
            rule["buy_limit" if buy else "sell_limit"] = price
            state[self.book + "_px"] = price + step * m
            decide[self.price_field.name] = raw
            before[self.price_field.name] = after[self.price_field.name] = raw + step
            self.expect_price = price
            if clause == "side":
                self._side_codes()
                code = self.ask_code if buy else self.bid_code
                decide[self.side_field.name] = after[self.side_field.name] = code
                before[self.side_field.name] = code
                if self.side_last:
                    # The side decides, so the earlier message carries a good price under a
                    # code that means neither side
                    before[self.side_field.name] = self.neither_code
                    before[self.price_field.name] = raw
        elif clause == "min_qty":
            lo, hi = value_range(self.decide.width, self.decide.signed)
            raw = rng.randint(2, max(2, min(hi, rng.choice([255, 1 << 20, 1 << 40]))))
            raw = min(raw, hi)
            quantity = min(raw, QTY_MAX)
            rule.update(buy_en=buy, sell_en=not buy, min_qty=quantity,
                        buy_limit=INT64_MAX, sell_limit=INT64_MIN)
            state[self.book + "_qty"] = quantity - 1
            decide["decide"] = raw
            below = quantity - 1
            if self.decide.signed and rng.random() < 0.5:
                below = rng.randint(lo, -1)
            before["decide"] = after["decide"] = below
        else:
            raw = pick_price(rng, self.decide, m)
            other_price = raw * m
            margin = rng.randint(0, 1000)
            rule.update(buy_en=buy, sell_en=not buy, spread_en=True, max_spread=margin,
                        buy_limit=INT64_MAX, sell_limit=INT64_MIN)
            # A step away from the trading side widens the spread by one multiplier
            if buy:
                state["ask_px"] = other_price + margin
                state["bid_px"] = other_price - m
                before["decide"] = after["decide"] = raw - 1
            else:
                state["bid_px"] = other_price - margin
                state["ask_px"] = other_price + m
                before["decide"] = after["decide"] = raw + 1
            decide["decide"] = raw
            self.expect_price = state["ask_px" if buy else "bid_px"]

        for field in self.fields:
            if field is self.instr:
                continue
            for values in (decide, before, after):
                if field.name not in values:
                    values[field.name] = pick_any(rng, field)
        if clause == "min_qty" and "price" in decide:
            price_field = next(f for f in self.fields if f.name == "price")
            self.expect_price = _scaled(decide["price"], price_field, m)
        elif clause == "min_qty":
            self.expect_price = state[self.book + "_px"]
        self.expect_side = "buy" if buy else "sell"
        self.rule = rule
        self.state = state
        self.message_values = {"decide": decide, "before": before, "after": after}

    def _key(self):
        width, rng = self.instr.width, self.rng
        while True:
            raw = rng.getrandbits(8 * width)
            if self.instr.signed and rng.random() < 0.6:
                raw |= 1 << (8 * width - 1)
            data = raw.to_bytes(width, "big")
            if width == 1 or data[0] != data[-1]:
                break
        return raw, _sext(raw, self.instr) & T.MASK64

    def _side_codes(self):
        field, rng = self.side_field, self.rng
        top = min(0xFFFF, (1 << (8 * field.width - (1 if field.signed else 0))) - 1)
        self.bid_code, self.ask_code = rng.sample(range(top + 1), 2)
        while True:
            neither = pick_any(rng, field)
            if _sext(neither, field) not in (self.bid_code, self.ask_code):
                self.neither_code = neither
                return

    # Packet
    def _packet(self):
        p, rng = self.params, self.rng
        if self.type_width == 1:
            codes = rng.sample(range(1, 256), 3)
        else:
            codes = rng.sample(range(0x100, 0x10000), 3)
        self.codes = codes[:2]
        self.unknown_code = codes[2]
        # The filler type either carries the same key without being evaluated, so that
        # lookups and merges of one instrument run back to back, or carries no key at all
        lo, hi = self.size_range
        self.filler_fields = []
        self.filler_evaluate = rng.random() < 0.5
        width = self.instr.width
        spots = [s for s in range(lo - width + 1)
                 if self.header_bytes.isdisjoint(range(s, s + width))]
        if spots and rng.random() < 0.5:
            self.filler_fields = [Field("instrument", T.ROLE_INSTR, width, self.instr.le,
                                        self.instr.signed, spots[0])]
            self.filler_evaluate = False
        elif rng.random() < 0.3:
            self.filler_fields = [Field("decoy", T.ROLE_NONE, rng.randint(1, 8),
                                        offset=rng.randint(0, 8))]

        base = {"short": 0, "normal": 8, "long": 4 * rng.randint(6, 30)}[p["header"]]
        if p["position"] == "first":
            self.hdr_len = base + (p["lane"] - 2) % 4
            before = [[]]
            after = [[("after", self.size)], [("filler", lo)]]
        elif p["position"] == "middle":
            self.hdr_len = base + rng.randint(0, 3)
            before = [[("before", self.size)], []]
            after = [[("after", self.size)], [("filler", lo)]]
        else:
            self.hdr_len = base + rng.randint(0, 3)
            unknown = ("unknown", rng.randint(lo, min(hi, lo + 12)))
            before = [[unknown, ("before", self.size)], [("before", self.size)], []]
            after = [[]]
        spare = 4 * rng.choice([0, 0, 0, 1, 5]) if p["position"] != "first" else 0
        keyed_last = rng.random() < 0.5

        # Drop optional messages until the packet fits in one frame
        for lead, tail in itertools.product(before, after):
            kinds = list(lead)
            if p["position"] != "first":
                so_far = self.hdr_len + sum(size for _, size in kinds)
                filler = lo + (p["lane"] - 2 - so_far - lo) % 4
                if filler + spare <= hi:
                    filler += spare
                if filler > hi:
                    continue
                # Half the time the same-type message goes right before the deciding one
                kinds.insert(len(kinds) - 1 if keyed_last and kinds else len(kinds),
                             ("filler", filler))
            kinds.append(("decide", self.size))
            kinds += tail
            if self.hdr_len + sum(size for _, size in kinds) <= PAYLOAD_MAX:
                break
        else:
            return False

        self.kinds = [kind for kind, _ in kinds]
        filler = "hit" if self.filler_fields and self.filler_fields[0].role == T.ROLE_INSTR \
            else "no_key"
        self.expect_outcomes = [{"filler": filler, "unknown": "unknown_type"}.get(kind, "hit")
                                for kind in self.kinds]
        self.decide_index = self.kinds.index("decide")
        start = self.hdr_len + sum(size for _, size in kinds[:self.decide_index])
        assert (2 + start) % 4 == p["lane"]
        self.deciding_offset = F.payload_offset() + start + self.decide.end
        self.instr_offset = F.payload_offset() + start + self.instr.end
        self.payload = rng.randbytes(self.hdr_len)
        self.payload += b"".join(self._message(kind, size) for kind, size in kinds)
        return True

    def _message(self, kind, size):
        p = self.params
        body = bytearray(self.rng.randbytes(size))
        length = Field("length", 0, self.len_width, p["len_format"] == "2le",
                       offset=p["len_offset"])
        kind_field = Field("type", 0, self.type_width, p["type_format"] == "2le",
                           offset=p["type_offset"])
        length.put(body, size - self.adjust)
        code = {"filler": self.codes[1], "unknown": self.unknown_code}.get(kind, self.codes[0])
        kind_field.put(body, code)
        if kind in ("decide", "before", "after"):
            values = self.message_values[kind]
            for field in self.fields:
                if field is self.instr:
                    field.put(body, self.key_raw)
                elif field.name in values:
                    field.put(body, values[field.name])
        if kind == "filler":
            for field in self.filler_fields:
                if field.role == T.ROLE_INSTR:
                    field.put(body, self.key_raw)
        return bytes(body)

    # Tables
    def feed_layout(self):
        p = self.params
        return dict(hdr_len=self.hdr_len, seq_en=False, len_offset=p["len_offset"],
                    len_w2=self.len_width == 2, len_le=p["len_format"] == "2le",
                    type_offset=p["type_offset"], type_w2=self.type_width == 2,
                    type_le=p["type_format"] == "2le", len_adjust=self.adjust)

    def descriptors(self):
        decide = T.desc_entry([f.desc() for f in self.fields], bid_code=self.bid_code,
                              ask_code=self.ask_code)
        filler = T.desc_entry([f.desc() for f in self.filler_fields],
                              evaluate=self.filler_evaluate)
        return [decide, filler]

    def text(self):
        p = self.params
        fmt = {"1": "1 byte", "2be": "2 bytes BE", "2le": "2 bytes LE"}
        clause = p["clause"].replace("_", " ")
        return ("%s clause, deciding %s %s ending at message byte %d, instrument %s ending "
                "at byte %d (%d bytes earlier), %d-byte message %s in a packet of %d, start "
                "lane %d, type %s at offset %d, length %s at offset %d, %d-byte header, "
                "multiplier %d" % (
                    clause, ROLE_NAMES[self.decide.role], self.decide.text(), self.decide.end,
                    self.instr.text(), self.instr.end, p["gap"], self.size, p["position"],
                    len(self.kinds), p["lane"], fmt[p["type_format"]], p["type_offset"],
                    fmt[p["len_format"]], p["len_offset"], self.hdr_len, p["multiplier"]))


def _sext(raw, field):
    raw &= (1 << (8 * field.width)) - 1
    if field.signed and raw >> (8 * field.width - 1):
        raw -= 1 << (8 * field.width)
    return raw


def _scaled(raw, field, multiplier):
    """Price in the common scale: the raw value read as signed 64 bits, saturated."""
    price = T.to_signed64(_sext(raw, field)) * multiplier
    return max(INT64_MIN, min(INT64_MAX, price))


# Covering design
def _pairs(row):
    keys = [k for k in range(len(NAMES)) if NAMES[k] in row]
    return {(a, row[NAMES[a]], b, row[NAMES[b]]) for a, b in itertools.combinations(keys, 2)}


def _header_ok(row):
    width = {"1": 1, "2be": 2, "2le": 2}
    spans = []
    for offset, fmt in (("len_offset", "len_format"), ("type_offset", "type_format")):
        if offset in row and fmt in row:
            if row[offset] + width[row[fmt]] > 8:
                return False
            spans.append(set(range(row[offset], row[offset] + width[row[fmt]])))
        elif offset in row:
            spans.append({row[offset]})
    return len(spans) < 2 or not spans[0] & spans[1]


def _fill(rng, row, uncovered):
    order = [k for k in range(len(NAMES)) if NAMES[k] not in row]
    rng.shuffle(order)
    for k in order:
        levels = list(FACTORS[k][1])
        rng.shuffle(levels)
        fixed = [(j, row[NAMES[j]]) for j in range(len(NAMES)) if NAMES[j] in row]
        best, best_gain = None, -1
        for level in levels:
            row[NAMES[k]] = level
            if not _header_ok(row):
                continue
            gain = 0
            if uncovered:
                gain = sum(((j, v, k, level) if j < k else (k, level, j, v)) in uncovered
                           for j, v in fixed)
            if gain > best_gain:
                best, best_gain = level, gain
        if best is None:
            return None
        row[NAMES[k]] = best
    return row


def _complete(rng, partial):
    for _ in range(200):
        row = _fill(rng, dict(partial), set())
        if row is not None and LatencyCase(row).ok:
            return row
    raise AssertionError("no layout completes %s" % partial)


def pairwise(rng):
    uncovered = set()
    for a, b in itertools.combinations(range(len(NAMES)), 2):
        for x, y in itertools.product(FACTORS[a][1], FACTORS[b][1]):
            uncovered.add((a, x, b, y))
    rows, impossible = [], set()
    while uncovered:
        a, x, b, y = min(uncovered)
        candidates = []
        for _ in range(TRIES):
            row = _fill(rng, {NAMES[a]: x, NAMES[b]: y}, uncovered)
            if row is not None:
                candidates.append((len(_pairs(row) & uncovered), len(candidates), row))
        best = next((row for _, _, row in sorted(candidates, key=lambda c: (-c[0], c[1]))
                     if LatencyCase(row).ok), None)
        if best is None:
            impossible.add((NAMES[a], x, NAMES[b], y))
            uncovered.discard((a, x, b, y))
            continue
        rows.append(best)
        uncovered -= _pairs(best)
    return rows, impossible


def sweep_rows():
    """Pairwise rows, the width and distance corners, the first payload word, the type field
    in the deciding word, then every start lane and type offset with the tightest layout."""
    rng = random.Random(DESIGN_SEED)
    rows, impossible = pairwise(rng)
    assert impossible <= EXPECTED_IMPOSSIBLE, "uncoverable pairs: %s" % sorted(
        impossible - EXPECTED_IMPOSSIBLE, key=str)
    for dw, iw, gap, position in itertools.product((1, 8), (1, 8), (8, GAPS[-1]),
                                                   ("first", "last")):
        rows.append(_complete(rng, dict(decide_width=dw, instr_width=iw, gap=gap,
                                        position=position)))
    # The first message's type match is a cycle late when its length and type fields both
    # arrive in the first payload word, which needs a header of 0 bytes
    sizes = sorted({(i, d) for i in range(1, 9) for d in (1, 8)}
                   | {(i, d) for i in (1, 8) for d in range(1, 9)})
    for (len_offset, type_offset), (iw, dw) in itertools.product(((0, 1), (1, 0)), sizes):
        rows.append(_complete(rng, dict(
            decide_width=dw, instr_width=iw, gap=8, placement="front", lane=2, header="short",
            position="first", len_offset=len_offset, len_format="1", type_offset=type_offset,
            type_format="1")))
    # The later of the length and type fields ends in the deciding field's last word
    for lane, (type_offset, type_format), dw in itertools.product(
            range(4), ((7, "1"), (6, "2be"), (6, "2le")), (1, 2, 3)):
        rows.append(_complete(rng, dict(
            decide_width=dw, instr_width=1, gap=8, placement="front", lane=lane,
            type_offset=type_offset, type_format=type_format, position="first",
            header="normal")))
    for position, header in (("first", "normal"), ("first", "short"), ("middle", "normal")):
        for lane, type_offset in itertools.product(range(4), range(8)):
            rows.append(_complete(rng, dict(
                decide_width=1, instr_width=1, gap=8, placement="front", lane=lane,
                type_offset=type_offset, type_format="1", position=position, header=header)))

    # Recount the pairs over the finished design
    covered = set().union(*(_pairs(row) for row in rows))
    missing = []
    for a, b in itertools.combinations(range(len(NAMES)), 2):
        for x, y in itertools.product(FACTORS[a][1], FACTORS[b][1]):
            if (a, x, b, y) not in covered and (NAMES[a], x, NAMES[b], y) not in \
                    EXPECTED_IMPOSSIBLE:
                missing.append((NAMES[a], x, NAMES[b], y))
    assert not missing, "pairs left out: %s" % missing[:10]
    return rows, impossible


def design_digest(rows):
    return hashlib.sha256(json.dumps(rows, sort_keys=True).encode()).hexdigest()[:16]


# Measurement
async def run_group(dut, group):
    rows, impossible = sweep_rows()
    digest = design_digest(rows)
    mine = [(number, LatencyCase(row)) for number, row in enumerate(rows)
            if number % GROUPS == group]
    assert all(case.ok for _, case in mine)
    assert len(mine) < 64
    dut._log.info("latency sweep design %s: %d cases, group %d runs %d", digest, len(rows),
                  group, len(mine))
    for pair in sorted(impossible, key=str):
        dut._log.info("  no layout holds %s %s with %s %s", *pair)

    stale = RESULTS / ("group_%d.json" % group)
    if stale.exists():
        stale.unlink()

    env = await start_env(dut, seed=140 + group, watchdog_cycles=600000)
    await env.set_seeds(0x2468ACE1 + group, 0x13579BDF ^ group)
    banked = env.main_templates()
    feeds = []
    for slot, (number, case) in enumerate(mine):
        index = slot + 1
        feed = Feed(index, 0xE0002000 + index, 32000 + index, policy=0, key_space=0x40 + index,
                    multiplier=case.params["multiplier"], **case.feed_layout())
        instrument = 200 + 11 * slot
        await env.add_feed(feed, case.codes, case.descriptors())
        await env.add_key(case.key, feed.key_space, instrument)
        await env.table_write(T.STATE, instrument, T.state_entry(**case.state))
        banked.append((T.RULE, instrument, T.rule_entry(**case.rule)))
        feeds.append((feed, instrument))
    await env.write_banked(banked)

    results = []
    for (number, case), (feed, instrument) in zip(mine, feeds):
        label = "case %d (%s)" % (number, case.text())
        frames = len(env.monitor.frames)
        matched = len(env.scoreboard.sent)
        errors = len(env.scoreboard.errors)
        packet = F.packet(feed.group, feed.port, 0, [case.payload[case.hdr_len:]],
                          hdr=case.payload[:case.hdr_len])
        rx = env.send(F.with_fcs(packet))

        # The model must fire on the deciding message only, at the planned side and price
        outcome = rx.outcome
        assert outcome.verdict_pass and outcome.feed == feed.index, label + ": frame not taken"
        kinds = [m.outcome for m in outcome.messages]
        assert kinds == case.expect_outcomes, "%s: model gives %s" % (label, kinds)
        fired = [n for n, m in enumerate(outcome.messages) if m.fired]
        assert fired == [case.decide_index], "%s: model fired on messages %s" % (label, fired)
        assert outcome.messages[case.decide_index].instr == instrument
        fire = outcome.fires[0]
        assert fire.side == case.expect_side and fire.price == case.expect_price, (
            "%s: model fires %s at %d, planned %s at %d" % (
                label, fire.side, fire.price, case.expect_side, case.expect_price))
        assert [(o.outcome, o.fate) for o in outcome.orders] == [("queued", "sent")]

        await env.wait_tx_idle(quiet=12)
        assert len(env.monitor.frames) == frames + 1, "%s: %d orders sent" % (
            label, len(env.monitor.frames) - frames)
        assert len(env.scoreboard.errors) == errors, "%s: %s" % (
            label, "; ".join(env.scoreboard.errors[errors:]))
        assert len(env.scoreboard.sent) == matched + 1, label + ": order does not match model"
        order = env.monitor.frames[-1]
        cycles = order.start_cycle - rx.byte_cycle(case.deciding_offset)
        lead = rx.byte_cycle(case.deciding_offset) - rx.byte_cycle(case.instr_offset)
        results.append(dict(case=number, cycles=cycles, text=case.text(),
                            params=case.params, instrument_lead_cycles=lead))
        if cycles > LATENCY_TARGET:
            dut._log.error("%d cycles: %s", cycles, label)

    await env.check_state([instrument for _, instrument in feeds])
    await env.finish()

    worst = max(results, key=lambda r: (r["cycles"], -r["case"]))
    best = min(r["cycles"] for r in results)
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / ("group_%d.json" % group)).write_text(json.dumps(dict(
        design=digest, cases=len(rows), group=group, results=results), indent=1))
    dut._log.info("latency group %d over %d cases: best %d, worst %d", group, len(results),
                  best, worst["cycles"])
    for r in sorted(results, key=lambda r: -r["cycles"])[:5]:
        dut._log.info("  %d cycles: case %d, %s", r["cycles"], r["case"], r["text"])
    over = [r for r in results if r["cycles"] > LATENCY_TARGET]
    assert not over, "%d cases over %d cycles, worst %d: %s" % (
        len(over), LATENCY_TARGET, worst["cycles"], worst["text"])


def summary():
    """The whole sweep from the group results, or an error when a group is missing."""
    rows, _ = sweep_rows()
    digest = design_digest(rows)
    results = []
    for group in range(GROUPS):
        path = RESULTS / ("group_%d.json" % group)
        if not path.exists():
            raise SystemExit("no results for group %d (%s)" % (group, path))
        data = json.loads(path.read_text())
        if data["design"] != digest:
            raise SystemExit("group %d results are from another design" % group)
        results += data["results"]
    if sorted(r["case"] for r in results) != list(range(len(rows))):
        raise SystemExit("results do not cover every case")
    worst = max(results, key=lambda r: (r["cycles"], -r["case"]))
    best = min(results, key=lambda r: (r["cycles"], r["case"]))
    ties = sum(1 for r in results if r["cycles"] == worst["cycles"])
    return dict(cases=len(results), worst=worst, best=best, worst_ties=ties)


def _group_test(group):
    async def test(dut):
        await run_group(dut, group)

    test.__name__ = test.__qualname__ = "latency_sweep_%d" % group
    return cocotb.test()(test)


for _group in range(GROUPS):
    globals()["latency_sweep_%d" % _group] = _group_test(_group)
