"""Constrained-random traffic at line rate over random feed layouts, checked by the model.

Every seed draws its own feeds, descriptors, keys, rules and order templates, then sends
bursts of frames back to back, most of them with the 5-byte minimum gap, while a host
coroutine swaps banks, writes rules and templates into the inactive bank, writes the
state of instruments and tries a refused write into the active bank. The state of a hot
instrument is read, written and read again in mid-traffic. Frames fail at random by bad
FCS, abort (/E/, idle or an early /S/), runt and over-length.

The model is not cycle-accurate, so a burst is first planned on a copy of the model and
then, once the pins are quiet, replayed into the real model in the order of the cycles
that every /S/ and every APB access took. Each order on xgmii_txd is then matched against
the fire of the same message (bytes, padding, checksums, good or inverted FCS), state
rows of every instrument the burst touched are read back, and every counter is compared.

Kept out of the traffic, because the model cannot decide them:

- The order queue never fills. The plan bounds queue occupancy with the latency target,
  the worst verdict delay and the transmit time of each order, and delays a frame until
  its fires fit in 6 of the 8 slots.
- The rate limit stays off (RATE_REFILL is 0).
- A send-and-poison order never reaches the 1,518-byte cap, because the verdict byte of
  a firing frame is kept within 1,300 bytes of the deciding field.
- A host state write never meets a message on its own instrument in the state
  pipeline, because the merge order is not known to the model. Writes go either to
  instruments that no frame of the burst touches, or to a hot instrument at a set cycle
  inside 1,200 cycles of traffic that leaves it alone (from three frames before).
- Every order template carries the order ID (in the IPID or the payload). With two
  identical orders in a row, the scoreboard could not tell a dropped poisoned order
  from the one behind it.
- Bank swaps are issued only while SWAP_PENDING is clear, and inactive-bank writes only
  after it clears, so no write is refused for a pending swap.
"""

import copy
import os
import random
import time

import cocotb
from cocotb.triggers import RisingEdge

from model import amb_layout as L
from tb import frames as F
from tb import random_layout as R
from tb import tables as T
from tb.env import (REG_BANK_SWAP, REG_MAX_FRAME, REG_ORDER_ID_HI, REG_ORDER_ID_LO,
                    REG_STATUS, REG_TBL_CMD, REG_TBL_DATA0, REG_TBL_INDEX, REG_TBL_STATUS,
                    STATUS_SWAP_PENDING, TBL_CMD_WRITE, start_env)
from tb.xgmii import ERROR, IDLE, START, RxFrame, cycle_now

QUEUE_LIMIT = 6
FIRES_PER_FRAME = 4
LATENCY_BOUND = 24
VERDICT_BOUND = 16
CAP_DISTANCE = 1300
WARM_SPAN = 1200
N_TEMPLATES = 6
POOL = 40
HOT = 5
N_BURSTS = 12

FRAME_KINDS = (
    ("ok", 70), ("bad_fcs", 8), ("abort_error", 4), ("abort_idle", 4), ("abort_start", 4),
    ("runt", 4), ("oversize", 4), ("no_feed", 2),
)


def weighted(rng, table):
    total = sum(w for _, w in table)
    roll = rng.uniform(0, total)
    for name, w in table:
        roll -= w
        if roll <= 0:
            return name
    return table[-1][0]


class Instrument:
    def __init__(self, index, center, spread):
        self.index = index
        self.center = center
        self.spread = spread


class Planned:
    """One frame of a burst as planned: its pins, its model inputs and its fires."""

    def __init__(self, kind, feed, frame, rx, pstart):
        self.kind = kind
        self.feed = feed
        self.frame = frame
        self.rx = rx
        self.pstart = pstart
        self.plen = None
        self.fires = []
        self.touched = set()
        self.bank = None
        self.outcome = None

    @property
    def seen(self):
        if self.rx.abort_at is None:
            return self.frame
        return self.frame[:self.rx.abort_at]

    @property
    def aborted(self):
        return self.rx.abort_at is not None

    def words(self):
        return len(self.rx.lanes()) // 4


class QueuePlan:
    """Upper bound of order queue occupancy, one entry per order: (enter, leave)."""

    def __init__(self):
        self.entries = []
        self.tx_free = -10**9

    def trial(self, fires, verdict):
        """fires: (cycle of the deciding byte, policy, order length) in fire order."""
        entries = []
        tx_free = self.tx_free
        for decide, policy, length in fires:
            if policy == L.POLICY_WAIT:
                ready = max(decide, verdict) + LATENCY_BOUND
            else:
                ready = decide + LATENCY_BOUND
            begin = max(ready, tx_free)
            end = begin + (8 + max(60, length) + 4 + 12 + 3) // 4 + 2
            if policy == L.POLICY_POISON:
                end = max(end, verdict + LATENCY_BOUND + 4)
            tx_free = end
            entries.append((decide, end))
        return entries, tx_free

    def fits(self, entries):
        live = [e for e in self.entries if e[1] > min((x[0] for x in entries), default=0)]
        everything = live + entries
        for enter, _ in entries:
            if sum(1 for e, l in everything if e <= enter < l) > QUEUE_LIMIT:
                return False
        return True

    def commit(self, entries, tx_free):
        self.entries = [e for e in self.entries if e[1] > min((x[0] for x in entries),
                                                              default=0)] + entries
        self.tx_free = tx_free


class RandomRun:
    def __init__(self, env, rng, seed):
        self.env = env
        self.rng = rng
        self.seed = seed
        self.log = env.log
        self.stats = dict(frames=0, min_gap=0, fires=0, orders_seen=0, inverted_on_wire=0,
                          double_triggers=0, swaps=0, host_writes=0, refused=0,
                          state_writes=0, template_writes=0, delayed=0,
                          field_at_packet_end=0, hot_state_writes=0)
        self.kinds = {name: 0 for name, _ in FRAME_KINDS}
        self.policies_sent = set()
        self.outcomes = {}
        self.avoid = set()
        self.on_wire = {}

    # Setup
    async def setup(self):
        rng = self.rng
        env = self.env
        await env.set_seeds(rng.getrandbits(32), rng.getrandbits(32))
        self.max_frame = rng.choice([1522, 1522, rng.randint(800, 1521)])
        await env.reg_write(REG_MAX_FRAME, self.max_frame)

        # Order IDs from near a wrap of either half
        oid = rng.choice([rng.getrandbits(64), 0xFFFFFFFF - rng.randint(0, 40),
                          (1 << 64) - rng.randint(1, 40)])
        await env.reg_write(REG_ORDER_ID_LO, oid & 0xFFFFFFFF)
        await env.reg_write(REG_ORDER_ID_HI, oid >> 32)

        indices = rng.sample(range(4096), POOL)
        self.instruments = [Instrument(i, rng.randint(-3000, 30000), rng.randint(20, 400))
                            for i in indices]
        self.by_index = {i.index: i for i in self.instruments}
        self.hot = self.instruments[:HOT]

        # Feeds with distinct groups, ports and key spaces, and both policies
        n_feeds = rng.randint(3, 6)
        feed_ids = rng.sample(range(64), n_feeds)
        spaces = rng.sample(range(256), n_feeds)
        self.feeds = []
        for n, (index, space) in enumerate(zip(feed_ids, spaces)):
            policy = n % 2
            group = 0xE0000000 | rng.getrandbits(24)
            port = rng.randint(1024, 65000)
            feed = R.FeedLayout(rng, index, group, port, space, policy)
            members = self.hot + rng.sample(self.instruments[HOT:], rng.randint(8, 20))
            for instr in members:
                feed.add_instrument(rng, instr.index)
            self.feeds.append(feed)
            await env.table_write(T.FEED, feed.index, feed.entry())
            await env.table_write(T.TYPES, feed.index, T.types_entry(feed.codes()))
            for d, mtype in enumerate(feed.types):
                await env.table_write(T.DESC, feed.index * 32 + d, mtype.entry())
            for key, instr in feed.keys.items():
                await env.add_key(key, space, instr)

        # Templates and rules, the same in both banks to start with
        self.templates = rng.sample(range(256), N_TEMPLATES)
        writes = []
        for t in self.templates:
            data, meta = R.random_template(rng, t)
            writes += env.template_writes(t, data, meta)
        for instr in self.instruments:
            rule = R.random_rule(rng, instr.center, instr.spread, self.templates)
            writes.append((T.RULE, instr.index, rule))
        await env.write_banked(writes)

        # Some instruments start with a book
        for instr in self.hot + rng.sample(self.instruments[HOT:], POOL // 2):
            await env.table_write(T.STATE, instr.index, self.random_state(instr))
        self.log.info("seed %d: %d feeds (policies %s, multipliers %s), MAX_FRAME %d",
                      self.seed, n_feeds, [f.policy for f in self.feeds],
                      [f.multiplier for f in self.feeds], self.max_frame)

    def random_state(self, instr):
        rng = self.rng

        def px():
            return instr.center + rng.randint(-instr.spread, instr.spread)

        return T.state_entry(bid_px=px(), bid_qty=rng.randint(0, 500), ask_px=px(),
                             ask_qty=rng.randint(0, 500), trade_px=px(),
                             trade_qty=rng.randint(0, 500), bid_valid=rng.random() < 0.7,
                             ask_valid=rng.random() < 0.7, trade_valid=rng.random() < 0.5)

    # Frame generation
    def message(self, feed, instr=None, d=None, evaluating=False):
        rng = self.rng
        if d is None and not evaluating and rng.random() < 0.04:
            return feed.unknown_message(rng)
        valid = feed.valid_types()
        if d is None:
            choices = valid
            if evaluating:
                choices = [x for x in valid if feed.types[x].evaluate
                           and feed.types[x].role_field(T.ROLE_INSTR) is not None] or valid
            d = rng.choice(choices if rng.random() < 0.97 else range(len(feed.types)))
        mtype = feed.types[d]
        if instr is None:
            hot = [i for i in self.hot if i.index not in self.avoid]
            if hot and rng.random() < 0.5:
                instr = rng.choice(hot)
            else:
                instr = self.by_index[rng.choice(sorted(i for i in feed.instr_keys
                                                        if i not in self.avoid))]
        key = feed.instr_keys[instr.index]
        if rng.random() < 0.03:
            key = feed.new_key(rng)
        values = R.message_values(rng, feed, d, key, instr.center, instr.spread)
        size = mtype.size
        roll = rng.random()
        if roll < 0.15:
            size = rng.randint(max(mtype.need, feed.size_lo), feed.size_hi)
        elif roll < 0.17 and mtype.need > feed.size_lo:
            size = rng.randint(feed.size_lo, mtype.need - 1)
        return feed.message(rng, d, values, size)

    def payload(self, feed, budget):
        """Header and messages up to budget bytes, with repeated triggers now and then."""
        rng = self.rng
        out = feed.header(rng)
        while True:
            hot = [i for i in self.hot if i.index not in self.avoid]
            if hot and rng.random() < 0.2:
                instr = rng.choice(hot)
                group = [self.message(feed, instr, evaluating=True)
                         for _ in range(rng.randint(2, 3))]
            else:
                group = [self.message(feed)]
            chunk = b"".join(group)
            if len(out) + len(chunk) > budget:
                break
            out += chunk
        if rng.random() < 0.01:
            out += bytes(rng.randint(1, 7))
        return out

    def build(self, kind):
        """One candidate frame of a kind, not yet placed in time."""
        rng = self.rng
        feed = rng.choice(self.feeds)
        vlan = rng.randint(1, 4094) if rng.random() < 0.3 else None
        options = rng.randint(1, 10) if rng.random() < 0.2 else 0
        if kind == "runt":
            vlan = None
            options = 0
        pstart = R.payload_start(vlan, options)
        limit = min(self.max_frame, 1522)
        if kind == "runt":
            budget = rng.randint(0, 63 - 4 - pstart)
        elif kind == "oversize":
            budget = self.max_frame + rng.randint(1, 200) - pstart - 4
        else:
            budget = rng.choice([rng.randint(8, 120), rng.randint(8, 400),
                                 rng.randint(8, limit - pstart - 4)])
        payload = self.payload(feed, budget)
        if kind == "oversize":
            while pstart + len(payload) + 4 <= self.max_frame:
                payload += self.message(feed)
        target = feed
        if kind == "no_feed":
            target = copy.copy(feed)
            target.port = (feed.port + 1) & 0xFFFF
        if kind == "runt":
            payload = payload[:budget]

        # A frame of 4n + 3 bytes puts /T/ in lane 3, so one idle column makes a 5-byte gap
        trailer = b""
        raw = pstart + len(payload)
        if kind != "runt" and rng.random() < 0.6:
            pad = 63 - raw if raw + 4 < 64 else (3 - (raw + 4)) % 4
            if kind == "oversize" or raw + pad + 4 <= limit:
                trailer = bytes(rng.getrandbits(8) for _ in range(pad))
        packet = R.packet(target, rng, payload, vlan=vlan, options=options, trailer=trailer)
        plen = len(payload)
        if kind == "runt":
            frame = F.raw_with_fcs(packet, bad=rng.random() < 0.2)
        else:
            frame = F.with_fcs(packet, bad=kind == "bad_fcs")
        gap = 1 if rng.random() < 0.7 else rng.randint(2, 8)
        abort_at = None
        abort_char = ERROR
        if kind in ("abort_error", "abort_idle"):
            abort_at = rng.randint(max(20, len(frame) // 3), len(frame) - 1)
            abort_char = ERROR if kind == "abort_error" else IDLE
        elif kind == "abort_start":
            abort_at = rng.randint(max(20, len(frame) // 3), len(frame) - 1) & ~3
            abort_char = START
        rx = RxFrame(frame, gap_words=gap, abort_at=abort_at, abort_char=abort_char)
        planned = Planned(kind, feed, frame, rx, pstart)
        planned.plen = plen
        return planned

    # Burst planning
    def deciding_byte(self, model, planned, fire, outcome):
        msg = outcome.messages[fire.msg]
        desc = model._desc(planned.feed.index, msg.desc)
        end = max(f["offset"] + f["width"] for f in desc["fields"]
                  if T.ROLE_INSTR <= f["role"] <= T.ROLE_SIDE)
        return planned.pstart + msg.offset + end - 1

    def plan(self, n_frames):
        rng = self.rng
        planner = copy.deepcopy(self.env.model)
        frames = []
        queue = QueuePlan()
        swap_at = None
        hot_write = None
        roll = rng.random()
        if roll < 0.5:
            swap_at = (rng.randint(2, n_frames - 3), rng.choice(["mid", "edge", "before"]))
        elif roll < 0.85:
            instr = rng.choice(self.hot)
            hot_write = (rng.randint(4, n_frames // 2), instr.index, self.random_state(instr))
        window_start = None
        for n in range(n_frames):
            if swap_at is not None and n == swap_at[0] + (1 if swap_at[1] == "edge" else 0):
                planner.bank_swap()

            # The frames around a hot write leave its instrument alone for WARM_SPAN cycles
            self.avoid = set()
            if hot_write is not None:
                at = sum(p.words() for p in frames)
                if n == hot_write[0]:
                    planner.table_write(T.STATE, hot_write[1], hot_write[2])
                if n >= hot_write[0] - 3 and (window_start is None
                                              or at - window_start < WARM_SPAN):
                    self.avoid = {hot_write[1]}
            for _attempt in range(50):
                kind = weighted(rng, FRAME_KINDS)
                if swap_at is not None and n in (swap_at[0] - 1, swap_at[0]) and \
                        kind == "abort_start":
                    kind = "ok"
                planned = self.build(kind)
                trial = copy.deepcopy(planner)
                outcome = trial.rx_frame(planned.seen, aborted=planned.aborted)
                if self.avoid & {m.instr for m in outcome.messages}:
                    continue
                if len(outcome.fires) > FIRES_PER_FRAME:
                    continue
                verdict_byte = min(len(planned.seen), self.max_frame)
                decides = [self.deciding_byte(trial, planned, f, outcome)
                           for f in outcome.fires]
                if any(f.policy == L.POLICY_POISON and verdict_byte - b > CAP_DISTANCE
                       for f, b in zip(outcome.fires, decides)):
                    continue
                break
            else:
                raise AssertionError("no frame fits the plan after 50 tries")
            planned.outcome = outcome
            planned.bank = outcome.bank
            planned.fires = [(f.msg, f.side, f.tmpl, f.bank, f.price, f.qty)
                             for f in outcome.fires]
            planned.touched = {m.instr for m in outcome.messages if m.instr is not None}

            # Delay the frame until its orders fit in the queue
            while True:
                start = sum(p.words() for p in frames)
                words = planned.words()
                verdict = start + words + VERDICT_BOUND
                fires = []
                for f, b in zip(outcome.fires, decides):
                    meta = trial._meta(f.bank, f.tmpl)
                    fires.append((start + (8 + b) // 4, f.policy, min(max(meta["len"], 1), 128)))
                entries, tx_free = queue.trial(fires, verdict)
                if queue.fits(entries):
                    break
                previous = frames[-1].rx
                if previous.abort_at is not None and previous.abort_char == START:
                    previous.abort_char = ERROR
                previous.gap_words += 2
                self.stats["delayed"] += 1
            queue.commit(entries, tx_free)
            if hot_write is not None and n == hot_write[0]:
                window_start = start
            planner = trial
            frames.append(planned)
        self.avoid = set()
        if hot_write is not None and window_start is None:
            hot_write = None
        return frames, swap_at, hot_write, planner

    # Host side of a burst
    def host_plan(self, frames, swap_at, hot_write, planner):
        rng = self.rng
        starts = []
        at = 0
        for p in frames:
            starts.append(at)
            at += p.words()
        actions = []
        if swap_at is not None:
            k, mode = swap_at
            if mode == "mid":
                access = starts[k - 1] + rng.randint(1, frames[k - 1].words() - 2)
            elif mode == "edge":
                access = starts[k]
            else:
                access = starts[k] - 1
            actions.append(("swap", access))
            actions.append(("settle", rng.randint(0, max(1, at // 2))))
        elif hot_write is not None:
            n, index, entry = hot_write
            actions.append(("hot", index, entry, starts[n]))
        else:
            actions.append(("settle", rng.randint(0, max(1, at // 2))))
        inactive = 1 - planner.active_bank
        touched = set()
        for p in frames:
            touched |= p.touched
        for instr in rng.sample(self.instruments, rng.randint(2, 8)):
            rule = R.random_rule(rng, instr.center, instr.spread, self.templates)
            if rng.random() < 0.1:
                rule = T.rule_entry()
            actions.append(("write", T.RULE, instr.index, rule, inactive))
        if rng.random() < 0.3:
            t = rng.choice(self.templates)
            data, meta = R.random_template(rng, t)
            for table, index, entry in self.env.template_writes(t, data, meta):
                actions.append(("write", table, index, entry, inactive))
            self.stats["template_writes"] += 1
        cold = [i for i in self.instruments if i.index not in touched]
        for instr in rng.sample(cold, min(len(cold), rng.randint(1, 3))):
            actions.append(("write", T.STATE, instr.index, self.random_state(instr), 0))
            self.stats["state_writes"] += 1
        if rng.random() < 0.4:
            instr = rng.choice(self.instruments)
            actions.append(("write", T.RULE, instr.index, T.rule_entry(buy_en=True),
                            1 - inactive))
            self.stats["refused"] += 1
        head = actions[:2] if swap_at is not None else actions[:1]
        if hot_write is not None:
            self.stats["hot_state_writes"] += 1
        tail = actions[len(head):]
        rng.shuffle(tail)
        return head + tail, touched

    async def host(self, base, actions, journal):
        """Run the host actions against the pins and record every write and outcome."""
        env = self.env
        apb = env.apb
        staging = [None] * 16
        index_now = None

        async def write(addr, value):
            err, cycle = await apb.write_timed(addr, value)
            journal.append((cycle, 1, len(journal), "write", addr, value, err))
            return err

        async def command(table, index, cmd, at=None):
            nonlocal index_now
            if index_now != index:
                await write(REG_TBL_INDEX, index)
                index_now = index
            if at is not None:
                assert cycle_now() < at - 2, "no time to stage the hot state write"
                while cycle_now() < at - 2:
                    await RisingEdge(env.dut.clk)
            await write(REG_TBL_CMD, table | cmd)
            issued = journal[-1][0]
            for _ in range(20000):
                status, _ = await apb.read(REG_TBL_STATUS)
                if not status & 1:
                    break
            else:
                raise AssertionError("table command stayed busy")
            journal.append((issued, 2, len(journal), "err", (status >> 1) & 3))
            return issued

        async def stage(table, entry):
            for w in range(T.ENTRY_WORDS[table]):
                word = (entry >> (32 * w)) & 0xFFFFFFFF
                if staging[w] != word:
                    await write(REG_TBL_DATA0 + 4 * w, word)
                    staging[w] = word

        async def read_back(table, index, at=None):
            nonlocal staging
            issued = await command(table, index, 0, at)
            words = []
            for w in range(T.ENTRY_WORDS[table]):
                value, _ = await apb.read(REG_TBL_DATA0 + 4 * w)
                words.append(value)
            staging = list(words) + [0] * (16 - len(words))
            journal.append((issued, 3, len(journal), "read", table, index, words))

        for action in actions:
            if action[0] == "swap":
                access = base + action[1]
                while cycle_now() < access - 2:
                    await RisingEdge(env.dut.clk)
                err = await write(REG_BANK_SWAP, 1)
                assert journal[-1][0] == access, (
                    "swap landed in cycle %d, planned %d" % (journal[-1][0], access))
                assert not err, "BANK_SWAP refused"
                self.stats["swaps"] += 1
                continue
            if action[0] == "settle":
                for _ in range(action[1]):
                    await RisingEdge(env.dut.clk)
                while True:
                    value, err = await apb.read(REG_STATUS)
                    if not value & STATUS_SWAP_PENDING:
                        break
                    for _ in range(8):
                        await RisingEdge(env.dut.clk)
                continue
            if action[0] == "hot":
                # Read, write and read again while no frame touches the instrument
                _, index, entry, at = action
                at += base
                await write(REG_TBL_INDEX, index)
                index_now = index
                await read_back(T.STATE, index, at)
                await stage(T.STATE, entry)
                await command(T.STATE, index, TBL_CMD_WRITE)
                await read_back(T.STATE, index)
                assert cycle_now() < at + WARM_SPAN - 64, (
                    "hot state write ended in cycle %d, after its window" % cycle_now())
            else:
                _, table, index, entry, bank = action
                await stage(table, entry)
                await command(table, index, TBL_CMD_WRITE | (bank << 9))
            self.stats["host_writes"] += 1
            for _ in range(self.rng.randint(0, 60)):
                await RisingEdge(env.dut.clk)

    # Replay into the model in cycle order, then check
    def replay(self, frames, journal):
        model = self.env.model
        events = [(p.rx.start_cycle, 0, n, "frame", p) for n, p in enumerate(frames)]
        events += journal
        events.sort(key=lambda e: e[:3])
        problems = []
        for event in events:
            if event[3] == "frame":
                p = event[4]
                outcome = model.rx_frame(p.seen, aborted=p.aborted)
                fires = [(f.msg, f.side, f.tmpl, f.bank, f.price, f.qty) for f in outcome.fires]
                if fires != p.fires or outcome.bank != p.bank:
                    problems.append("frame at cycle %d: plan had bank %d fires %s, replay "
                                    "bank %d fires %s" % (p.rx.start_cycle, p.bank, p.fires,
                                                          outcome.bank, fires))
                p.outcome = outcome
                for order in outcome.orders:
                    self.env.scoreboard.expect(order, order.fire.policy)
                    if order.oid is not None:
                        self.order_frame[order.oid] = p
            elif event[3] == "write":
                _, _, _, _, addr, value, err = event
                want = int(model.reg_write(addr, value))
                if err != want:
                    problems.append("write 0x%03x = 0x%x in cycle %d: pslverr %d, model %d" % (
                        addr, value, event[0], err, want))
            elif event[3] == "err":
                want = model.tbl_err
                if event[4] != want:
                    problems.append("table command in cycle %d: ERR %d, model %d" % (
                        event[0], event[4], want))
            else:
                _, _, _, _, table, index, words = event
                want = model.staging[:len(words)]
                if words != want:
                    problems.append("table %d entry %d read in cycle %d: %s, model %s" % (
                        table, index, event[0], [hex(w) for w in words],
                        [hex(w) for w in want if w is not None]))
        return problems

    def trace(self, frames, sent, journal):
        """Log the burst as it happened, for a failing seed."""
        log = self.log.info
        for n, p in enumerate(frames):
            o = p.outcome
            log("frame %d: /S/ %d, end %d, %s, feed %d policy %d, %d bytes, abort %s %s, "
                "bank %d, %s, orders %s", n, p.rx.start_cycle, p.rx.term_cycle, p.kind,
                p.feed.index, p.feed.policy, len(p.frame), p.rx.abort_at, p.rx.abort_char,
                o.bank, o.drop_reason or "pass",
                [(x.oid, x.fire.tmpl, x.fire.side, x.outcome, x.fate) for x in o.orders])
        for tx in sent:
            log("order out: /S/ %d, end %d, %d bytes, FCS %s, %s", tx.start_cycle,
                tx.end_cycle, len(tx.data), tx.fcs_state(), tx.data[:48].hex())
        for event in journal:
            log("host: %s", event)

    async def burst(self, number, n_frames):
        env = self.env
        rng = self.rng
        if rng.random() < 0.25:
            self.max_frame = rng.choice([1522, rng.randint(700, 1600)])
            await env.reg_write(REG_MAX_FRAME, self.max_frame)
        frames, swap_at, hot_write, planner = self.plan(n_frames)
        actions, touched = self.host_plan(frames, swap_at, hot_write, planner)
        tx_before = len(env.monitor.frames)
        sent_before = len(env.scoreboard.sent)
        base = cycle_now() + 40
        frames[0].rx.start_at = base
        for p in frames:
            env.driver.send(p.rx)
        journal = []
        host = cocotb.start_soon(self.host(base, actions, journal))
        await env.driver.wait_idle()
        await host
        await env.wait_tx_idle(quiet=64)

        self.order_frame = {}
        problems = self.replay(frames, journal)
        for tx in env.monitor.frames[tx_before:]:
            env.scoreboard.on_frame(tx)
        env.scoreboard.finish()
        problems += env.scoreboard.errors
        if problems:
            self.trace(frames, env.monitor.frames[tx_before:], journal)
        assert not problems, "seed %d burst %d:\n%s" % (self.seed, number,
                                                        "\n".join(problems[:20]))

        # Statistics of what the burst reached
        for p in frames:
            self.kinds[p.kind] += 1
            self.stats["frames"] += 1
            self.stats["fires"] += len(p.outcome.fires)
            if p.rx.gap_words == 1 and p.rx.abort_at is None and len(p.frame) % 4 == 3:
                self.stats["min_gap"] += 1
            for m in p.outcome.messages:
                self.outcomes[m.outcome] = self.outcomes.get(m.outcome, 0) + 1
                if m.outcome == "hit" and m.offset + m.size == p.plen and \
                        p.feed.types[m.desc].need == m.size:
                    self.stats["field_at_packet_end"] += 1
            instrs = [f.instr for f in p.outcome.fires]
            if len(instrs) != len(set(instrs)):
                self.stats["double_triggers"] += 1
        for exp, tx in env.scoreboard.sent[sent_before:]:
            self.stats["orders_seen"] += 1
            self.policies_sent.add((exp.policy, tx.fcs_state()))
            p = self.order_frame.get(exp.order.oid)
            if tx.fcs_state() == "inverted" and p is not None and tx.start_cycle < p.rx.term_cycle:
                self.stats["inverted_on_wire"] += 1
                self.on_wire[p.kind] = self.on_wire.get(p.kind, 0) + 1

        # Host reads of state, sequence entries and counters
        env.staging = [None] * 16
        env.staging_index = None
        written = {a[2] for a in actions if a[0] == "write" and a[1] == T.STATE}
        written |= {a[1] for a in actions if a[0] == "hot"}
        await env.check_state(touched | written)
        for feed in self.feeds:
            await env.table_read(T.SEQ, feed.index)
        await env.check_counters()
        status, _ = await env.apb.read(REG_STATUS)
        assert not status & STATUS_SWAP_PENDING, "SWAP_PENDING still set after the burst"


@cocotb.test()
async def random_line_rate(dut):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    rng = random.Random(seed)
    env = await start_env(dut, seed=seed, watchdog_cycles=3000000)
    # Orders are matched after each burst, once the model has been replayed
    env.monitor.callbacks.remove(env.scoreboard.on_frame)
    run = RandomRun(env, rng, seed)
    wall = time.monotonic()
    await run.setup()
    setup_cycles = cycle_now()
    for number in range(N_BURSTS):
        await run.burst(number, rng.randint(50, 70))
    await env.finish()
    elapsed = time.monotonic() - wall
    dut._log.info("seed %d: %d cycles after %d setup cycles, %.1f s; frames by kind %s; messages %s; poisoned on the wire by kind %s; %s",
                  seed, cycle_now() - setup_cycles, setup_cycles, elapsed, run.kinds,
                  run.outcomes, run.on_wire, run.stats)
    print("random_line_rate seed %d: %d frames, %d cycles, %.1f s, %s" % (
        seed, run.stats["frames"], cycle_now(), elapsed, run.stats))

    # The traffic must have reached what it is meant to test
    stats = run.stats
    assert stats["frames"] >= 600, "only %d frames" % stats["frames"]
    assert stats["min_gap"] > 50, "only %d frames with the minimum gap" % stats["min_gap"]
    assert stats["fires"] > 50, "only %d fires" % stats["fires"]
    assert stats["double_triggers"] > 0, "no packet fired twice on one instrument"
    assert stats["field_at_packet_end"] > 0, "no role field ended in a packet's last word"
    assert stats["inverted_on_wire"] > 0, "no order was on the wire when its frame failed"
    assert stats["swaps"] > 0 and stats["state_writes"] > 0 and stats["hot_state_writes"] > 0
    assert all(run.kinds[k] > 0 for k, _ in FRAME_KINDS), run.kinds
    assert (L.POLICY_POISON, "good") in run.policies_sent
    assert (L.POLICY_WAIT, "good") in run.policies_sent
