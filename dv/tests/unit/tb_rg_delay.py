"""Cocotb tests of amb_rg_delay against a word-level model of the delay line."""

import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

IDLE, START, TERM, ERROR, SEQUENCE = 0x07, 0xFB, 0xFD, 0xFE, 0x9C
PRE, SFD = 0x55, 0xD5
IDLE_WORD = (0x07070707, 0xF)
ACT_PASS, ACT_POISON, ACT_ABORT = 0, 1, 2
RESET_CYCLES = 4


def fcs_bytes(data):
    return (zlib.crc32(bytes(data)) & 0xFFFFFFFF).to_bytes(4, "little")


def poison_bytes(data):
    return (~zlib.crc32(bytes(data)) & 0xFFFFFFFF).to_bytes(4, "little")


def words_of(lanes):
    """(byte, ctrl) lanes padded with idle into (data, ctrl) words."""
    lanes = list(lanes)
    while len(lanes) % 4:
        lanes.append((IDLE, 1))
    out = []
    for w in range(0, len(lanes), 4):
        part = lanes[w:w + 4]
        out.append((sum(b << (8 * i) for i, (b, _) in enumerate(part)),
                    sum(c << i for i, (_, c) in enumerate(part))))
    return out


def frame_lanes(body, good_fcs=True, preamble=None, ending="term", gap=1):
    """Lanes of /S/, preamble, body, FCS and an ending, then gap idle words.

    ending is "term", "none" (stops on the word boundary, for an /S/ abort) or a control
    character that aborts the frame in place of /T/.
    """
    preamble = preamble if preamble is not None else [PRE] * 6 + [SFD]
    fcs = fcs_bytes(body) if good_fcs else bytes(b ^ 0x5A for b in fcs_bytes(body))
    lanes = [(START, 1)] + [(b, 0) for b in preamble] + [(b, 0) for b in bytes(body) + fcs]
    if ending == "term":
        lanes.append((TERM, 1))
    elif ending == "none":
        assert len(lanes) % 4 == 0
    else:
        lanes.append((ending, 1))
    words = words_of(lanes)
    return words + [IDLE_WORD] * gap


def random_body(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


# Model

class Frame:
    def __init__(self, start):
        self.start = start
        self.fcs_cycle = None
        self.fcs_lane = None
        self.data = bytearray()


def track_frames(stream):
    """Frames opened by lane-0 /S/, with the input cycle and lane of the first FCS byte."""
    frames = []
    state = "out"
    cur = None
    for cycle, (data, ctrl) in enumerate(stream):
        lanes = [((data >> 8 * i) & 0xFF, (ctrl >> i) & 1) for i in range(4)]
        first_ctl = next((i for i in range(4) if lanes[i][1]), None)
        if lanes[0] == (START, 1):
            cur = Frame(cycle)
            frames.append(cur)
            rest = next((i for i in range(1, 4) if lanes[i][1]), None)
            state = "out" if rest is not None else "pre"
            continue
        if state == "out":
            continue
        if state in ("first", "data"):
            stop = 4 if first_ctl is None else first_ctl
            if not (state == "data" and first_ctl is not None and lanes[first_ctl][0] == TERM):
                cur.data.extend(lanes[i][0] for i in range(stop))
        if first_ctl is not None:
            if state == "data" and lanes[first_ctl][0] == TERM:
                # The four bytes before /T/ are the FCS, its first byte in the word before
                cur.fcs_cycle = cycle - 1
                cur.fcs_lane = first_ctl
                del cur.data[len(cur.data) - (4 - first_ctl):]
            state = "out"
            continue
        state = {"pre": "first", "first": "data", "data": "data"}[state]
    return frames


class DelayModel:
    """Expected output words and events from the input words and the actions sent."""

    def __init__(self, delay):
        self.delay = delay

    def run(self, stream, resets, actions, n):
        """stream: input word per cycle, resets: set of cycles with rst_n low,
        actions: (cycle, action) in frame order, frames counted after the last reset,
        n: number of output cycles."""
        d = self.delay
        taken = [IDLE_WORD if c in resets else w for c, w in enumerate(stream)]
        frames = track_frames(taken)
        last_reset = max(resets)
        frames = [f for f in frames if f.start > last_reset]
        out = []
        for c in range(n):
            src = c - d
            lost = any(q in resets for q in range(max(src, 0), c + 1))
            out.append(taken[src] if (0 <= src < len(taken) and not lost) else IDLE_WORD)
        out = [list(w) for w in out]
        poisoned, late_ev, late_pulse = set(), set(), set()
        act_cycles = [a[0] for a in actions]
        for i, f in enumerate(frames):
            action = actions[i] if i < len(actions) else None
            if f.fcs_cycle is None:
                continue
            mux = f.fcs_cycle + d - 1
            late = action is None or action[0] > mux
            if not late and action[1] != ACT_POISON:
                continue
            value = poison_bytes(f.data)
            for j in range(4):
                pos = f.fcs_lane + j
                oc = f.fcs_cycle + d + pos // 4
                lane = pos % 4
                word = out[oc][0]
                out[oc][0] = (word & ~(0xFF << 8 * lane)) | (value[j] << 8 * lane)
            poisoned.add(mux + 1)
            if late:
                late_ev.add(mux + 1)
                earlier = act_cycles[:i]
                late_pulse.add(max([mux] + earlier))
        return [tuple(w) for w in out], poisoned, late_ev, late_pulse, frames


# Testbench

class DelayTb:

    def __init__(self, dut):
        self.dut = dut
        self.delay = int(dut.DELAY.value)
        self.stream = []
        self.resets = set()
        self.actions = []
        self.seen = []

    async def run(self, stream, actions, resets=None):
        """Drive the words and actions cycle by cycle and record every output cycle."""
        dut = self.dut
        resets = set(range(RESET_CYCLES)) if resets is None else resets
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        self.stream = list(stream)
        self.resets = resets
        self.actions = sorted(actions)
        assert len({c for c, _ in self.actions}) == len(self.actions), "one action per cycle"
        by_cycle = dict(self.actions)
        total = len(self.stream) + self.delay + 2
        dut.rst_n.value = 0
        dut.xgmii_rxd.value = IDLE_WORD[0]
        dut.xgmii_rxc.value = IDLE_WORD[1]
        dut.rv_dl_valid.value = 0
        dut.rv_dl_action.value = 0
        for cycle in range(total):
            await RisingEdge(dut.clk)
            word = self.stream[cycle] if cycle < len(self.stream) else IDLE_WORD
            dut.rst_n.value = 0 if cycle in resets else 1
            dut.xgmii_rxd.value = word[0]
            dut.xgmii_rxc.value = word[1]
            dut.rv_dl_valid.value = int(cycle in by_cycle)
            dut.rv_dl_action.value = by_cycle.get(cycle, 0)
            await ReadOnly()
            self.seen.append(dict(
                word=(int(dut.xgmii_txd.value), int(dut.xgmii_txc.value)),
                late=int(dut.rd_late.value), poisoned=int(dut.rd_ev_poisoned.value),
                late_ev=int(dut.rd_ev_late.value)))

    def check(self):
        model = DelayModel(self.delay)
        out, poisoned, late_ev, late_pulse, frames = model.run(
            self.stream, self.resets, self.actions, len(self.seen))
        errors = []
        for c, got in enumerate(self.seen):
            if got["word"] != out[c]:
                errors.append(f"cycle {c}: word {got['word'][0]:08x}/{got['word'][1]:x}, "
                              f"expected {out[c][0]:08x}/{out[c][1]:x}")
            for key, want in (("poisoned", poisoned), ("late_ev", late_ev), ("late", late_pulse)):
                if got[key] != int(c in want):
                    errors.append(f"cycle {c}: {key} {got[key]}, expected {int(c in want)}")
        assert not errors, "\n".join(errors[:20])
        return frames


def schedule(frames, action_of, offset_of, first=0):
    """One action per frame, in order, at most one a cycle."""
    actions = []
    last = first - 1
    for i, f in enumerate(frames):
        end = f.fcs_cycle + 1 if f.fcs_cycle is not None else f.start + 3
        cycle = max(end + offset_of(i, f), f.start + 1, last + 1)
        actions.append((cycle, action_of(i, f)))
        last = cycle
    return actions


def build(parts, lead=RESET_CYCLES + 2):
    stream = [IDLE_WORD] * lead
    for p in parts:
        stream += p
    return stream + [IDLE_WORD] * 4


def in_time(delay):
    """Offset from the /T/ word that meets the deadline: the mux sees the FCS word at
    fcs_cycle + delay - 1 = term + delay - 2."""
    return lambda i, f: min(6, delay - 2)


def fcs_of_output(words, fcs_cycle_rel, lane):
    raw = b""
    for data, _ in words[fcs_cycle_rel:fcs_cycle_rel + 2]:
        raw += data.to_bytes(4, "little")
    return raw[lane:lane + 4]


@cocotb.test()
async def pass_frames(dut):
    """Frames of every /T/ lane with pass actions leave exactly as they arrived."""
    tb = DelayTb(dut)
    rng = random.Random(1)
    parts = [frame_lanes(random_body(rng, n), gap=rng.randrange(1, 4)) for n in range(60, 72)]
    parts.append(frame_lanes(random_body(rng, 1514)))
    stream = build(parts)
    frames = track_frames(stream)
    actions = schedule(frames, lambda i, f: ACT_PASS, in_time(tb.delay))
    await tb.run(stream, actions)
    tb.check()
    assert [s["word"] for s in tb.seen[tb.delay:tb.delay + len(stream)]] == stream


@cocotb.test()
async def poison_lanes(dut):
    """Poisoned frames of every /T/ lane carry the inverted CRC, also when it straddles."""
    tb = DelayTb(dut)
    rng = random.Random(2)
    bodies = [random_body(rng, n) for n in (60, 61, 62, 63, 64, 65, 66, 67, 1, 2, 3, 4, 5)]
    parts = [frame_lanes(b, good_fcs=(i % 2 == 0)) for i, b in enumerate(bodies)]
    stream = build(parts)
    frames = track_frames(stream)
    actions = schedule(frames, lambda i, f: ACT_POISON, in_time(tb.delay))
    await tb.run(stream, actions)
    tb.check()
    for f, body in zip(frames, bodies):
        assert f.fcs_cycle is not None
        assert bytes(f.data) == body
        out = [s["word"] for s in tb.seen]
        sent = fcs_of_output(out, f.fcs_cycle + tb.delay, f.fcs_lane)
        assert sent == poison_bytes(body), f"frame of {len(body)} bytes sent {sent.hex()}"
        assert sent != fcs_bytes(body)
    lanes = {f.fcs_lane for f in frames}
    assert lanes == {0, 1, 2, 3}, lanes


@cocotb.test()
async def aborts_and_short_frames(dut):
    """Aborted and short frames leave as they arrived, whatever their action says."""
    tb = DelayTb(dut)
    rng = random.Random(3)
    parts = [
        frame_lanes(random_body(rng, 70), ending=ERROR),
        frame_lanes(random_body(rng, 71), ending=IDLE),
        frame_lanes(random_body(rng, 72), ending=SEQUENCE),
        frame_lanes(random_body(rng, 73), ending=START),
        frame_lanes(random_body(rng, 72), ending="none", gap=0),
        frame_lanes(random_body(rng, 80)),
        # /T/ in the /S/ word, in the preamble word and in the first data word
        words_of([(START, 1), (PRE, 0), (TERM, 1)]) + [IDLE_WORD],
        words_of([(START, 1)] + [(PRE, 0)] * 6 + [(TERM, 1)]) + [IDLE_WORD],
        words_of([(START, 1)] + [(PRE, 0)] * 6 + [(SFD, 0), (1, 0), (2, 0), (3, 0), (TERM, 1)])
        + [IDLE_WORD],
        # Exactly four bytes after the SFD is the shortest frame with an FCS
        words_of([(START, 1)] + [(PRE, 0)] * 6 + [(SFD, 0)] + [(9, 0)] * 4 + [(TERM, 1)])
        + [IDLE_WORD],
        # A bad preamble is tracked like any other frame
        frame_lanes(random_body(rng, 64), preamble=[PRE, PRE, 0x57, PRE, PRE, PRE, SFD]),
        # Stray /T/ and /S/ outside a frame
        words_of([(IDLE, 1), (TERM, 1), (IDLE, 1), (START, 1)]) + [IDLE_WORD],
    ]
    stream = build(parts)
    frames = track_frames(stream)
    assert len(frames) == 11, len(frames)
    actions = schedule(frames, lambda i, f: ACT_POISON if i % 2 else ACT_ABORT,
                       in_time(tb.delay))
    await tb.run(stream, actions)
    frames = tb.check()
    with_fcs = [i for i, f in enumerate(frames) if f.fcs_cycle is not None]
    assert with_fcs == [5, 9, 10], with_fcs
    # Only the FCS bytes of the poisoned frames 5 and 9 differ from the delayed input
    out = [s["word"] for s in tb.seen]
    changed = {c for c in range(len(stream)) if out[c + tb.delay] != stream[c]}
    fcs_words = set()
    for f in (frames[5], frames[9]):
        fcs_words |= {f.fcs_cycle} | ({f.fcs_cycle + 1} if f.fcs_lane else set())
    assert changed == fcs_words, (sorted(changed), sorted(fcs_words))


@cocotb.test()
async def late_actions(dut):
    """An action on the deadline is in time, one cycle later it is late."""
    tb = DelayTb(dut)
    rng = random.Random(4)
    d = tb.delay
    parts = [frame_lanes(random_body(rng, 60 + (i % 4)), gap=8) for i in range(8)]
    stream = build(parts)
    frames = track_frames(stream)
    # Offsets from the /T/ word: the deadline is fcs_cycle + d - 1 = term + d - 2
    offsets = [d - 2, d - 1, d - 2, d + 3, d - 2, d + 10, d - 3, d - 1]
    kinds = [ACT_PASS, ACT_PASS, ACT_POISON, ACT_PASS, ACT_ABORT, ACT_PASS, ACT_PASS, ACT_POISON]
    actions = []
    last = -1
    for f, off, kind in zip(frames, offsets, kinds):
        cycle = max(f.fcs_cycle + 1 + off, last + 1)
        actions.append((cycle, kind))
        last = cycle
    await tb.run(stream, actions)
    tb.check()
    late = sum(s["late_ev"] for s in tb.seen)
    pulses = sum(s["late"] for s in tb.seen)
    assert late == 4 and pulses == 4, (late, pulses)


@cocotb.test()
async def late_behind_owed_frame(dut):
    """A late frame behind an aborted frame still owed its action gets its pulse after it."""
    tb = DelayTb(dut)
    rng = random.Random(5)
    d = tb.delay
    parts = [
        frame_lanes(random_body(rng, 16), ending=ERROR, gap=0),
        frame_lanes(random_body(rng, 8), gap=2),
        frame_lanes(random_body(rng, 60), gap=2),
    ]
    stream = build(parts)
    frames = track_frames(stream)
    second = frames[1]
    first_action = second.fcs_cycle + d + 4
    actions = [(first_action, ACT_PASS), (first_action + 3, ACT_PASS),
               (frames[2].fcs_cycle + d - 1, ACT_PASS)]
    await tb.run(stream, actions)
    tb.check()
    pulse = [c for c, s in enumerate(tb.seen) if s["late"]]
    assert pulse == [first_action], pulse


@cocotb.test()
async def queue_limit(dut):
    """Sixteen frames owed their actions at once, then every action arrives."""
    tb = DelayTb(dut)
    parts = [words_of([(START, 1), (PRE, 0), (TERM, 1)]) for _ in range(16)]
    parts.append([IDLE_WORD])
    parts.append(frame_lanes(bytes(range(60)), gap=2))
    stream = build(parts)
    frames = track_frames(stream)
    assert len(frames) == 17
    t0 = frames[15].start + 1
    actions = [(t0 + i, ACT_POISON) for i in range(16)]
    actions.append((frames[16].fcs_cycle + 1, ACT_POISON))
    await tb.run(stream, actions)
    tb.check()
    assert sum(s["poisoned"] for s in tb.seen) == 1


@cocotb.test()
async def reset_behaviour(dut):
    """Words during reset leave as idle, and a frame cut by reset leaves unchanged."""
    tb = DelayTb(dut)
    rng = random.Random(6)
    noise = [(rng.randrange(1 << 32), rng.randrange(16)) for _ in range(10)]
    cut = frame_lanes(random_body(rng, 100))
    after = frame_lanes(random_body(rng, 64))
    stream = [IDLE_WORD] * 2 + noise + cut + after + [IDLE_WORD] * 4
    cut_start = 12
    # Reset at the start over the noise, and again in the middle of the first frame
    resets = set(range(0, cut_start)) | set(range(cut_start + 6, cut_start + 8))
    frames = [f for f in track_frames([IDLE_WORD if c in resets else w
                                       for c, w in enumerate(stream)])
              if f.start > max(resets)]
    assert len(frames) == 1
    actions = [(frames[0].fcs_cycle + 1, ACT_POISON)]
    await tb.run(stream, actions, resets=resets)
    tb.check()
    for c in sorted(resets):
        assert tb.seen[c]["word"] == IDLE_WORD


@cocotb.test()
async def random_mix(dut):
    """Random frames, aborts and gaps with random actions sent in time or late."""
    tb = DelayTb(dut)
    rng = random.Random(7)
    d = tb.delay
    parts = []
    for _ in range(60):
        kind = rng.random()
        body = random_body(rng, rng.choice([rng.randrange(1, 70), rng.randrange(60, 200)]))
        gap = rng.randrange(0, 4)
        if kind < 0.7:
            parts.append(frame_lanes(body, good_fcs=rng.random() < 0.8, gap=gap))
        elif kind < 0.85:
            parts.append(frame_lanes(body, ending=rng.choice([ERROR, IDLE, SEQUENCE]), gap=gap))
        else:
            pre = [PRE] * 6 + [SFD]
            pre[rng.randrange(7)] ^= 1 << rng.randrange(8)
            parts.append(frame_lanes(body, preamble=pre, gap=gap))
        if parts[-1][-1] != IDLE_WORD:
            parts[-1].append(IDLE_WORD)
    stream = build(parts)
    frames = track_frames(stream)
    allow_late = d < 14
    deadline = d - 2

    def offset(i, f):
        if allow_late and rng.random() < 0.3:
            return deadline + rng.randrange(1, 10)
        return rng.randrange(0, deadline + 1)

    actions = schedule(frames, lambda i, f: rng.choice([ACT_PASS, ACT_POISON, ACT_ABORT]),
                       offset)
    if not allow_late:
        # Crowded short frames can push an action past its deadline, so drop the offsets
        actions = schedule(frames, lambda i, f: actions[i][1], lambda i, f: 0)
        for (cycle, _), f in zip(actions, frames):
            if f.fcs_cycle is not None:
                assert cycle <= f.fcs_cycle + d - 1, "schedule would be late"
    await tb.run(stream, actions)
    tb.check()
