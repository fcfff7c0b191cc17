"""Unit tests of amb_rg_extract, driven on the parser side and checked against a Python
model of message extraction written from the interface specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

MASK64 = (1 << 64) - 1
PL_PHASE = 2

INSTR, SIDE, PRICE, QTY = range(4)
NEW, REPLACE, CANCEL, PASS, BLOCK = range(5)
SIDE_FIELD, SIDE_BUY, SIDE_SELL, SIDE_NONE = range(4)
RSN_FRAMING, RSN_CAP, RSN_BLOCK, RSN_UNKNOWN = 11, 12, 13, 14
TBL_DESC = 1
EVENTS = ("new", "replace", "cancel", "pass", "block", "unknown")


# Layouts
class Field:
    def __init__(self, off=0, width=1, le=0, signed=0, en=1):
        self.off, self.width, self.le, self.signed, self.en = off, width, le, signed, en

    def last(self):
        return self.off + self.width - 1

    def pack(self):
        return ((self.off & 0x1FF) | ((self.width - 1) << 9) | (self.le << 12)
                | (self.signed << 13) | (self.en << 14))


class Desc:
    def __init__(self, code, cls=NEW, side_mode=SIDE_FIELD, fields=None, valid=1):
        self.code, self.cls, self.side_mode, self.valid = code, cls, side_mode, valid
        self.fields = fields or [Field(en=0) for _ in range(4)]

    def pack(self):
        entry = self.code | (self.valid << 16) | (self.cls << 17) | (self.side_mode << 20)
        for f, field in enumerate(self.fields):
            entry |= field.pack() << (32 + 16 * f)
        return entry


class Session:
    def __init__(self, index=0, first_offset=0, len_off=0, len_w2=1, len_le=0, type_off=2,
                 type_w2=1, type_le=0, len_adjust=0, unknown_pass=0, tcp=0, key_space=0x5A,
                 mult=100, buy=1, sell=2, descs=None):
        self.index = index
        self.first_offset = first_offset
        self.len_off, self.len_w2, self.len_le = len_off, len_w2, len_le
        self.type_off, self.type_w2, self.type_le = type_off, type_w2, type_le
        self.len_adjust = len_adjust
        self.unknown_pass, self.tcp = unknown_pass, tcp
        self.key_space, self.mult, self.buy, self.sell = key_space, mult, buy, sell
        self.descs = descs or []

    def head_last(self):
        return max(self.len_off + self.len_w2, self.type_off + self.type_w2)

    def entry(self):
        e = 1 << 64
        e |= self.tcp << 65
        e |= self.unknown_pass << 67
        e |= self.key_space << 72
        e |= self.mult << 80
        e |= self.first_offset << 96
        e |= (self.len_off | (self.len_w2 << 3) | (self.len_le << 4)) << 112
        e |= (self.type_off | (self.type_w2 << 3) | (self.type_le << 4)) << 120
        e |= (self.len_adjust & 0x3FF) << 128
        e |= self.buy << 144
        e |= self.sell << 160
        return e

    def desc_slots(self):
        """The 16 descriptor entries as written, unused slots invalid."""
        slots = list(self.descs) + [Desc(0, valid=0)] * (16 - len(self.descs))
        return slots[:16]


def put(buf, start, width, value, le):
    data = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "little" if le else "big")
    buf[start:start + width] = data


def get(buf, start, width, le):
    return int.from_bytes(bytes(buf[start:start + width]), "little" if le else "big")


def message(sess, desc, size, values=None, code=None, length=None, rng=None):
    """Bytes of one message: role field values first, then the length and type fields."""
    rng = rng or random.Random(0)
    buf = bytearray(rng.getrandbits(8) for _ in range(size))
    values = values or {}
    if desc is not None:
        for f, field in enumerate(desc.fields):
            if field.en and f in values and field.off + field.width <= size:
                put(buf, field.off, field.width, values[f], field.le)
    length = size - sess.len_adjust if length is None else length
    put(buf, sess.len_off, 1 + sess.len_w2, length, sess.len_le)
    code = desc.code if code is None else code
    put(buf, sess.type_off, 1 + sess.type_w2, code, sess.type_le)
    return bytes(buf)


# Reference model
def extend(raw, width, signed):
    if signed and raw >> (8 * width - 1):
        raw -= 1 << (8 * width)
    return raw & MASK64


def model_frame(sess, payload, l4_len):
    """What extraction finds in one payload: messages, keys, records and reasons.

    The payload holds the bytes delivered, l4_len is the L4 payload length, larger when
    the frame ended early. Positions are stream bytes (payload offset + PL_PHASE). A key or
    record carries the position of the byte that releases it, or None when it leaves at
    the end of the delivered bytes. Reasons carry the descriptor's own class code.
    """
    out = {"keys": [], "recs": [], "reasons": [], "events": []}
    got = len(payload)
    pos = sess.first_offset
    index = 0
    checked = 0
    head = sess.head_last()
    descs = sess.desc_slots()
    if l4_len < pos:
        if not (sess.tcp and l4_len == 0):
            out["reasons"].append((0, RSN_FRAMING, PASS))
        return out
    while pos < l4_len:
        if pos + head >= min(l4_len, got):
            out["reasons"].append((index, RSN_FRAMING, PASS))
            break
        length = get(payload, pos + sess.len_off, 1 + sess.len_w2, sess.len_le)
        code = get(payload, pos + sess.type_off, 1 + sess.type_w2, sess.type_le)
        size = length + sess.len_adjust
        desc = next((d for d in descs if d.valid and d.code == code), None)
        cls = PASS if desc is None else desc.cls
        if size < 8 or size > 512 or pos + size > l4_len:
            out["reasons"].append((index, RSN_FRAMING, cls))
            break
        head_q = pos + head + PL_PHASE
        out["events"].append((head_q, "unknown" if desc is None else EVENTS[min(cls, BLOCK)]))
        if desc is None and not sess.unknown_pass:
            out["reasons"].append((index, RSN_UNKNOWN, PASS))
        if desc is not None and cls >= BLOCK:
            out["reasons"].append((index, RSN_BLOCK, cls))
        if desc is not None and cls in (NEW, REPLACE):
            if checked == 8:
                out["reasons"].append((index, RSN_CAP, cls))
            else:
                checked += 1
                model_message(sess, desc, payload, pos, size, index, head_q, out)
        if pos + size > got:
            out["reasons"].append((index, RSN_FRAMING, cls))
            break
        pos += size
        index += 1
    return out


def model_message(sess, desc, payload, pos, size, index, head_q, out):
    fields = desc.fields
    inside = [f.en and f.last() < size for f in fields]
    used = [f != SIDE or desc.side_mode == SIDE_FIELD for f in range(4)]
    need = [inside[f] and used[f] for f in range(4)]
    desc_ok = (fields[INSTR].en and fields[PRICE].en and fields[QTY].en
               and (not used[SIDE] or fields[SIDE].en)
               and all(inside[f] or not fields[f].en or not used[f] for f in range(4)))
    ends = [pos + fields[f].last() + PL_PHASE for f in range(4)]
    arrived = [need[f] and pos + fields[f].last() < len(payload) for f in range(4)]
    raw = [0] * 4
    for f in range(4):
        if arrived[f]:
            raw[f] = extend(get(payload, pos + fields[f].off, fields[f].width, fields[f].le),
                            fields[f].width, fields[f].signed)
    all_in = all(arrived[f] or not need[f] for f in range(4))
    release = max([head_q] + [ends[f] for f in range(4) if need[f]])
    if need[INSTR]:
        if not arrived[INSTR]:
            return
        key_q = max(head_q, ends[INSTR])
        out["keys"].append((raw[INSTR], sess.key_space, key_q))
    elif all_in:
        out["keys"].append((0, sess.key_space, release))
    else:
        return
    rec = {"abandon": 0, "msg_index": index, "class": desc.cls, "session": sess.index,
           "mult": sess.mult}
    if not all_in:
        rec.update(abandon=1, desc_ok=0, side_ok=0, buy=0, qty=0, qty_ok=0, price=0)
        out["recs"].append((rec, None))
        return
    if desc.side_mode == SIDE_FIELD:
        buy = need[SIDE] and raw[SIDE] == sess.buy
        sell = need[SIDE] and raw[SIDE] == sess.sell
        side_ok, is_buy = buy or sell, buy
    else:
        side_ok = desc.side_mode in (SIDE_BUY, SIDE_SELL)
        is_buy = desc.side_mode == SIDE_BUY
    qty_ok = need[QTY] and 1 <= raw[QTY] <= 0xFFFFFFFF
    rec.update(desc_ok=int(desc_ok), side_ok=int(side_ok), buy=int(is_buy),
               qty=raw[QTY] if qty_ok else 0, qty_ok=int(qty_ok),
               price=raw[PRICE] if need[PRICE] else 0)
    out["recs"].append((rec, release))


# Stimulus
class Frame:
    """One frame as the parser presents it: session match, payload words and fact."""

    def __init__(self, sess=None, payload=b"", trunc=0, last="data", lead=1, gap=2,
                 word_gaps=None, fact=None, l4_len=None):
        self.sess, self.payload, self.trunc, self.last = sess, payload, trunc, last
        self.l4_len = len(payload) if l4_len is None else l4_len
        self.lead, self.gap, self.word_gaps = lead, gap, word_gaps or {}
        self.fact = fact or {}


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.seen = {"key": [], "rec": [], "fr": [], "ev": []}
        self.drive = {}
        self.expect = {"key": [], "rec": [], "fr": [], "ev": []}
        self.frames_sent = 0
        self.keys_sent = 0
        self.recs_sent = 0
        self.last_key = -1
        self.last_rec = -1
        self.ends = []
        self.acks = []
        self.matches = []
        self.aborts = 0
        self.merging = 0
        self.slips = 0
        self.sched = {}

    async def start(self):
        dut = self.dut
        self.idle_inputs(everything=True)
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        for _ in range(80):
            await FallingEdge(dut.clk)
            if int(dut.rx_init_done.value):
                break
        assert int(dut.rx_init_done.value), "descriptor sweep never finished"

    def idle_inputs(self, everything=False):
        """Pulses and payload drop to zero. The session index and entry hold, as the parser
        holds them until the next match, and the host port belongs to host()."""
        dut = self.dut
        names = ["rp_pl_valid", "rp_pl_data", "rp_pl_be", "rp_pl_offset", "rp_pl_last",
                 "rp_pl_trunc", "rp_sess_valid", "rp_fact_valid", "rp_fact_inbound",
                 "rp_fact_reason", "rp_fact_checked", "rp_fact_arp", "rp_fact_session",
                 "rp_fact_tcp", "rp_fact_syn", "rp_fact_rst", "rp_fact_fin", "rp_fact_seq",
                 "rp_fact_pl_len"]
        if everything:
            names += ["rp_sess_index", "rp_sess_entry", "rp_sess_pl_len", "rr_rx_req", "rr_tbl_we",
                      "rr_tbl_table", "rr_tbl_index", "rr_tbl_wdata"]
        for name in names:
            getattr(dut, name).value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            c = self.cycle
            if int(dut.rx_key_valid.value):
                self.seen["key"].append((c, int(dut.rx_key_msg.value), int(dut.rx_key_value.value),
                                         int(dut.rx_key_space.value)))
            if int(dut.rx_rec_valid.value):
                rec = {name: int(getattr(dut, "rx_rec_" + name).value)
                       for name in ("msg", "frame", "abandon", "msg_index", "class", "session",
                                    "desc_ok", "side_ok", "buy", "qty", "qty_ok", "price",
                                    "mult")}
                self.seen["rec"].append((c, rec))
            if int(dut.rx_tbl_ack.value):
                self.acks.append(c)
            if int(dut.rx_fr_valid.value):
                fr = {name: int(getattr(dut, "rx_fr_" + name).value)
                      for name in ("frame", "inbound", "reason", "msg_index", "msg_valid", "class",
                                   "checked", "checked_frame", "arp", "session", "tcp", "syn",
                                   "rst", "fin", "seq", "pl_len")}
                self.seen["fr"].append((c, fr))
            for name in EVENTS:
                inc = int(getattr(dut, "rx_ev_msg_" + name).value)
                for _ in range(inc):
                    self.seen["ev"].append((c, name))
            # A merge cycle that met a match, from the merge flag of the cycle before and
            # the match input still on the port
            if self.merging and int(dut.rp_sess_valid.value):
                self.aborts += 1
            self.merging = int(dut.rx_merge.value)
            self.idle_inputs()
            for name, value in self.sched.pop(c, {}).items():
                getattr(dut, name).value = value

    # Host table port
    async def host(self, index, we, entry=0, limit=600):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rr_rx_req.value = 1
        dut.rr_tbl_we.value = we
        dut.rr_tbl_table.value = TBL_DESC
        dut.rr_tbl_index.value = index
        dut.rr_tbl_wdata.value = entry
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if int(dut.rx_tbl_ack.value):
                data = int(dut.rx_tbl_rdata.value)
                dut.rr_rx_req.value = 0
                return data
        raise AssertionError(f"no DESC ack for index {index}")

    async def program(self, sess):
        for d, desc in enumerate(sess.desc_slots()):
            await self.host(sess.index * 16 + d, 1, desc.pack())

    # Traffic
    async def run(self, frames, tail=30):
        """Drive the frames cycle by cycle and work out every expected output."""
        dut = self.dut
        t = self.cycle + 2
        for fr in frames:
            t += fr.gap
            t = self.plan(fr, t, self.sched)
        end = t + tail
        while self.cycle < end:
            await FallingEdge(dut.clk)

    def plan(self, fr, t, sched):
        sess = fr.sess
        fact_cycle = None
        word_cycle = {}
        if sess is not None:
            self.matches.append(t)
            sched.setdefault(t, {}).update(rp_sess_valid=1, rp_sess_index=sess.index,
                                           rp_sess_entry=sess.entry(),
                                           rp_sess_pl_len=fr.l4_len)
            t += fr.lead
            stream = bytes(PL_PHASE) + fr.payload
            words = (len(stream) + 3) // 4 if fr.payload else 0
            last_cycle = None
            for w in range(words):
                t += fr.word_gaps.get(w, 0)
                lanes = [q for q in range(4 * w, 4 * w + 4) if PL_PHASE <= q < len(stream)]
                data = 0
                for q in lanes:
                    data |= stream[q] << (8 * (q % 4))
                be = sum(1 << (q % 4) for q in lanes)
                word = dict(rp_pl_valid=1, rp_pl_data=data, rp_pl_be=be,
                            rp_pl_offset=lanes[0] - PL_PHASE)
                if w == words - 1 and fr.last == "data":
                    word.update(rp_pl_last=1, rp_pl_trunc=fr.trunc)
                    last_cycle = t
                sched.setdefault(t, {}).update(word)
                word_cycle[w] = t
                t += 1
            if fr.last == "empty" or (fr.last == "data" and words == 0):
                sched.setdefault(t, {}).update(rp_pl_valid=1, rp_pl_be=0, rp_pl_last=1,
                                               rp_pl_trunc=fr.trunc)
                last_cycle = t
                t += 1
            fact_cycle = t
            end_cycle = last_cycle if last_cycle is not None else fact_cycle
            self.ends.append(end_cycle)
        else:
            fact_cycle = t
        fact = dict(inbound=0, reason=0, checked=int(sess is not None), arp=0,
                    session=sess.index if sess else 0, tcp=sess.tcp if sess else 0, syn=0,
                    rst=0, fin=0, seq=self.rng.getrandbits(32), pl_len=fr.l4_len)
        fact.update(fr.fact)
        inputs = {"rp_fact_valid": 1}
        inputs.update({"rp_fact_" + k: v for k, v in fact.items()})
        sched.setdefault(fact_cycle, {}).update(inputs)

        # Expected outputs
        tag = self.frames_sent % 4
        self.frames_sent += 1
        model = model_frame(sess, fr.payload, fr.l4_len) if sess is not None else {
            "keys": [], "recs": [], "reasons": [], "events": []}

        def at(q):
            return word_cycle[q // 4] + 1

        for value, space, q in model["keys"]:
            c = max(at(q), self.last_key + 1)
            self.last_key = c
            self.expect["key"].append((c, self.keys_sent % 16, value, space))
            self.keys_sent += 1
        for rec, q in model["recs"]:
            c = end_cycle + 1 if q is None else at(q)
            self.slips += c <= self.last_rec
            c = max(c, self.last_rec + 1)
            self.last_rec = c
            full = dict(rec, msg=self.recs_sent % 16, frame=tag)
            self.expect["rec"].append((c, full))
            self.recs_sent += 1
        for q, name in model["events"]:
            self.expect["ev"].append((at(q), name))
        reason, index, cls, valid = 0, 0, 0, 0
        if fact["reason"]:
            reason = fact["reason"]
        elif model["reasons"]:
            index, reason, cls = min(model["reasons"], key=lambda r: (r[0], r[1]))
            valid = 1
        frec = dict(frame=tag, inbound=fact["inbound"], reason=reason, msg_index=index,
                    msg_valid=valid, **{"class": cls}, checked=len(model["recs"]),
                    checked_frame=fact["checked"], arp=fact["arp"], session=fact["session"],
                    tcp=fact["tcp"], syn=fact["syn"], rst=fact["rst"], fin=fact["fin"],
                    seq=fact["seq"], pl_len=fact["pl_len"] & 0x7FF)
        self.expect["fr"].append((fact_cycle + 1, frec))
        return t + 1

    def check(self, keys=True):
        """Every stream must match the model, value for value and cycle for cycle."""
        assert self.expect["fr"], "no frame records expected"
        reasons = {}
        for _, fr in self.expect["fr"]:
            reasons[fr["reason"]] = reasons.get(fr["reason"], 0) + 1
        abandoned = sum(rec["abandon"] for _, rec in self.expect["rec"])
        self.dut._log.info(f"{len(self.expect['key'])} keys, {len(self.expect['rec'])} records "
                           f"({abandoned} abandoned, {self.slips} slipped), "
                           f"{len(self.expect['fr'])} frames, reasons {sorted(reasons.items())}")
        if keys:
            assert self.expect["key"] and self.expect["rec"], "no keys or records expected"
        for kind in ("key", "rec", "fr", "ev"):
            seen, want = self.seen[kind], self.expect[kind]
            if kind == "ev":
                seen, want = sorted(seen), sorted(want)
            for i, (s, w) in enumerate(zip(seen, want)):
                assert s == w, f"{kind} {i}: got {s}, expected {w}"
            assert len(seen) == len(want), (
                f"{kind}: got {len(seen)}, expected {len(want)}; "
                f"extra {seen[len(want):][:3]} missing {want[len(seen):][:3]}")


# Layout helpers
def order_desc(code, cls=NEW, side_mode=SIDE_FIELD, instr=(4, 4), side=(8, 1), price=(9, 4),
               qty=(13, 3), le=0, signed_price=1):
    fields = [Field(instr[0], instr[1], le=le), Field(side[0], side[1], le=le),
              Field(price[0], price[1], le=le, signed=signed_price), Field(qty[0], qty[1], le=le)]
    return Desc(code, cls, side_mode, fields)


def basic_session(index=0, **kw):
    sess = Session(index=index, **kw)
    sess.descs = [order_desc(0x100, NEW), order_desc(0x101, REPLACE),
                  Desc(0x102, CANCEL), Desc(0x103, PASS), Desc(0x104, BLOCK)]
    return sess


def order(sess, desc, size=16, instr=0x1234, side=None, price=1000, qty=5, rng=None):
    side = sess.buy if side is None else side
    return message(sess, desc, size, {INSTR: instr, SIDE: side, PRICE: price, QTY: qty},
                   rng=rng)


async def setup(dut, sessions, seed=1):
    env = Env(dut, seed)
    await env.start()
    for sess in sessions:
        await env.program(sess)
    return env


# Tests
@cocotb.test()
async def table_access(dut):
    """Sweep, DESC write and read back, and host access held off while a frame is open."""
    env = Env(dut, 3)
    await env.start()
    rng = random.Random(3)
    blank = await env.host(37, 0)
    assert blank == 0, f"swept descriptor reads {blank:#x}"
    written = {}
    for index in rng.sample(range(512), 24):
        desc = Desc(rng.getrandbits(16), rng.randrange(8), rng.randrange(4),
                    [Field(rng.randrange(512), rng.randrange(1, 9), rng.randrange(2),
                           rng.randrange(2), rng.randrange(2)) for _ in range(4)],
                    valid=rng.randrange(2))
        junk = rng.getrandbits(512)
        mask = (1 << 22) - 1
        for f in range(4):
            mask |= 0x7FFF << (32 + 16 * f)
        await env.host(index, 1, desc.pack() | (junk & ~mask & ((1 << 512) - 1)))
        written[index] = desc.pack()
    for index, entry in written.items():
        got = await env.host(index, 0)
        assert got == entry, f"DESC {index}: read {got:#x}, wrote {entry:#x}"

    # A command raised inside a frame waits for the frame's end
    sess = basic_session(index=2)
    await env.program(sess)
    payload = order(sess, sess.descs[0]) * 3
    task = cocotb.start_soon(env.run([Frame(sess, payload, gap=6)], tail=10))
    while not int(dut.rp_sess_valid.value):
        await FallingEdge(dut.clk)
    start = env.cycle
    got = await env.host(2 * 16 + 1, 0)
    await FallingEdge(dut.clk)
    assert got == sess.descs[1].pack()
    end = env.ends[-1]
    assert env.acks[-1] > end + 1, f"host acked in cycle {env.acks[-1]}, payload ended in {end}"
    assert env.acks[-1] > start + 2
    await task
    env.check()


@cocotb.test()
async def descriptor_row_merge(dut):
    """A DESC write keeps the other 15 descriptors of its session row, also when its merge
    cycle meets a session match of the same or another session and the write runs again
    after that frame, and a rewritten descriptor is used from the next frame's match."""
    sess = basic_session(index=14)
    sess.descs += [order_desc(0x110 + d, (NEW, REPLACE)[d % 2], qty=(13, 1 + d % 3))
                   for d in range(10)]
    sess.descs.append(Desc(0x1FF, CANCEL))
    other = Session(index=15)
    other.descs = [order_desc(0x200 + d, NEW, side=(8, 1 + d % 2)) for d in range(16)]
    env = await setup(dut, [sess, other])
    rng = random.Random(14)
    rows = {s.index: [d.pack() for d in s.desc_slots()] for s in (sess, other)}

    async def check_rows():
        for index, row in rows.items():
            for d, entry in enumerate(row):
                got = await env.host(index * 16 + d, 0)
                assert got == entry, f"DESC {index * 16 + d}: read {got:#x}, expected {entry:#x}"

    await check_rows()

    # Writes raised from four cycles before a match to three after it. The frame uses
    # descriptors 0 to 2 only, so slot 15 of its own row can change under it.
    payload = (order(sess, sess.descs[0], rng=rng) + order(sess, sess.descs[1], rng=rng)
               + message(sess, sess.descs[2], 8, rng=rng))
    for target in (other, sess):
        aborts = env.aborts
        for offset in range(-4, 4):
            slot = 15 if target is sess else rng.randrange(16)
            entry = Desc(0x8000 | rng.getrandbits(15), rng.randrange(8), rng.randrange(4),
                         [Field(rng.randrange(512), rng.randrange(1, 9), rng.randrange(2),
                                rng.randrange(2), rng.randrange(2)) for _ in range(4)]).pack()
            task = cocotb.start_soon(env.run([Frame(sess, payload, gap=6)], tail=12))
            await FallingEdge(dut.clk)
            match = env.matches[-1]
            while env.cycle < match + offset - 1:
                await FallingEdge(dut.clk)
            await env.host(target.index * 16 + slot, 1, entry)
            rows[target.index][slot] = entry
            await task
        dut._log.info(f"{env.aborts - aborts} merges into session {target.index} met a match")
        assert env.aborts > aborts, f"no merge into session {target.index} met a match"
    await check_rows()

    # Descriptor 0 becomes a CANCEL and slot 15 a NEW, each used from the next frame
    sess.descs[0] = Desc(0x100, CANCEL)
    sess.descs[15] = order_desc(0x1FE, NEW)
    for slot in (0, 15):
        await env.host(sess.index * 16 + slot, 1, sess.descs[slot].pack())
        rows[sess.index][slot] = sess.descs[slot].pack()
    await env.run([Frame(sess, order(sess, sess.descs[0], rng=rng)
                         + order(sess, sess.descs[15], rng=rng)
                         + order(sess, sess.descs[1], rng=rng))])
    await check_rows()
    env.check()


@cocotb.test()
async def classes_and_types(dut):
    """Every class, class codes 5 to 7, unknown types with and without UNKNOWN_PASS, and the
    lowest of two matching descriptors."""
    strict = basic_session(index=0)
    strict.descs += [Desc(0x105, 5), Desc(0x106, 6), Desc(0x107, 7),
                     order_desc(0x108, REPLACE, SIDE_SELL), order_desc(0x108, NEW),
                     Desc(0x109, CANCEL, valid=0)]
    loose = Session(index=1, unknown_pass=1, type_w2=0, type_off=3)
    loose.descs = [order_desc(0x04, NEW), Desc(0x00, CANCEL)]
    env = await setup(dut, [strict, loose])
    rng = random.Random(4)
    frames = []
    d = strict.descs
    for desc in d[:9]:
        frames.append(Frame(strict, order(strict, desc, rng=rng)))
    frames.append(Frame(strict, order(strict, d[0], rng=rng) + message(strict, None, 8, code=0x4444)
                        + order(strict, d[1], rng=rng)))
    frames.append(Frame(strict, message(strict, None, 8, code=0x109)))
    frames.append(Frame(loose, message(loose, None, 9, code=0x77) + order(loose, loose.descs[0])))
    frames.append(Frame(loose, message(loose, None, 8, code=0x04) + message(loose, None, 8, code=0x00)))
    frames.append(Frame(strict, b"".join(message(strict, dd, 12, rng=rng) for dd in d[2:8])))
    frames.append(Frame(None))
    frames.append(Frame(strict, order(strict, d[0]), fact={"reason": 6}))
    await env.run(frames)
    env.check()


@cocotb.test()
async def field_values(dut):
    """Widths 1 to 8 in both byte orders, signed and unsigned prices, side codes, fixed
    sides, side mode 3, and quantities at and past each limit."""
    sess = Session(index=3, buy=0x4231, sell=0x0053)
    rng = random.Random(5)
    descs = []
    for width in range(1, 9):
        for le in (0, 1):
            descs.append(Desc(0x200 + 2 * width + le, NEW, SIDE_FIELD,
                              [Field(4, width, le), Field(12, 2, le),
                               Field(14, width, le, signed=1), Field(22, width, le,
                                                                      signed=width % 2)]))
    sess.descs = descs[:12]
    fixed = Session(index=4, len_w2=0, len_off=1, type_off=0, type_w2=0)
    fixed.descs = [order_desc(1, NEW, SIDE_BUY), order_desc(2, REPLACE, SIDE_SELL),
                   order_desc(3, NEW, SIDE_NONE), order_desc(4, NEW, SIDE_FIELD, side=(8, 8)),
                   order_desc(5, NEW, SIDE_FIELD, side=(8, 1), le=1)]
    env = await setup(dut, [sess, fixed])
    frames = []
    qtys = [0, 1, 0xFFFFFFFF, 0x100000000, MASK64, 0x80, 0xFF, 0x7F]
    for i, desc in enumerate(sess.descs):
        width = desc.fields[PRICE].width
        for side in (sess.buy, sess.sell, 0x4232, 0):
            price = rng.getrandbits(8 * width)
            qty = rng.choice(qtys) & ((1 << (8 * width)) - 1)
            frames.append(Frame(sess, message(sess, desc, 32, {INSTR: rng.getrandbits(64),
                                                                  SIDE: side, PRICE: price,
                                                                  QTY: qty}, rng=rng)))
    for desc in fixed.descs:
        for side in (fixed.buy, fixed.sell, 7, -1):
            frames.append(Frame(fixed, message(fixed, desc, 20, {INSTR: rng.getrandbits(32),
                                                                  SIDE: side, PRICE: -5,
                                                                  QTY: rng.choice(qtys)}, rng=rng)))
    await env.run(frames)
    env.check()


@cocotb.test()
async def offsets_and_straddles(dut):
    """Fields at offsets 0 and 511 of a 512-byte message, fields that straddle two and three
    words, fields before and inside the length and type fields, at every start lane."""
    sess = Session(index=5, len_off=6, type_off=0, type_w2=1, len_w2=1, len_le=1, len_adjust=3)
    sess.descs = [
        Desc(0x10, NEW, SIDE_FIELD, [Field(0, 8), Field(8, 1), Field(9, 8, 1, 1), Field(504, 8)]),
        Desc(0x11, NEW, SIDE_BUY, [Field(511, 1), Field(0, 1, en=0), Field(0, 8), Field(1, 2)]),
        Desc(0x12, REPLACE, SIDE_SELL, [Field(6, 2), Field(0, 1), Field(7, 1), Field(0, 1)]),
        Desc(0x13, NEW, SIDE_FIELD, [Field(1, 7, 1), Field(0, 1), Field(3, 5), Field(2, 3, 1)]),
    ]
    env = await setup(dut, [sess])
    rng = random.Random(6)
    frames = []
    for lead in range(4):
        pre = bytes(rng.getrandbits(8) for _ in range(lead))
        sess_first = Session(**{**sess.__dict__, "first_offset": lead})
        sess_first.descs = sess.descs
        body = (message(sess, sess.descs[0], 512, {INSTR: 0x0102030405060708, SIDE: 1,
                                                    PRICE: -77, QTY: 12}, rng=rng)
                + message(sess, sess.descs[1], 512, {INSTR: 0x9A, PRICE: 1 << 62, QTY: 4},
                          rng=rng)
                + message(sess, sess.descs[2], 8, {INSTR: 5, SIDE: 0, PRICE: 9, QTY: 1}, rng=rng)
                + message(sess, sess.descs[3], 8, {INSTR: 0x11223344, SIDE: 2, PRICE: 3,
                                                    QTY: 7}, rng=rng)
                + message(sess, sess.descs[3], 9, {INSTR: 0x11, SIDE: 1, PRICE: 3, QTY: 7},
                          rng=rng))
        frames.append(Frame(sess_first, pre + body))
    await env.run(frames)
    env.check()


@cocotb.test()
async def line_rate_and_cap(dut):
    """Eight 8-byte NEW messages all checked, the ninth NEW or REPLACE failing CAP while
    CANCEL and PASS take no slot, and forty CANCELs at line rate."""
    sess = Session(index=6, len_w2=0, len_off=0, type_off=1, type_w2=0)
    sess.descs = [Desc(1, NEW, SIDE_BUY, [Field(2, 2), Field(0, 1, en=0), Field(4, 2),
                                          Field(6, 2)]),
                  Desc(2, REPLACE, SIDE_SELL, [Field(2, 2), Field(0, 1, en=0), Field(4, 2),
                                               Field(7, 1)]),
                  Desc(3, CANCEL), Desc(4, PASS)]
    env = await setup(dut, [sess])
    rng = random.Random(7)

    def msg(code, instr=None):
        desc = sess.descs[code - 1]
        return message(sess, desc, 8, {INSTR: instr or rng.getrandbits(16), PRICE: 50, QTY: 3},
                       rng=rng)

    frames = [
        Frame(sess, b"".join(msg(1) for _ in range(8)), gap=1),
        Frame(sess, b"".join(msg(1) for _ in range(9)), gap=1),
        Frame(sess, b"".join(msg(c) for c in (1, 3, 2, 4, 1, 3, 1, 1, 4, 2, 1, 3, 1, 2, 1)), gap=1),
        Frame(sess, b"".join(msg(3) for _ in range(40)), gap=1),
        Frame(sess, b"".join(msg(4) for _ in range(20)) + b"".join(msg(2) for _ in range(10))),
    ]
    await env.run(frames)
    env.check()


@cocotb.test()
async def framing_errors(dut):
    """Sizes 7, 8, 512 and 513, a negative size, a message running past the payload, a
    payload ending in a header or a message, short payloads against FIRST_OFFSET, TCP and
    UDP without payload, and trailing bytes."""
    sess = Session(index=7, len_w2=1, len_off=0, type_off=2, type_w2=1, first_offset=4)
    sess.descs = [order_desc(0x300, NEW, instr=(4, 2), side=(6, 1), price=(7, 2), qty=(9, 2)),
                  Desc(0x301, CANCEL)]
    tcp = Session(index=8, tcp=1, first_offset=6, len_adjust=-500)
    tcp.descs = sess.descs
    env = await setup(dut, [sess, tcp])
    rng = random.Random(8)
    pre = bytes(4)
    good = order(sess, sess.descs[0], size=12, rng=rng)
    cancel = message(sess, sess.descs[1], 8, rng=rng)
    late = order(sess, sess.descs[0], size=40, rng=rng)
    frames = [
        Frame(sess, pre + message(sess, sess.descs[1], 8, length=7, rng=rng)),
        Frame(sess, pre + message(sess, sess.descs[1], 8, rng=rng)),
        Frame(sess, pre + message(sess, sess.descs[1], 512, rng=rng)),
        Frame(sess, pre + message(sess, sess.descs[1], 600, length=513, rng=rng)[:520]),
        Frame(tcp, bytes(6) + message(tcp, tcp.descs[1], 8, length=0, rng=rng)),
        # runs past the L4 payload, so it is neither counted nor checked
        Frame(sess, pre + good + late[:30]),
        Frame(sess, pre + good + late[:5]),
        Frame(sess, pre + good + good[:11]),
        # the frame's end cuts the message short, before and after its key
        Frame(sess, pre + good + late[:30], trunc=1, l4_len=4 + 12 + 40),
        Frame(sess, pre + good + late[:5], trunc=1, l4_len=4 + 12 + 40),
        Frame(sess, pre + good + good[:3], trunc=1, l4_len=4 + 24),
        Frame(sess, pre + good + good[:8], last="empty", trunc=1, l4_len=4 + 24),
        Frame(sess, pre + good + good[:6], last="none", l4_len=4 + 24),
        Frame(sess, pre + good + good[:11], last="none", l4_len=4 + 24),
        Frame(sess, pre + good, trunc=1, l4_len=4 + 24),
        # bytes after the last message, and payloads against FIRST_OFFSET
        Frame(sess, pre + cancel + good + bytes(2)),
        Frame(sess, pre + cancel + good + good[:4]),
        Frame(sess, pre[:3]),
        Frame(sess, pre[:3], trunc=1, l4_len=20),
        Frame(sess, pre),
        Frame(sess, b"", last="none"),
        Frame(sess, b"", last="empty"),
        Frame(tcp, b"", last="none"),
        Frame(tcp, b"", last="empty"),
        Frame(tcp, bytes(5), last="data"),
    ]
    await env.run(frames)
    env.check()


@cocotb.test()
async def descriptor_faults(dut):
    """Missing instrument, price, quantity or side field, enabled fields past the message's
    end, and a side field ignored under a fixed side."""
    sess = Session(index=9)
    base = [Field(4, 4), Field(8, 1), Field(9, 4), Field(13, 3)]

    def variant(code, role, attr, value, side_mode=SIDE_FIELD):
        fields = [Field(f.off, f.width, f.le, f.signed, f.en) for f in base]
        setattr(fields[role], attr, value)
        return Desc(code, NEW, side_mode, fields)

    sess.descs = [variant(1, INSTR, "en", 0), variant(2, PRICE, "en", 0),
                  variant(3, QTY, "en", 0), variant(4, SIDE, "en", 0),
                  variant(5, SIDE, "en", 0, SIDE_BUY), variant(6, QTY, "off", 30),
                  variant(7, INSTR, "off", 40), variant(8, SIDE, "off", 63, SIDE_SELL),
                  variant(9, PRICE, "off", 17)]
    env = await setup(dut, [sess])
    rng = random.Random(9)
    frames = []
    for desc in sess.descs:
        for size in (16, 20, 64):
            frames.append(Frame(sess, order(sess, desc, size=size, rng=rng)
                                + order(sess, desc, size=size, rng=rng)))
    await env.run(frames)
    env.check()


@cocotb.test()
async def worst_case_timing(dut):
    """The last role field ending in the last payload byte of a minimum frame, with the
    instrument last and with the price last, and two messages finishing in one word."""
    sess = Session(index=10, len_w2=0, len_off=0, type_off=1, type_w2=0)
    sess.descs = [Desc(1, NEW, SIDE_BUY, [Field(4, 4), Field(0, 1, en=0), Field(2, 2), Field(1, 1)]),
                  Desc(2, NEW, SIDE_BUY, [Field(2, 2), Field(0, 1, en=0), Field(4, 4), Field(1, 1)]),
                  Desc(3, REPLACE, SIDE_SELL, [Field(0, 1), Field(0, 1, en=0), Field(1, 1),
                                               Field(0, 2)]),
                  Desc(4, CANCEL)]
    env = await setup(dut, [sess])
    rng = random.Random(10)

    def msg(code, size=8):
        return message(sess, sess.descs[code - 1], size, {INSTR: 0xABCD + code, PRICE: 77,
                                                         QTY: 9}, rng=rng)

    frames = []
    for pad in range(4):
        frames.append(Frame(sess, msg(4, 8 + pad) + msg(1)))
        frames.append(Frame(sess, msg(4, 8 + pad) + msg(2)))
        frames.append(Frame(sess, msg(4, 8 + pad) + msg(2, 9) + msg(3) + msg(3, 10) + msg(1)))
    await env.run(frames)
    env.check()


@cocotb.test()
async def two_in_one_word(dut):
    """Two messages finishing in one word at every phase, so the younger key and record
    wait a cycle, including the last record of a frame whose fact comes at once."""
    sess = Session(index=11, len_w2=0, len_off=0, type_off=1, type_w2=0, len_adjust=0)
    sess.descs = [Desc(1, NEW, SIDE_BUY, [Field(6, 2), Field(0, 1, en=0), Field(2, 2),
                                          Field(4, 2)]),
                  Desc(2, REPLACE, SIDE_SELL, [Field(0, 1), Field(0, 1, en=0), Field(1, 1),
                                               Field(0, 1)]),
                  Desc(3, NEW, SIDE_FIELD, [Field(2, 1, en=0), Field(1, 1), Field(0, 1),
                                            Field(0, 1)]),
                  Desc(4, CANCEL)]
    env = await setup(dut, [sess])
    rng = random.Random(12)

    def msg(code, size=8):
        return message(sess, sess.descs[code - 1], size, {INSTR: rng.getrandbits(16), PRICE: 3,
                                                         QTY: 2}, rng=rng)

    frames = []
    for first in range(4):
        lead = Session(**{**sess.__dict__, "first_offset": first})
        pad = bytes(first)
        frames.append(Frame(lead, pad + b"".join(msg(1) + msg(2) for _ in range(4)), gap=1))
        frames.append(Frame(lead, pad + b"".join(msg(1) + msg(3) for _ in range(4)), gap=1))
        frames.append(Frame(lead, pad + msg(4) + msg(1) + msg(2, 9), gap=1))
        frames.append(Frame(lead, pad + msg(1) + msg(2) + msg(4), gap=1))
        frames.append(Frame(lead, pad + msg(1) + msg(2)[:4], trunc=1, l4_len=first + 16))
    await env.run(frames)
    assert env.slips >= 16, f"only {env.slips} records slipped"
    env.check()


@cocotb.test()
async def fields_past_the_end(dut):
    """Descriptors with some or every role field past the message's end, and headers that
    end after the role fields, at every lane phase. The record waits for the header."""
    sess = Session(index=12, len_w2=0, len_off=1, type_off=3, type_w2=0)
    sess.descs = [
        Desc(1, NEW, SIDE_FIELD, [Field(8, 4), Field(12, 1), Field(9, 4), Field(13, 3)]),
        Desc(2, NEW, SIDE_BUY, [Field(0, 1), Field(0, 1, en=0), Field(8, 2), Field(2, 1)]),
        Desc(3, REPLACE, SIDE_SELL, [Field(6, 4), Field(0, 1, en=0), Field(0, 1), Field(2, 1)]),
        Desc(4, NEW, SIDE_FIELD, [Field(0, 1), Field(1, 1), Field(0, 2), Field(15, 1)]),
        Desc(5, CANCEL)]
    late = Session(index=13, len_w2=0, len_off=7, type_off=6, type_w2=0)
    late.descs = [
        Desc(1, NEW, SIDE_BUY, [Field(0, 2), Field(0, 1, en=0), Field(2, 2), Field(4, 2)]),
        Desc(2, NEW, SIDE_FIELD, [Field(0, 2), Field(2, 1), Field(8, 2), Field(4, 2)]),
        Desc(3, CANCEL)]
    env = await setup(dut, [sess, late])
    rng = random.Random(13)

    def msg(layout, code, size=8):
        return message(layout, layout.descs[code - 1], size,
                       {INSTR: rng.getrandbits(16), SIDE: layout.buy, PRICE: 5, QTY: 3},
                       rng=rng)

    frames = []
    for first in range(4):
        for layout, codes, cancel in ((sess, (1, 2, 3, 4), 5), (late, (1, 2), 3)):
            lead = Session(**{**layout.__dict__, "first_offset": first})
            for code in codes:
                for size in (8, 9, 12):
                    body = msg(layout, cancel, 8 + first) + msg(layout, code, size)
                    frames.append(Frame(lead, bytes(first) + body, gap=1))
                frames.append(Frame(lead, bytes(first) + msg(layout, code) + msg(layout, code),
                                    gap=1))
    await env.run(frames)
    env.check()


def random_session(rng, index):
    len_w2 = rng.randrange(2)
    type_w2 = rng.randrange(2)
    sess = Session(index=index, first_offset=rng.choice([0, 0, 1, 2, 3, 8, 13, 40]),
                   len_off=rng.randrange(0, 8 - len_w2), len_w2=len_w2,
                   len_le=rng.randrange(2), type_off=rng.randrange(0, 8 - type_w2),
                   type_w2=type_w2, type_le=rng.randrange(2),
                   len_adjust=rng.choice([0, 0, 4, -3, rng.randrange(-20, 21)]),
                   unknown_pass=rng.randrange(2), tcp=rng.randrange(2),
                   key_space=rng.getrandbits(8), mult=rng.getrandbits(16),
                   buy=rng.choice([1, 0x42, rng.getrandbits(16)]),
                   sell=rng.choice([2, 0x53, rng.getrandbits(16)]))
    type_max = 0xFFFF if type_w2 else 0xFF
    codes = rng.sample(range(type_max + 1), 16)
    for d in range(rng.randrange(1, 17)):
        max_end = rng.choice([8, 16, 32, 64, 512])
        fields = []
        for _ in range(4):
            width = rng.randrange(1, 9)
            off = rng.randrange(0, max(1, max_end - width + 1))
            fields.append(Field(off, width, rng.randrange(2), rng.randrange(2),
                                int(rng.random() < 0.93)))
        cls = rng.choice([NEW, NEW, NEW, NEW, REPLACE, REPLACE, CANCEL, PASS, BLOCK, 7])
        code = codes[d] if rng.random() > 0.1 or d == 0 else codes[rng.randrange(d)]
        sess.descs.append(Desc(code, cls, rng.choice([0, 0, 0, 1, 2, 3]), fields,
                               valid=int(rng.random() < 0.9)))
    return sess


def random_payload(rng, sess):
    """Messages of random types, mostly well framed, sometimes with one fault."""
    out = bytearray(rng.getrandbits(8) for _ in range(sess.first_offset))
    for _ in range(rng.randrange(0, 14)):
        valid = [d for d in sess.descs if d.valid]
        desc = rng.choice(valid) if valid and rng.random() < 0.9 else None
        need = 8
        if desc is not None:
            ends = [f.off + f.width for f in desc.fields if f.en]
            need = max([8, sess.head_last() + 1] + ends)
            if rng.random() < 0.1:
                need = max(8, need - rng.randrange(1, 8))
        size = min(512, rng.choice([need, need, need + rng.randrange(0, 9), 8]))
        size = max(size, 8, sess.head_last() + 1)
        if desc is None:
            code = rng.getrandbits(16 if sess.type_w2 else 8)
            msg = message(sess, None, size, code=code, rng=rng)
        else:
            values = {}
            for f, field in enumerate(desc.fields):
                top = 1 << (8 * field.width)
                if f == SIDE:
                    values[f] = rng.choice([sess.buy, sess.sell, sess.buy, rng.getrandbits(16)])
                elif f == QTY:
                    values[f] = rng.choice([0, 1, rng.randrange(top), top - 1, 1000])
                else:
                    values[f] = rng.randrange(top)
            msg = message(sess, desc, size, values, rng=rng)
        out += msg
        if len(out) > 1400:
            break
    l4_len = len(out)
    fault = rng.random()
    if fault < 0.08 and len(out) > sess.first_offset:
        out = out[:rng.randrange(0, len(out))]
        l4_len = len(out)
    elif fault < 0.16 and len(out) > sess.first_offset:
        out = out[:rng.randrange(0, len(out))]
    elif fault < 0.22:
        out += bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 9)))
        l4_len = len(out)
    return bytes(out), l4_len


@cocotb.test()
async def random_mix(dut):
    """Random sessions, descriptors, layouts and payloads, with random gaps and endings."""
    rng = random.Random(11)
    sessions = [random_session(rng, i) for i in (0, 13, 21, 31)]
    env = await setup(dut, sessions, seed=11)
    for _ in range(3):
        frames = []
        for _ in range(40):
            if rng.random() < 0.08:
                frames.append(Frame(None, gap=rng.randrange(1, 4)))
                continue
            sess = rng.choice(sessions)
            payload, l4_len = random_payload(rng, sess)
            words = (len(payload) + PL_PHASE + 3) // 4
            gaps = {}
            if rng.random() < 0.2 and words > 2:
                gaps = {rng.randrange(1, words): rng.randrange(1, 3)}
            frames.append(Frame(sess, payload, last=rng.choice(["data", "data", "empty", "none"]),
                                lead=rng.randrange(1, 3), gap=rng.randrange(1, 6),
                                word_gaps=gaps, l4_len=l4_len, trunc=int(l4_len > len(payload)),
                                fact={"reason": rng.choice([0] * 9 + [5, 7])}))
        await env.run(frames)
    env.check()


@cocotb.test()
async def random_dense(dut):
    """Short messages with their fields near the front, at the minimum spacing, so that
    keys and records crowd into shared words."""
    rng = random.Random(13)
    sessions = []
    for index in (1, 2, 30):
        sess = random_session(rng, index)
        sess.len_off, sess.len_w2, sess.type_off, sess.type_w2 = 0, 0, 1, rng.randrange(2)
        sess.len_adjust = rng.choice([0, 2])
        for desc in sess.descs:
            reach = rng.choice([3, 8])
            for field in desc.fields:
                field.width = rng.randrange(1, 3 if reach == 3 else 5)
                field.off = rng.randrange(0, reach + 1 - field.width)
        sessions.append(sess)
    env = await setup(dut, sessions, seed=13)
    for _ in range(2):
        frames = []
        for _ in range(60):
            sess = rng.choice(sessions)
            payload, l4_len = random_payload(rng, sess)
            frames.append(Frame(sess, payload, l4_len=l4_len, trunc=int(l4_len > len(payload)),
                                last=rng.choice(["data", "data", "empty"]), lead=1, gap=1))
        await env.run(frames)
    env.check()
