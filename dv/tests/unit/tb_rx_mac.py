"""Unit test of amb_rx_mac against a pin-level model of the receive rules."""

import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.eth import XgmiiFrame, XgmiiSource

PERIOD_PS = 3200
IDLE, START, TERM, ERROR = 0x07, 0xFB, 0xFD, 0xFE
SEQUENCE = 0x9C
PRE, SFD = 0x55, 0xD5
NOW_BASE = 0xFFFF_FFF0_0000_0000
EVENTS = ("frame", "ok", "preamble_err", "abort", "runt", "oversize", "fcs_err", "init_drop")


def now():
    return int(get_sim_time("ps")) // PERIOD_PS


def fcs(data):
    return (zlib.crc32(bytes(data)) & 0xFFFFFFFF).to_bytes(4, "little")


def with_fcs(data):
    return bytes(data) + fcs(data)


class MacModel:
    """Receive rules applied to the pins cycle by cycle, with the documented output timing."""

    def __init__(self):
        self.state = "idle"
        self.frame = None
        self.frames = []
        self.data = []
        self.verdicts = []
        self.starts = []

    def close(self, f, cycle, outcome, early=False):
        f["outcome"] = outcome
        f["verdict"] = cycle + early
        f["events"] = {"init_drop": ["init_drop"], "preamble_err": ["preamble_err"]}.get(
            outcome, ["frame", outcome])
        self.verdicts.append((cycle, int(outcome == "ok"), f["bank"], early))
        self.state = "idle"

    def step(self, n, word, ctrl, bank, stamp, init, max_frame):
        lanes = [((word >> 8 * k) & 0xFF, (ctrl >> k) & 1) for k in range(4)]

        # Lane-0 start, which also aborts a frame in progress
        if lanes[0] == (START, 1):
            if self.state == "data":
                self.close(self.frame, n + 2, "abort")
            f = {"s": n, "bank": bank, "ts": stamp, "init": init, "bytes": bytearray(), "count": 0,
                 "limit": max_frame}
            self.frames.append(f)
            self.frame = f
            self.starts.append((n + 1, bank))
            self.state = "pre"
            if init and lanes[1:] != [(PRE, 0)] * 3:
                self.close(f, n + 2, "preamble_err", early=True)
            return

        if self.state == "pre":
            f = self.frame
            if not f["init"]:
                self.close(f, n + 2, "init_drop")
            elif lanes != [(PRE, 0)] * 3 + [(SFD, 0)]:
                self.close(f, n + 2, "preamble_err")
            else:
                self.state = "data"
            return

        if self.state != "data":
            return

        f = self.frame
        k = next((i for i in range(4) if lanes[i][1]), 4)
        if k < 4 and lanes[k][0] != TERM:
            self.close(f, n + 2, "abort")
            return
        count = f["count"] + k
        if count > f["limit"]:
            self.close(f, n + 2, "oversize")
            return
        if k:
            self.data.append({"cycle": n + 2, "data": word, "be": (1 << k) - 1,
                              "sof": int(f["count"] == 0), "offset": f["count"],
                              "bank": f["bank"], "ts": f["ts"]})
            f["bytes"] += bytes(lanes[i][0] for i in range(k))
        f["count"] = count
        if k < 4:
            body = bytes(f["bytes"])
            if count < 64:
                outcome = "runt"
            elif fcs(body[:-4]) != body[-4:]:
                outcome = "fcs_err"
            else:
                outcome = "ok"
            self.close(f, n + 3, outcome)


class Line:
    """Byte-level XGMII stream for the cases a standard source cannot make."""

    def __init__(self, rng):
        self.rng = rng
        self.lanes = []
        self.intents = []

    def pad(self, value=IDLE, ctrl=1):
        while len(self.lanes) % 4:
            self.lanes.append((value, ctrl))

    def idle(self, words=1):
        self.pad()
        self.lanes += [(IDLE, 1)] * (4 * words)

    def raw(self, items):
        self.lanes += list(items)

    def start(self, preamble=None):
        self.pad()
        pre = preamble or [(PRE, 0)] * 6 + [(SFD, 0)]
        self.lanes += [(START, 1)] + list(pre)

    def frame(self, body, intent, preamble=None, gap=1):
        self.start(preamble)
        self.lanes += [(b, 0) for b in body] + [(TERM, 1)]
        self.idle(gap)
        self.intents.append(intent)

    def words(self):
        self.pad()
        out = []
        for i in range(0, len(self.lanes), 4):
            word = ctrl = 0
            for k, (value, c) in enumerate(self.lanes[i:i + 4]):
                word |= value << 8 * k
                ctrl |= c << k
            out.append((word, ctrl))
        return out

    def body(self, length, good=True):
        data = bytes(self.rng.getrandbits(8) for _ in range(max(length - 4, 0)))
        full = with_fcs(data)[:length] if length >= 4 else bytes(
            self.rng.getrandbits(8) for _ in range(length))
        if not good and length >= 4:
            i = self.rng.randrange(length)
            full = full[:i] + bytes([full[i] ^ (1 << self.rng.randrange(8))]) + full[i + 1:]
        return full


def expected(length, good, max_frame):
    if length > max_frame:
        return "oversize"
    if length < 64:
        return "runt"
    return "ok" if good else "fcs_err"


def abort_outcome(cut, max_frame):
    """A frame cut by a control character at byte index cut. Abort wins in its own word, but
    a word that passed MAX_FRAME earlier has already ended the frame as oversize."""
    return "oversize" if cut > max_frame and max_frame // 4 < cut // 4 else "abort"


class Env:
    def __init__(self, dut, seed, watchdog_cycles, init_at=0, bank_toggle=0.1, strict=False):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bank_rng = random.Random(seed + 1)
        self.watchdog_cycles = watchdog_cycles
        self.init_at = init_at
        self.bank_toggle = bank_toggle
        self.max_frame = 1522
        self.bank = 0
        self.model = MacModel()
        self.strict = strict
        self.out_data = []
        self.out_verdicts = []
        self.out_starts = []
        self.out_events = []
        self.driving = False
        self.queue = []
        self.errors = []

    async def start(self, source=False):
        dut = self.dut
        dut.rst_n.value = 0
        dut.xgmii_rxd.value = 0x07070707
        dut.xgmii_rxc.value = 0xF
        dut.rg_max_frame.value = self.max_frame
        dut.rg_active_bank.value = 0
        dut.rg_now.value = NOW_BASE
        dut.init_done.value = 0
        self.source = None
        if source:
            self.source = XgmiiSource(dut.xgmii_rxd, dut.xgmii_rxc, dut.clk)
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.t0 = now()
        cocotb.start_soon(self._inputs())
        cocotb.start_soon(self._monitor())
        if not source:
            cocotb.start_soon(self._driver())
        await RisingEdge(dut.clk)

    async def _watchdog(self):
        for _ in range(self.watchdog_cycles):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    async def _inputs(self):
        dut = self.dut
        while True:
            n = now()
            if self.bank_rng.random() < self.bank_toggle:
                self.bank ^= 1
            dut.rg_active_bank.value = self.bank
            dut.rg_now.value = NOW_BASE + n
            dut.init_done.value = int(n - self.t0 >= self.init_at)
            dut.rg_max_frame.value = self.max_frame
            await RisingEdge(dut.clk)

    async def _driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            item = self.queue.pop(0) if self.queue else (0x07070707, 0xF)
            dut.xgmii_rxd.value = item[0]
            dut.xgmii_rxc.value = item[1]
            # A third field is a new MAX_FRAME from this cycle on
            if len(item) > 2:
                self.max_frame = item[2]
                dut.rg_max_frame.value = item[2]

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            n = now()
            self.model.step(n, int(dut.xgmii_rxd.value), int(dut.xgmii_rxc.value),
                            int(dut.rg_active_bank.value), int(dut.rg_now.value),
                            int(dut.init_done.value), int(dut.rg_max_frame.value))
            if dut.rxm_valid.value == 1:
                self.out_data.append({"cycle": n, "data": int(dut.rxm_data.value),
                                      "be": int(dut.rxm_be.value), "sof": int(dut.rxm_sof.value),
                                      "offset": int(dut.rxm_offset.value),
                                      "bank": int(dut.rxm_bank.value),
                                      "ts": int(dut.rxm_ts.value)})
            if dut.rxm_verdict_valid.value == 1:
                self.out_verdicts.append((n, int(dut.rxm_verdict_pass.value),
                                          int(dut.rxm_verdict_bank.value)))
            if dut.rxm_frame_start.value == 1:
                self.out_starts.append((n, int(dut.rxm_frame_bank.value)))
            for name in EVENTS:
                if getattr(dut, "rxm_ev_" + name).value == 1:
                    self.out_events.append((n, name))

    # Stimulus
    async def play(self, line, settle=40, words=None):
        self.queue += words if words is not None else line.words()
        while self.queue:
            await RisingEdge(self.dut.clk)
        await self.wait(settle)

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def set_max_frame(self, value):
        await self.wait(8)
        self.max_frame = value
        await self.wait(4)

    # Checks
    def fail(self, text):
        if len(self.errors) < 40:
            self.dut._log.error(text)
        self.errors.append(text)

    def check_data(self):
        want, got = self.model.data, self.out_data
        for i, (w, g) in enumerate(zip(want, got)):
            bad = [k for k in ("cycle", "be", "sof", "offset") if w[k] != g[k]]
            mask = sum(0xFF << 8 * k for k in range(4) if (w["be"] >> k) & 1)
            if (w["data"] ^ g["data"]) & mask:
                bad.append("data")
            if w["sof"] and g["sof"] and (w["bank"], w["ts"]) != (g["bank"], g["ts"]):
                bad.append("bank/ts")
            if bad:
                self.fail("data word %d differs in %s: got %s, want %s" % (i, bad, fmt(g), fmt(w)))
                return
        if len(want) != len(got):
            extra = got[len(want)] if len(got) > len(want) else want[len(got)]
            self.fail("%d data words, want %d (first unmatched %s)" % (len(got), len(want),
                                                                      fmt(extra)))

    def check_verdicts(self):
        # A bad byte in the /S/ word may also be reported with the SFD word, one cycle later.
        # Only the strict test holds the design to the documented two cycles.
        want, got = self.model.verdicts, self.out_verdicts
        late = []
        for i, ((cycle, passed, bank, early), g) in enumerate(zip(want, got)):
            if early and g == (cycle + 1, passed, bank):
                late.append(cycle - 2)
            elif g != (cycle, passed, bank):
                self.fail("verdict %d: got %s, want %s (cycle, pass, bank)" % (
                    i, g, (cycle, passed, bank)))
                return
        if late and self.strict:
            self.fail("%d fail verdicts for a bad byte in the /S/ word came three cycles after it, "
                      "want two (first /S/ at cycle %d)" % (len(late), late[0]))
        if len(want) != len(got):
            self.fail("%d verdicts, want %d" % (len(got), len(want)))

    def check_list(self, what, want, got):
        for i, (w, g) in enumerate(zip(want, got)):
            if w != g:
                self.fail("%s %d: got %s, want %s (cycle, ...)" % (what, i, g, w))
                return
        if len(want) != len(got):
            self.fail("%d %ss, want %d" % (len(got), what, len(want)))

    def check_events(self):
        pending = []
        for f in self.model.frames:
            if "events" not in f:
                self.fail("frame with /S/ at cycle %d never ended in the model" % f["s"])
                continue
            for name in f["events"]:
                pending.append([f, name, None])
        for cycle, name in self.out_events:
            slot = next((p for p in pending if p[2] is None and p[1] == name
                         and p[0]["s"] <= cycle <= p[0]["verdict"] + 1), None)
            if slot is None:
                self.fail("unexpected rxm_ev_%s at cycle %d" % (name, cycle))
            else:
                slot[2] = cycle
        for f, name, cycle in pending:
            if cycle is None:
                self.fail("no rxm_ev_%s for the frame with /S/ at cycle %d (%s)" % (
                    name, f["s"], f["outcome"]))

    def check_intents(self, intents):
        outcomes = [f.get("outcome") for f in self.model.frames]
        if outcomes != list(intents):
            first = next((i for i, (a, b) in enumerate(zip(outcomes, intents)) if a != b),
                         min(len(outcomes), len(intents)))
            self.fail("testbench model disagrees with stimulus at frame %d: %s, meant %s" % (
                first, outcomes[first:first + 3], list(intents)[first:first + 3]))

    def finish(self, intents=None):
        if intents is not None:
            self.check_intents(intents)
        self.check_data()
        self.check_verdicts()
        self.check_list("frame start", self.model.starts, self.out_starts)
        self.check_events()
        assert self.model.frames, "no frames were sent"
        assert not self.errors, "%d mismatches, first: %s" % (len(self.errors), self.errors[0])


def fmt(w):
    return "cycle %d data %08x be %x sof %d offset %d bank %d ts %#x" % (
        w["cycle"], w["data"], w["be"], w["sof"], w["offset"], w["bank"], w["ts"])


@cocotb.test()
async def standard_frames(dut):
    """Frames from the standard XGMII source, good and bad FCS, at two gap settings."""
    env = Env(dut, 101, 200000)
    await env.start(source=True)
    intents = []
    for n in range(160):
        if n == 80:
            await env.source.wait()
            env.source.ifg = 8
        length = env.rng.choice([64, 65, 66, 67, 68, 100, 512, 1000, 1518, 1522,
                                 env.rng.randrange(64, 1523)])
        good = env.rng.random() < 0.8
        body = Line(env.rng).body(length, good)
        await env.source.send(XgmiiFrame.from_raw_payload(body))
        intents.append(expected(length, good, 1522))
    await env.source.wait()
    await env.wait(40)
    env.finish(intents)


@cocotb.test()
async def terminate_lanes(dut):
    """/T/ in each lane, runts at 63 and 64 bytes and tiny frames, back to back with the
    five-byte gap."""
    env = Env(dut, 102, 100000, bank_toggle=0.3)
    await env.start()
    line = Line(env.rng)
    for length in [64, 65, 66, 67, 68, 69, 70, 71, 63, 62, 61, 60, 0, 1, 2, 3, 4, 5, 7, 8, 12,
                   63, 64, 63, 64]:
        for good in (True, False):
            line.frame(line.body(length, good), expected(length, good, 1522))
    for _ in range(60):
        length = env.rng.randrange(60, 200)
        good = env.rng.random() < 0.7
        line.frame(line.body(length, good), expected(length, good, 1522),
                   gap=env.rng.choice([1, 1, 1, 2, 3]))
    await env.play(line)
    env.finish(line.intents)


@cocotb.test()
async def aborts(dut):
    """/E/, stray control characters, idle and /S/ before /T/, /S/ outside lane 0."""
    env = Env(dut, 103, 100000)
    await env.start()
    rng = env.rng
    line = Line(rng)
    for n in range(120):
        length = rng.choice([20, 64, 70, 150, rng.randrange(8, 300)])
        body = line.body(length, True)
        cut = rng.randrange(0, length + 1)
        how = n % 6
        line.start()
        line.raw((b, 0) for b in body[:cut])
        if how == 0:
            # /E/, then the rest of the frame and its /T/, which must be ignored
            line.raw([(ERROR, 1)] + [(b, 0) for b in body[cut:]] + [(TERM, 1)])
        elif how == 1:
            line.raw([(rng.choice([SEQUENCE, IDLE, 0x5C, 0xE0]), 1)]
                     + [(b, 0) for b in body[cut:]] + [(TERM, 1)])
        elif how == 2:
            line.raw([(IDLE, 1)])
        elif how == 3:
            # /S/ in a lane other than 0 aborts but starts nothing
            line.pad(rng.getrandbits(8), 0)
            lane = rng.randrange(1, 4)
            line.raw([(rng.getrandbits(8), 0)] * lane + [(START, 1)]
                     + [(PRE, 0)] * (3 - lane))
            line.raw([(PRE, 0)] * 3 + [(SFD, 0)] + [(b, 0) for b in body] + [(TERM, 1)])
        elif how == 4:
            # A lane-0 /S/ that aborts the frame starts the next one
            line.pad(rng.getrandbits(8), 0)
            line.intents.append("abort")
            length = rng.randrange(60, 80)
            good = rng.random() < 0.7
            line.frame(line.body(length, good), expected(length, good, 1522))
            continue
        else:
            line.pad(rng.getrandbits(8), 0)
            line.idle(1)
        line.idle(rng.choice([1, 2]))
        line.intents.append("abort")
        if rng.random() < 0.3:
            # /S/ outside lane 0 between frames is ignored
            line.raw([(IDLE, 1)] * rng.randrange(1, 4) + [(START, 1)])
            line.pad(PRE, 0)
            line.raw([(PRE, 0)] * 3 + [(SFD, 0)] + [(b, 0) for b in line.body(70)] + [(TERM, 1)])
            line.idle(1)
    await env.play(line)
    env.finish(line.intents)


@cocotb.test()
async def preamble_errors(dut):
    """Every preamble and SFD byte spoiled in value or as a control character."""
    env = Env(dut, 104, 100000, strict=True)
    await env.start()
    rng = env.rng
    line = Line(rng)
    for n in range(84):
        pre = [(PRE, 0)] * 6 + [(SFD, 0)]
        i = n % 7
        kind = (n // 7) % 4
        if kind == 0:
            pre[i] = (pre[i][0] ^ (1 << rng.randrange(8)), 0)
        elif kind == 1:
            pre[i] = (rng.choice([ERROR, IDLE, SEQUENCE]), 1)
        elif kind == 2:
            pre[i] = (SFD if i < 6 else PRE, 0)
        else:
            pre[i] = (rng.choice([b for b in range(256) if b not in (PRE, SFD)]), 0)
        line.frame(line.body(rng.randrange(64, 128)), "preamble_err", preamble=pre)
        length = rng.randrange(64, 100)
        line.frame(line.body(length), "ok")
    await env.play(line)
    env.finish(line.intents)


@cocotb.test()
async def max_frame_boundary(dut):
    """Frames around MAX_FRAME with the boundary in each lane, FCS bytes counted."""
    env = Env(dut, 105, 200000)
    await env.start()
    rng = env.rng
    intents = []
    for limit in [1522, 100, 101, 102, 103, 64, 63, 60, 1518, 2000]:
        await env.set_max_frame(limit)
        line = Line(rng)
        for length in [limit - 2, limit - 1, limit, limit + 1, limit + 2, limit + 3, limit + 4,
                       limit + 5, limit + 40]:
            for good in (True, False):
                line.frame(line.body(length, good), expected(length, good, limit),
                           gap=rng.choice([1, 2]))
        # Aborts before and after the length passes MAX_FRAME
        body = line.body(limit + 20)
        for cut in (limit - 3, limit + rng.randrange(4), limit + 8):
            line.start()
            line.raw([(b, 0) for b in body[:cut]] + [(ERROR, 1)])
            line.idle(1)
            line.intents.append(abort_outcome(cut, limit))
        intents += line.intents
        await env.play(line)
    env.finish(intents)


@cocotb.test()
async def max_frame_in_flight(dut):
    """MAX_FRAME changed while a frame arrives. A write in the cycle of the frame's /S/ or
    later leaves that frame's limit alone, and the next frame gets the new limit."""
    env = Env(dut, 108, 100000)
    await env.start()
    rng = env.rng
    length, high, low = 286, 1522, 200
    intents = []
    # Write access cycle relative to the /S/ word, all before byte 200 arrives at /S/ + 52
    for delay in [0, 1, 5, 20, 40, -1, -3]:
        line = Line(rng)
        line.idle(2)
        line.frame(line.body(length), "ok" if delay >= 0 else "oversize", gap=3)
        line.frame(line.body(length), "oversize", gap=3)
        words = line.words()
        start = next(i for i, (word, ctrl) in enumerate(words)
                     if ctrl & 1 and word & 0xFF == START)
        # The register holds the new value from the cycle after the access cycle
        change = start + delay + 1
        words[change] = words[change] + (low,)
        words[-1] = words[-1] + (high,)
        intents += line.intents
        await env.play(line, settle=8, words=words)

    # Raising the limit during a frame does not rescue it
    for delay in [0, 20]:
        line = Line(rng)
        line.idle(2)
        line.frame(line.body(length), "oversize", gap=3)
        line.frame(line.body(length), "ok", gap=3)
        words = line.words()
        words[0] = words[0] + (low,)
        words[2 + delay + 1] = words[2 + delay + 1] + (high,)
        intents += line.intents
        await env.play(line, settle=8, words=words)
    await env.wait(40)
    env.finish(intents)


@cocotb.test()
async def init_drops(dut):
    """Frames whose /S/ came before init_done are dropped whole, the rest are received."""
    init_at = 700
    env = Env(dut, 106, 100000, init_at=init_at)
    await env.start()
    rng = env.rng
    line = Line(rng)
    line.idle(2)
    intents = []
    # Short frames during init, with good and bad preambles
    for n in range(12):
        pre = [(PRE, 0)] * 6 + [(SFD, 0)]
        if n % 3 == 1:
            pre[1] = (0x57, 0)
        elif n % 3 == 2:
            pre[6] = (0x5D, 0)
        line.frame(line.body(rng.randrange(64, 120)), "init_drop", preamble=pre,
                   gap=rng.choice([1, 3]))
    words = len(line.words())
    # A long frame whose /S/ is before init_done and whose end is well after it
    line.idle(init_at - words - 40)
    line.frame(line.body(400), "init_drop")
    for _ in range(10):
        length = rng.randrange(64, 200)
        line.frame(line.body(length), "ok", gap=1)
    intents += line.intents
    await env.play(line)
    env.finish(intents)


@cocotb.test()
async def random_mix(dut):
    """Random frames, aborts, preamble errors and gaps with the bank changing often."""
    env = Env(dut, 107, 300000, bank_toggle=0.4)
    await env.start()
    rng = env.rng
    intents = []
    for limit in [1522, 300, 9000]:
        await env.set_max_frame(limit)
        line = Line(rng)
        for _ in range(150):
            r = rng.random()
            length = rng.choice([rng.randrange(0, 80), rng.randrange(60, limit + 50),
                                 rng.randrange(limit - 8, limit + 8)])
            if r < 0.7:
                good = rng.random() < 0.7
                line.frame(line.body(length, good), expected(length, good, limit),
                           gap=rng.choice([1, 1, 2, 5]))
            elif r < 0.8:
                pre = [(PRE, 0)] * 6 + [(SFD, 0)]
                i = rng.randrange(7)
                pre[i] = (pre[i][0] ^ 0x80, 0)
                line.frame(line.body(length), "preamble_err", preamble=pre)
            else:
                body = line.body(length)
                cut = rng.randrange(0, length + 1)
                line.start()
                line.raw([(b, 0) for b in body[:cut]] + [(rng.choice([ERROR, IDLE]), 1)])
                line.idle(1)
                line.intents.append(abort_outcome(cut, limit))
        intents += line.intents
        await env.play(line)
    env.finish(intents)
