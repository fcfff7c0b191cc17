"""Rule engine testbench: rule RAMs, host port, compares, fire select and verdict order."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import amb_layout as L

MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1
PX_MIN = -(1 << 63)
PX_MAX = (1 << 63) - 1
N_INSTR = 4096
FIRE_LATENCY = 2
WATCHDOG_CYCLES = 200_000


def evaluate(rule, st):
    """Expected fire of one evaluated message as (sell, tmpl, price, qty), or None."""
    spread_ok = not rule["spread_en"] or (
        st["bid_valid"] and st["ask_valid"]
        and st["ask_px"] - st["bid_px"] - rule["max_spread"] <= 0)
    buy = (rule["buy_en"] and st["ask_valid"] and st["ask_px"] <= rule["buy_limit"]
           and st["ask_qty"] >= rule["min_qty"] and spread_ok)
    sell = (rule["sell_en"] and st["bid_valid"] and st["bid_px"] >= rule["sell_limit"]
            and st["bid_qty"] >= rule["min_qty"] and spread_ok)
    if buy:
        return (0, rule["buy_tmpl"], st["ask_px"] & MASK64, min(rule["order_qty"], st["ask_qty"]))
    if sell:
        return (1, rule["sell_tmpl"], st["bid_px"] & MASK64, min(rule["order_qty"], st["bid_qty"]))
    return None


def make_rule(**values):
    rule = {n: 0 for n, _, _, _ in L.RULE_LAYOUT}
    rule.update(values)
    return rule


def make_state(bid_px=0, bid_qty=0, ask_px=0, ask_qty=0, bid_valid=True, ask_valid=True):
    return {"bid_px": bid_px, "bid_qty": bid_qty, "ask_px": ask_px, "ask_qty": ask_qty,
            "bid_valid": bid_valid, "ask_valid": ask_valid}


class Bench:
    """One cycle loop that drives lookups, records, verdicts and host commands."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.lk = {}
        self.st = {}
        self.verdicts = {}
        self.host_ops = []
        self.host_results = []
        self.host_active = None
        self.host_gap = 0
        self.expected = []
        self.seen = []
        self.init_done_cycle = None

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: cycle bound exceeded")

    def idle_inputs(self):
        d = self.dut
        for name in ("lk_valid", "lk_hit", "lk_index", "lk_bank", "st_valid", "st_msg",
                     "st_hit", "st_eval", "st_index", "st_bid_px", "st_bid_qty",
                     "st_bid_valid", "st_ask_px", "st_ask_qty", "st_ask_valid", "st_feed",
                     "st_bank", "st_policy", "st_ts", "st_verdict_valid", "st_verdict_pass",
                     "st_verdict_bank", "ta_re_req", "ta_we", "ta_bank", "ta_index",
                     "ta_wdata"):
            getattr(d, name).value = 0

    async def reset(self):
        self.dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.cycle = 0

    # Scheduling

    def add_message(self, lk_cycle, st_cycle, index, bank, rule, st, evaluate_it=True,
                    hit=True, policy=0, ts=0):
        """A lookup at lk_cycle and its record at st_cycle; expected fire from the rule."""
        assert lk_cycle not in self.lk and st_cycle not in self.st
        assert st_cycle not in self.verdicts
        self.lk[lk_cycle] = (hit, index, bank)
        self.st[st_cycle] = (hit, evaluate_it, index, bank, st, policy, ts)
        if hit and evaluate_it:
            fire = evaluate(rule, st)
            if fire is not None:
                sell, tmpl, price, qty = fire
                self.expected.append((st_cycle + FIRE_LATENCY, "fire", sell, tmpl, bank, price,
                                      qty, policy, ts))

    def add_verdict(self, cycle, passed, bank):
        assert cycle not in self.st and cycle not in self.verdicts
        self.verdicts[cycle] = (passed, bank)
        self.expected.append((cycle + FIRE_LATENCY, "verdict", int(passed), bank))

    def host(self, we, bank, index, entry=0):
        self.host_ops.append((we, bank, index, entry))

    # Cycle loop

    def drive(self):
        d = self.dut
        c = self.cycle
        if c in self.lk:
            hit, index, bank = self.lk[c]
            d.lk_valid.value = 1
            d.lk_hit.value = int(hit)
            d.lk_index.value = index
            d.lk_bank.value = bank
        else:
            d.lk_valid.value = 0
            d.lk_hit.value = 0
        if c in self.st:
            hit, ev, index, bank, st, policy, ts = self.st[c]
            d.st_valid.value = 1
            d.st_hit.value = int(hit)
            d.st_eval.value = int(hit and ev)
            d.st_index.value = index
            d.st_bank.value = bank
            d.st_bid_px.value = st["bid_px"] & MASK64
            d.st_bid_qty.value = st["bid_qty"]
            d.st_bid_valid.value = int(st["bid_valid"])
            d.st_ask_px.value = st["ask_px"] & MASK64
            d.st_ask_qty.value = st["ask_qty"]
            d.st_ask_valid.value = int(st["ask_valid"])
            d.st_policy.value = policy
            d.st_ts.value = ts
        else:
            d.st_valid.value = 0
            d.st_hit.value = 0
            d.st_eval.value = 0
            d.st_bid_px.value = random.getrandbits(64)
            d.st_ask_px.value = random.getrandbits(64)
        if c in self.verdicts:
            passed, bank = self.verdicts[c]
            d.st_verdict_valid.value = 1
            d.st_verdict_pass.value = int(passed)
            d.st_verdict_bank.value = bank
        else:
            d.st_verdict_valid.value = 0
        if self.host_active is None and self.host_ops and self.host_gap == 0:
            self.host_active = self.host_ops.pop(0) + (c,)
        if self.host_active is not None:
            we, bank, index, entry, _ = self.host_active
            d.ta_re_req.value = 1
            d.ta_we.value = we
            d.ta_bank.value = bank
            d.ta_index.value = index
            d.ta_wdata.value = entry
        else:
            d.ta_re_req.value = 0
            d.ta_wdata.value = random.getrandbits(512)
        if self.host_gap:
            self.host_gap -= 1

    def sample(self):
        d = self.dut
        c = self.cycle
        if int(d.re_fire_valid.value):
            self.seen.append((c, "fire", int(d.re_fire_sell.value), int(d.re_fire_tmpl.value),
                              int(d.re_fire_bank.value), int(d.re_fire_price.value),
                              int(d.re_fire_qty.value), int(d.re_fire_policy.value),
                              int(d.re_fire_ts.value)))
        if int(d.re_verdict_valid.value):
            self.seen.append((c, "verdict", int(d.re_verdict_pass.value),
                              int(d.re_verdict_bank.value)))
        if self.init_done_cycle is None and int(d.re_init_done.value):
            self.init_done_cycle = c
        if int(d.re_ta_ack.value):
            assert self.host_active is not None, f"cycle {c}: ack without a request"
            we, bank, index, entry, start = self.host_active
            rdata = None if we else int(d.re_ta_rdata.value)
            self.host_results.append((we, bank, index, entry, rdata, start, c))
            self.host_active = None
            self.host_gap = 1

    async def run(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    async def run_until_host_done(self, limit=20_000):
        for _ in range(limit):
            if self.host_active is None and not self.host_ops:
                return
            await self.run(1)
        raise AssertionError("host commands did not finish")

    def check_stream(self):
        assert self.seen == sorted(self.expected), (
            "fire and verdict stream mismatch\n"
            + "\n".join(f"exp {e}" for e in sorted(self.expected)[:20])
            + "\n" + "\n".join(f"got {s}" for s in self.seen[:20]))


async def start(dut):
    random.seed(1234)
    Clock(dut.clk, 3.2, unit="ns").start()
    bench = Bench(dut)
    cocotb.start_soon(bench.watchdog())
    await bench.reset()
    return bench


async def load_rules(bench, rules):
    """Write {(bank, index): rule dict} through the host port and wait."""
    for (bank, index), rule in rules.items():
        bench.host(1, bank, index, L.pack_rule(**rule))
    await bench.run_until_host_done()
    bench.host_results.clear()


@cocotb.test()
async def init_sweep_and_host_port(dut):
    """Reset sweep clears every enable in both banks, then host writes read back whole."""
    bench = await start(dut)
    # A command issued during the sweep waits until it is done
    bench.host(0, 1, 7)
    await bench.run(N_INSTR + 8)
    assert bench.init_done_cycle is not None, "re_init_done never rose"
    assert N_INSTR <= bench.init_done_cycle <= N_INSTR + 2, bench.init_done_cycle
    await bench.run_until_host_done()
    we, bank, index, _, rdata, start_cycle, ack_cycle = bench.host_results[0]
    assert ack_cycle > bench.init_done_cycle, "host read served during the sweep"
    assert rdata & 0x7 == 0

    # Every row of both banks has its enables clear
    bench.host_results.clear()
    for index in range(0, N_INSTR, 97):
        for bank in (0, 1):
            bench.host(0, bank, index)
    bench.host(0, 0, N_INSTR - 1)
    bench.host(0, 1, N_INSTR - 1)
    await bench.run_until_host_done()
    for _, bank, index, _, rdata, _, _ in bench.host_results:
        assert rdata & 0x7 == 0, f"bank {bank} row {index} enables {rdata & 7:#x}"

    # Whole entries read back, unlisted bits as zero, banks independent
    bench.host_results.clear()
    written = {}
    for n in range(40):
        bank = n % 2
        index = random.randrange(N_INSTR)
        raw = random.getrandbits(512)
        written[(bank, index)] = raw & L.layout_mask(L.RULE_LAYOUT)
        bench.host(1, bank, index, raw)
    await bench.run_until_host_done()
    for (bank, index) in written:
        bench.host(0, bank, index)
    await bench.run_until_host_done()
    for we, bank, index, _, rdata, start_cycle, ack_cycle in bench.host_results:
        assert ack_cycle - start_cycle <= 1, "idle host port must ack in one cycle"
        if not we:
            assert rdata == written[(bank, index)], f"bank {bank} row {index}: {rdata:#x}"


DIRECTED = [
    # Name, rule and book, the expected fire comes from evaluate()
    ("spread wraps in 64 bits at the low limit",
     make_rule(buy_en=1, spread_en=1, buy_limit=200, max_spread=50, order_qty=10, buy_tmpl=3),
     make_state(bid_px=PX_MIN, bid_qty=5, ask_px=100, ask_qty=5)),
    ("spread wraps in 64 bits at the high limit",
     make_rule(buy_en=1, spread_en=1, buy_limit=PX_MAX, max_spread=50, order_qty=10, buy_tmpl=3),
     make_state(bid_px=-100, bid_qty=5, ask_px=PX_MAX, ask_qty=5)),
    ("spread across both limits",
     make_rule(buy_en=1, sell_en=1, spread_en=1, buy_limit=PX_MAX, sell_limit=PX_MIN,
               max_spread=PX_MAX, order_qty=10),
     make_state(bid_px=PX_MIN, bid_qty=5, ask_px=PX_MAX, ask_qty=5)),
    ("spread at most max with max at its own limit",
     make_rule(buy_en=1, spread_en=1, buy_limit=PX_MAX, max_spread=PX_MAX, order_qty=10),
     make_state(bid_px=-1, bid_qty=5, ask_px=PX_MAX - 1, ask_qty=5)),
    ("spread exactly max fires",
     make_rule(buy_en=1, spread_en=1, buy_limit=1000, max_spread=50, order_qty=7),
     make_state(bid_px=900, bid_qty=5, ask_px=950, ask_qty=9)),
    ("spread one over max",
     make_rule(buy_en=1, spread_en=1, buy_limit=1000, max_spread=50, order_qty=7),
     make_state(bid_px=899, bid_qty=5, ask_px=950, ask_qty=9)),
    ("negative max spread with a crossed book",
     make_rule(sell_en=1, spread_en=1, sell_limit=0, max_spread=-20, order_qty=7, sell_tmpl=9),
     make_state(bid_px=120, bid_qty=5, ask_px=100, ask_qty=9)),
    ("negative max spread not crossed enough",
     make_rule(sell_en=1, spread_en=1, sell_limit=0, max_spread=-20, order_qty=7, sell_tmpl=9),
     make_state(bid_px=119, bid_qty=5, ask_px=100, ask_qty=9)),
    ("spread check needs both sides",
     make_rule(buy_en=1, spread_en=1, buy_limit=1000, max_spread=PX_MAX, order_qty=7),
     make_state(bid_valid=False, ask_px=950, ask_qty=9)),
    ("spread check off ignores the bid",
     make_rule(buy_en=1, buy_limit=1000, max_spread=0, order_qty=7),
     make_state(bid_valid=False, bid_px=PX_MIN, ask_px=950, ask_qty=9)),
    ("signed buy at a negative limit",
     make_rule(buy_en=1, buy_limit=-500, order_qty=100, buy_tmpl=17),
     make_state(ask_px=-500, ask_qty=40)),
    ("signed buy one above a negative limit",
     make_rule(buy_en=1, buy_limit=-500, order_qty=100),
     make_state(ask_px=-499, ask_qty=40)),
    ("negative ask under a positive limit",
     make_rule(buy_en=1, buy_limit=1, order_qty=100),
     make_state(ask_px=PX_MIN, ask_qty=40)),
    ("signed sell at a negative limit",
     make_rule(sell_en=1, sell_limit=-500, order_qty=3, sell_tmpl=200),
     make_state(bid_px=-500, bid_qty=40)),
    ("signed sell below a negative limit",
     make_rule(sell_en=1, sell_limit=-500, order_qty=3),
     make_state(bid_px=-501, bid_qty=40)),
    ("positive bid over a negative limit",
     make_rule(sell_en=1, sell_limit=-1, order_qty=3, sell_tmpl=255),
     make_state(bid_px=PX_MAX, bid_qty=MASK32)),
    ("buy wins over sell",
     make_rule(buy_en=1, sell_en=1, buy_limit=100, sell_limit=50, order_qty=8, buy_tmpl=1,
               sell_tmpl=2),
     make_state(bid_px=60, bid_qty=30, ask_px=90, ask_qty=20)),
    ("sell when the buy misses on size",
     make_rule(buy_en=1, sell_en=1, buy_limit=100, sell_limit=50, min_qty=25, order_qty=80,
               buy_tmpl=1, sell_tmpl=2),
     make_state(bid_px=60, bid_qty=30, ask_px=90, ask_qty=24)),
    ("quantity is the order quantity when smaller",
     make_rule(buy_en=1, buy_limit=100, order_qty=8),
     make_state(ask_px=90, ask_qty=9)),
    ("quantity is the touch quantity when smaller",
     make_rule(buy_en=1, buy_limit=100, order_qty=8),
     make_state(ask_px=90, ask_qty=7)),
    ("quantities equal",
     make_rule(sell_en=1, sell_limit=0, order_qty=MASK32, min_qty=MASK32),
     make_state(bid_px=1, bid_qty=MASK32)),
    ("minimum quantity not met",
     make_rule(sell_en=1, sell_limit=0, order_qty=5, min_qty=MASK32),
     make_state(bid_px=1, bid_qty=MASK32 - 1)),
    ("ask not valid",
     make_rule(buy_en=1, buy_limit=PX_MAX, order_qty=5),
     make_state(ask_valid=False, ask_px=0, ask_qty=5)),
    ("bid not valid",
     make_rule(sell_en=1, sell_limit=PX_MIN, order_qty=5),
     make_state(bid_valid=False, bid_px=0, bid_qty=5)),
    ("both enables clear",
     make_rule(buy_limit=PX_MAX, sell_limit=PX_MIN, order_qty=5),
     make_state(bid_px=0, bid_qty=5, ask_px=0, ask_qty=5)),
    ("zero order quantity still fires",
     make_rule(buy_en=1, buy_limit=PX_MAX, order_qty=0),
     make_state(ask_px=0, ask_qty=5)),
]


@cocotb.test()
async def directed_compares(dut):
    """Every directed case on its own instrument, then again with all records back to back."""
    bench = await start(dut)
    await bench.run(N_INSTR + 4)
    rules = {}
    for n, (_, rule, _) in enumerate(DIRECTED):
        rules[(n % 2, 100 + n)] = rule
        # The other bank holds the opposite enables, so a wrong bank shows up
        other = dict(rule, buy_en=1 - rule["buy_en"], sell_en=1 - rule["sell_en"])
        rules[(1 - n % 2, 100 + n)] = other
    await load_rules(bench, rules)

    # One at a time with a long gap
    base = bench.cycle + 4
    for n, (name, rule, st) in enumerate(DIRECTED):
        lk = base + 12 * n
        bench.add_message(lk, lk + 4, 100 + n, n % 2, rule, st, policy=n % 2, ts=n * 1000 + 5)
    await bench.run(12 * len(DIRECTED) + 16)
    fires = [e for e in bench.expected if e[1] == "fire"]
    assert len(fires) >= 10, "directed set must contain fires"
    bench.check_stream()
    # Spot checks of the cases the set was written for
    assert not any(e[8] == 0 * 1000 + 5 for e in fires), "DR-6 low limit case fired"
    assert not any(e[8] == 1 * 1000 + 5 for e in fires), "DR-6 high limit case fired"

    # Back to back, several lookups waiting for their records
    bench.expected.clear()
    bench.seen.clear()
    base = bench.cycle + 4
    for n, (name, rule, st) in enumerate(DIRECTED):
        lk = base + 2 * n
        bench.add_message(lk, lk + 7, 100 + n, n % 2, rule, st, policy=1, ts=n)
    await bench.run(2 * len(DIRECTED) + 20)
    bench.check_stream()


@cocotb.test()
async def random_traffic_with_verdicts_and_host(dut):
    """Random rules and books at full message rate, frames with verdicts, host reads."""
    bench = await start(dut)
    await bench.run(N_INSTR + 4)
    edges = [PX_MIN, PX_MIN + 1, -1, 0, 1, PX_MAX - 1, PX_MAX]

    def rand_px():
        r = random.random()
        if r < 0.3:
            return random.choice(edges)
        if r < 0.7:
            return random.randrange(-1000, 1000)
        return random.randrange(PX_MIN, PX_MAX + 1)

    def rand_qty():
        return random.choice([0, 1, 5, 10, MASK32, random.getrandbits(32),
                              random.randrange(20)])

    n_instr = 64
    rules = {}
    for bank in (0, 1):
        for i in range(n_instr):
            rules[(bank, i)] = make_rule(
                buy_en=random.random() < 0.7, sell_en=random.random() < 0.7,
                spread_en=random.random() < 0.5, buy_limit=rand_px(), sell_limit=rand_px(),
                max_spread=rand_px(), min_qty=rand_qty(), order_qty=rand_qty(),
                buy_tmpl=random.getrandbits(8), sell_tmpl=random.getrandbits(8))
    await load_rules(bench, rules)

    # Frames of 1 to 12 messages; a message every 2 cycles on average, records 3 to 9
    # cycles after their lookup, a verdict after each frame's last record
    cycle = bench.cycle + 4
    last_st = cycle
    frame_bank = 0
    pending = []
    n_frames = 150
    for _ in range(n_frames):
        frame_bank = random.getrandbits(1)
        for _ in range(random.randrange(1, 13)):
            index = random.randrange(n_instr)
            hit = random.random() < 0.9
            st = make_state(rand_px(), rand_qty(), rand_px(), rand_qty(),
                            random.random() < 0.85, random.random() < 0.85)
            lk = cycle
            while sum(1 for c in pending if c >= lk) >= 6:
                lk += 1
            cycle = lk
            stc = max(lk + random.randrange(3, 10), last_st + 1)
            while stc in bench.verdicts:
                stc += 1
            bench.add_message(lk, stc, index, frame_bank, rules[(frame_bank, index)], st,
                              evaluate_it=random.random() < 0.9, hit=hit,
                              policy=random.getrandbits(1), ts=random.getrandbits(64))
            last_st = stc
            if hit:
                pending.append(stc)
            cycle += random.choice([1, 2, 2, 3])
        vc = last_st + 1
        bench.add_verdict(vc, random.random() < 0.7, frame_bank)
        last_st = vc
        cycle = max(cycle, vc - 5)
        # Host reads of rows in use, on both banks
        if random.random() < 0.5:
            bank = random.getrandbits(1)
            bench.host(0, bank, random.randrange(n_instr))
    end = max(last_st, cycle) + 10
    await bench.run(end - bench.cycle)
    await bench.run_until_host_done()
    fires = [e for e in bench.expected if e[1] == "fire"]
    assert len(fires) > 100, f"only {len(fires)} fires"
    assert len(bench.seen) == len(bench.expected)
    bench.check_stream()
    waited = 0
    for we, bank, index, _, rdata, start_cycle, ack_cycle in bench.host_results:
        assert rdata == L.pack_rule(**rules[(bank, index)]), f"host read {bank}/{index}"
        waited += ack_cycle - start_cycle > 1
    assert waited > 0, "no host read ever waited for the datapath"
