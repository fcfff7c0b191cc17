"""Order-entry engine top: message descriptor regions of one descriptor, and full regions."""

import random

import cocotb

from model import amb_oe_model as M
from model.amb_oe_model import REG, rows_of, seq_lt
from tb.oe_env import REPORT_LAG, cycle_now, start_env
from tb.oe_frames import Arrivals, tcp_header

# Cycles from an acknowledgement reaching the engine to the report it ends. The
# specification gives no bound, so this only has to be far beyond the walker's pace.
REPORT_BOUND = 400
DATA_FLAGS = 0x18


def payload(n, fill=0):
    return bytes((fill + 17 * i + 9) & 0xFF for i in range(n))


# Setup
async def timers(env, rto=20000, rto_max=40000):
    await env.reg_write(REG["TICK_PERIOD"], 1)
    await env.reg_write(REG["RTO_INIT"], rto)
    await env.reg_write(REG["RTO_MAX"], rto_max)


async def open_ring(env, conn, log2):
    """Open conn with MDESC = conn x 64 and 2**log2 descriptors, the rest at reset."""
    regions = list(env.model.conns[conn].entry[6:])
    regions[1] = (conn * 64) | (log2 << 16)
    peer = await env.open(conn, regions=regions, capacity=65535)
    await env.drain()
    await env.tx_idle()
    return peer


async def engine(dut, seed, watchdog=30000, **timer_args):
    env = await start_env(dut, seed=seed, watchdog_cycles=watchdog)
    env.rep_ready_prob = 1.0
    await env.setup()
    await timers(env, **timer_args)
    return env


# Peer acknowledgements
class AckHold:
    """Loses the peer's own segments on their way to the engine while on. Segments the
    test builds with peer.raw still arrive."""

    def __init__(self, peer):
        self.peer = peer
        self.on = True
        own = peer.due

        def due(edge):
            frames = own(edge)
            return [f for f in frames if f.what.startswith("raw")] if self.on else frames

        peer.due = due

    def release(self):
        """Stop losing, and owe an acknowledgement of everything the peer holds."""
        self.on = False
        self.peer.owe_ack(cycle_now(), now=True)


def acknowledge(peer, seq):
    """One pure acknowledgement up to seq, outside the peer's own ones."""
    peer.raw(cycle_now(), "A", peer.snd_nxt, ack=seq)


# What the engine did
async def admitted(env, pending):
    m = await env.settle(pending)
    assert m.admitted, "%r not admitted by the model" % m
    return m


async def report_after(env, m, since):
    """Wait for m's report, which must follow the acknowledgement at edge since."""
    await env.wait_for(lambda: m.reported_edge is not None,
                       "report of %r, acknowledged at edge %d" % (m, since),
                       max(1, since + REPORT_BOUND - cycle_now()))
    if m.reason != M.ACKED:
        env.error("%r reported as %s, ACKED expected" % (m, M.REASON_NAMES.get(m.reason)))
    return m.reported_edge


async def acked_at(env, arrivals, m, since, limit=2000):
    """Edge at which the peer's acknowledgement of m's end reached the engine."""
    def passed(ack, _):
        return not seq_lt(ack, m.end_seq)
    await env.wait_for(lambda: arrivals.first(passed, since) is not None,
                       "acknowledgement of %r" % m, limit)
    return arrivals.first(passed, since)


def resend_on_wire(env, m):
    """The frame now on the wire if it is a resend of m."""
    frame = env.monitor.current
    if frame is None or not m.frames or frame.start_cycle <= m.frames[0][0]:
        return None
    body = bytes(frame.raw[7:])
    header = tcp_header(body)
    if header is None or header[0] != m.seq or header[2] != DATA_FLAGS \
            or env._peer_of(body) is not env.peers.get(m.conn):
        return None
    return frame


def check_sent_once(env, msgs):
    for m in msgs:
        starts = [start for start, _, _ in m.frames]
        if len(starts) != 1 or not m.frames[0][2]:
            env.error("%r has %d data frames at edges %s, exactly one good one expected" % (
                m, len(starts), starts))


def check_reports(env, conn, msgs):
    """One ACKED report per message, in admission order, and no other on conn."""
    have = [(r["tag"], M.REASON_NAMES.get(r["reason"], r["reason"]))
            for r in env.reports if r["conn"] == conn]
    want = [(m.tag, "ACKED") for m in msgs]
    if have != want:
        env.error("conn %d reports %s, expected %s" % (conn, have, want))


def check_stream(env, peer, msgs):
    want = b"".join(m.payload for m in msgs)
    if bytes(peer.stream) != want:
        env.error("conn %d: the peer holds %d bytes, %d expected, first difference at byte %d"
                  % (peer.conn, len(peer.stream), len(want),
                     next((i for i, (x, y) in enumerate(zip(peer.stream, want)) if x != y),
                          min(len(peer.stream), len(want)))))
    if len(peer.segments) != len(msgs):
        env.error("conn %d: the peer took %d segments for %d messages" % (
            peer.conn, len(peer.segments), len(msgs)))


async def expect_counters(env, **want):
    for name, value in want.items():
        have = await env.counter(name)
        if have != value:
            env.error("%s reads %d, %d expected" % (name, have, value))


# A region of one descriptor
async def one_descriptor(dut, seed, count, quiet):
    """count 8-byte cut-through messages on conn 0 with MDESC log2 0, each queued once
    the report of the one before has been taken, after a quiet transmitter if quiet."""
    env = await engine(dut, seed)
    peer = await open_ring(env, 0, 0)
    arrivals = Arrivals(peer)

    msgs = []
    for k in range(count):
        if quiet:
            await env.tx_idle()
        m = await admitted(env, await env.message(0, payload(8, k), tag=0x100 + k))
        msgs.append(m)
        acked = await acked_at(env, arrivals, m, m.edge)
        await report_after(env, m, acked)

    await env.cycles(REPORT_LAG + 4)
    check_reports(env, 0, msgs)
    check_sent_once(env, msgs)
    check_stream(env, peer, msgs)
    await expect_counters(env, TX_DATA=count, TX_RESEND=0, DROP_DESC=0, RTO=0)
    await env.finish()


@cocotb.test()
async def one_descriptor_three_messages(dut):
    """Rules (Connection entry, Reports): MDESC log2 0 is a region of one descriptor. An
    8-byte message is acknowledged and reported ACKED, its report frees the descriptor,
    and a second and a third message, each queued on a quiet engine, are admitted and
    sent once."""
    await one_descriptor(dut, 81, count=3, quiet=True)


@cocotb.test()
async def one_descriptor_twenty_messages(dut):
    """As one_descriptor_three_messages with 20 messages, each queued as soon as the
    report of the one before has been taken."""
    await one_descriptor(dut, 82, count=20, quiet=False)


# A full region with every message sent
async def full_region(dut, seed, log2):
    """Fill conn 1's region of 2**log2 descriptors with 100-byte cut-through messages
    queued back to back, let all of them leave, acknowledge the first only, and queue one
    more as soon as the first one's report is taken. Nothing is lost and no timer expires,
    so every message goes exactly once and the new one after the others."""
    conn = 1
    env = await engine(dut, seed)
    peer = await open_ring(env, conn, log2)
    arrivals = Arrivals(peer)

    hold = AckHold(peer)
    pendings = [await env.message(conn, payload(100, k), tag=0x200 + k)
                for k in range(1 << log2)]
    msgs = [await admitted(env, p) for p in pendings]
    await env.wait_for(lambda: all(m.frames for m in msgs), "first frames", 2000)
    last_first = max(m.frames[0][0] for m in msgs)

    head = msgs[0]
    acknowledge(peer, head.end_seq)
    acked = await acked_at(env, arrivals, head, last_first)
    taken = await report_after(env, head, acked)
    pendings.append(await env.message(conn, payload(100, 9), tag=0x2FF))
    extra = await admitted(env, pendings[-1])
    env.log.info("report of %r taken at edge %d, %r first beat at edge %d" % (
        head, taken, extra, extra.edge))

    await env.wait_for(lambda: extra.frames, "frame of %r" % extra, 2000)
    await env.tx_idle()
    again = [(m, [start for start, _, _ in m.frames]) for m in msgs if len(m.frames) > 1]
    for m, starts in again:
        env.error("%r sent again at edges %s after the report of %r was taken at edge %d" % (
            m, starts[1:], head, taken))

    hold.release()
    everything = await env.reported(pendings)
    check_reports(env, conn, everything)
    check_sent_once(env, everything)
    check_stream(env, peer, everything)
    await expect_counters(env, TX_DATA=len(everything), TX_RESEND=0, RTO=0,
                          FAST_RETRANSMIT=0)
    await env.finish()


@cocotb.test()
async def full_region_of_two(dut):
    """Rules (Reports, Scheduling): MDESC log2 1. Messages A and B leave, the peer
    acknowledges A only, and C is queued as soon as A's report is taken. B goes once,
    then C, and TX_RESEND stays 0."""
    await full_region(dut, 83, log2=1)


@cocotb.test()
async def full_region_of_four(dut):
    """As full_region_of_two with MDESC log2 2 and four messages ahead of the new one."""
    await full_region(dut, 84, log2=2)


# A descriptor freed and taken again while a resend of its old message is on the wire
async def freed_during_resend(dut, seed, reuse, both=True):
    """conn 4 with MDESC log2 1, RTO_INIT 300 and RTO_MAX 1,200 ticks. A (1,400 bytes)
    and B (8 bytes) leave, and the peer's acknowledgements are lost until a timeout resend
    of A is on the wire after B has left. Then it acknowledges both, A's report is taken
    while that resend is on the wire, and with reuse C (100 bytes) is queued at once and
    takes A's descriptor. Without both, the peer acknowledges A alone during the first
    resend of A, which comes before B's first frame."""
    conn = 4
    env = await engine(dut, seed, rto=300, rto_max=1200)
    peer = await open_ring(env, conn, 1)
    arrivals = Arrivals(peer)

    hold = AckHold(peer)
    first = await admitted(env, await env.message(conn, payload(1400, 1), tag=0x401))
    second = await admitted(env, await env.message(conn, payload(8, 2), tag=0x402))
    try:
        await env.wait_for(lambda: (second.frames or not both)
                           and resend_on_wire(env, first) is not None,
                           "timeout resend of %r%s" % (first, " after %r left" % second
                                                       if both else ""), 6000)
    except AssertionError as problem:
        raise AssertionError("%s. Frames of A at edges %s, of B at %s" % (
            problem, [start for start, _, _ in first.frames],
            [start for start, _, _ in second.frames])) from None
    resend = resend_on_wire(env, first)
    last = second if both else first
    acknowledge(peer, last.end_seq)
    acked = await acked_at(env, arrivals, last, resend.start_cycle)
    taken = await report_after(env, first, acked)
    extra = None
    if reuse:
        extra = await admitted(env, await env.message(conn, payload(100, 3), tag=0x403))
    on_wire = env.monitor.current is resend
    env.log.info("resend of %r from edge %d, acknowledged at edge %d, report taken at %d%s" % (
        first, resend.start_cycle, acked, taken,
        ", %r first beat at edge %d" % (extra, extra.edge) if extra else ""))

    await env.wait_for(lambda: any(start == resend.start_cycle for start, _, _ in first.frames),
                       "end of the resend from edge %d" % resend.start_cycle, 1000)
    fcs_good = next(good for start, _, good in first.frames if start == resend.start_cycle)
    # A report taken at edge n poisons a frame whose FCS starts after edge n + 3
    if not on_wire or resend.fcs_edge < taken + 3:
        env.error("the resend from edge %d had its FCS from edge %d, too soon after the "
                  "report of %r was taken at edge %d, so the case was not reached" % (
                      resend.start_cycle, resend.fcs_edge, first, taken))
    elif fcs_good:
        env.error("resend of %r from edge %d left with a good FCS, although the report was "
                  "taken at edge %d while it was on the wire (its FCS from edge %d)%s" % (
                      first, resend.start_cycle, taken, resend.fcs_edge,
                      ", and %r had taken its descriptor" % extra if extra else ""))

    msgs = [first, second] + ([extra] if extra else [])
    if extra:
        await env.wait_for(lambda: extra.frames, "frame of %r" % extra, 2000)
    hold.release()
    for m in msgs:
        await env.wait_for(lambda: m.reported_edge is not None, "report of %r" % m, 3000)
    await env.cycles(REPORT_LAG + 4)
    check_reports(env, conn, msgs)
    if extra:
        check_sent_once(env, [extra])
    check_stream(env, peer, msgs)
    resends = sum(len(m.frames) - 1 for m in msgs)
    await expect_counters(env, TX_DATA=len(msgs), TX_RESEND=resends, TX_POISONED=1,
                          UNDERRUN=0, SUM_MISMATCH=0)
    await env.finish()


@cocotb.test()
async def freed_descriptor_resend(dut):
    """Rule (Transmitted frames): a data frame is poisoned when its message is acknowledged
    and its report taken while the frame is on the wire. A resend of A is on the wire when
    A is acknowledged and its report taken, so the resend leaves poisoned."""
    await freed_during_resend(dut, 85, reuse=False)


@cocotb.test()
async def freed_descriptor_taken_again(dut):
    """As freed_descriptor_resend, and C is queued at once and takes A's descriptor while
    the resend is on the wire. The resend still leaves poisoned, and C's frame counts in
    TX_DATA as a first transmission, so TX_RESEND counts the resends of A only."""
    await freed_during_resend(dut, 86, reuse=True)


@cocotb.test()
async def freed_descriptor_resend_first_resend(dut):
    """As freed_descriptor_resend, but the peer acknowledges A alone during the first
    resend of A, before B has left."""
    await freed_during_resend(dut, 88, reuse=False, both=False)


@cocotb.test()
async def freed_descriptor_taken_again_first_resend(dut):
    """As freed_descriptor_taken_again, but the peer acknowledges A alone during the first
    resend of A, before B has left, and C takes A's descriptor while B is outstanding."""
    await freed_during_resend(dut, 89, reuse=True, both=False)


# A stream through a region of two descriptors
async def move_window(env, peer, seed, stop):
    """Advertise a window of 300 to 2,400 bytes that changes every 300 to 1,200 cycles."""
    rng = random.Random(seed)
    value = None
    while not stop:
        await env.cycles(rng.randrange(300, 1201))
        new = value
        while new == value:
            new = rng.randrange(300, 2401)
        value = new
        peer.window = lambda: value
        peer.owe_ack(cycle_now(), now=True)


@cocotb.test()
async def stream_through_two_descriptors(dut):
    """Rules (Reports, Scheduling, Timers): 120 messages of 100 to 1,000 bytes through
    conn 1 with MDESC log2 1, each queued once a descriptor and its rows are free, under a
    peer window that moves between 300 and 2,400 bytes. Each message reaches the peer
    exactly once and in order, with no resend and no retransmission timeout."""
    conn = 1
    count = 120
    env = await engine(dut, 87, watchdog=200000)
    peer = await open_ring(env, conn, 1)
    c = env.model.conns[conn]
    rng = random.Random(187)

    stop = []
    cocotb.start_soon(move_window(env, peer, 287, stop))
    pendings = []
    for k in range(count):
        length = rng.randrange(100, 1001)
        rows = c.region("TXB")[1]
        try:
            await env.wait_for(lambda: len(c.held) < 2 and rows - c.rows_used >= rows_of(length),
                               "room on conn %d" % conn, 5000)
        except AssertionError:
            raise AssertionError("conn %d: no room for 5,000 cycles after %d messages, the "
                                 "oldest held %r ended at edge %s" % (
                                     conn, k, c.held[0], c.held[0].end_edge)) from None
        pendings.append(await env.message(conn, payload(length, k), tag=(conn << 12) | k))
    stop.append(True)
    peer.window = lambda: 65535
    peer.owe_ack(cycle_now(), now=True)
    msgs = await env.reported(pendings, limit=20000)

    again = [m for m in msgs if len(m.frames) != 1]
    env.log.info("conn %d: %d messages, %d sent more than once" % (conn, len(msgs), len(again)))
    check_reports(env, conn, msgs)
    check_sent_once(env, msgs)
    check_stream(env, peer, msgs)
    await expect_counters(env, TX_DATA=count, TX_RESEND=0, RTO=0, FAST_RETRANSMIT=0,
                          DROP_DESC=0, DROP_BUFFER=0)
    await env.finish()
