"""Commit control testbench: a cycle model checked every cycle, plus directed cases."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

MASK64 = (1 << 64) - 1
DEPTH = 8
BURST_RESET = 16
WATCHDOG_CYCLES = 100_000
POISON = 0
WAIT = 1


class Model:
    """Commit control as the specification and its same-cycle rules describe it."""

    def __init__(self):
        self.queue = []
        self.inflight = None
        self.tokens = BURST_RESET
        self.refill_count = 0
        self.next_oid = 0
        self.events = self.no_events()

    @staticmethod
    def no_events():
        return {"fire": 0, "queued": 0, "killed": 0, "rate_limited": 0, "queue_full": 0,
                "check_failed": 0, "poisoned": 0, "retire": 0, "retire_bank": None}

    def bank_busy(self):
        busy = 0
        for e in self.queue:
            busy |= 1 << e["bank"]
        if self.inflight is not None:
            busy |= 1 << self.inflight["bank"]
        return busy

    def head_state(self, kill):
        head = self.queue[0] if self.queue else None
        failed = head is not None and head["known"] and not head["passed"]
        cleared = head is not None and (head["policy"] == POISON or head["known"])
        valid = (not kill and head is not None and not failed and cleared
                 and self.inflight is None)
        return head, failed, valid

    def outputs(self, i):
        """Outputs in this cycle, given this cycle's inputs."""
        head, _, valid = self.head_state(i["kill"])
        out = {"ord_valid": int(valid), "next_oid": self.next_oid,
               "bank_busy": self.bank_busy(),
               "inflight_known": int(self.inflight is not None and self.inflight["known"]),
               "inflight_pass": None}
        if self.inflight is not None and self.inflight["known"]:
            out["inflight_pass"] = int(self.inflight["passed"])
        if valid:
            out["ord"] = {k: head[k] for k in ("tmpl", "bank", "price", "qty", "oid", "ts")}
        out.update({"ev_" + k: v for k, v in self.events.items()})
        return out

    def step(self, i):
        """Advance one clock edge. Returns the outcome of this cycle's fire, if any."""
        kill = i["kill"]
        rate_on = i["refill"] != 0
        no_token = self.tokens == 0
        ev = self.no_events()
        push = None
        outcome = None
        fire = i["fire"]
        if fire is not None:
            ev["fire"] = 1
            if kill:
                outcome = "killed"
                ev["killed"] += 1
            elif rate_on and no_token:
                outcome = "rate_limited"
                ev["rate_limited"] = 1
            elif len(self.queue) == DEPTH:
                outcome = "queue_full"
                ev["queue_full"] = 1
            else:
                outcome = "queued"
                ev["queued"] = 1
                oid = i["oid_value"] if i["oid_load"] else self.next_oid
                push = dict(fire, oid=oid, known=False, passed=False)

        head, failed, valid = self.head_state(kill)
        handover = valid and i["ready"]
        pop = False
        if head is not None and kill:
            ev["killed"] += 1
            pop = True
        elif head is not None and failed:
            ev["poisoned" if head["policy"] == POISON else "check_failed"] = 1
            pop = True
        elif handover:
            pop = True

        verdict = i["verdict"]
        if handover:
            known = head["known"] or verdict is not None
            passed = head["passed"] if head["known"] else (verdict is not None and verdict[0])
            self.inflight = {"bank": head["bank"], "known": known, "passed": passed,
                             "oid": head["oid"]}
        elif i["done"]:
            assert self.inflight is not None
            self.inflight = None
        elif self.inflight is not None and not self.inflight["known"] and verdict is not None:
            self.inflight["known"] = True
            self.inflight["passed"] = verdict[0]

        if pop:
            self.queue.pop(0)
        if verdict is not None:
            for e in self.queue:
                if not e["known"]:
                    e["known"] = True
                    e["passed"] = verdict[0]
            ev["retire"] = 1
            ev["retire_bank"] = verdict[1]
        if push is not None:
            self.queue.append(push)

        take = push is not None and rate_on
        if i["rate_load"]:
            self.tokens = i["burst"]
            self.refill_count = 0
        else:
            tick = rate_on and self.refill_count + 1 >= i["refill"]
            self.tokens = min(self.tokens + int(tick) - int(take), i["burst"])
            if tick:
                self.refill_count = 0
            elif rate_on:
                self.refill_count += 1

        if push is not None:
            self.next_oid = (push["oid"] + 1) & MASK64
        elif i["oid_load"]:
            self.next_oid = i["oid_value"]
        self.events = ev
        return outcome, handover


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = Model()
        self.cycle = 0
        self.kill = 0
        self.refill = 0
        self.burst = BURST_RESET
        self.ready = 1
        self.auto_done = True
        self.done_delay = (4, 12)
        self.done_at = None
        self.log = []
        self.handovers = []
        self.totals = {}

    async def watchdog(self):
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: cycle bound exceeded")

    async def reset(self):
        d = self.dut
        d.rst_n.value = 0
        for name in ("re_fire_valid", "re_fire_sell", "re_fire_tmpl", "re_fire_bank",
                     "re_fire_price", "re_fire_qty", "re_fire_policy", "re_fire_ts",
                     "re_verdict_valid", "re_verdict_pass", "re_verdict_bank", "rg_kill",
                     "rg_rate_refill", "rg_rate_load", "rg_oid_load", "rg_oid_value",
                     "tx_ord_ready", "tx_ord_done"):
            getattr(d, name).value = 0
        d.rg_rate_burst.value = BURST_RESET
        for _ in range(3):
            await RisingEdge(d.clk)
        d.rst_n.value = 1

    def sample(self):
        d = self.dut
        out = {"ord_valid": int(d.cc_ord_valid.value), "next_oid": int(d.cc_next_oid.value),
               "bank_busy": int(d.cc_bank_busy.value),
               "inflight_known": int(d.cc_inflight_known.value),
               "inflight_pass": None}
        if out["inflight_known"]:
            out["inflight_pass"] = int(d.cc_inflight_pass.value)
        if out["ord_valid"]:
            out["ord"] = {"tmpl": int(d.cc_ord_tmpl.value), "bank": int(d.cc_ord_bank.value),
                          "price": int(d.cc_ord_price.value), "qty": int(d.cc_ord_qty.value),
                          "oid": int(d.cc_ord_oid.value), "ts": int(d.cc_ord_ts.value)}
        for name in ("fire", "queued", "killed", "rate_limited", "queue_full", "check_failed",
                     "poisoned"):
            out["ev_" + name] = int(getattr(d, "cc_ev_" + name).value)
        out["ev_retire"] = int(d.cc_frame_retire.value)
        out["ev_retire_bank"] = int(d.cc_frame_retire_bank.value) if out["ev_retire"] else None
        return out

    async def step(self, fire=None, verdict=None, rate_load=False, oid_load=None, ready=None,
                   done=None):
        """One cycle with these inputs; checks every output against the model."""
        d = self.dut
        await RisingEdge(d.clk)
        self.cycle += 1
        ready = self.ready if ready is None else ready
        if done is None:
            done = self.auto_done and self.done_at == self.cycle
        i = {"fire": fire, "verdict": verdict, "kill": self.kill, "refill": self.refill,
             "burst": self.burst, "rate_load": rate_load, "oid_load": oid_load is not None,
             "oid_value": oid_load or 0, "ready": ready, "done": done}
        d.re_fire_valid.value = int(fire is not None)
        if fire is not None:
            d.re_fire_sell.value = fire.get("sell", 0)
            d.re_fire_tmpl.value = fire["tmpl"]
            d.re_fire_bank.value = fire["bank"]
            d.re_fire_price.value = fire["price"]
            d.re_fire_qty.value = fire["qty"]
            d.re_fire_policy.value = fire["policy"]
            d.re_fire_ts.value = fire["ts"]
        else:
            d.re_fire_price.value = random.getrandbits(64)
        d.re_verdict_valid.value = int(verdict is not None)
        if verdict is not None:
            d.re_verdict_pass.value = int(verdict[0])
            d.re_verdict_bank.value = verdict[1]
        d.rg_kill.value = self.kill
        d.rg_rate_refill.value = self.refill
        d.rg_rate_burst.value = self.burst
        d.rg_rate_load.value = int(rate_load)
        d.rg_oid_load.value = int(oid_load is not None)
        d.rg_oid_value.value = oid_load or 0
        d.tx_ord_ready.value = int(ready)
        d.tx_ord_done.value = int(done)
        await ReadOnly()
        got = self.sample()
        exp = self.model.outputs(i)
        assert got == exp, f"cycle {self.cycle}\n got {got}\n exp {exp}"
        outcome, handover = self.model.step(i)
        for k, v in got.items():
            if k.startswith("ev_") and k != "ev_retire_bank":
                self.totals[k] = self.totals.get(k, 0) + v
        if handover:
            self.handovers.append((self.cycle, got["ord"]))
            if self.auto_done:
                self.done_at = self.cycle + random.randint(*self.done_delay)
        got["outcome"] = outcome
        got["handover"] = handover
        self.log.append(got)
        return got

    async def idle(self, n):
        for _ in range(n):
            await self.step()


_serial = [0]


def fire(policy=POISON, bank=0, tmpl=None, price=None, qty=None):
    _serial[0] += 1
    n = _serial[0]
    return {"tmpl": n & 0xFF if tmpl is None else tmpl, "bank": bank,
            "price": (n * 0x0101_0101_0101 + 7) & MASK64 if price is None else price,
            "qty": n * 3 if qty is None else qty, "policy": policy, "ts": n * 1000 + 1,
            "sell": n & 1}


async def start(dut):
    random.seed(4321)
    Clock(dut.clk, 3.2, unit="ns").start()
    bench = Bench(dut)
    cocotb.start_soon(bench.watchdog())
    await bench.reset()
    return bench


@cocotb.test()
async def handover_latency_and_order_ids(dut):
    """An accepted fire is handed over the next cycle, and IDs count from the loaded value."""
    bench = await start(dut)
    await bench.idle(2)
    await bench.step(oid_load=0xFFFF_FFFF_FFFF_FFFE)
    await bench.idle(1)
    f = fire()
    r = await bench.step(fire=f)
    assert r["outcome"] == "queued" and r["ord_valid"] == 0
    r = await bench.step()
    assert r["ord_valid"] == 1 and r["handover"], "not handed over the cycle after the fire"
    assert r["ord"]["oid"] == 0xFFFF_FFFF_FFFF_FFFE
    assert r["ord"]["price"] == f["price"] and r["ord"]["qty"] == f["qty"]
    assert r["ord"]["tmpl"] == f["tmpl"] and r["ord"]["ts"] == f["ts"]
    assert r["ev_queued"] == 1 and r["ev_fire"] == 1
    await bench.idle(15)

    # Three more wrap the 64-bit ID
    bench.done_delay = (3, 3)
    for _ in range(3):
        await bench.step(fire=fire())
        await bench.idle(6)
    oids = [o["oid"] for _, o in bench.handovers]
    assert oids == [0xFFFF_FFFF_FFFF_FFFE, 0xFFFF_FFFF_FFFF_FFFF, 0, 1], oids

    # A load in the same cycle as a fire gives that fire the loaded ID
    r = await bench.step(fire=fire(), oid_load=500)
    r = await bench.step()
    assert r["ord"]["oid"] == 500 and r["next_oid"] == 501
    await bench.idle(8)

    # An ID taken by an order that is dropped later is not reused
    bench.ready = 0
    await bench.step(fire=fire())
    await bench.step(fire=fire(), verdict=(False, 0))
    bench.kill = 1
    await bench.idle(3)
    bench.kill = 0
    bench.ready = 1
    await bench.step(fire=fire())
    r = await bench.step()
    assert r["ord"]["oid"] == 503, r["ord"]
    await bench.idle(10)


@cocotb.test()
async def kill_switch(dut):
    """Kill drops fires and discards the queue one order per cycle, the one in flight ends."""
    bench = await start(dut)
    bench.auto_done = False
    await bench.idle(2)
    await bench.step(fire=fire())
    r = await bench.step()
    assert r["handover"]
    for _ in range(5):
        await bench.step(fire=fire())
    r = await bench.step()
    assert r["ord_valid"] == 0, "handover while an order is in transmission"
    bench.kill = 1
    killed = []
    r = await bench.step(fire=fire())
    assert r["outcome"] == "killed" and r["ord_valid"] == 0
    r = await bench.step(fire=fire(), verdict=(True, 0))
    killed.append(r["ev_killed"])
    for _ in range(6):
        r = await bench.step()
        killed.append(r["ev_killed"])
    assert killed[:2] == [2, 2], f"fire and discard in one cycle: {killed}"
    assert sum(killed) == 7 and killed[-1] == 0, killed
    # The order in flight keeps its verdict and finishes
    assert r["inflight_known"] == 1 and r["inflight_pass"] == 1
    assert r["bank_busy"] == 1
    r = await bench.step(done=True)
    r = await bench.step()
    assert r["bank_busy"] == 0
    bench.kill = 0
    await bench.step(fire=fire(bank=1))
    r = await bench.step()
    assert r["handover"] and r["ord"]["bank"] == 1
    await bench.step(done=True)
    await bench.idle(3)
    assert bench.totals["ev_killed"] == 7


@cocotb.test()
async def token_bucket(dut):
    """Burst, refill period, refill and take in one cycle, and reload by register write."""
    bench = await start(dut)
    bench.done_delay = (1, 1)
    await bench.idle(2)
    # Off: twenty back-to-back fires all queue or fill the queue, none is rate limited
    bench.ready = 0
    outcomes = [(await bench.step(fire=fire()))["outcome"] for _ in range(10)]
    assert outcomes == ["queued"] * 8 + ["queue_full"] * 2, outcomes
    bench.kill = 1
    await bench.idle(9)
    bench.kill = 0
    bench.ready = 1

    # Burst 3, one token every 10 cycles
    bench.refill = 10
    bench.burst = 3
    await bench.step(rate_load=True)
    await bench.idle(1)
    outcomes = [(await bench.step(fire=fire()))["outcome"] for _ in range(5)]
    assert outcomes == ["queued"] * 3 + ["rate_limited"] * 2, outcomes
    # The count restarted at the load, so the first token comes back 10 cycles after it
    outcomes = []
    for _ in range(12):
        outcomes.append((await bench.step(fire=fire()))["outcome"])
    assert outcomes.count("queued") == 1, outcomes
    # Clear of a refill cycle, so exactly the burst is there
    await bench.idle(43)
    outcomes = [(await bench.step(fire=fire()))["outcome"] for _ in range(4)]
    assert outcomes == ["queued"] * 3 + ["rate_limited"], outcomes

    # Bucket full, refill and take in the same cycle: both apply, so the bucket stays full
    bench.refill = 4
    bench.burst = 2
    await bench.step(rate_load=True)
    await bench.idle(3)
    # The fourth cycle after the load brings a token
    await bench.step(fire=fire())
    outcomes = [(await bench.step(fire=fire()))["outcome"] for _ in range(3)]
    assert outcomes == ["queued", "queued", "rate_limited"], outcomes

    # Refill of 1 gives a token every cycle
    bench.refill = 1
    bench.burst = 1
    await bench.step(rate_load=True)
    await bench.idle(1)
    outcomes = [(await bench.step(fire=fire()))["outcome"] for _ in range(6)]
    assert outcomes == ["queued"] * 6, outcomes
    await bench.idle(20)


@cocotb.test()
async def queue_full(dut):
    """Eight orders wait, the ninth fire is dropped, and the queue drains in order."""
    bench = await start(dut)
    bench.done_delay = (2, 2)
    await bench.idle(2)
    bench.ready = 0
    fires = [fire(bank=n & 1) for n in range(10)]
    outcomes = [(await bench.step(fire=f))["outcome"] for f in fires]
    assert outcomes == ["queued"] * 8 + ["queue_full"] * 2
    r = await bench.step()
    assert r["bank_busy"] == 3
    bench.ready = 1
    # The head leaves in the same cycle as the next fire, which is still dropped
    r = await bench.step(fire=fire())
    assert r["handover"] and r["outcome"] == "queue_full"
    await bench.idle(60)
    got = [o["ts"] for _, o in bench.handovers]
    assert got == [f["ts"] for f in fires[:8]], got
    assert [o["oid"] for _, o in bench.handovers] == list(range(8))
    assert bench.totals["ev_queue_full"] == 3


@cocotb.test()
async def send_and_poison(dut):
    """Verdicts before and after the handover, and failed heads dropped before they start."""
    bench = await start(dut)
    bench.auto_done = False
    await bench.idle(2)
    # Handed over with the verdict pending, the verdict arrives later
    await bench.step(fire=fire())
    r = await bench.step()
    assert r["handover"]
    r = await bench.step()
    assert r["inflight_known"] == 0
    r = await bench.step(verdict=(False, 0))
    assert r["inflight_known"] == 0
    r = await bench.step()
    assert r["inflight_known"] == 1 and r["inflight_pass"] == 0
    assert r["ev_retire"] == 1 and r["ev_retire_bank"] == 0
    await bench.step(done=True)

    # Verdict in the handover cycle
    await bench.step(fire=fire())
    r = await bench.step(verdict=(True, 1))
    assert r["handover"]
    r = await bench.step()
    assert r["inflight_known"] == 1 and r["inflight_pass"] == 1

    # Queued behind the order in flight, then the frame fails: dropped one per cycle
    await bench.step(fire=fire())
    await bench.step(fire=fire())
    await bench.step(fire=fire(), verdict=None)
    await bench.step(verdict=(False, 1))
    poisoned = [(await bench.step())["ev_poisoned"] for _ in range(5)]
    assert poisoned == [0, 1, 1, 1, 0], poisoned
    await bench.step(done=True)

    # Passed before the handover: handed over with the verdict known
    bench.ready = 0
    await bench.step(fire=fire())
    await bench.step(verdict=(True, 0))
    bench.ready = 1
    r = await bench.step()
    assert r["handover"]
    r = await bench.step()
    assert r["inflight_known"] == 1 and r["inflight_pass"] == 1
    await bench.step(done=True)
    await bench.idle(3)


@cocotb.test()
async def wait_for_check(dut):
    """The head waits for its verdict, passes go out and fails are dropped, in order."""
    bench = await start(dut)
    bench.auto_done = True
    bench.done_delay = (2, 2)
    await bench.idle(2)
    await bench.step(fire=fire(WAIT))
    await bench.step(fire=fire(WAIT))
    for _ in range(5):
        r = await bench.step()
        assert r["ord_valid"] == 0, "wait-for-check order went before its verdict"
    r = await bench.step(verdict=(True, 0))
    r = await bench.step()
    assert r["handover"] and r["inflight_known"] == 0
    r = await bench.step()
    assert r["inflight_known"] == 1 and r["inflight_pass"] == 1
    await bench.idle(6)
    assert len(bench.handovers) == 2

    # A failing frame: its orders are dropped, and they hold back the next frame's order
    await bench.step(fire=fire(WAIT))
    await bench.step(fire=fire(POISON))
    await bench.step(fire=fire(WAIT))
    await bench.step(verdict=(False, 1))
    r = await bench.step(fire=fire(POISON))
    assert r["ev_check_failed"] == 0
    outcomes = []
    for _ in range(5):
        r = await bench.step()
        outcomes.append((r["ev_check_failed"], r["ev_poisoned"], r["handover"]))
    assert outcomes[:4] == [(1, 0, False), (0, 1, False), (1, 0, True), (0, 0, False)], outcomes
    await bench.idle(8)
    assert len(bench.handovers) == 3
    assert bench.totals["ev_check_failed"] == 2 and bench.totals["ev_poisoned"] == 1


@cocotb.test()
async def random_against_model(dut):
    """Random fires, verdicts, kill, rate changes, ID loads and builder timing."""
    bench = await start(dut)
    await bench.idle(2)
    frame_open = False
    frame_bank = 0
    for n in range(20_000):
        if n % 2000 == 0:
            bench.done_delay = random.choice([(1, 3), (4, 12), (20, 60)])
        if random.random() < 0.003:
            bench.kill = 1 - bench.kill if bench.kill or random.random() < 0.5 else 0
        rate_load = False
        if random.random() < 0.002:
            bench.refill = random.choice([0, 0, 1, 2, 5, 17, 40])
            bench.burst = random.choice([0, 1, 2, 3, 8, 16])
            rate_load = True
        oid_load = random.getrandbits(64) if random.random() < 0.002 else None
        bench.ready = int(random.random() < 0.8)
        f = None
        v = None
        r = random.random()
        if r < 0.25:
            if not frame_open:
                frame_open = True
                frame_bank = random.getrandbits(1)
            f = fire(policy=random.getrandbits(1), bank=frame_bank)
        elif r < 0.35:
            v = (random.random() < 0.6, frame_bank if frame_open else random.getrandbits(1))
            frame_open = False
        await bench.step(fire=f, verdict=v, rate_load=rate_load, oid_load=oid_load)
    bench.kill = 0
    bench.ready = 1
    await bench.step(verdict=(True, 0))
    await bench.idle(800)
    t = bench.totals
    ended = (len(bench.handovers) + t["ev_killed"] + t["ev_rate_limited"] + t["ev_queue_full"]
             + t["ev_check_failed"] + t["ev_poisoned"])
    assert t["ev_fire"] == ended, t
    for name in ("ev_killed", "ev_rate_limited", "ev_queue_full", "ev_check_failed",
                 "ev_poisoned"):
        assert t[name] > 0, f"{name} never happened"
    assert len(bench.handovers) > 500
