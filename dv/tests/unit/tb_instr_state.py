"""Unit testbench of amb_instr_state against a model of committed and speculative state."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

PERIOD_PS = 3200
NORMAL, NOKEY, ABANDON = 0, 1, 2
MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1
ZERO = (0, 0, 0, 0, 0, 0, 0, 0, 0)
STATE_FIELDS = ("bid_px", "bid_qty", "ask_px", "ask_qty", "trade_px", "trade_qty")
ST_STATE = ("bid_px", "bid_qty", "ask_px", "ask_qty", "bid_valid", "ask_valid")
REC_FIELDS = ("msg", "kind", "eval", "present") + STATE_FIELDS + ("feed", "bank", "policy", "ts")

# Host request windows in output cycles. An st_* output in cycle c is a merge in cycle c - 1. A
# write acked in cycle A took the merge stage in A - 1, and a read acked in A was read in
# A - 2, so it sees outputs up to A - 2 and none from A on. Each window is one cycle wider
# on both sides, where the order is the design's choice.
WRITE_WINDOW = (-1, 1)
READ_WINDOW = (-2, 0)

ALL_CASES = ("merge right after a merge", "waiting row overtaken by a merge",
             "long wait overtaken by a merge", "row read just after a merge",
             "host write while a row waits", "host write during a long wait",
             "host read just after a merge", "host read just after a failed frame")


def now():
    return int(get_sim_time("ps")) // PERIOD_PS


def pack(s):
    bid_px, bid_qty, ask_px, ask_qty, trade_px, trade_qty, bid_v, ask_v, trade_v = s
    return (bid_px | bid_qty << 64 | ask_px << 96 | ask_qty << 160 | trade_px << 192
            | trade_qty << 256 | bid_v << 288 | ask_v << 289 | trade_v << 290)


def unpack(v):
    return (v & MASK64, (v >> 64) & MASK32, (v >> 96) & MASK64, (v >> 160) & MASK32,
            (v >> 192) & MASK64, (v >> 256) & MASK32, (v >> 288) & 1, (v >> 289) & 1,
            (v >> 290) & 1)


def merge(s, rec):
    s = list(s)
    p = rec["present"]
    if p & 1:
        s[0], s[6] = rec["bid_px"], 1
    if p & 2:
        s[1] = rec["bid_qty"]
    if p & 4:
        s[2], s[7] = rec["ask_px"], 1
    if p & 8:
        s[3] = rec["ask_qty"]
    if p & 16:
        s[4], s[8] = rec["trade_px"], 1
    if p & 32:
        s[5] = rec["trade_qty"]
    return tuple(s)


def st_view(s):
    return {"bid_px": s[0], "bid_qty": s[1], "ask_px": s[2], "ask_qty": s[3],
            "bid_valid": s[6], "ask_valid": s[7]}


class State:
    """Committed values and the current frame's speculative values, by instrument."""

    def __init__(self, committed=None, spec=None):
        self.committed = dict(committed or {})
        self.spec = dict(spec or {})

    def copy(self):
        return State(self.committed, self.spec)

    def current(self, idx):
        return self.spec.get(idx, self.committed.get(idx, ZERO))

    def merge(self, idx, rec):
        s = merge(self.current(idx), rec)
        self.spec[idx] = s
        return s

    def verdict(self, passed):
        if passed:
            self.committed.update(self.spec)
        self.spec = {}

    def write(self, idx, s):
        self.committed[idx] = s
        if idx in self.spec:
            self.spec[idx] = s

    def read(self, idx):
        return self.committed.get(idx, ZERO)

    def key(self):
        return (tuple(sorted(self.committed.items())), tuple(sorted(self.spec.items())))


class Stim:
    """Lookups, records, verdicts and host requests placed on cycles from the start of a run."""

    def __init__(self, rng, rows):
        self.rng = rng
        self.rows = rows
        self.cycles = {}
        self.msg = rng.randrange(16)
        self.host = []
        self.early_records = False

    def put(self, cycle, kind, payload):
        slot = self.cycles.setdefault(cycle, {})
        assert kind not in slot, "two %s items in cycle %d" % (kind, cycle)
        slot[kind] = payload
        assert not ("rec" in slot and "verdict" in slot), "record and verdict in cycle %d" % cycle

    def record(self, idx, kind=NORMAL, hit=1, present=None):
        r = self.rng

        def price():
            return r.choice([0, 1, MASK64, 1 << 63, (1 << 63) - 1, r.getrandbits(64),
                             r.getrandbits(64), r.getrandbits(20)])

        def qty():
            return r.choice([0, MASK32, r.getrandbits(32), r.getrandbits(32), r.getrandbits(10)])

        rec = {"msg": self.msg, "kind": kind, "hit": hit, "idx": idx, "eval": r.getrandbits(1),
               "present": r.getrandbits(6) if present is None else present,
               "bid_px": price(), "bid_qty": qty(), "ask_px": price(), "ask_qty": qty(),
               "trade_px": price(), "trade_qty": qty(), "feed": r.getrandbits(6),
               "bank": r.getrandbits(1), "policy": r.getrandbits(1), "ts": r.getrandbits(64)}
        self.msg = (self.msg + 1) % 16
        return rec

    def message(self, key_at, rec_at, idx, kind=NORMAL, hit=1, present=None):
        rec = self.record(idx, kind, hit, present)
        if kind != NOKEY:
            assert rec_at > key_at
            if rec_at == key_at + 1:
                self.early_records = True
            lk_index = idx if hit else self.rng.choice([idx, self.rng.randrange(self.rows)])
            self.put(key_at, "key", (rec["msg"], hit, lk_index))
            rec["key_at"] = key_at
        self.put(rec_at, "rec", rec)
        rec["rec_at"] = rec_at
        return rec

    def verdict(self, at, passed, bank=None):
        bank = self.rng.getrandbits(1) if bank is None else bank
        self.put(at, "verdict", (passed, bank))

    def host_write(self, at, idx, s=None):
        if s is None:
            s = tuple(self.rng.getrandbits(w) for w in (64, 32, 64, 32, 64, 32, 1, 1, 1))
        self.host.append((at, 1, idx, s))

    def host_read(self, at, idx):
        self.host.append((at, 0, idx, None))

    def end(self):
        return max(self.cycles) + 1 if self.cycles else 0

    def expected_order(self):
        order = []
        for cycle in sorted(self.cycles):
            slot = self.cycles[cycle]
            if "rec" in slot and slot["rec"]["kind"] != NOKEY:
                order.append(("st", slot["rec"]))
            if "verdict" in slot:
                order.append(("verdict", slot["verdict"], cycle))
        return order

    def random_frame(self, t, hot, count, weights=(80, 12, 8), hit_rate=0.9,
                     lats=(2, 2, 3, 3, 4, 4, 5, 6, 8), long_rate=0.0, pass_rate=0.6,
                     spacing=(1, 2, 2, 2, 3, 4, 6), verdict_delay=(1, 1, 2, 4),
                     gap=(1, 2, 3, 6, 12)):
        """Place one frame of random messages from cycle t, with the contract's rate limits,
        and return the first cycle the next frame may use."""
        r = self.rng
        keys, recs = [], []
        next_key = t
        for _ in range(count):
            kind = r.choices([NORMAL, ABANDON, NOKEY], weights)[0]
            if kind == NOKEY:
                rec_at = max([t] + [x + 1 for x in recs[-1:]] + [x + 3 for x in recs[-2:-1]])
                self.message(None, rec_at, r.choice(hot), NOKEY)
                recs.append(rec_at)
                continue
            key_at = next_key
            for j in range(1, 5):
                if len(keys) >= j:
                    key_at = max(key_at, keys[-j] + 2 * j - 1)
            while sum(1 for x in recs if x >= key_at) >= 3:
                key_at += 1
            lat = r.randrange(100, 136) if r.random() < long_rate else r.choice(lats)
            rec_at = key_at + lat
            for j in range(1, 5):
                if len(recs) >= j:
                    rec_at = max(rec_at, recs[-j] + 2 * j - 1)
            self.message(key_at, rec_at, r.choice(hot), kind, int(r.random() < hit_rate))
            keys.append(key_at)
            recs.append(rec_at)
            next_key = key_at + r.choice(spacing)
            if lat >= 100:
                next_key = max(next_key, rec_at - 2)
        verdict_at = max([t] + [x + 1 for x in recs]) + r.choice(verdict_delay) - 1
        self.verdict(verdict_at, int(r.random() < pass_rate))
        return verdict_at + r.choice(gap)


class Env:
    def __init__(self, dut, seed, watchdog_cycles, rows=4096):
        self.dut = dut
        self.rng = random.Random(seed)
        self.noise = random.Random(seed + 1000)
        self.rows = rows
        self.watchdog_cycles = watchdog_cycles
        self.outputs = []
        self.host_done = []
        self.host_op = None
        self.errors = []
        self.base = None
        self.coverage = collections.Counter()

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.ta_st_req.value = 0
        dut.ta_we.value = 0
        dut.ta_index.value = 0
        dut.ta_wdata.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.reset_end = now()
        cocotb.start_soon(self._monitor())
        self.init_cycle = None
        for _ in range(self.rows + 64):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.st_init_done.value == 1:
                self.init_cycle = now()
                break
        await RisingEdge(dut.clk)
        assert self.init_cycle is not None, "st_init_done never rose"

    def idle_inputs(self):
        dut, r = self.dut, self.noise
        dut.lk_valid.value = 0
        dut.lk_msg.value = r.getrandbits(4)
        dut.lk_hit.value = r.getrandbits(1)
        dut.lk_index.value = r.randrange(self.rows)
        dut.ps_rec_valid.value = 0
        for name, width in (("msg", 4), ("kind", 2), ("eval", 1), ("present", 6),
                            ("bid_px", 64), ("bid_qty", 32), ("ask_px", 64), ("ask_qty", 32),
                            ("trade_px", 64), ("trade_qty", 32), ("feed", 6), ("bank", 1),
                            ("policy", 1), ("ts", 64)):
            getattr(dut, "ps_rec_" + name).value = r.getrandbits(width)
        dut.ps_verdict_valid.value = 0
        dut.ps_verdict_pass.value = r.getrandbits(1)
        dut.ps_verdict_bank.value = r.getrandbits(1)

    async def _watchdog(self):
        for _ in range(self.watchdog_cycles):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    def fail(self, text):
        if len(self.errors) < 30:
            self.dut._log.error(text)
        self.errors.append(text)

    # Stimulus
    async def run(self, stim, settle=200):
        self.base = now() + 1
        host = cocotb.start_soon(self._host(stim))
        dut = self.dut
        end = stim.end()
        await RisingEdge(dut.clk)
        while now() - self.base < end:
            self.idle_inputs()
            slot = stim.cycles.get(now() - self.base, {})
            if "key" in slot:
                msg, hit, idx = slot["key"]
                dut.lk_valid.value = 1
                dut.lk_msg.value = msg
                dut.lk_hit.value = hit
                dut.lk_index.value = idx
            if "rec" in slot:
                rec = slot["rec"]
                dut.ps_rec_valid.value = 1
                for name in REC_FIELDS:
                    getattr(dut, "ps_rec_" + name).value = rec[name]
            if "verdict" in slot:
                passed, bank = slot["verdict"]
                dut.ps_verdict_valid.value = 1
                dut.ps_verdict_pass.value = passed
                dut.ps_verdict_bank.value = bank
            await RisingEdge(dut.clk)
        self.idle_inputs()
        await host
        for _ in range(settle):
            await RisingEdge(dut.clk)

    async def _host(self, stim):
        for at, we, idx, s in sorted(stim.host, key=lambda op: op[0]):
            while now() - self.base < at:
                await RisingEdge(self.dut.clk)
            await self.host(we, idx, s)

    async def host(self, we, idx, s=None, limit=3000):
        """One host request, held until its ack, then at least one idle cycle."""
        dut = self.dut
        dut.ta_st_req.value = 1
        dut.ta_we.value = we
        dut.ta_index.value = idx
        # Bits outside the STATE layout are written as noise and must be ignored
        noise = self.noise.getrandbits(512)
        dut.ta_wdata.value = ((pack(s) | (noise >> 291 << 291)) if we else noise)
        self.host_op = {"we": we, "idx": idx, "state": s, "req": now()}
        for _ in range(limit):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.st_ta_ack.value == 1:
                break
        else:
            self.fail("host %s of %d requested in cycle %d got no ack" % (
                "write" if we else "read", idx, self.host_op["req"]))
        op = self.host_op
        await RisingEdge(dut.clk)
        dut.ta_st_req.value = 0
        dut.ta_index.value = self.noise.randrange(self.rows)
        self.host_op = None
        await RisingEdge(dut.clk)
        return op

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            n = now()
            if dut.st_valid.value == 1:
                out = {"cycle": n}
                for name in ("msg", "hit", "eval", "index", "feed", "bank", "policy",
                             "ts") + ST_STATE:
                    out[name] = int(getattr(dut, "st_" + name).value)
                self.outputs.append(("st", out))
            if dut.st_verdict_valid.value == 1:
                self.outputs.append(("verdict", {"cycle": n,
                                                 "pass": int(dut.st_verdict_pass.value),
                                                 "bank": int(dut.st_verdict_bank.value)}))
            if dut.st_ta_ack.value == 1:
                op = self.host_op
                if op is None or "ack" in op:
                    self.fail("st_ta_ack in cycle %d with no request waiting" % n)
                    continue
                op["ack"] = n
                if not op["we"]:
                    data = int(dut.st_ta_rdata.value)
                    op["value"] = unpack(data)
                    if (data >> 291) & ((1 << 29) - 1):
                        self.fail("host read of %d in cycle %d has bits set above bit 290" % (
                            op["idx"], n))
                self.host_done.append(op)

    # Checks
    def check(self, stim, base_state=None, latency=True):
        """Match outputs with the driven stream in order, then replay them against every
        order of host requests that their windows allow."""
        order = stim.expected_order()
        outs = self.outputs
        self.outputs = []
        host = self.host_done
        self.host_done = []
        n = min(len(order), len(outs))
        for i in range(n):
            if order[i][0] != outs[i][0]:
                self.fail("output %d in cycle %d is %s, want %s" % (
                    i, outs[i][1]["cycle"], outs[i][0], order[i][0]))
                return None
        if len(order) != len(outs):
            self.fail("%d st outputs and verdicts, want %d" % (len(outs), len(order)))
            return None

        # Fields that do not depend on the order of host requests
        for (kind, item, *rest), (_, out) in zip(order, outs):
            if kind == "verdict":
                want = {"pass": item[0], "bank": item[1]}
                if latency and not stim.early_records:
                    want["cycle"] = self.base + rest[0] + 1
                for name, value in want.items():
                    if out[name] != value:
                        self.fail("verdict in cycle %d: %s %d, want %d" % (
                            out["cycle"], name, out[name], value))
                continue
            rec = item
            want = {"msg": rec["msg"], "hit": rec["hit"],
                    "eval": int(rec["hit"] and rec["kind"] == NORMAL and rec["eval"])}
            if rec["hit"]:
                want.update(index=rec["idx"], feed=rec["feed"], bank=rec["bank"],
                            policy=rec["policy"], ts=rec["ts"])
            if latency and not stim.early_records:
                want["cycle"] = self.base + rec["rec_at"] + 1
            for name, value in want.items():
                if out[name] != value:
                    self.fail("st in cycle %d for msg %d (index %d, kind %d): %s %#x, want %#x"
                              % (out["cycle"], rec["msg"], rec["idx"], rec["kind"], name,
                                 out[name], value))

        self.tally(stim, host)
        return self.replay(order, outs, host, base_state or State())

    def tally(self, stim, host):
        """Count the forwarding cases that the run produced on one instrument."""
        hits = sorted((rec["rec_at"], rec["key_at"], rec["idx"]) for _, rec, *_ in
                      [o for o in stim.expected_order() if o[0] == "st"] if rec["hit"])
        fails = [c for c, slot in stim.cycles.items() if "verdict" in slot
                 and not slot["verdict"][0]]
        writes = [(op["ack"] - 1 - self.base, op["idx"]) for op in host
                  if op["we"] and "ack" in op]
        reads = [(op["ack"] - 2 - self.base, op["idx"]) for op in host
                 if not op["we"] and "ack" in op]
        bins = self.coverage
        for i, (rec_b, key_b, idx) in enumerate(hits):
            for rec_a, key_a, other in hits[max(0, i - 8):i]:
                if other != idx:
                    continue
                if rec_b - rec_a <= 2:
                    bins["merge right after a merge"] += 1
                if key_b < rec_a:
                    bins["waiting row overtaken by a merge"] += 1
                    if rec_b - key_b >= 100:
                        bins["long wait overtaken by a merge"] += 1
                if 0 <= key_b - rec_a <= 4:
                    bins["row read just after a merge"] += 1
            for cycle, other in writes:
                if other == idx and key_b <= cycle < rec_b:
                    bins["host write while a row waits"] += 1
                    if rec_b - key_b >= 100:
                        bins["host write during a long wait"] += 1
            for cycle, other in reads:
                if other == idx and 0 <= cycle - rec_b <= 4:
                    bins["host read just after a merge"] += 1
        for cycle, idx in reads:
            if any(0 <= cycle - f <= 6 for f in fails) and any(
                    other == idx and 0 <= cycle - rec <= 12 for rec, _, other in hits):
                bins["host read just after a failed frame"] += 1

    def replay(self, order, outs, host, state):
        cycles = [out["cycle"] for _, out in outs]
        windows = []
        for op in host:
            if "ack" not in op:
                continue
            lo, hi = WRITE_WINDOW if op["we"] else READ_WINDOW
            first = sum(1 for c in cycles if c < op["ack"] + lo)
            last = sum(1 for c in cycles if c <= op["ack"] + hi)
            windows.append((first, last, op))

        branches = {(state.key(), 0): (state, 0)}
        widest = 1
        for p in range(len(order) + 1):
            widest = max(widest, len(branches))
            branches = self.place_host(branches, windows, p)
            if not branches:
                return None
            if p == len(order):
                break
            kind, item, *_ = order[p]
            out = outs[p][1]
            survivors = {}
            predictions = []
            for state, h in branches.values():
                state = state.copy()
                if kind == "verdict":
                    state.verdict(item[0])
                elif item["hit"]:
                    s = (state.merge(item["idx"], item) if item["kind"] == NORMAL
                         else state.current(item["idx"]))
                    view = st_view(s)
                    if any(out[name] != view[name] for name in ST_STATE):
                        predictions.append(view)
                        continue
                survivors[(state.key(), h)] = (state, h)
            if not survivors:
                got = {name: out[name] for name in ST_STATE}
                self.fail("st in cycle %d for msg %d on %d: state %s, want one of %s" % (
                    out["cycle"], item["msg"], item["idx"], fmt_view(got),
                    " or ".join(fmt_view(v) for v in predictions)))
                # Follow the first prediction so that later checks still mean something
                state, h = next(iter(branches.values()))
                state = state.copy()
                if item["kind"] == NORMAL:
                    state.merge(item["idx"], item)
                survivors = {(state.key(), h): (state, h)}
            branches = survivors
        states = [s for s, h in branches.values() if h == len(windows)]
        self.dut._log.info("checked %d st outputs, %d verdicts and %d host requests, "
                           "up to %d orders at once", sum(1 for k, _ in outs if k == "st"),
                           sum(1 for k, _ in outs if k == "verdict"), len(windows), widest)
        return states[0] if states else None

    def place_host(self, branches, windows, p):
        out = {}
        stack = list(branches.values())
        failed = []
        while stack:
            state, h = stack.pop()
            if h < len(windows) and windows[h][0] <= p:
                first, last, op = windows[h]
                if op["we"]:
                    after = state.copy()
                    after.write(op["idx"], op["state"])
                    stack.append((after, h + 1))
                elif op["value"] == state.read(op["idx"]):
                    stack.append((state, h + 1))
                else:
                    failed.append((state, h, op))
                if last > p:
                    out[(state.key(), h)] = (state, h)
            else:
                out[(state.key(), h)] = (state, h)
        if not out and failed:
            op = failed[0][2]
            self.fail("host read of %d acked in cycle %d: %s, want one of %s" % (
                op["idx"], op["ack"], fmt_state(op["value"]),
                " or ".join(sorted(set(fmt_state(st.read(op["idx"])) for st, _, _ in failed)))))
            # Carry on past the read so that later checks still mean something
            return self.place_host({(st.key(), h + 1): (st, h + 1) for st, h, _ in failed},
                                   windows, p)
        return out

    def finish(self, needs=()):
        self.dut._log.info("cases: %s", dict(self.coverage))
        for name in needs:
            if not self.coverage[name]:
                self.fail("the run never made the case: %s" % name)
        assert not self.errors, "%d errors, first: %s" % (len(self.errors), self.errors[0])


def fmt_view(v):
    return "bid %#x x %d (%d) ask %#x x %d (%d)" % (v["bid_px"], v["bid_qty"], v["bid_valid"],
                                                    v["ask_px"], v["ask_qty"], v["ask_valid"])


def fmt_state(s):
    return "(%s)" % ", ".join("%#x" % x for x in s)


async def run_and_check(env, stim, base_state=None, latency=True):
    await env.run(stim)
    return env.check(stim, base_state, latency)


@cocotb.test()
async def init_sweep(dut):
    """st_init_done after the reset sweep, every row zero, and idle host latencies."""
    env = Env(dut, 201, 60000)
    await env.start()
    took = env.init_cycle - env.reset_end
    if not 4096 <= took <= 4096 + 8:
        env.fail("st_init_done rose %d cycles after reset, want about 4096" % took)
    for idx in range(4096):
        op = await env.host(0, idx)
        if op.get("value") != ZERO:
            env.fail("row %d reads %s after the sweep" % (idx, fmt_state(op.get("value"))))
        if op.get("ack", 0) - op["req"] != 2:
            env.fail("idle read of %d acked %d cycles after its request, want 2" % (
                idx, op.get("ack", 0) - op["req"]))
            break
    rows = [0, 1, 4095, 2048] + [env.rng.randrange(4096) for _ in range(20)]
    written = {}
    for idx in rows:
        s = tuple(env.rng.getrandbits(w) for w in (64, 32, 64, 32, 64, 32, 1, 1, 1))
        op = await env.host(1, idx, s)
        written[idx] = s
        if op.get("ack", 0) - op["req"] != 1:
            env.fail("idle write of %d acked %d cycles after its request, want 1" % (
                idx, op.get("ack", 0) - op["req"]))
    for idx in rows:
        op = await env.host(0, idx)
        if op.get("value") != written[idx]:
            env.fail("row %d reads %s, want %s" % (idx, fmt_state(op.get("value")),
                                                   fmt_state(written[idx])))
    env.host_done = []
    env.finish()


@cocotb.test()
async def random_streams(dut):
    """Random messages, verdicts and host requests on a few instruments."""
    env = Env(dut, 202, 600000)
    await env.start()
    state = State()
    phases = [
        # hot count, frames, long rate, spacing, lats
        (1, 80, 0.0, (1, 2, 2, 2, 3, 4, 6), (2, 2, 3, 3, 4, 4, 5, 6, 8)),
        (2, 80, 0.05, (1, 2, 2, 2, 3, 4, 6), (2, 2, 3, 3, 4, 4, 5, 6, 8)),
        (2, 100, 0.0, (1, 2, 2), (2, 3)),
        (3, 80, 0.05, (1, 2, 2, 2, 3), (2, 3, 4, 6)),
        (4, 80, 0.1, (1, 2, 2, 3), (2, 2, 3, 8)),
        (6, 80, 0.0, (1, 2, 2, 2, 3, 4, 6), (2, 2, 3, 3, 4, 4, 5, 6, 8)),
        (1, 100, 0.02, (1, 2), (2, 3, 4)),
    ]
    for count, frames, long_rate, spacing, lats in phases:
        stim = Stim(env.rng, 4096)
        hot = env.rng.sample([3, 4, 5, 6, 1000, 4095], count)
        t = 0
        for _ in range(frames):
            t = stim.random_frame(t, hot, env.rng.randrange(0, 12), long_rate=long_rate,
                                  spacing=spacing, lats=lats)
        for _ in range(2 * frames):
            at = env.rng.randrange(t)
            if env.rng.random() < 0.5:
                stim.host_write(at, env.rng.choice(hot))
            else:
                stim.host_read(at, env.rng.choice(hot))
        for i, idx in enumerate(hot):
            stim.host_read(t + 40 + i, idx)
        state = await run_and_check(env, stim, state)
        if state is None:
            break
    env.finish(ALL_CASES)


@cocotb.test()
async def full_rate(dut):
    """Long frames of back-to-back 8-byte messages, one lookup and one record every two
    cycles, with host requests waiting for the frame gaps."""
    env = Env(dut, 210, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    hot = [12, 13, 14]
    t = 0
    for n in range(20):
        key = t
        last = key
        lat = rng.choice([2, 3, 4, 5])
        for _ in range(rng.randrange(60, 180)):
            last = key + lat
            stim.message(key, last, rng.choice(hot), rng.choice([NORMAL] * 15 + [ABANDON]),
                         int(rng.random() < 0.95))
            key += 2
        verdict_at = last + 1
        stim.verdict(verdict_at, n % 3 != 2)
        for _ in range(3):
            at = rng.randrange(t, verdict_at)
            if rng.getrandbits(1):
                stim.host_write(at, rng.choice(hot))
            else:
                stim.host_read(at, rng.choice(hot))
        t = verdict_at + rng.choice([8, 10, 16])
    for i, idx in enumerate(hot):
        stim.host_read(t + 40 + i, idx)
    await run_and_check(env, stim)
    env.finish()


@cocotb.test()
async def back_to_back(dut):
    """Back-to-back updates of one instrument within a frame and across frames."""
    env = Env(dut, 203, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    for n in range(80):
        hot = [7] if n % 2 else [7, 8]
        count = rng.randrange(2, 24)
        key = t
        keys, recs = [], []
        lat = rng.choice([2, 3, 4])
        for _ in range(count):
            stim.message(key, key + lat, rng.choice(hot), rng.choice([NORMAL] * 9 + [ABANDON]))
            keys.append(key)
            recs.append(key + lat)
            key += 2
        verdict_at = recs[-1] + 1
        stim.verdict(verdict_at, n % 3 != 1)
        t = verdict_at + rng.choice([1, 1, 2, 3, 8])
        if n % 10 == 9:
            stim.host_read(t, 7)
            t += 20
    stim.host_read(t + 10, 7)
    stim.host_read(t + 12, 8)
    await run_and_check(env, stim)
    env.finish(["merge right after a merge", "row read just after a merge",
                "waiting row overtaken by a merge"])


@cocotb.test()
async def long_wait(dut):
    """A row waits about 130 cycles for a 512-byte message's record while message A on the
    same instrument merges and host writes land on it."""
    env = Env(dut, 204, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    x = 21
    for n in range(40):
        case = n % 4
        a_key = t
        b_key = t + rng.choice([1, 2])
        a_rec = b_key + rng.choice([1, 2, 3])
        b_rec = b_key + rng.randrange(120, 136)
        stim.message(a_key, a_rec, x)
        stim.message(b_key, b_rec, x if case != 3 else rng.choice([x, 22]),
                     ABANDON if n % 7 == 6 else NORMAL)
        if case in (1, 2):
            for _ in range(rng.randrange(1, 4)):
                stim.host_write(rng.randrange(b_key, b_rec), x)
        if case == 2:
            stim.host_read(rng.randrange(b_key, b_rec), x)
        # A message after B on the same instrument
        c_key = b_rec - 2
        stim.message(c_key, c_key + 3, x)
        verdict_at = c_key + 4 + rng.choice([0, 1])
        stim.verdict(verdict_at, rng.random() < 0.5)
        t = verdict_at + rng.choice([1, 2, 5])
        if case == 0:
            stim.host_read(t, x)
            t += 10
    stim.host_read(t + 20, x)
    await run_and_check(env, stim)
    env.finish(["long wait overtaken by a merge", "host write during a long wait"])


@cocotb.test()
async def host_in_window(dut):
    """Host writes and reads requested at every offset of a message's read-to-merge window,
    for short and 512-byte messages."""
    env = Env(dut, 205, 400000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    x = 300
    for lat in (2, 3, 4, 6, 130):
        offsets = list(range(-3, lat + 8)) if lat < 100 else list(range(-3, 8)) + list(
            range(8, lat - 8, 17)) + list(range(lat - 8, lat + 8))
        for offset in offsets:
            for we in (1, 0):
                key = t + 4
                stim.message(key, key + lat, x)
                if we:
                    stim.host_write(key + offset, x)
                else:
                    stim.host_read(key + offset, x)
                verdict_at = key + lat + rng.choice([1, 3, 6])
                stim.verdict(verdict_at, rng.random() < 0.5)
                stim.host_read(verdict_at + 12, x)
                t = verdict_at + 24
    await run_and_check(env, stim)
    env.finish(["host write while a row waits", "host write during a long wait",
                "host read just after a merge"])


@cocotb.test()
async def read_after_fail(dut):
    """A host read just after a failed frame whose last update is still being written
    returns the committed value."""
    env = Env(dut, 206, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    x = 77
    for offset in range(-3, 8):
        for count in (1, 2, 6):
            for passed in (0, 0, 1):
                key = t
                for i in range(count):
                    stim.message(key, key + 3, x, present=0x3F)
                    key += 2
                verdict_at = key + 2
                stim.verdict(verdict_at, passed)
                stim.host_read(verdict_at + offset, x)
                t = verdict_at + 20
                if rng.random() < 0.3:
                    stim.host_write(t, x)
                    t += 6
    await run_and_check(env, stim)
    env.finish(["host read just after a failed frame"])


@cocotb.test()
async def abandons(dut):
    """Abandoned messages, hit and miss, short and long, leave the state as it is."""
    env = Env(dut, 207, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    hot = [40, 41]
    for n in range(60):
        t = stim.random_frame(t, hot, rng.randrange(1, 8), weights=(50, 45, 5),
                              long_rate=0.1 if n % 3 == 0 else 0.0, hit_rate=0.8)
        if n % 5 == 0:
            stim.host_write(t, rng.choice(hot))
            t += 4
    stim.host_read(t + 10, 40)
    stim.host_read(t + 12, 41)
    await run_and_check(env, stim)
    env.finish()


@cocotb.test()
async def join_rule(dut):
    """Verdicts right behind the last record and the next frame's lookup right behind the
    verdict, frames with no keyed message, and frames with no message at all."""
    env = Env(dut, 208, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    hot = [90, 91]
    for n in range(120):
        case = n % 4
        if case == 0:
            t = stim.random_frame(t, hot, rng.randrange(1, 6), verdict_delay=(1,), gap=(1,))
        elif case == 1:
            t = stim.random_frame(t, hot, rng.randrange(1, 4), weights=(0, 0, 1),
                                  verdict_delay=(1,), gap=(1,))
        elif case == 2:
            stim.verdict(t, rng.getrandbits(1))
            t += 1
        else:
            t = stim.random_frame(t, hot, rng.randrange(1, 6), lats=(2,), spacing=(1, 2),
                                  verdict_delay=(1,), gap=(1, 2))
    stim.host_read(t + 10, 90)
    stim.host_read(t + 12, 91)
    await run_and_check(env, stim)
    env.finish()


@cocotb.test()
async def early_records(dut):
    """Records that arrive in the cycle after their lookup wait in the record queue, and a
    verdict right behind them waits too."""
    env = Env(dut, 209, 200000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    x = 55
    for n in range(60):
        key = t
        last = 0
        for i in range(rng.randrange(1, 4)):
            last = key + rng.choice([1, 1, 2])
            stim.message(key, last, x)
            key += 2
        verdict_at = last + rng.choice([1, 1, 2])
        stim.verdict(verdict_at, rng.getrandbits(1))
        t = verdict_at + rng.choice([3, 4, 8])
        if n % 6 == 0:
            stim.host_read(t, x)
            t += 8
    await run_and_check(env, stim, latency=False)
    env.finish()


@cocotb.test()
async def waiting_behind_other(dut):
    """A row waits behind the row of another instrument while a message and host writes on
    its own instrument merge, for short and 512-byte waits."""
    env = Env(dut, 211, 300000)
    await env.start()
    rng = env.rng
    stim = Stim(rng, 4096)
    t = 0
    x, y = 61, 62
    for n in range(40):
        a_key = t
        b_key = a_key + 2
        c_key = b_key + 2
        a_rec = c_key + 1
        b_wait = rng.randrange(120, 136) if n % 2 else rng.choice([4, 5, 6])
        b_rec = c_key + b_wait
        c_rec = b_rec + rng.choice([1, 2, 3])
        stim.message(a_key, a_rec, x)
        stim.message(b_key, b_rec, y)
        stim.message(c_key, c_rec, x)
        if n % 4 >= 2:
            stim.host_write(rng.randrange(a_rec, b_rec), x)
        verdict_at = c_rec + rng.choice([1, 2, 4])
        stim.verdict(verdict_at, rng.random() < 0.6)
        t = verdict_at + rng.choice([2, 5, 9])
        if n % 8 == 7:
            stim.host_read(t, x)
            t += 10
    stim.host_read(t + 20, x)
    stim.host_read(t + 22, y)
    await run_and_check(env, stim)
    env.finish(["waiting row overtaken by a merge", "host write while a row waits"])
