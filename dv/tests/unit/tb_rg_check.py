"""Unit testbench of amb_rg_check."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

MASK64 = (1 << 64) - 1
MASK48 = (1 << 48) - 1
SESSIONS = 32

# Reason codes
KILL, DESC, NO_INSTR, RESTRICTED, SIDE, QTY, COLLAR, NOTIONAL = range(15, 23)
OPEN, POSITION, RATE = 23, 24, 25

# Cycles after the record
PRICE_AT = 2
STATE_AT = 5
RESULT_AT = 8

RATE_REFILL_LSB = 176
RATE_BURST_LSB = 192


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def base_record(**fields):
    """A buy of 100 at 1000 on instrument 7 that passes every check."""
    rec = dict(msg=0, frame=0, abandon=0, msg_index=0, cls=0, session=0, desc_ok=1,
               side_ok=1, buy=1, qty=100, qty_ok=1, price=1000,
               hit=1, index=7, enable=1, ref_valid=1, max_qty=1000, ref_price=1000,
               buy_band=50, sell_band=50, max_notional=10**9, max_open_buy=10**6,
               max_open_sell=10**6, max_long=10**6, max_short=10**6, open_buy=0,
               open_sell=0, position=0)
    rec.update(fields)
    return rec


def order_reason(rec, kill):
    """First failing per-order check, in the specified order."""
    hit = rec["hit"]
    buy = rec["side_ok"] and rec["buy"]
    sell = rec["side_ok"] and not rec["buy"]
    q = rec["qty"]
    p = to_signed(rec["price"], 64)
    ref = to_signed(rec["ref_price"], 64)
    if kill:
        return KILL
    if not rec["desc_ok"]:
        return DESC
    if not hit:
        return NO_INSTR
    if not rec["enable"]:
        return RESTRICTED
    if not rec["side_ok"]:
        return SIDE
    if not rec["qty_ok"] or q > rec["max_qty"]:
        return QTY
    if (not rec["ref_valid"] or (buy and p > ref + rec["buy_band"])
            or (sell and p < ref - rec["sell_band"])):
        return COLLAR
    if min(abs(p) * q, MASK64) > rec["max_notional"]:
        return NOTIONAL
    return 0


def cumul_reason(rec, rate_fail):
    """First failing cumulative check, in the specified order."""
    buy = rec["side_ok"] and rec["buy"]
    sell = rec["side_ok"] and not rec["buy"]
    q = rec["qty"]
    pos = to_signed(rec["position"], 48)
    # Open and position need the descriptor, quantity and side that make a charge
    if rec["hit"] and rec["qty_ok"] and rec["desc_ok"]:
        if (buy and rec["open_buy"] + q > rec["max_open_buy"]) or (
                sell and rec["open_sell"] + q > rec["max_open_sell"]):
            return OPEN
        if (buy and pos + rec["open_buy"] + q > rec["max_long"]) or (
                sell and pos - rec["open_sell"] - q < -rec["max_short"]):
            return POSITION
    if rate_fail:
        return RATE
    return 0


class Buckets:
    """Token buckets by the rules of the specification, one step per clock cycle."""

    def __init__(self):
        self.refill = [0] * SESSIONS
        self.burst = [0] * SESSIONS
        self.tokens = [0] * SESSIONS
        self.count = [0] * SESSIONS
        self.pending = [0] * SESSIONS

    def rate_fails(self, session):
        return self.refill[session] != 0 and self.tokens[session] <= self.pending[session]

    def step(self, load=None, checks=(), release=None):
        """Advance one cycle. load is (session, refill, burst), release (session, count, commit)."""
        for s in range(SESSIONS):
            if load and load[0] == s:
                # The write's access cycle, one before the load, is the first counted cycle
                self.refill[s], self.burst[s] = load[1], load[2]
                self.tokens[s] = load[2]
                self.count[s] = 1
            else:
                tick = self.refill[s] != 0 and self.count[s] + 1 >= self.refill[s]
                take = 0
                if release and release[0] == s and release[2] and self.refill[s] != 0:
                    take = release[1]
                # A refill and a take in one cycle: the refill first, capped at the burst
                self.tokens[s] = max(0, min(self.burst[s], self.tokens[s] + tick) - take)
                self.count[s] = 0 if (tick or self.refill[s] == 0) else self.count[s] + 1
        for s in checks:
            self.pending[s] += 1
        if release:
            self.pending[release[0]] -= release[1]
            assert self.pending[release[0]] >= 0


class Bench:
    """Drives records, prices, state records, kill, tokens and session writes by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.records = {}
        self.kill = {}
        self.tokens = {}
        self.port_sessions = {}
        self.loads = {}
        self.model = Buckets()
        self.expected = {}
        self.seen = []
        self.checked = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        dut.rst_n.value = 0
        for name in ("rx_rec_valid", "rv_tok_valid", "rr_rc_req", "rr_kill_active", "ps_rec_valid",
                     "rs_valid"):
            getattr(dut, name).value = 0
        dut.rr_tbl_we.value = 1
        dut.rr_tbl_table.value = 0
        dut.rr_tbl_index.value = 0
        dut.rr_tbl_wdata.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def add(self, cycle, rec):
        assert cycle not in self.records, "one record per cycle"
        self.records[cycle] = rec

    def session_write(self, cycle, session, refill, burst):
        self.loads[cycle] = (session, refill, burst)

    def tok(self, cycle, session, count, commit, port_session=None):
        """A frame verdict for `count` records of `session`. port_session is what the frame
        record carries on rv_tok_session when it differs from the records' session."""
        self.tokens[cycle] = (session, count, commit)
        if port_session is not None:
            self.port_sessions[cycle] = port_session

    def release_in_frames(self, size=8):
        """Release the pending tokens of every run of `size` records, as frame verdicts do."""
        by_session = {}
        for cycle in sorted(self.records):
            by_session.setdefault(self.records[cycle]["session"], []).append(cycle)
        for session, cycles in by_session.items():
            for n in range(0, len(cycles), size):
                chunk = cycles[n:n + size]
                at = chunk[-1] + 9
                while at in self.tokens:
                    at += 1
                self.tok(at, session, len(chunk), 0)

    def _drive(self, c):
        dut = self.dut
        rec = self.records.get(c)
        dut.rx_rec_valid.value = 1 if rec else 0
        if rec:
            dut.rx_rec_msg.value = rec["msg"]
            dut.rx_rec_frame.value = rec["frame"]
            dut.rx_rec_abandon.value = rec["abandon"]
            dut.rx_rec_msg_index.value = rec["msg_index"]
            dut.rx_rec_class.value = rec["cls"]
            dut.rx_rec_session.value = rec["session"]
            dut.rx_rec_desc_ok.value = rec["desc_ok"]
            dut.rx_rec_side_ok.value = rec["side_ok"]
            dut.rx_rec_buy.value = rec["buy"]
            dut.rx_rec_qty.value = rec["qty"]
            dut.rx_rec_qty_ok.value = rec["qty_ok"]
        rec = self.records.get(c - PRICE_AT)
        dut.ps_rec_valid.value = 1 if rec else 0
        if rec:
            dut.ps_rec_msg.value = rec["msg"]
            dut.ps_rec_price.value = rec["price"] & MASK64
        rec = self.records.get(c - STATE_AT)
        dut.rs_valid.value = 1 if rec else 0
        if rec:
            hit = rec["hit"]
            dut.rs_msg.value = rec["msg"]
            dut.rs_hit.value = hit
            dut.rs_index.value = rec["index"] if hit else 0
            for name in ("enable", "ref_valid", "max_qty", "buy_band", "sell_band", "max_notional",
                         "max_open_buy", "max_open_sell", "max_long", "max_short"):
                getattr(dut, "rs_lim_" + name).value = rec[name] if hit else 0
            dut.rs_lim_ref_price.value = (rec["ref_price"] & MASK64) if hit else 0
            dut.rs_open_buy.value = rec["open_buy"] if hit else 0
            dut.rs_open_sell.value = rec["open_sell"] if hit else 0
            dut.rs_position.value = (rec["position"] & MASK48) if hit else 0
        dut.rr_kill_active.value = self.kill.get(c, 0)
        tok = self.tokens.get(c)
        dut.rv_tok_valid.value = 1 if tok else 0
        if tok:
            dut.rv_tok_session.value, dut.rv_tok_count.value, dut.rv_tok_commit.value = tok
            if c in self.port_sessions:
                dut.rv_tok_session.value = self.port_sessions[c]

    async def run(self, cycles):
        """Run to cycle `cycles` plus the pipeline depth, comparing every result."""
        dut = self.dut
        end = max(list(self.records) + [0]) + RESULT_AT + 4
        end = max(end, cycles)
        load_at = None
        ack_at = None
        for c in range(end):
            self._drive(c)
            load = None
            # Session write: loaded in the first cycle of the request, which stays up
            # through the ack cycle
            if c in self.loads and load_at is None:
                load_at = c
                ack_at = None
                session, refill, burst = self.loads[c]
                word = (refill << RATE_REFILL_LSB) | (burst << RATE_BURST_LSB)
                dut.rr_tbl_index.value = session
                dut.rr_tbl_wdata.value = word
                load = self.loads[c]
            dut.rr_rc_req.value = 1 if load_at is not None else 0
            # Model results for records whose state record is in this cycle
            checks = []
            rec = self.records.get(c - STATE_AT)
            if rec:
                rate = self.model.rate_fails(rec["session"])
                kill = self.kill.get(c, 0)
                if rec["abandon"]:
                    want = (0, 0)
                else:
                    want = (order_reason(rec, kill), cumul_reason(rec, rate))
                self.expected[c - STATE_AT + RESULT_AT] = (rec["msg"], rec["frame"], rec["msg_index"],
                                                          rec["cls"], rec["hit"],
                                                          rec["index"] if rec["hit"] else 0) + want
                checks.append(rec["session"])
            self.model.step(load=load, checks=checks, release=self.tokens.get(c))
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = c + 1
            if int(dut.rc_tbl_ack.value):
                assert load_at is not None and now == load_at + 1, "session write ack at %d" % now
                ack_at = now
            if int(dut.rc_res_valid.value):
                got = (int(dut.rc_res_msg.value), int(dut.rc_res_frame.value),
                       int(dut.rc_res_msg_index.value), int(dut.rc_res_class.value),
                       int(dut.rc_res_hit.value), int(dut.rc_res_index.value),
                       int(dut.rc_res_order_reason.value), int(dut.rc_res_cumul_reason.value))
                assert now in self.expected, "unexpected result in cycle %d: %s" % (now, got)
                want = self.expected.pop(now)
                assert got == want, "cycle %d: got %s, want %s" % (now, got, want)
                passed = int(dut.rc_ev_check_pass.value)
                failed = int(dut.rc_ev_check_fail.value)
                rec = self.records[now - RESULT_AT]
                if rec["abandon"]:
                    assert (passed, failed) == (0, 0)
                else:
                    bad = want[6] != 0 or want[7] != 0
                    assert (passed, failed) == (int(not bad), int(bad)), "check events at %d" % now
                self.checked += 1
            else:
                assert now not in self.expected, "missing result in cycle %d" % now
                assert int(dut.rc_ev_check_pass.value) == 0
                assert int(dut.rc_ev_check_fail.value) == 0
            await FallingEdge(dut.clk)
            if ack_at is not None and c + 1 > ack_at:
                load_at = None
                ack_at = None
        assert not self.expected, "results never seen: %s" % sorted(self.expected)
        assert self.checked == len(self.records)


def variants_at_limit():
    """Records at each limit, and one step inside and outside it, with the reason expected."""
    out = []
    # Quantity against MAX_QTY and the raw range
    for q, want in ((999, 0), (1000, 0), (1001, QTY)):
        out.append((base_record(qty=q, max_open_buy=10**6), want))
    out.append((base_record(qty=0, qty_ok=0), QTY))
    out.append((base_record(qty=(1 << 32) - 1, max_qty=(1 << 32) - 1, max_notional=MASK64,
                            max_open_buy=MASK48, max_long=MASK48), 0))
    # Collar for a buy above and a sell below
    for p, want in ((1049, 0), (1050, 0), (1051, COLLAR)):
        out.append((base_record(price=p), want))
    for p, want in ((951, 0), (950, 0), (949, COLLAR)):
        out.append((base_record(price=p, buy=0), want))
    # Notional at MAX_NOTIONAL
    for m, want in ((100 * 1000 + 1, 0), (100 * 1000, 0), (100 * 1000 - 1, NOTIONAL)):
        out.append((base_record(max_notional=m), want))
    # Negative prices use their magnitude
    out.append((base_record(price=-1000 & MASK64, ref_price=-1000 & MASK64, max_notional=100000), 0))
    out.append((base_record(price=-1000 & MASK64, ref_price=-1000 & MASK64, max_notional=99999),
                NOTIONAL))
    return out


def cumulative_at_limit():
    out = []
    # Open buy and open sell
    for ob, want in ((899, 0), (900, 0), (901, OPEN)):
        out.append((base_record(open_buy=ob, max_open_buy=1000), want))
    for os_, want in ((899, 0), (900, 0), (901, OPEN)):
        out.append((base_record(buy=0, price=1000, open_sell=os_, max_open_sell=1000), want))
    # Long position, position + open buy + q against MAX_LONG
    for pos, want in ((399, 0), (400, 0), (401, POSITION)):
        out.append((base_record(position=pos, open_buy=500, max_long=1000), want))
    # Short position, position - open sell - q against -MAX_SHORT
    for pos, want in ((-399, 0), (-400, 0), (-401, POSITION)):
        out.append((base_record(buy=0, position=pos & MASK48, open_sell=500, max_short=1000), want))
    return out


async def run_directed(dut, items, spacing):
    bench = Bench(dut)
    await bench.start()
    cycle = 2
    for n, (rec, want) in enumerate(items):
        rec["msg"] = n & 15
        rec["msg_index"] = n % 300
        bench.add(cycle, rec)
        got = order_reason(rec, 0) or cumul_reason(rec, False)
        assert got == want, "model gives %d for directed case %d, list says %d" % (got, n, want)
        cycle += spacing
    bench.release_in_frames()
    await bench.run(cycle)
    return bench


@cocotb.test()
async def order_limits(dut):
    await run_directed(dut, variants_at_limit(), spacing=3)


@cocotb.test()
async def cumulative_limits(dut):
    await run_directed(dut, cumulative_at_limit(), spacing=1)


@cocotb.test()
async def each_reason(dut):
    """One record per reason, every other check passing, back to back."""
    bench = Bench(dut)
    await bench.start()
    cases = [
        (base_record(desc_ok=0), DESC),
        (base_record(hit=0), NO_INSTR),
        (base_record(enable=0), RESTRICTED),
        (base_record(side_ok=0), SIDE),
        (base_record(qty_ok=0, qty=0), QTY),
        (base_record(ref_valid=0), COLLAR),
        (base_record(max_notional=5), NOTIONAL),
        (base_record(max_open_buy=99), OPEN),
        (base_record(max_long=99), POSITION),
        (base_record(), 0),
        (base_record(cls=1, msg_index=511), 0),
    ]
    cycle = 2
    for n, (rec, want) in enumerate(cases):
        rec["msg"] = n
        bench.add(cycle, rec)
        assert (order_reason(rec, 0) or cumul_reason(rec, False)) == want
        cycle += 1
    # Kill is judged in the record's cycle E + 5 only
    for offset in (4, 5, 6):
        rec = base_record(msg=offset)
        bench.add(cycle, rec)
        bench.kill[cycle + offset] = 1
        cycle += 10
    # RATE on a session with no tokens
    bench.session_write(cycle, 3, 10, 0)
    bench.add(cycle + 4, base_record(session=3, msg=9))
    cycle += 20
    await bench.run(cycle)


@cocotb.test()
async def first_reason_order(dut):
    """Several failing checks at once report the lowest code of each kind."""
    rng = random.Random(5)
    bench = Bench(dut)
    await bench.start()
    cycle = 2
    faults = [dict(desc_ok=0), dict(hit=0), dict(enable=0), dict(side_ok=0), dict(qty_ok=0),
              dict(ref_valid=0), dict(max_notional=1), dict(max_open_buy=0, max_open_sell=0),
              dict(max_long=0, max_short=0)]
    for n in range(200):
        fields = {}
        for fault in rng.sample(faults, rng.randrange(1, 5)):
            fields.update(fault)
        fields["buy"] = rng.getrandbits(1)
        if not fields["buy"]:
            fields["price"] = 1000
        rec = base_record(msg=n & 15, **fields)
        bench.add(cycle, rec)
        if rng.random() < 0.1:
            bench.kill[cycle + STATE_AT] = 1
        cycle += rng.choice((1, 1, 2, 5))
    bench.release_in_frames()
    await bench.run(cycle)


@cocotb.test()
async def saturation(dut):
    """Notional, band and position sums at the ends of their ranges."""
    top = (1 << 63) - 1
    cases = [
        # |p| * q past 2^64 - 1 saturates, so it passes only the largest MAX_NOTIONAL
        base_record(price=top, ref_price=top, qty=(1 << 32) - 1, max_qty=(1 << 32) - 1,
                    max_notional=MASK64),
        base_record(price=top, ref_price=top, qty=(1 << 32) - 1, max_qty=(1 << 32) - 1,
                    max_notional=MASK64 - 1),
        base_record(price=1 << 63, ref_price=1 << 63, qty=2, max_notional=MASK64),
        base_record(price=1 << 63, ref_price=1 << 63, qty=1, max_notional=(1 << 63) - 1),
        base_record(price=1 << 63, ref_price=1 << 63, qty=1, max_notional=1 << 63),
        # Exactly 2^64 - 1 and one short of it
        base_record(price=0xFFFFFFFF, qty=0xFFFFFFFF + 0, ref_price=0xFFFFFFFF, max_qty=(1 << 32) - 1,
                    max_notional=0xFFFFFFFF * 0xFFFFFFFF),
        base_record(price=0xFFFFFFFF, qty=0xFFFFFFFF, ref_price=0xFFFFFFFF, max_qty=(1 << 32) - 1,
                    max_notional=0xFFFFFFFF * 0xFFFFFFFF - 1),
        # Bands that pass the 64-bit range
        base_record(price=top, ref_price=top, buy_band=MASK64, max_notional=MASK64),
        base_record(buy=0, price=1 << 63, ref_price=1 << 63, sell_band=MASK64, max_notional=MASK64),
        base_record(buy=0, price=1 << 63, ref_price=(1 << 63) + 1, sell_band=0, max_notional=MASK64),
        base_record(price=top, ref_price=(1 << 63), buy_band=MASK64, max_notional=MASK64),
        # Position and open sums at the ends of 48 bits, and pending sums past them
        base_record(position=(1 << 47) - 1, open_buy=(1 << 50) - 1, max_open_buy=MASK48,
                    max_long=MASK48),
        base_record(buy=0, position=1 << 47, open_sell=(1 << 50) - 1, max_open_sell=MASK48,
                    max_short=MASK48),
        base_record(position=-(1 << 47) & MASK48, open_buy=MASK48 - 100, max_open_buy=MASK48,
                    max_long=0),
        base_record(position=-(1 << 47) & MASK48, open_buy=(1 << 47) - 100, max_open_buy=MASK48,
                    max_long=0),
        base_record(position=-(1 << 47) & MASK48, open_buy=(1 << 47) - 101, max_open_buy=MASK48,
                    max_long=0),
        base_record(buy=0, position=(1 << 47) - 1, open_sell=MASK48, max_open_sell=MASK48,
                    max_short=MASK48),
        base_record(buy=0, position=(1 << 47) - 1, open_sell=MASK48 - 100 + 2, max_open_sell=MASK48,
                    max_short=MASK48),
        base_record(open_buy=MASK48, max_open_buy=MASK48, max_long=MASK48),
        base_record(qty=100, open_buy=MASK48 - 100, max_open_buy=MASK48, max_long=MASK48),
    ]
    items = []
    for rec in cases:
        items.append((rec, order_reason(rec, 0) or cumul_reason(rec, False)))
    await run_directed(dut, items, spacing=1)


@cocotb.test()
async def tokens(dut):
    """Burst, refill, pending tokens, release, take on commit and the session write fill."""
    bench = Bench(dut)
    await bench.start()
    # Session 1: burst 3, one token every 20 cycles
    bench.session_write(2, 1, 20, 3)
    cycle = 10
    # Five messages of one frame: three pass, two fail RATE
    for n in range(5):
        bench.add(cycle + n, base_record(session=1, msg=n, frame=1))
    # The frame commits at its verdict, taking five tokens from three (floored at zero)
    bench.tok(cycle + 14, 1, 5, 1)
    # The next frame: no tokens until a refill
    for n in range(2):
        bench.add(cycle + 16 + n, base_record(session=1, msg=5 + n, frame=2))
    bench.tok(cycle + 30, 1, 2, 0)
    # After refills, a discard returns its pending tokens without taking any
    for n in range(3):
        bench.add(cycle + 60 + 3 * n, base_record(session=1, msg=n, frame=3))
    bench.tok(cycle + 75, 1, 3, 0)
    for n in range(3):
        bench.add(cycle + 80 + n, base_record(session=1, msg=8 + n, frame=0))
    bench.tok(cycle + 95, 1, 3, 1)
    # Refill and take in one cycle both apply: refill every 5 cycles, take on a tick
    bench.session_write(200, 2, 5, 4)
    for n in range(4):
        bench.add(210 + n, base_record(session=2, msg=n))
    bench.tok(224, 2, 4, 1)
    for n in range(6):
        bench.add(226 + 2 * n, base_record(session=2, msg=4 + n))
    bench.tok(245, 2, 6, 1)
    # Rate off: refill 0 never fails RATE and takes nothing
    bench.session_write(260, 4, 0, 0)
    for n in range(8):
        bench.add(270 + n, base_record(session=4, msg=n))
    bench.tok(285, 4, 8, 1)
    # An abandoned record takes a pending token and reports nothing
    bench.session_write(300, 5, 100, 1)
    bench.add(310, base_record(session=5, abandon=1, max_notional=0))
    bench.add(311, base_record(session=5, msg=1))
    bench.tok(325, 5, 2, 0)
    bench.add(330, base_record(session=5, msg=2))
    await bench.run(360)


@cocotb.test()
async def release_own_session(dut):
    """Frames cut short or aborted carry session 0 in their frame record, but their pending
    tokens go back to the session of their records."""
    bench = Bench(dut)
    await bench.start()
    bench.session_write(2, 1, 0xFFFF, 3)
    cycle = 10
    msg = 0
    # Four discarded frames of one NEW each, recorded against session 0
    for _ in range(4):
        bench.add(cycle, base_record(session=1, msg=msg & 15, frame=msg & 3))
        bench.tok(cycle + 10, 1, 1, 0, port_session=0)
        msg += 1
        cycle += 14
    # Session 1 still holds three tokens, so a frame of three passes and a fourth fails RATE
    for n in range(4):
        bench.add(cycle + n, base_record(session=1, msg=(msg + n) & 15, frame=msg & 3))
    bench.tok(cycle + 14, 1, 4, 0, port_session=0)
    # A truncated frame with a whole message and one cut short, then a clean frame on
    # session 0 that must see no pending tokens of session 1
    cycle += 20
    bench.session_write(cycle, 0, 0xFFFF, 1)
    cycle += 6
    bench.add(cycle, base_record(session=1, msg=0))
    bench.add(cycle + 3, base_record(session=1, msg=1, abandon=1))
    bench.tok(cycle + 13, 1, 2, 0, port_session=0)
    bench.add(cycle + 16, base_record(session=0, msg=2))
    bench.tok(cycle + 30, 0, 1, 1)
    await bench.run(cycle + 40)
    assert bench.model.pending == [0] * SESSIONS


@cocotb.test()
async def take_on_every_refill_phase(dut):
    """A commit's take meets the refill tick at each relative cycle."""
    bench = Bench(dut)
    await bench.start()
    cycle = 2
    bench.session_write(cycle, 6, 4, 2)
    cycle += 6
    msg = 0
    for phase in range(8):
        for n in range(2):
            bench.add(cycle + n, base_record(session=6, msg=msg & 15))
            msg += 1
        bench.tok(cycle + 9 + phase, 6, 2, 1)
        for n in range(3):
            bench.add(cycle + 11 + phase + n, base_record(session=6, msg=msg & 15))
            msg += 1
        bench.tok(cycle + 20 + phase, 6, 3, phase & 1)
        cycle += 30
    await bench.run(cycle + 20)


def random_record(rng, msg):
    def pick(edge):
        r = rng.random()
        if r < 0.3:
            return edge + rng.choice((-1, 0, 1))
        if r < 0.5:
            return rng.getrandbits(64)
        return edge + rng.randrange(-1000, 1000)

    q = rng.choice((rng.getrandbits(32), rng.randrange(1, 2000), 1, (1 << 32) - 1))
    rec = base_record(msg=msg, frame=rng.getrandbits(2), msg_index=rng.getrandbits(9),
                      cls=rng.getrandbits(1), session=rng.randrange(4),
                      desc_ok=int(rng.random() > 0.05), side_ok=int(rng.random() > 0.05),
                      buy=rng.getrandbits(1), qty=q, qty_ok=int(q != 0 and rng.random() > 0.05),
                      hit=int(rng.random() > 0.05), index=rng.getrandbits(12),
                      enable=int(rng.random() > 0.05), ref_valid=int(rng.random() > 0.05),
                      abandon=int(rng.random() < 0.03))
    p = rng.choice((rng.getrandbits(64), rng.randrange(-5000, 5000) & MASK64,
                    rng.getrandbits(40)))
    rec["price"] = p
    rec["ref_price"] = (to_signed(p, 64) + rng.randrange(-300, 300)) & MASK64
    rec["buy_band"] = rng.choice((rng.randrange(0, 400), rng.getrandbits(64)))
    rec["sell_band"] = rng.choice((rng.randrange(0, 400), rng.getrandbits(64)))
    rec["max_qty"] = max(0, min((1 << 32) - 1, q + rng.randrange(-2, 3))) if rng.random() < 0.5 \
        else rng.getrandbits(32)
    notional = min(abs(to_signed(p, 64)) * q, MASK64)
    rec["max_notional"] = min(MASK64, max(0, pick(notional))) & MASK64
    rec["open_buy"] = rng.choice((rng.getrandbits(48), rng.randrange(0, 5000), rng.getrandbits(50)))
    rec["open_sell"] = rng.choice((rng.getrandbits(48), rng.randrange(0, 5000), rng.getrandbits(50)))
    rec["position"] = rng.choice((rng.getrandbits(48), rng.randrange(-5000, 5000) & MASK48))
    pos = to_signed(rec["position"], 48)
    rec["max_open_buy"] = max(0, min(MASK48, rec["open_buy"] + q + rng.randrange(-2, 3)))
    rec["max_open_sell"] = max(0, min(MASK48, rec["open_sell"] + q + rng.randrange(-2, 3)))
    rec["max_long"] = max(0, min(MASK48, pos + rec["open_buy"] + q + rng.randrange(-2, 3)))
    rec["max_short"] = max(0, min(MASK48, -(pos - rec["open_sell"] - q) + rng.randrange(-2, 3)))
    if rng.random() < 0.3:
        for name in ("max_open_buy", "max_open_sell", "max_long", "max_short"):
            rec[name] = rng.getrandbits(48)
    return rec


@cocotb.test()
async def random_mix(dut):
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    for s in range(4):
        bench.session_write(2 + 3 * s, s, rng.choice((0, 3, 7, 40)), rng.randrange(0, 6))
    cycle = 20
    msg = 0
    in_flight = {s: [] for s in range(4)}
    for _ in range(60):
        session = rng.randrange(4)
        count = rng.randrange(1, 9)
        for _ in range(count):
            rec = random_record(rng, msg & 15)
            rec["session"] = session
            bench.add(cycle, rec)
            msg += 1
            cycle += rng.choice((1, 1, 2, 3))
        if rng.random() < 0.2:
            for k in range(rng.randrange(1, 6)):
                bench.kill[cycle - rng.randrange(0, 10) + 5] = rng.getrandbits(1)
        bench.tok(cycle + 9, session, count, rng.getrandbits(1))
        in_flight[session].append(count)
        cycle += rng.choice((1, 10, 12, 30))
        if rng.random() < 0.05:
            bench.session_write(cycle + 12, rng.randrange(4), rng.choice((0, 2, 9)),
                                rng.randrange(0, 4))
            cycle += 4
    await bench.run(cycle + 40)
    dut._log.info("random mix checked %d records", bench.checked)
