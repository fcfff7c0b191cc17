"""Smoke tests of amb_field_extract driven at the parser interface, checked against a message model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

TBL_TYPES = 1
TBL_DESC = 2
MASK64 = (1 << 64) - 1
REC_NORMAL, REC_NOKEY, REC_ABANDON = 0, 1, 2
WATCHDOG_CYCLES = 200_000

ROLE_INSTR, ROLE_BID_PX, ROLE_BID_QTY, ROLE_ASK_PX, ROLE_ASK_QTY = 1, 2, 3, 4, 5
ROLE_TRADE_PX, ROLE_TRADE_QTY, ROLE_SIDE_PX, ROLE_SIDE_QTY, ROLE_SIDE = 6, 7, 8, 9, 10


# Message model, as written in doc/interface.rst
class Layout:
    def __init__(self, hdr_len=0, len_off=0, len_w2=0, len_le=0, type_off=1, type_w2=0,
                 type_le=0, adj=0, type_valid=0xFFFFFFFF, codes=None, feed=3, keyspace=0x5A,
                 mult=100, bank=0, policy=0, ts=0x1234):
        self.hdr_len, self.len_off, self.len_w2, self.len_le = hdr_len, len_off, len_w2, len_le
        self.type_off, self.type_w2, self.type_le = type_off, type_w2, type_le
        self.adj, self.type_valid = adj, type_valid
        self.codes = codes if codes is not None else list(range(32))
        self.feed, self.keyspace, self.mult = feed, keyspace, mult
        self.bank, self.policy, self.ts = bank, policy, ts


class Desc:
    def __init__(self, fields, evaluate=1, bid_code=ord("B"), ask_code=ord("S")):
        self.fields = list(fields) + [(0, 0, 0, 0, 0)] * (8 - len(fields))
        self.evaluate, self.bid_code, self.ask_code = evaluate, bid_code, ask_code

    def entry(self):
        e = self.evaluate | (self.bid_code << 32) | (self.ask_code << 48)
        for f, (off, wm1, le, sg, role) in enumerate(self.fields):
            e |= (off | (wm1 << 9) | (le << 12) | (sg << 13) | (role << 16)) << (64 + 32 * f)
        return e


def read_value(data, start, width, le, signed=False):
    raw = data[start:start + width]
    if le:
        raw = raw[::-1]
    v = int.from_bytes(raw, "big")
    if signed and v >> (8 * width - 1):
        v -= 1 << (8 * width)
    return v & MASK64


def qty_sat(v, signed):
    if signed and v >> 63:
        return 0
    return min(v, 0xFFFFFFFF)


def message_record(desc, msg):
    """Return (needed fields' last byte offsets, record dict) for one framed message."""
    has, win = {}, {}
    need_ends = []
    for f, (off, wm1, le, sg, role) in enumerate(desc.fields):
        if 1 <= role <= 10:
            has[role] = True
            win[role] = f
            need_ends.append(off + wm1)
    if any(e >= len(msg) for e in need_ends):
        return None, None
    val = {}
    for role, f in win.items():
        off, wm1, le, sg, _ = desc.fields[f]
        val[role] = (read_value(msg, off, wm1 + 1, le, sg), sg)
    rec = {"kind": REC_NORMAL if ROLE_INSTR in has else REC_NOKEY, "eval": desc.evaluate}
    is_bid = ROLE_SIDE in val and val[ROLE_SIDE][0] == desc.bid_code
    is_ask = ROLE_SIDE in val and not is_bid and val[ROLE_SIDE][0] == desc.ask_code
    values = {}

    def put(name, role, side_role, side_on, qty):
        src = side_role if (side_on and side_role in val) else (role if role in val else None)
        if src is not None:
            v, sg = val[src]
            values[name] = qty_sat(v, sg) if qty else v

    put("bid_px", ROLE_BID_PX, ROLE_SIDE_PX, is_bid, False)
    put("bid_qty", ROLE_BID_QTY, ROLE_SIDE_QTY, is_bid, True)
    put("ask_px", ROLE_ASK_PX, ROLE_SIDE_PX, is_ask, False)
    put("ask_qty", ROLE_ASK_QTY, ROLE_SIDE_QTY, is_ask, True)
    put("trade_px", ROLE_TRADE_PX, None, False, False)
    put("trade_qty", ROLE_TRADE_QTY, None, False, True)
    rec["values"] = values
    rec["key"] = val[ROLE_INSTR][0] if ROLE_INSTR in val else None
    return need_ends, rec


def frame_model(lay, descs, payload, delivered=None):
    """Events and message outcomes of one packet. delivered is the byte count of a cut frame."""
    plen = len(payload)
    got = plen if delivered is None else delivered
    ev = {"msg": 0, "mal": 0, "unk": 0}
    msgs = []
    rem = plen - lay.hdr_len
    if rem < 0:
        ev["mal"] += 1
        return ev, msgs
    p = lay.hdr_len
    while 0 < rem and p < got:
        if rem < 8:
            ev["mal"] += 1
            break
        if p + lay.len_off + lay.len_w2 >= got:
            break
        length = read_value(payload, p + lay.len_off, 1 + lay.len_w2, lay.len_le)
        size = length + lay.adj
        if size < 8 or size > 512 or size > rem:
            ev["mal"] += 1
            break
        ev["msg"] += 1
        if p + lay.type_off + lay.type_w2 >= got:
            break
        tval = read_value(payload, p + lay.type_off, 1 + lay.type_w2, lay.type_le)
        hit = [d for d in range(32) if (lay.type_valid >> d) & 1 and lay.codes[d] == tval]
        if not hit:
            ev["unk"] += 1
        else:
            need_ends, rec = message_record(descs[hit[0]], payload[p:p + size])
            if rec is None:
                ev["mal"] += 1
            else:
                complete = all(p + e < got for e in need_ends)
                instr = [off + wm1 for off, wm1, _, _, role in descs[hit[0]].fields
                         if role == ROLE_INSTR]
                key_in = bool(instr) and p + instr[-1] < got
                msgs.append({"rec": rec, "complete": complete, "key_in": key_in, "start": p,
                             "desc": hit[0], "size": size})
        p += size
        rem -= size
    return ev, msgs


# Bench: one input dictionary per cycle, outputs sampled mid-cycle
HP_DEFAULTS = {"hp_valid": 0, "hp_sop": 0, "hp_eop": 0, "hp_cut": 0, "hp_match": 0, "hp_be": 0,
               "hp_verdict_valid": 0, "hp_verdict_pass": 0, "hp_verdict_bank": 0}


class Bench:
    def __init__(self, dut, rng):
        self.dut, self.rng = dut, rng
        self.schedule = []
        self.cycle = 0
        self.keys, self.recs, self.verdicts = [], [], []
        self.ev = {"msg": 0, "mal": 0, "unk": 0}
        self.host = deque()
        self.host_reads = []
        self.packets = []
        self.fresh = []

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self.watchdog())
        self.dut.rst_n.value = 0
        for name, value in HP_DEFAULTS.items():
            getattr(self.dut, name).value = value
        self.dut.hp_data.value = 0
        self.dut.ta_fx_req.value = 0
        self.dut.ta_we.value = 0
        self.dut.ta_table.value = 0
        self.dut.ta_index.value = 0
        self.dut.ta_wdata.value = 0
        self.set_ctx(Layout(), 0)
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past its cycle bound")

    def set_ctx(self, lay, plen):
        d = self.dut
        d.hp_ctx_feed.value = lay.feed
        d.hp_ctx_bank.value = lay.bank
        d.hp_ctx_policy.value = lay.policy
        d.hp_ctx_ts.value = lay.ts
        d.hp_ctx_mult.value = lay.mult
        d.hp_ctx_keyspace.value = lay.keyspace
        d.hp_ctx_hdr_len.value = lay.hdr_len
        d.hp_ctx_len_off.value = lay.len_off
        d.hp_ctx_len_w2.value = lay.len_w2
        d.hp_ctx_len_le.value = lay.len_le
        d.hp_ctx_type_off.value = lay.type_off
        d.hp_ctx_type_w2.value = lay.type_w2
        d.hp_ctx_type_le.value = lay.type_le
        d.hp_ctx_len_adj.value = lay.adj & 0x3FF
        d.hp_ctx_type_valid.value = lay.type_valid
        d.hp_ctx_plen.value = plen

    # Host port
    def host_write(self, table, index, entry):
        self.host.append((1, table, index, entry))

    def host_read(self, table, index):
        self.host.append((0, table, index, 0))

    def write_tables(self, lay, descs):
        types = 0
        for d, code in enumerate(lay.codes):
            types |= (code & 0xFFFF) << (16 * d)
        self.host_write(TBL_TYPES, lay.feed, types)
        for d, desc in descs.items():
            self.host_write(TBL_DESC, lay.feed * 32 + d, desc.entry())

    # Stream building
    def idle(self, n):
        for _ in range(n):
            self.schedule.append({})

    def add_packet(self, lay, descs, payload, cut_after=None, gap_before_cut=0, verdict_pass=1,
                   sop_gap=0):
        start = len(self.schedule)
        self.schedule.append({"hp_match": 1, "ctx": (lay, len(payload))})
        self.idle(sop_gap)
        stream = bytes(2) + bytes(payload)
        delivered = len(payload) if cut_after is None else cut_after
        nwords = (2 + delivered + 3) // 4
        first_word = len(self.schedule)
        for w in range(nwords):
            be = 0
            for lane in range(4):
                if 0 <= 4 * w + lane - 2 < delivered:
                    be |= 1 << lane
            data = int.from_bytes(stream[4 * w:4 * w + 4].ljust(4, b"\0"), "little")
            self.schedule.append({"hp_valid": 1, "hp_be": be, "hp_data": data,
                                  "hp_sop": int(w == 0),
                                  "hp_eop": int(w == nwords - 1 and cut_after is None)})
        if cut_after is not None:
            self.idle(gap_before_cut)
            self.schedule.append({"hp_valid": 1, "hp_be": 0, "hp_eop": 1, "hp_cut": 1,
                                  "hp_sop": int(nwords == 0)})
        self.idle(2)
        self.schedule.append({"hp_verdict_valid": 1, "hp_verdict_pass": verdict_pass,
                              "hp_verdict_bank": lay.bank})
        self.idle(12)
        self.fresh.append({"lay": lay, "descs": descs, "payload": bytes(payload),
                           "cut": cut_after, "first_word": first_word, "match": start})

    def add_verdict_only(self, verdict_pass=0):
        self.schedule.append({"hp_verdict_valid": 1, "hp_verdict_pass": verdict_pass})
        self.idle(12)

    async def run(self, tail=40):
        d = self.dut
        self.idle(tail)
        for pkt in self.fresh:
            pkt["first_word"] += self.cycle
            pkt["match"] += self.cycle
            self.packets.append(pkt)
        self.fresh = []
        host_op = None
        index = 0
        while index < len(self.schedule) or self.host or host_op:
            await RisingEdge(d.clk)
            ins = self.schedule[index] if index < len(self.schedule) else {}
            index += 1
            for name, value in HP_DEFAULTS.items():
                getattr(d, name).value = ins.get(name, value)
            d.hp_data.value = ins.get("hp_data", self.rng.getrandbits(32))
            if "ctx" in ins:
                self.set_ctx(*ins["ctx"])
            if host_op is None and self.host:
                host_op = self.host.popleft()
            if host_op is not None:
                we, table, idx, entry = host_op
                d.ta_fx_req.value = 1
                d.ta_we.value = we
                d.ta_table.value = table
                d.ta_index.value = idx
                d.ta_wdata.value = entry
            else:
                d.ta_fx_req.value = 0
            await FallingEdge(d.clk)
            self.sample()
            if host_op is not None and int(d.fx_ta_ack.value):
                if not host_op[0]:
                    self.host_reads.append((host_op[1], host_op[2], int(d.fx_ta_rdata.value)))
                host_op = None
            self.cycle += 1
        self.schedule = []

    def sample(self):
        d = self.dut
        c = self.cycle
        if int(d.fx_key_valid.value):
            self.keys.append({"cycle": c, "msg": int(d.fx_key_msg.value),
                              "value": int(d.fx_key_value.value),
                              "space": int(d.fx_key_space.value),
                              "bank": int(d.fx_key_bank.value)})
        if int(d.fx_rec_valid.value):
            pres = int(d.fx_rec_present.value)
            names = ["bid_px", "bid_qty", "ask_px", "ask_qty", "trade_px", "trade_qty"]
            values = {n: int(getattr(d, "fx_rec_" + n).value) for i, n in enumerate(names)
                      if (pres >> i) & 1}
            self.recs.append({"cycle": c, "msg": int(d.fx_rec_msg.value),
                              "kind": int(d.fx_rec_kind.value), "eval": int(d.fx_rec_eval.value),
                              "values": values, "feed": int(d.fx_rec_feed.value),
                              "mult": int(d.fx_rec_mult.value), "ts": int(d.fx_rec_ts.value),
                              "bank": int(d.fx_rec_bank.value),
                              "policy": int(d.fx_rec_policy.value)})
        if int(d.fx_verdict_valid.value):
            self.verdicts.append((c, int(d.fx_verdict_pass.value)))
        self.ev["msg"] += int(d.fx_ev_msg.value)
        self.ev["mal"] += int(d.fx_ev_malformed.value)
        self.ev["unk"] += int(d.fx_ev_unknown_type.value)

    def check(self):
        """Compare keys, records and event counts with the model, packet by packet."""
        ev = {"msg": 0, "mal": 0, "unk": 0}
        keys, recs = deque(self.keys), deque(self.recs)
        num = 0
        for pkt in self.packets:
            lay = pkt["lay"]
            pev, msgs = frame_model(lay, pkt["descs"], pkt["payload"], pkt["cut"])
            for k in ev:
                ev[k] += pev[k]
            for m in msgs:
                rec = m["rec"]
                if not m["complete"]:
                    # A message cut short sends its key if that arrived, then an abandon record
                    if m["key_in"]:
                        k = keys.popleft()
                        r = recs.popleft()
                        assert k["value"] == rec["key"] and k["msg"] == num
                        assert r["kind"] == REC_ABANDON and r["msg"] == num
                        num = (num + 1) % 16
                    continue
                if rec["key"] is not None:
                    assert keys, f"missing key for message at {m['start']}"
                    k = keys.popleft()
                    assert k["value"] == rec["key"], \
                        f"key {k['value']:#x} != {rec['key']:#x} cycle {k['cycle']} first {pkt['first_word']} at {m['start']} size {m['size']} " \
                        f"desc {pkt['descs'][m['desc']].fields} hdr {lay.hdr_len} " \
                        f"len {lay.len_off},{lay.len_w2} type {lay.type_off},{lay.type_w2}"
                    assert k["msg"] == num and k["space"] == lay.keyspace and k["bank"] == lay.bank
                assert recs, f"missing record for message at {m['start']}"
                r = recs.popleft()
                assert r["msg"] == num, f"record number {r['msg']} != {num}"
                assert r["kind"] == rec["kind"], f"kind {r['kind']} != {rec['kind']}"
                assert r["values"] == rec["values"], f"values {r['values']} != {rec['values']}"
                assert r["eval"] == rec["eval"]
                assert (r["feed"], r["mult"], r["ts"], r["bank"], r["policy"]) == \
                    (lay.feed, lay.mult, lay.ts, lay.bank, lay.policy)
                num = (num + 1) % 16
        assert not keys, f"unexpected keys {list(keys)[:3]}"
        assert not recs, f"unexpected records {list(recs)[:3]}"
        assert self.ev == ev, f"events {self.ev} != model {ev}"


# Random layouts, descriptors and packets
def random_layout(rng, feed):
    len_w2 = rng.random() < 0.5
    type_w2 = rng.random() < 0.5
    while True:
        len_off = rng.randrange(0, 8 - len_w2)
        type_off = rng.randrange(0, 8 - type_w2)
        a = set(range(len_off, len_off + 1 + len_w2))
        b = set(range(type_off, type_off + 1 + type_w2))
        if not a & b:
            break
    codes = [rng.getrandbits(16 if type_w2 else 8) for _ in range(32)]
    codes[rng.randrange(32)] = codes[rng.randrange(32)]
    return Layout(hdr_len=rng.choice([0, 0, 2, 5, 8, 13]), len_off=len_off, len_w2=int(len_w2),
                  len_le=rng.randrange(2), type_off=type_off, type_w2=int(type_w2),
                  type_le=rng.randrange(2), adj=rng.choice([0, 0, 3, -2]) if len_w2 else 0,
                  type_valid=rng.getrandbits(32) | 0xF, codes=codes, feed=feed,
                  keyspace=rng.getrandbits(8), mult=rng.getrandbits(16), bank=rng.randrange(2),
                  policy=rng.randrange(2), ts=rng.getrandbits(64))


def random_desc(rng, span):
    fields = []
    for _ in range(8):
        role = rng.choice([0, 0, 1, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12])
        wm1 = rng.randrange(8)
        off = rng.randrange(0, max(1, span - wm1))
        fields.append((off, wm1, rng.randrange(2), rng.randrange(2), role))
    return Desc(fields, evaluate=rng.randrange(2), bid_code=rng.choice([ord("B"), 0, 1]),
                ask_code=rng.choice([ord("S"), 1, 2]))


def build_message(rng, lay, code, size, body=None):
    msg = bytearray(rng.getrandbits(8) for _ in range(size)) if body is None else bytearray(body)
    length = size - lay.adj
    nl = 1 + lay.len_w2
    lb = length.to_bytes(nl, "little" if lay.len_le else "big")
    msg[lay.len_off:lay.len_off + nl] = lb
    nt = 1 + lay.type_w2
    msg[lay.type_off:lay.type_off + nt] = code.to_bytes(nt, "little" if lay.type_le else "big")
    return bytes(msg)


def random_payload(rng, lay, descs, max_bytes=220, small=False):
    payload = bytearray(rng.getrandbits(8) for _ in range(lay.hdr_len))
    while len(payload) < max_bytes:
        d = rng.randrange(32)
        code = lay.codes[d] if rng.random() < 0.85 else rng.getrandbits(16 if lay.type_w2 else 8)
        if small:
            size = 8
        else:
            hi = 512 if lay.len_w2 else 255 + lay.adj
            size = rng.choice([8, 8, 9, 12, 16, 24, 33, rng.randrange(8, 64),
                               rng.randrange(8, min(hi, 300))])
        payload += build_message(rng, lay, code, size)
    return bytes(payload)


def word_cycle(bench, pkt, payload_byte):
    """Bench cycle in which a payload byte is on hp_data."""
    return pkt["first_word"] + (payload_byte + 2) // 4


@cocotb.test()
async def directed_latency(dut):
    """Live and history captures, with the cycle counts the budget relies on."""
    rng = random.Random(11)
    bench = Bench(dut, rng)
    await bench.start()
    lay = Layout(hdr_len=2, len_off=0, type_off=1, codes=[0x41, 0x42] + [0x100] * 30,
                 type_valid=0x3)
    descs = {
        0: Desc([(4, 3, 0, 0, ROLE_INSTR), (16, 7, 0, 1, ROLE_BID_PX), (24, 3, 1, 0, ROLE_BID_QTY)]),
        1: Desc([(2, 3, 0, 0, ROLE_INSTR), (6, 1, 0, 0, ROLE_TRADE_QTY)]),
    }
    lay1 = Layout(hdr_len=0, len_off=0, type_off=7, codes=[0x42] * 32, type_valid=0x1)
    descs1 = {0: Desc([(0, 3, 0, 0, ROLE_INSTR), (4, 3, 1, 0, ROLE_ASK_PX)])}
    bench.write_tables(lay, descs)
    bench.write_tables(Layout(feed=4, codes=lay1.codes), descs1)
    lay1.feed = 4
    bench.idle(20)
    live = build_message(rng, lay, 0x41, 32)
    short = build_message(rng, lay, 0x42, 8)
    bench.add_packet(lay, descs, bytes(2) + live + short)
    hist = build_message(rng, lay1, 0x42, 8)
    bench.add_packet(lay1, descs1, hist + build_message(rng, lay1, 0x42, 8))
    await bench.run()
    bench.check()

    pkt, pkt1 = bench.packets
    # Live: key one cycle after the instrument's last word, record two after the deciding word
    assert bench.keys[0]["cycle"] == word_cycle(bench, pkt, 2 + 7) + 1
    assert bench.recs[0]["cycle"] == word_cycle(bench, pkt, 2 + 27) + 2
    # History: type byte in the deciding field's word, both captured two cycles after it
    head = word_cycle(bench, pkt1, 7)
    assert bench.keys[2]["cycle"] == head + 2
    assert bench.recs[2]["cycle"] == head + 3
    dut._log.info("live key +1, live record +2, history key +2, history record +3 cycles")


@cocotb.test()
async def random_packets(dut):
    """Random layouts, descriptors and packets, including sizes up to 512 bytes."""
    rng = random.Random(5)
    bench = Bench(dut, rng)
    await bench.start()
    for feed in range(6):
        lay = random_layout(rng, feed)
        descs = {d: random_desc(rng, rng.choice([8, 16, 40, 80])) for d in range(32)}
        bench.write_tables(lay, descs)
        bench.idle(300)
        for _ in range(6):
            payload = random_payload(rng, lay, descs, max_bytes=rng.choice([40, 200, 600]))
            bench.add_packet(lay, descs, payload, sop_gap=rng.choice([0, 0, 3]))
            if rng.random() < 0.3:
                bench.add_verdict_only()
        await bench.run()
    bench.check()


@cocotb.test()
async def back_to_back_small(dut):
    """Back-to-back 8-byte messages, every one keyed, at full rate."""
    rng = random.Random(7)
    bench = Bench(dut, rng)
    await bench.start()
    for hdr_len, type_off, feed in [(0, 1, 1), (1, 7, 2), (3, 0, 5), (6, 4, 9)]:
        lay = Layout(hdr_len=hdr_len, len_off=2 if type_off < 2 else 0, type_off=type_off,
                     codes=[0x33] * 32, type_valid=0x1, feed=feed)
        instr_off = 3 if type_off < 2 else 1
        descs = {0: Desc([(instr_off, 1, 0, 0, ROLE_INSTR), (6, 1, 1, 0, ROLE_BID_QTY)])}
        bench.write_tables(lay, descs)
        bench.idle(40)
        payload = bytes(rng.getrandbits(8) for _ in range(hdr_len))
        payload += b"".join(build_message(rng, lay, 0x33, 8) for _ in range(60))
        bench.add_packet(lay, descs, payload)
    await bench.run()
    bench.check()
    assert len(bench.recs) == 240


@cocotb.test()
async def malformed_and_unknown(dut):
    """Bad sizes, trailing bytes, short payloads, fields past the end and unknown types."""
    rng = random.Random(9)
    bench = Bench(dut, rng)
    await bench.start()
    lay = Layout(hdr_len=4, len_off=0, len_w2=1, type_off=2, adj=2, codes=[7, 8, 9] + [0] * 29,
                 type_valid=0x7)
    descs = {0: Desc([(8, 7, 1, 1, ROLE_INSTR), (16, 3, 0, 1, ROLE_ASK_QTY)]),
             1: Desc([(4, 3, 0, 0, ROLE_TRADE_PX), (20, 3, 0, 0, ROLE_BID_QTY)]),
             2: Desc([(3, 0, 0, 0, ROLE_SIDE), (4, 3, 0, 1, ROLE_SIDE_PX),
                      (8, 3, 0, 0, ROLE_SIDE_QTY), (12, 1, 0, 0, ROLE_BID_QTY)],
                     bid_code=ord("B"), ask_code=ord("S"))}
    bench.write_tables(lay, descs)
    bench.idle(20)
    hdr = bytes(4)
    good = build_message(rng, lay, 7, 24)
    past = build_message(rng, lay, 8, 20)
    unknown = build_message(rng, lay, 5, 12)
    side_b = bytearray(build_message(rng, lay, 9, 16))
    side_b[3] = ord("B")
    side_s = bytearray(build_message(rng, lay, 9, 16))
    side_s[3] = ord("S")
    side_x = bytearray(build_message(rng, lay, 9, 16))
    side_x[3] = ord("X")
    tiny = bytearray(build_message(rng, lay, 7, 24))
    tiny[0:2] = (5 - 2).to_bytes(2, "big")
    cases = [
        hdr + good + past + unknown + bytes(side_b) + bytes(side_s) + bytes(side_x) + good,
        hdr + good + bytes(5),
        hdr + good + bytes(tiny),
        hdr + good + build_message(rng, lay, 7, 40)[:30],
        bytes(3),
        bytes(4),
        bytes(9),
    ]
    for payload in cases:
        bench.add_packet(lay, descs, payload)
    await bench.run()
    bench.check()
    assert bench.ev["mal"] >= 6 and bench.ev["unk"] == 1


@cocotb.test()
async def cut_frames(dut):
    """Frames cut short at every byte of a packet: abandons pair with their keys."""
    rng = random.Random(13)
    bench = Bench(dut, rng)
    await bench.start()
    lay = Layout(hdr_len=2, len_off=0, type_off=1, codes=[0x10, 0x11] + [0] * 30, type_valid=0x3)
    descs = {0: Desc([(2, 3, 0, 0, ROLE_INSTR), (12, 3, 0, 0, ROLE_BID_PX)]),
             1: Desc([(9, 0, 0, 0, ROLE_TRADE_QTY)])}
    bench.write_tables(lay, descs)
    bench.idle(20)
    payload = bytes(2) + build_message(rng, lay, 0x10, 20) + build_message(rng, lay, 0x11, 10) + \
        build_message(rng, lay, 0x10, 16)
    for cut in range(0, len(payload)):
        bench.add_packet(lay, descs, payload, cut_after=cut, gap_before_cut=cut % 3, verdict_pass=0)
    await bench.run()
    bench.check()
    assert any(r["kind"] == REC_ABANDON for r in bench.recs)


@cocotb.test()
async def host_port(dut):
    """Table writes and reads back, racing traffic on the same feed."""
    rng = random.Random(17)
    bench = Bench(dut, rng)
    await bench.start()
    lay = random_layout(rng, 7)
    descs = {d: random_desc(rng, 24) for d in range(32)}
    bench.write_tables(lay, descs)
    bench.idle(80)
    for _ in range(4):
        bench.add_packet(lay, descs, random_payload(rng, lay, descs, small=True))
    for d in range(32):
        bench.host_read(TBL_DESC, lay.feed * 32 + d)
    bench.host_read(TBL_TYPES, lay.feed)
    await bench.run()
    bench.check()
    types = 0
    for d, code in enumerate(lay.codes):
        types |= code << (16 * d)
    want = {(TBL_DESC, lay.feed * 32 + d): descs[d].entry() for d in range(32)}
    want[(TBL_TYPES, lay.feed)] = types
    assert len(bench.host_reads) == 33
    for table, index, data in bench.host_reads:
        assert data == want[(table, index)], f"table {table} index {index} read back wrong"
