"""Unit tests of amb_field_extract: framing, type match, fields, keys and records against
the model's extraction functions."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model import amb_extract as X
from model import amb_layout as L

MASK64 = (1 << 64) - 1
FEED_AW = 6
GAP_MIN = 13
SIDE_ROLES = (L.ROLE_SIDE_PX, L.ROLE_SIDE_QTY, L.ROLE_SIDE)
VALUE_NAMES = ("bid_px", "bid_qty", "ask_px", "ask_qty", "trade_px", "trade_qty")
PRESENT_BITS = (L.PRES_BID_PX, L.PRES_BID_QTY, L.PRES_ASK_PX, L.PRES_ASK_QTY,
                L.PRES_TRADE_PX, L.PRES_TRADE_QTY)


# Stimulus
class Feed:
    """One feed's message layout, type codes and descriptors, as the host wrote them."""

    def __init__(self, index, rng, type_off=None, type_w2=None, hdr_len=None):
        self.index = index
        self.rng = rng
        len_w2 = rng.random() < 0.6
        type_w2 = rng.random() < 0.4 if type_w2 is None else type_w2
        len_width = 2 if len_w2 else 1
        type_width = 2 if type_w2 else 1
        if type_off is None:
            type_off = rng.randrange(0, 9 - type_width)
        free = [o for o in range(0, 9 - len_width)
                if o + len_width <= type_off or o >= type_off + type_width]
        len_off = rng.choice(free)
        self.ctx = {
            "feed": index,
            "bank": rng.randrange(2),
            "policy": rng.randrange(2),
            "ts": rng.getrandbits(64),
            "mult": rng.getrandbits(16),
            "keyspace": rng.getrandbits(8),
            "hdr_len": rng.randrange(0, 24) if hdr_len is None else hdr_len,
            "len_off": len_off,
            "len_w2": int(len_w2),
            "len_le": int(len_w2 and rng.random() < 0.5),
            "type_off": type_off,
            "type_w2": int(type_w2),
            "type_le": int(type_w2 and rng.random() < 0.5),
            "len_adj": rng.choice([0, 0, 0, -4, 3, rng.randrange(-16, 17)]),
            "type_valid": 0,
        }
        self.layout = L.unpack(L.FEED_LAYOUT, L.pack_feed(
            hdr_len=self.ctx["hdr_len"], len_offset=len_off, len_w2=self.ctx["len_w2"],
            len_le=self.ctx["len_le"], type_offset=type_off, type_w2=self.ctx["type_w2"],
            type_le=self.ctx["type_le"], len_adjust=self.ctx["len_adj"], type_valid=0))
        self.codes = [0] * 32
        self.descs = {}
        self.desc_entries = {}

    def set_type_valid(self, mask):
        self.ctx["type_valid"] = mask
        self.layout["type_valid"] = mask

    def random_descriptors(self, count=None, max_end=64):
        rng = self.rng
        count = count or rng.randrange(1, 33)
        type_max = 0xFFFF if self.ctx["type_w2"] else 0xFF
        mask = 0
        for d in rng.sample(range(32), count):
            code = rng.randrange(type_max + 1)
            if rng.random() < 0.15 and self.descs:
                code = self.codes[rng.choice(list(self.descs))]
            self.codes[d] = code
            self.set_desc(d, random_desc(rng, max_end))
            mask |= 1 << d
        # an invalid slot holding a live code must never match
        for d in range(32):
            if not (mask >> d) & 1 and rng.random() < 0.2:
                self.codes[d] = rng.randrange(type_max + 1)
        self.set_type_valid(mask)

    def set_desc(self, d, entry):
        self.desc_entries[d] = entry
        self.descs[d] = L.unpack_desc(entry)

    def valid_descs(self):
        return [d for d in range(32) if (self.ctx["type_valid"] >> d) & 1]

    def min_size(self, d):
        ends = [f["offset"] + f["width"] for f in self.descs[d]["fields"]
                if L.ROLE_INSTR <= f["role"] <= L.ROLE_SIDE]
        return max([8] + ends)

    def message(self, d=None, size=None, type_code=None, body=None):
        """Bytes of one message of descriptor d with its length and type fields filled."""
        rng = self.rng
        if d is None and type_code is None:
            d = rng.choice(self.valid_descs())
        if size is None:
            low = self.min_size(d) if d is not None else 8
            size = rng.randrange(low, min(512, low + 24) + 1)
        msg = bytearray(rng.getrandbits(8) for _ in range(size)) if body is None else bytearray(body)
        if d is not None:
            desc = self.descs[d]
            for fld in desc["fields"]:
                if fld["role"] != L.ROLE_SIDE or fld["offset"] + fld["width"] > size:
                    continue
                pick = rng.random()
                code = desc["bid_code"] if pick < 0.4 else desc["ask_code"]
                if pick < 0.8 and code < (1 << (8 * fld["width"])):
                    raw = code.to_bytes(fld["width"], "little" if fld["le"] else "big")
                    msg[fld["offset"]:fld["offset"] + fld["width"]] = raw
        self.put_length(msg, size)
        code = self.codes[d] if type_code is None else type_code
        self.put_type(msg, code)
        return bytes(msg)

    def put_length(self, msg, size):
        width = 2 if self.ctx["len_w2"] else 1
        value = (size - self.ctx["len_adj"]) & ((1 << (8 * width)) - 1)
        raw = value.to_bytes(width, "little" if self.ctx["len_le"] else "big")
        msg[self.ctx["len_off"]:self.ctx["len_off"] + width] = raw

    def put_type(self, msg, code):
        width = 2 if self.ctx["type_w2"] else 1
        raw = (code & ((1 << (8 * width)) - 1)).to_bytes(width, "little" if self.ctx["type_le"] else "big")
        msg[self.ctx["type_off"]:self.ctx["type_off"] + width] = raw

    def header(self):
        return bytes(self.rng.getrandbits(8) for _ in range(self.ctx["hdr_len"]))


def random_field(rng, max_end, role=None):
    width = rng.randrange(1, 9)
    if role is None:
        role = rng.choice([L.ROLE_NONE, L.ROLE_BID_PX, L.ROLE_BID_QTY, L.ROLE_ASK_PX,
                           L.ROLE_ASK_QTY, L.ROLE_TRADE_PX, L.ROLE_TRADE_QTY, L.ROLE_SIDE_PX,
                           L.ROLE_SIDE_QTY, L.ROLE_SIDE, L.ROLE_INSTR, 11, 15])
    if role == L.ROLE_SIDE:
        width = rng.choice([1, 1, 2, 3])
    offset = rng.randrange(0, max(1, max_end - width + 1))
    if role in (L.ROLE_NONE, 11, 15) and rng.random() < 0.3:
        offset = rng.randrange(0, 512)
    return L.desc_field(offset, width, role, le=rng.random() < 0.5, signed=rng.random() < 0.3)


def random_desc(rng, max_end=64):
    fields = [random_field(rng, max_end) for _ in range(8)]
    if rng.random() < 0.85:
        fields[rng.randrange(8)] = random_field(rng, max_end, L.ROLE_INSTR)
    return L.pack_desc(fields, evaluate=rng.random() < 0.7, bid_code=rng.getrandbits(8),
                       ask_code=rng.choice([rng.getrandbits(8), rng.getrandbits(16)]))


class Packet:
    """A payload to drive, with the lane of its first byte and where it is cut."""

    def __init__(self, feed, payload, lane=2, cut=None, verdict=True, empty_cut_word=None):
        self.feed = feed
        self.ctx = dict(feed.ctx)
        self.layout = dict(feed.layout)
        self.codes = list(feed.codes)
        self.descs = dict(feed.descs)
        self.payload = bytes(payload)
        self.lane = lane
        self.cut = cut
        self.verdict = verdict if cut is None else False
        self.empty_cut_word = empty_cut_word

    def fields_of(self, ext):
        if ext.desc is None:
            return ()
        return tuple((n, f["offset"], f["width"], f["role"])
                     for n, f in enumerate(self.descs[ext.desc]["fields"])
                     if L.ROLE_INSTR <= f["role"] <= L.ROLE_SIDE)

    def describe(self, ext):
        """Cut position and field ends of a message, for mismatch reports."""
        if self.cut is None or ext.desc is None:
            return ""
        ends = [(n, f["offset"], f["width"], f["role"])
                for n, f in enumerate(self.descs[ext.desc]["fields"])
                if L.ROLE_INSTR <= f["role"] <= L.ROLE_SIDE]
        return ", cut after %d of %d payload bytes, fields (number, offset, width, role) %s" % (
            self.cut, len(self.payload), ends)

    def expected(self):
        plen = len(self.payload)
        seen = self.payload if self.cut is None else self.payload[:self.cut]

        def desc_of(d):
            return self.descs[d]

        return X.extract_packet(seen, plen, self.layout, self.codes, desc_of)


# Environment
class Env:
    def __init__(self, dut, seed, watchdog_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.watchdog_cycles = watchdog_cycles
        self.keys = []
        self.recs = []
        self.verdicts = []
        self.events = {"msg": 0, "malformed": 0, "unknown_type": 0}
        self.frames = []
        self.errors = []
        self.mid_task = None
        self.event_log = []

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("hp_valid", "hp_data", "hp_be", "hp_sop", "hp_eop", "hp_cut", "hp_match",
                     "hp_verdict_valid", "hp_verdict_pass", "hp_verdict_bank", "ta_fx_req",
                     "ta_we", "ta_table", "ta_index", "ta_wdata"):
            getattr(dut, name).value = 0
        self.drive_ctx({"feed": 0, "bank": 0, "policy": 0, "ts": 0, "mult": 0, "keyspace": 0,
                        "hdr_len": 0, "len_off": 0, "len_w2": 0, "len_le": 0, "type_off": 0,
                        "type_w2": 0, "type_le": 0, "len_adj": 0, "type_valid": 0}, 0)
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        cocotb.start_soon(self._monitor())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)

    async def _watchdog(self):
        for _ in range(self.watchdog_cycles):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if dut.rst_n.value != 1:
                continue
            if dut.fx_key_valid.value == 1:
                self.keys.append({
                    "cycle": self.cycle,
                    "msg": int(dut.fx_key_msg.value),
                    "value": int(dut.fx_key_value.value),
                    "space": int(dut.fx_key_space.value),
                    "bank": int(dut.fx_key_bank.value),
                })
            if dut.fx_rec_valid.value == 1:
                rec = {"cycle": self.cycle}
                for name in ("msg", "kind", "eval", "present", "mult", "feed", "bank",
                             "policy", "ts") + VALUE_NAMES:
                    rec[name] = int(getattr(dut, "fx_rec_" + name).value)
                self.recs.append(rec)
            if dut.fx_verdict_valid.value == 1:
                self.verdicts.append({"cycle": self.cycle,
                                      "pass": int(dut.fx_verdict_pass.value),
                                      "bank": int(dut.fx_verdict_bank.value)})
            for name in ("msg", "malformed", "unknown_type"):
                if getattr(dut, "fx_ev_" + name).value == 1:
                    self.events[name] += 1
                    self.event_log.append((self.cycle, name))

    def drive_ctx(self, ctx, plen):
        dut = self.dut
        dut.hp_ctx_feed.value = ctx["feed"]
        dut.hp_ctx_bank.value = ctx["bank"]
        dut.hp_ctx_policy.value = ctx["policy"]
        dut.hp_ctx_ts.value = ctx["ts"]
        dut.hp_ctx_mult.value = ctx["mult"]
        dut.hp_ctx_keyspace.value = ctx["keyspace"]
        dut.hp_ctx_hdr_len.value = ctx["hdr_len"]
        dut.hp_ctx_len_off.value = ctx["len_off"]
        dut.hp_ctx_len_w2.value = ctx["len_w2"]
        dut.hp_ctx_len_le.value = ctx["len_le"]
        dut.hp_ctx_type_off.value = ctx["type_off"]
        dut.hp_ctx_type_w2.value = ctx["type_w2"]
        dut.hp_ctx_type_le.value = ctx["type_le"]
        dut.hp_ctx_len_adj.value = ctx["len_adj"] & 0x3FF
        dut.hp_ctx_type_valid.value = ctx["type_valid"]
        dut.hp_ctx_plen.value = plen

    async def host(self, table, index, we, entry=0, limit=4000):
        """One host command, held until the one-cycle ack. Returns the read data."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.ta_fx_req.value = 1
        dut.ta_we.value = we
        dut.ta_table.value = table
        dut.ta_index.value = index
        dut.ta_wdata.value = entry
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if dut.fx_ta_ack.value == 1:
                data = int(dut.fx_ta_rdata.value)
                break
        else:
            raise AssertionError("no ack for table %d index %d" % (table, index))
        await RisingEdge(dut.clk)
        dut.ta_fx_req.value = 0
        dut.ta_we.value = 0
        return data

    async def program(self, feed):
        await self.host(L.TBL_TYPES, feed.index, 1, L.pack_types(feed.codes))
        for d, entry in feed.desc_entries.items():
            await self.host(L.TBL_DESC, feed.index * 32 + d, 1, entry)

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def verdict_only(self, passed, bank):
        """A frame that the parser did not forward: a verdict and no data."""
        self.frames.append({"packet": None, "pass": passed, "bank": bank})
        await self._verdict(passed, bank)
        await self.idle(GAP_MIN)

    async def withdrawn(self, feed, plen, lead, host_task=None):
        """A match that the parser takes back: no payload word, then an empty cut word and
        a fail verdict in the next cycle."""
        dut = self.dut
        self.frames.append({"packet": None, "pass": False, "bank": feed.ctx["bank"]})
        # started here, a host command asks in the match cycle
        if host_task is not None:
            self.mid_task = cocotb.start_soon(host_task())
        await RisingEdge(dut.clk)
        self.drive_ctx(feed.ctx, plen)
        dut.hp_match.value = 1
        await RisingEdge(dut.clk)
        dut.hp_match.value = 0
        for _ in range(lead):
            await RisingEdge(dut.clk)
        dut.hp_valid.value = 1
        dut.hp_data.value = self.rng.getrandbits(32)
        dut.hp_be.value = 0
        dut.hp_sop.value = 1
        dut.hp_eop.value = 1
        dut.hp_cut.value = 1
        await RisingEdge(dut.clk)
        dut.hp_valid.value = 0
        dut.hp_sop.value = 0
        dut.hp_eop.value = 0
        dut.hp_cut.value = 0
        dut.hp_verdict_valid.value = 1
        dut.hp_verdict_pass.value = 0
        dut.hp_verdict_bank.value = feed.ctx["bank"]
        await RisingEdge(dut.clk)
        dut.hp_verdict_valid.value = 0
        await self.idle(GAP_MIN)

    async def _verdict(self, passed, bank):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.hp_verdict_valid.value = 1
        dut.hp_verdict_pass.value = int(passed)
        dut.hp_verdict_bank.value = bank
        await RisingEdge(dut.clk)
        dut.hp_verdict_valid.value = 0

    async def send(self, packet, gap=None, match_lead=None, mid_packet=None):
        """Drive hp_match, the payload words and the verdict of one packet."""
        dut = self.dut
        rng = self.rng
        self.frames.append({"packet": packet, "pass": packet.verdict, "bank": packet.ctx["bank"]})
        payload = packet.payload
        plen = len(payload)
        await RisingEdge(dut.clk)
        self.drive_ctx(packet.ctx, plen)
        dut.hp_match.value = 1
        await RisingEdge(dut.clk)
        dut.hp_match.value = 0
        for _ in range(rng.randrange(0, 3) if match_lead is None else match_lead):
            await RisingEdge(dut.clk)

        # Payload words, lane 0 earliest
        stream = bytes(rng.getrandbits(8) for _ in range(packet.lane)) + payload
        stop = len(stream) if packet.cut is None else packet.lane + packet.cut
        words = []
        pos = 0
        while pos < stop:
            chunk = stream[pos:pos + 4]
            be = 0
            for lane in range(4):
                if packet.lane <= pos + lane < stop:
                    be |= 1 << lane
            data = bytearray(chunk) + bytes(rng.getrandbits(8) for _ in range(4 - len(chunk)))
            for lane in range(4):
                if not (be >> lane) & 1 and pos + lane >= stop:
                    data[lane] = rng.getrandbits(8)
            words.append((int.from_bytes(data, "little"), be))
            pos += 4
        # As the parser does it, a cut after a whole word comes on an empty word, because
        # the MAC sees the frame end in the next word. empty_cut_word forces either form.
        empty = packet.empty_cut_word
        if empty is None:
            empty = stop % 4 == 0
        if packet.cut is not None and empty:
            words.append((rng.getrandbits(32), 0))
        for i, (data, be) in enumerate(words):
            dut.hp_valid.value = 1
            dut.hp_data.value = data
            dut.hp_be.value = be
            dut.hp_sop.value = int(i == 0)
            last = i == len(words) - 1
            dut.hp_eop.value = int(last)
            dut.hp_cut.value = int(last and packet.cut is not None)
            if mid_packet is not None and i == len(words) // 2:
                self.mid_task = cocotb.start_soon(mid_packet())
            await RisingEdge(dut.clk)
        dut.hp_valid.value = 0
        dut.hp_sop.value = 0
        dut.hp_eop.value = 0
        dut.hp_cut.value = 0
        dut.hp_be.value = 0
        for _ in range(rng.randrange(0, 3)):
            await RisingEdge(dut.clk)
        await self._verdict(packet.verdict, packet.ctx["bank"])
        await self.idle(GAP_MIN if gap is None else gap)

    # Checking
    def check(self):
        """Compare keys, records, verdicts and events with the model, frame by frame.

        Keys and records are given to the frame whose verdict follows them, so one
        missing or extra record is reported in its own frame only.
        """
        errors = self.errors
        if len(self.verdicts) != len(self.frames):
            errors.append("%d verdicts seen, %d expected" % (len(self.verdicts), len(self.frames)))
        expected_events = {"msg": 0, "malformed": 0, "unknown_type": 0}
        counts = {"keys": 0, "records": 0}
        start = -1
        for i, (frame, verdict) in enumerate(zip(self.frames, self.verdicts)):
            end = verdict["cycle"]
            keys = [k for k in self.keys if start < k["cycle"] < end]
            recs = [r for r in self.recs if start < r["cycle"] < end]
            if any(r["cycle"] == end for r in self.recs) or any(k["cycle"] == end for k in self.keys):
                errors.append("frame %d: verdict shares a cycle with a key or record" % i)
            seen_events = {"msg": 0, "malformed": 0, "unknown_type": 0}
            for cycle, name in self.event_log:
                if start < cycle <= end:
                    seen_events[name] += 1
            start = end
            if (verdict["pass"], verdict["bank"]) != (int(frame["pass"]), frame["bank"]):
                errors.append("frame %d: verdict pass %d bank %d, expected pass %d bank %d" % (
                    i, verdict["pass"], verdict["bank"], frame["pass"], frame["bank"]))
            packet = frame["packet"]
            if packet is None and any(seen_events.values()):
                errors.append("frame %d with no payload: events %s" % (i, seen_events))
            want_keys, want_recs = [], []
            if packet is not None:
                messages, events = packet.expected()
                for name in expected_events:
                    expected_events[name] += events[name]
                if seen_events != events:
                    errors.append("frame %d (lane %d, %d payload bytes, header %d, cut after %s): "
                                  "events %s, expected %s for messages %s" % (
                                      i, packet.lane, len(packet.payload), packet.ctx["hdr_len"],
                                      packet.cut, seen_events, events,
                                      [(e.offset, e.size, e.outcome) for e in messages]))
                for ext in messages:
                    if ext.key_sent:
                        want_keys.append((ext, len(want_recs)))
                    if ext.kind is not None:
                        want_recs.append(ext)
            counts["keys"] += len(keys)
            counts["records"] += len(recs)
            self._compare_frame(i, packet, keys, recs, want_keys, want_recs)

        # Message numbers run on across frames
        for a, b in zip(self.recs, self.recs[1:]):
            if b["msg"] != (a["msg"] + 1) & 0xF:
                errors.append("record message number %d follows %d" % (b["msg"], a["msg"]))
                break
        if self.events != expected_events:
            errors.append("events %s, expected %s" % (self.events, expected_events))
        self.dut._log.info("checked %d keys, %d records, %d verdicts, events %s",
                           counts["keys"], counts["records"], len(self.verdicts), self.events)
        if errors:
            raise AssertionError("%d mismatches:\n  %s" % (len(errors), "\n  ".join(errors[:30])))

    def _compare_frame(self, i, packet, keys, recs, want_keys, want_recs):
        errors = self.errors
        tag = "frame %d" % i
        if packet is not None:
            tag += " (lane %d, %d payload bytes%s)" % (
                packet.lane, len(packet.payload),
                "" if packet.cut is None else ", cut after %d" % packet.cut)
        if len(keys) != len(want_keys) or len(recs) != len(want_recs):
            errors.append("%s: %d keys and %d records, expected %d and %d; expected messages %s" % (
                tag, len(keys), len(recs), len(want_keys), len(want_recs),
                [(e.offset, e.size, e.kind, e.key_sent) + packet.fields_of(e) for e in want_recs]
                if packet is not None else []))
            return
        first = recs[0]["msg"] if recs else 0
        for j, (seen, ext) in enumerate(zip(recs, want_recs)):
            ctx = packet.ctx
            want = {"msg": (first + j) & 0xF, "kind": ext.kind, "feed": ctx["feed"],
                    "bank": ctx["bank"], "policy": ctx["policy"], "ts": ctx["ts"],
                    "mult": ctx["mult"]}
            if ext.kind == L.REC_NORMAL:
                want["eval"] = int(ext.evaluate)
            if ext.kind == L.REC_ABANDON:
                want["present"] = 0
            else:
                want["present"] = ext.record["present"]
                for name, bit in zip(VALUE_NAMES, PRESENT_BITS):
                    if ext.record["present"] & bit:
                        want[name] = ext.record[name] & MASK64
            for name, value in want.items():
                if seen[name] != value:
                    errors.append("%s: record %d (message at %d, size %s%s): %s is 0x%x, expected 0x%x"
                                  % (tag, j, ext.offset, ext.size, packet.describe(ext), name,
                                     seen[name], value))
        for seen, (ext, rec_index) in zip(keys, want_keys):
            want = {"value": ext.key, "space": packet.ctx["keyspace"], "bank": packet.ctx["bank"],
                    "msg": (first + rec_index) & 0xF}
            for name, value in want.items():
                if seen[name] != value:
                    errors.append("%s: key of message at %d: %s is 0x%x, expected 0x%x" % (
                        tag, ext.offset, name, seen[name], value))
            if recs[rec_index]["cycle"] <= seen["cycle"]:
                errors.append("%s: key of message at %d came after its record" % (tag, ext.offset))


def packet_of(feed, rng, count):
    """Header and count messages, now and then of an unknown type or with trailing bytes."""
    msgs = []
    for _ in range(count):
        if rng.random() < 0.08:
            msgs.append(feed.message(type_code=rng.getrandbits(16), size=rng.randrange(8, 40)))
        else:
            msgs.append(feed.message())
    if rng.random() < 0.05:
        msgs.append(bytes(rng.getrandbits(8) for _ in range(rng.randrange(1, 12))))
    return feed.header() + b"".join(msgs)


# Tests
@cocotb.test()
async def random_layouts(dut):
    """Random layouts and messages: every width, byte order, sign and start lane."""
    env = Env(dut, seed=11, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    feeds = []
    for index in rng.sample(range(1 << FEED_AW), 6):
        feed = Feed(index, rng)
        feed.random_descriptors()
        await env.program(feed)
        feeds.append(feed)
    for n in range(160):
        feed = rng.choice(feeds)
        payload = packet_of(feed, rng, rng.randrange(1, 6))
        lane = rng.choice([2, 2, 0, 1, 3])
        await env.send(Packet(feed, payload, lane=lane, verdict=rng.random() < 0.8))
        if n % 40 == 39:
            await env.verdict_only(rng.random() < 0.5, rng.randrange(2))
    await env.idle(40)
    env.check()


@cocotb.test()
async def type_offsets_and_early_fields(dut):
    """Type fields at offsets 0 to 7 of both widths, with fields that end before the
    descriptor is read, at every start lane."""
    env = Env(dut, seed=12, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    index = 0
    for type_w2 in (0, 1):
        for type_off in range(0, 9 - (2 if type_w2 else 1)):
            feed = Feed(index, rng, type_off=type_off, type_w2=bool(type_w2))
            index += 1
            # instrument and a price in the first bytes, a quantity right after the type
            fields = [
                L.desc_field(rng.randrange(0, 3), rng.randrange(1, 6), L.ROLE_INSTR,
                             le=rng.random() < 0.5),
                L.desc_field(rng.randrange(0, 4), rng.randrange(1, 5), L.ROLE_BID_PX,
                             signed=True),
                L.desc_field(type_off + 1, rng.randrange(1, 8), L.ROLE_ASK_QTY),
            ]
            feed.codes[3] = rng.getrandbits(16 if type_w2 else 8)
            feed.set_desc(3, L.pack_desc(fields, evaluate=True))
            feed.codes[9] = rng.getrandbits(16 if type_w2 else 8)
            feed.set_desc(9, L.pack_desc([L.desc_field(0, 1, L.ROLE_TRADE_QTY)]))
            feed.set_type_valid((1 << 3) | (1 << 9))
            await env.program(feed)
            for lane in range(4):
                # some sizes are too short for descriptor 3 and count as malformed
                payload = feed.header() + b"".join(
                    feed.message(d=rng.choice([3, 3, 9]), size=rng.choice([8, 9, 16, 17]))
                    for _ in range(rng.randrange(1, 5)))
                await env.send(Packet(feed, payload, lane=lane))
    await env.idle(40)
    env.check()


@cocotb.test()
async def back_to_back_short_messages(dut):
    """Maximum-size packets of back-to-back 8-byte messages, keyed and unkeyed."""
    env = Env(dut, seed=13, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    feed = Feed(5, rng, type_off=7, hdr_len=2)
    feed.codes[0] = 0x21
    feed.codes[1] = 0x22
    feed.set_desc(0, L.pack_desc([L.desc_field(1, 4, L.ROLE_INSTR),
                                  L.desc_field(5, 2, L.ROLE_BID_PX, signed=True)],
                                 evaluate=True))
    feed.set_desc(1, L.pack_desc([L.desc_field(0, 8, L.ROLE_TRADE_PX)]))
    feed.set_type_valid(0b11)
    await env.program(feed)
    for lane in (2, 0, 1, 3):
        payload = feed.header() + b"".join(
            feed.message(d=rng.choice([0, 0, 1]), size=8) for _ in range(180))
        await env.send(Packet(feed, payload, lane=lane))
    await env.idle(40)
    env.check()


@cocotb.test()
async def field_straddles_packet_end(dut):
    """A field that straddles two words and ends on the packet's last byte, at every lane."""
    env = Env(dut, seed=14, watchdog_cycles=100000)
    await env.start()
    rng = env.rng
    feed = Feed(7, rng, type_off=0, type_w2=False, hdr_len=0)
    feed.ctx["len_off"], feed.layout["len_offset"] = 1, 1
    feed.ctx["len_w2"], feed.layout["len_w2"] = 1, 1
    feed.ctx["len_le"], feed.layout["len_le"] = 0, 0
    feed.ctx["len_adj"], feed.layout["len_adjust"] = 0, 0
    for width in range(1, 9):
        for le in (0, 1):
            feed.codes[0] = 0x40 + width
            feed.set_desc(0, L.pack_desc([
                L.desc_field(3, 2, L.ROLE_INSTR),
                L.desc_field(24 - width, width, L.ROLE_ASK_PX, le=bool(le), signed=True),
                L.desc_field(24 - width, width, L.ROLE_TRADE_QTY, le=bool(le), signed=True),
            ]))
            feed.set_type_valid(1)
            await env.program(feed)
            for lane in range(4):
                payload = feed.message(d=0, size=24)
                await env.send(Packet(feed, payload, lane=lane))
    await env.idle(40)
    env.check()


@cocotb.test()
async def cut_packets(dut):
    """Packets cut short at every byte position, with and without an empty last word."""
    env = Env(dut, seed=15, watchdog_cycles=300000)
    await env.start()
    rng = env.rng
    feeds = []
    for index in (1, 2, 3):
        feed = Feed(index, rng)
        feed.random_descriptors(max_end=32)
        await env.program(feed)
        feeds.append(feed)
    for n in range(150):
        feed = rng.choice(feeds)
        payload = packet_of(feed, rng, rng.randrange(1, 4))
        cut = rng.randrange(1, len(payload)) if len(payload) > 1 else 1
        await env.send(Packet(feed, payload, lane=rng.choice([2, 0, 1, 3]), cut=cut,
                              empty_cut_word=rng.choice([True, False, None, None, None])))
        # a whole packet after each cut one shows that nothing is left over
        await env.send(Packet(feed, packet_of(feed, rng, 2), lane=2))
    await env.idle(40)
    env.check()


@cocotb.test()
async def malformed_and_unknown(dut):
    """Bad sizes, trailing bytes, short payloads, fields past the end and unknown types."""
    env = Env(dut, seed=16, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    feed = Feed(9, rng, type_off=2, type_w2=False, hdr_len=3)
    feed.codes[4] = 0x51
    feed.codes[6] = 0x51
    feed.codes[8] = 0x52
    feed.set_desc(4, L.pack_desc([L.desc_field(4, 4, L.ROLE_INSTR),
                                  L.desc_field(8, 4, L.ROLE_BID_QTY)]))
    feed.set_desc(6, L.pack_desc([L.desc_field(4, 4, L.ROLE_INSTR)]))
    feed.set_desc(8, L.pack_desc([L.desc_field(4, 4, L.ROLE_INSTR),
                                  L.desc_field(30, 4, L.ROLE_ASK_PX),
                                  L.desc_field(400, 8, L.ROLE_NONE)]))
    feed.set_type_valid((1 << 4) | (1 << 6) | (1 << 8))
    await env.program(feed)
    good = feed.message(d=4, size=12)
    cases = [
        good + feed.message(d=4, size=12),
        good + feed.message(d=8, size=20) + good,
        good + feed.message(d=8, size=34),
        good + feed.message(type_code=0x53, size=16) + good,
        good + bytes([0, 0, 0]),
        good + feed.message(d=4, size=12)[:11],
    ]
    bad_small = bytearray(good)
    feed.put_length(bad_small, 7)
    cases.append(bytes(bad_small) + good)
    big = bytearray(feed.message(d=4, size=520))
    cases.append(good + bytes(big))
    feed.put_length(big, 513)
    cases.append(good + bytes(big[:513]))
    for body in cases:
        for lane in (2, 1):
            await env.send(Packet(feed, feed.header() + body, lane=lane))
    # payload shorter than the packet header
    await env.send(Packet(feed, b"\x01\x02", lane=2))
    await env.idle(40)
    env.check()


@cocotb.test()
async def withdrawn_match(dut):
    """A match taken back before its first payload word counts nothing, whatever its UDP
    length, and leaves the type codes of the next packet and a host read alone."""
    env = Env(dut, seed=19, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    feed = Feed(21, rng, type_off=1, type_w2=False, hdr_len=12)
    feed.codes[2] = 0x33
    feed.set_desc(2, L.pack_desc([L.desc_field(4, 4, L.ROLE_INSTR),
                                  L.desc_field(8, 4, L.ROLE_BID_PX)], evaluate=True))
    feed.set_type_valid(1 << 2)
    await env.program(feed)
    # the same code on another descriptor, so a packet framed with these codes shows it
    other = Feed(22, rng, type_off=1, type_w2=False, hdr_len=12)
    other.codes[5] = 0x33
    other.set_desc(5, L.pack_desc([L.desc_field(0, 8, L.ROLE_INSTR)]))
    other.set_type_valid(1 << 5)
    await env.program(other)
    plens = list(range(0, 12)) + [12, 13, 19, 20, 64, 1000]
    for n, plen in enumerate(plens):
        for lead in (0, 1):
            host_task = None
            if n % 3 == 0:
                async def host_task():
                    data = await env.host(L.TBL_TYPES, feed.index, 0)
                    if data != L.pack_types(feed.codes):
                        env.errors.append("TYPES %d read 0x%x during a withdrawn match" % (
                            feed.index, data))
            await env.withdrawn(other, plen, lead, host_task=host_task)
            if env.mid_task is not None:
                await env.mid_task
                env.mid_task = None
            payload = feed.header() + b"".join(feed.message(d=2, size=16) for _ in range(2))
            await env.send(Packet(feed, payload, lane=2), match_lead=0)
    await env.idle(40)
    env.check()


@cocotb.test()
async def table_readback_and_timing(dut):
    """TYPES and DESC read back as written, and a TYPES write during a packet applies
    from the next packet."""
    env = Env(dut, seed=17, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    desc_mask = L.layout_mask(L.DESC_LAYOUT)
    for _ in range(20):
        index = rng.randrange(64)
        codes = [rng.getrandbits(16) for _ in range(32)]
        await env.host(L.TBL_TYPES, index, 1, L.pack_types(codes))
        data = await env.host(L.TBL_TYPES, index, 0)
        if data != L.pack_types(codes):
            env.errors.append("TYPES %d read back 0x%x" % (index, data))
        slot = rng.randrange(64 * 32)
        entry = rng.getrandbits(512)
        await env.host(L.TBL_DESC, slot, 1, entry)
        data = await env.host(L.TBL_DESC, slot, 0)
        if data & desc_mask != entry & desc_mask:
            env.errors.append("DESC %d read back 0x%x, wrote 0x%x" % (slot, data, entry))
        if data & ~desc_mask & ((1 << 512) - 1):
            env.errors.append("DESC %d reads unlisted bits 0x%x" % (slot, data & ~desc_mask))

    feed = Feed(33, rng, type_off=0, type_w2=False, hdr_len=0)
    feed.codes[0] = 0x10
    feed.set_desc(0, L.pack_desc([L.desc_field(2, 2, L.ROLE_INSTR)]))
    feed.set_type_valid(1)
    await env.program(feed)
    payload = b"".join(feed.message(d=0, size=16) for _ in range(30))
    first = Packet(feed, payload)
    new_codes = list(feed.codes)
    new_codes[0] = 0x11

    async def rewrite():
        await env.host(L.TBL_TYPES, feed.index, 1, L.pack_types(new_codes))

    await env.send(first, mid_packet=rewrite, gap=60)
    await env.mid_task
    feed.codes = new_codes
    second = Packet(feed, payload)
    await env.send(second)
    await env.idle(40)
    env.check()


@cocotb.test()
async def cut_inside_word(dut):
    """A cut whose last word carries the instrument field's last byte, at every lane and
    every position in the word: the key goes out and an abandon record follows."""
    env = Env(dut, seed=18, watchdog_cycles=100000)
    await env.start()
    rng = env.rng
    feed = Feed(11, rng, type_off=2, type_w2=False, hdr_len=0)
    feed.codes[0] = 0x61
    feed.set_desc(0, L.pack_desc([L.desc_field(4, 4, L.ROLE_INSTR),
                                  L.desc_field(30, 4, L.ROLE_ASK_QTY)]))
    feed.set_type_valid(1)
    await env.program(feed)
    for lane in range(4):
        for extra in range(4):
            payload = feed.header() + feed.message(d=0, size=40)
            await env.send(Packet(feed, payload, lane=lane, cut=8 + extra,
                                  empty_cut_word=False))
    await env.idle(40)
    env.check()


@cocotb.test()
async def two_byte_codes_one_bit_apart(dut):
    """Type 0x0000 and the sixteen codes with one bit set, each with its own descriptor.
    Any 8-bit map of the 16 type bits would merge several of them."""
    env = Env(dut, seed=14, watchdog_cycles=200000)
    await env.start()
    rng = env.rng
    feed = Feed(7, rng, type_off=2, type_w2=True, hdr_len=8)
    codes = [0x0000] + [1 << bit for bit in range(16)]
    mask = 0
    for d, code in enumerate(codes):
        feed.codes[d] = code
        # each type puts a quantity of its own width at its own offset
        fields = [
            L.desc_field(8, 8, L.ROLE_INSTR),
            L.desc_field(16 + (d % 8), 1 + (d % 4), L.ROLE_BID_QTY),
            L.desc_field(28, 1 + (d // 4), L.ROLE_ASK_QTY),
        ]
        feed.set_desc(d, L.pack_desc(fields, evaluate=True))
        mask |= 1 << d
    feed.set_type_valid(mask)
    await env.program(feed)
    for _ in range(12):
        picks = [rng.randrange(len(codes)) for _ in range(rng.randrange(1, 6))]
        payload = feed.header() + b"".join(feed.message(d=d, size=40) for d in picks)
        await env.send(Packet(feed, payload, lane=rng.choice([0, 1, 2, 3])))
    await env.idle(40)
    env.check()
