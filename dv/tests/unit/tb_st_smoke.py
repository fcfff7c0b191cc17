"""Smoke tests of amb_instr_state against a small state model, checked in the order the block
reports through its outputs and host acks."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

PERIOD_PS = 3200
ROWS = 4096
NORMAL, NOKEY, ABANDON = 0, 1, 2
MASK64 = (1 << 64) - 1
MASK32 = (1 << 32) - 1
ZERO = (0, 0, 0, 0, 0, 0, 0, 0, 0)


def now():
    return int(get_sim_time("ps")) // PERIOD_PS


def pack(s):
    bid_px, bid_qty, ask_px, ask_qty, trade_px, trade_qty, bv, av, tv = s
    return (bid_px | bid_qty << 64 | ask_px << 96 | ask_qty << 160 | trade_px << 192
            | trade_qty << 256 | bv << 288 | av << 289 | tv << 290)


def unpack(v):
    return (v & MASK64, (v >> 64) & MASK32, (v >> 96) & MASK64, (v >> 160) & MASK32,
            (v >> 192) & MASK64, (v >> 256) & MASK32, (v >> 288) & 1, (v >> 289) & 1,
            (v >> 290) & 1)


def merge(s, rec):
    s = list(s)
    p = rec["present"]
    if p & 1:
        s[0] = rec["bid_px"]
        s[6] = 1
    if p & 2:
        s[1] = rec["bid_qty"]
    if p & 4:
        s[2] = rec["ask_px"]
        s[7] = 1
    if p & 8:
        s[3] = rec["ask_qty"]
    if p & 16:
        s[4] = rec["trade_px"]
        s[8] = 1
    if p & 32:
        s[5] = rec["trade_qty"]
    return tuple(s)


class Model:
    """Committed state plus the current frame's updates."""

    def __init__(self):
        self.committed = {}
        self.spec = {}

    def base(self, idx):
        return self.spec.get(idx, self.committed.get(idx, ZERO))

    def apply(self, idx, rec):
        new = merge(self.base(idx), rec)
        self.spec[idx] = new
        return new

    def verdict(self, passed):
        if passed:
            self.committed.update(self.spec)
        self.spec = {}

    def host_write(self, idx, s):
        self.committed[idx] = s
        if idx in self.spec:
            self.spec[idx] = s

    def host_read(self, idx):
        return self.committed.get(idx, ZERO)


class Env:
    def __init__(self, dut, seed, watchdog_cycles):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model()
        self.watchdog_cycles = watchdog_cycles
        self.schedule = {}
        self.expect = []
        self.host_op = None
        self.host_done = []
        self.st_count = 0
        self.verdict_count = 0
        self.latencies = []
        self.errors = []
        self.cover = {"record_waits": 0, "merge_bypass": 0, "wb_max": 0, "wait_max": 0,
                      "host_write_in_frame": 0}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        dut.ta_st_req.value = 0
        dut.ta_we.value = 0
        dut.ta_index.value = 0
        dut.ta_wdata.value = 0
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(ROWS + 20):
            await RisingEdge(dut.clk)
            if dut.st_init_done.value == 1:
                break
        assert dut.st_init_done.value == 1, "st_init_done never rose"
        cocotb.start_soon(self._monitor())

    def idle_inputs(self):
        dut = self.dut
        dut.lk_valid.value = 0
        dut.lk_msg.value = 0
        dut.lk_hit.value = 0
        dut.lk_index.value = 0
        dut.ps_rec_valid.value = 0
        dut.ps_verdict_valid.value = 0
        dut.ps_verdict_pass.value = 0
        dut.ps_verdict_bank.value = 0

    async def _watchdog(self):
        for _ in range(self.watchdog_cycles):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    # Upstream stimulus, scheduled by cycle
    def at(self, cycle, item):
        self.schedule.setdefault(cycle, []).append(item)

    async def drive(self):
        dut = self.dut
        start = now() + 1
        end = max(self.schedule) + start + 1 if self.schedule else start
        await RisingEdge(dut.clk)
        while now() <= end:
            self.idle_inputs()
            for item in self.schedule.get(now() - start, []):
                kind = item[0]
                if kind == "key":
                    _, msg, hit, idx = item
                    dut.lk_valid.value = 1
                    dut.lk_msg.value = msg
                    dut.lk_hit.value = hit
                    dut.lk_index.value = idx if hit else self.rng.randrange(ROWS)
                elif kind == "rec":
                    rec = item[1]
                    dut.ps_rec_valid.value = 1
                    for name in ("msg", "kind", "eval", "present", "bid_px", "bid_qty", "ask_px",
                                 "ask_qty", "trade_px", "trade_qty", "feed", "bank", "policy",
                                 "ts"):
                        getattr(dut, "ps_rec_" + name).value = rec[name]
                    rec["driven"] = now()
                else:
                    _, passed, bank = item
                    dut.ps_verdict_valid.value = 1
                    dut.ps_verdict_pass.value = passed
                    dut.ps_verdict_bank.value = bank
            await RisingEdge(dut.clk)
        self.idle_inputs()
        self.schedule = {}

    # Host requests, held until the ack
    async def host(self, we, idx, state=None):
        dut = self.dut
        self.host_op = (we, idx, state)
        dut.ta_st_req.value = 1
        dut.ta_we.value = we
        dut.ta_index.value = idx
        dut.ta_wdata.value = pack(state) if we else self.rng.getrandbits(512)
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.st_ta_ack.value == 1:
                break
        await RisingEdge(dut.clk)
        dut.ta_st_req.value = 0
        self.host_op = None
        return self.host_done[-1]

    def fail(self, text):
        self.errors.append(text)
        self.dut._log.error(text)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.sample_cover()
            ack = dut.st_ta_ack.value == 1
            # A read holds every output of earlier cycles and none of this one
            if ack and self.host_op and not self.host_op[0]:
                idx = self.host_op[1]
                got = unpack(int(dut.st_ta_rdata.value) & ((1 << 512) - 1))
                want = self.model.host_read(idx)
                if got != want or int(dut.st_ta_rdata.value) >> 291:
                    self.fail("cycle %d host read %d: %s, want %s" % (now(), idx, got, want))
                self.host_done.append(got)
            if dut.st_valid.value == 1:
                self.st_count += 1
                if not self.expect:
                    self.fail("st_valid with no record")
                    continue
                rec = self.expect.pop(0)
                self.check_st(rec)
            if dut.st_verdict_valid.value == 1:
                self.verdict_count += 1
                self.model.verdict(int(dut.st_verdict_pass.value))
            if ack and self.host_op and self.host_op[0]:
                self.model.host_write(self.host_op[1], self.host_op[2])
                self.host_done.append(None)

    def sample_cover(self):
        dut = self.dut
        c = self.cover
        c["record_waits"] += int(dut.st_queue_push.value)
        c["merge_bypass"] += int(dut.st_rec_go_s6.value) & int(dut.st_last_fwd_s6.value)
        c["wb_max"] = max(c["wb_max"], int(dut.st_wb_count.value))
        c["wait_max"] = max(c["wait_max"], int(dut.st_wait_count.value))
        c["host_write_in_frame"] += int(dut.st_host_wr_go_s6.value) & (int(dut.st_dirty.value) != 0)

    def check_st(self, rec):
        dut = self.dut
        self.latencies.append(now() - rec.get("driven", -1))
        hit = rec["hit"]
        fields = {"msg": rec["msg"], "hit": hit,
                  "eval": int(hit and rec["kind"] == NORMAL and rec["eval"]),
                  "feed": rec["feed"], "bank": rec["bank"], "policy": rec["policy"],
                  "ts": rec["ts"]}
        if hit:
            fields["index"] = rec["idx"]
            if rec["kind"] == NORMAL:
                s = self.model.apply(rec["idx"], rec)
            else:
                s = self.model.base(rec["idx"])
            fields.update(bid_px=s[0], bid_qty=s[1], ask_px=s[2], ask_qty=s[3],
                          bid_valid=s[6], ask_valid=s[7])
        for name, want in fields.items():
            got = int(getattr(dut, "st_" + name).value)
            if got != want:
                self.fail("msg %d (idx %s kind %d): st_%s %#x, want %#x" % (
                    rec["msg"], rec.get("idx"), rec["kind"], name, got, want))

    def record(self, msg, kind, hit, idx):
        r = self.rng
        rec = {"msg": msg, "kind": kind, "hit": hit, "idx": idx, "eval": r.getrandbits(1),
               "present": r.getrandbits(6), "bid_px": r.getrandbits(64),
               "bid_qty": r.getrandbits(32), "ask_px": r.getrandbits(64),
               "ask_qty": r.getrandbits(32), "trade_px": r.getrandbits(64),
               "trade_qty": r.getrandbits(32), "feed": r.getrandbits(6),
               "bank": r.getrandbits(1), "policy": r.getrandbits(1), "ts": r.getrandbits(64)}
        return rec

    def frame(self, t, hot, n_msgs, dense=False, latencies=(1, 2, 3, 4, 4, 4, 5, 8),
              long_wait=0.0, pass_rate=0.6, key_gaps=(1, 2, 2, 2, 3, 5)):
        """Schedule one frame from cycle t. Returns the cycle after its verdict."""
        r = self.rng
        key_t = t
        rec_times = []
        msg = r.randrange(16)
        for n in range(n_msgs):
            kind = r.choices([NORMAL, ABANDON, NOKEY], [85, 10, 5])[0] if not dense else NORMAL
            hit = int(r.random() < 0.9)
            idx = r.choice(hot)
            rec = self.record(msg, kind, hit, idx)
            if kind == NOKEY:
                rt = max(rec_times[-1] + 1 if rec_times else t, key_t)
                rec_times.append(rt)
                self.at(rt, ("rec", rec))
            else:
                if len(rec_times) >= 2:
                    key_t = max(key_t, rec_times[-2] - 1)
                self.at(key_t, ("key", msg, hit, idx))
                lat = 4 if dense else r.choice(latencies)
                if r.random() < long_wait:
                    lat = r.randrange(40, 140)
                rt = max(rec_times[-1] + 1 if rec_times else 0, key_t + lat)
                rec_times.append(rt)
                self.at(rt, ("rec", rec))
                self.expect.append(rec)
                key_t += 2 if dense else r.choice(key_gaps)
            msg = (msg + 1) % 16
        vt = (rec_times[-1] if rec_times else t) + 1 + (0 if dense else r.randrange(4))
        self.at(vt, ("verdict", int(r.random() < pass_rate), r.getrandbits(1)))
        return vt + (2 if dense else r.randrange(2, 12))

    def finish(self, **cover_min):
        self.dut._log.info("coverage %s", self.cover)
        for name, least in cover_min.items():
            assert self.cover[name] >= least, "coverage %s is %d" % (name, self.cover[name])
        assert not self.errors, "%d mismatches, first: %s" % (len(self.errors), self.errors[0])
        assert not self.expect, "%d records never merged" % len(self.expect)


async def host_traffic(env, hot, count, spacing=(0, 30)):
    """Random host reads and writes on the hot instruments while frames run."""
    for _ in range(count):
        for _ in range(env.rng.randrange(*spacing)):
            await RisingEdge(env.dut.clk)
        idx = env.rng.choice(hot)
        if env.rng.random() < 0.5:
            s = tuple(env.rng.getrandbits(w) for w in (64, 32, 64, 32, 64, 32, 1, 1, 1))
            await env.host(1, idx, s)
        else:
            await env.host(0, idx)


async def read_back(env, rows):
    for idx in rows:
        await env.host(0, idx)


@cocotb.test()
async def sweep_and_latency(dut):
    """Rows read as zero after the sweep, and st_valid follows its record by one cycle."""
    env = Env(dut, 21, 20000)
    await env.start()
    await read_back(env, [0, 1, ROWS - 1] + [env.rng.randrange(ROWS) for _ in range(20)])
    # Record four cycles after its lookup, as in the pipeline budget
    rec = env.record(3, NORMAL, 1, 77)
    rec["present"] = 0x3F
    env.at(0, ("key", 3, 1, 77))
    env.at(4, ("rec", rec))
    env.at(5, ("verdict", 1, 0))
    env.expect.append(rec)
    await env.drive()
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert env.latencies == [1], "st_valid came %s cycles after the record" % env.latencies
    await read_back(env, [77])
    env.finish()


@cocotb.test()
async def frames_random(dut):
    """Random frames on a few instruments with pass and fail verdicts and short waits."""
    env = Env(dut, 22, 60000)
    await env.start()
    hot = [5, 6, 7, 4000]
    t = 0
    for _ in range(60):
        t = env.frame(t, hot, env.rng.randrange(0, 8))
    await env.drive()
    for _ in range(10):
        await RisingEdge(dut.clk)
    await read_back(env, hot)
    assert env.verdict_count == 60
    env.finish(record_waits=5, merge_bypass=5)


@cocotb.test()
async def frames_dense(dut):
    """Back-to-back 8-byte messages on two instruments, frame after frame."""
    env = Env(dut, 23, 60000)
    await env.start()
    hot = [10, 11]
    t = 0
    for _ in range(30):
        t = env.frame(t, hot, env.rng.randrange(10, 40), dense=True)
    await env.drive()
    for _ in range(10):
        await RisingEdge(dut.clk)
    await read_back(env, hot)
    env.finish(wait_max=2)


@cocotb.test()
async def long_waits(dut):
    """Rows that wait over a hundred cycles for their record stay current."""
    env = Env(dut, 24, 80000)
    await env.start()
    hot = [1, 2, 3]
    t = 0
    for _ in range(25):
        t = env.frame(t, hot, env.rng.randrange(1, 8), long_wait=0.3)
    host = cocotb.start_soon(host_traffic(env, hot, 60, spacing=(0, 60)))
    await env.drive()
    await host
    for _ in range(10):
        await RisingEdge(dut.clk)
    await read_back(env, hot)
    env.finish(host_write_in_frame=3)


@cocotb.test()
async def host_races(dut):
    """Host reads and writes on the instruments that frames are updating."""
    env = Env(dut, 25, 80000)
    await env.start()
    hot = [100, 101, 102]
    t = 0
    for n in range(50):
        t = env.frame(t, hot, env.rng.randrange(0, 10), dense=(n % 3 == 0))
    host = cocotb.start_soon(host_traffic(env, hot, 150, spacing=(0, 12)))
    await env.drive()
    await host
    for _ in range(10):
        await RisingEdge(dut.clk)
    await read_back(env, hot)
    env.finish(host_write_in_frame=5, wb_max=2)


@cocotb.test()
async def bursts(dut):
    """Keys one and three cycles apart at the full message rate, with host requests."""
    env = Env(dut, 26, 80000)
    await env.start()
    hot = [200, 201, 202, 203]
    t = 0
    for _ in range(40):
        t = env.frame(t, hot, env.rng.randrange(8, 30), latencies=(4, 5, 6, 8),
                      key_gaps=(1, 3))
    host = cocotb.start_soon(host_traffic(env, hot, 120, spacing=(0, 8)))
    await env.drive()
    await host
    for _ in range(10):
        await RisingEdge(dut.clk)
    await read_back(env, hot)
    env.finish(wait_max=2, wb_max=2, host_write_in_frame=5)
