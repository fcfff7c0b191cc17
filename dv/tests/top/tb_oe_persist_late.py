"""Order-entry engine top: the persist timer behind removed messages, and lowered timeouts."""

import cocotb

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add
from tb.oe_env import cycle_now, start_env
from tb.oe_frames import Arrivals, frames_of, tcp_header, wire_free

ACK_ONLY = 0x10
DATA = 0x18
# Applying a received segment in the connection unit, and a probe's way from expiry to /S/
SLACK = 16
# From a control frame falling due on an idle transmitter to its /S/
START_SLACK = 8
# The timer scanner's visit can fall anywhere in its round of 16 cycles, so a probe may
# come this much later than on a connection without removed messages
SPREAD = 16
GROUP = 3
REMOVED = 60
# Long enough that the peer acknowledges only when a test tells it to
HELD = 1 << 30
SENDERS = (3, 4)
FOUR = (0, 1, 2, 3)
HOLDER = 2
ADMISSIONS = 32


def payload(n, fill=0):
    return bytes((fill + 13 * i + 5) & 0xFF for i in range(n))


# Registers and bounds
async def engine(dut, seed, rto=20000, watchdog=40000):
    env = await start_env(dut, seed=seed, watchdog_cycles=watchdog)
    env.rep_ready_prob = 1.0
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 1)
    await env.reg_write(REG["PERSIST_TIME"], 1)
    await env.reg_write(REG["RTO_INIT"], rto)
    await env.reg_write(REG["RTO_MAX"], 2 * rto)
    return env


def persist_bound(env):
    """Latest /S/ of the first probe after the acknowledgement that starts the persist
    condition, on an idle transmitter."""
    regs = env.model.regs
    return (regs["PERSIST_TIME"] + 1) * regs["TICK_PERIOD"] + M.TIMER_SCAN + SLACK


def next_start(env, edge, skip):
    """Earliest /S/ at or after edge that the frame on the wire then leaves room for."""
    for frame in env.tx_frames:
        if frame is not skip and frame.start_cycle <= edge <= frame.end_cycle + 3:
            return frame.end_cycle + 4
    return edge


# Peer behaviour
def hold_window(peer, value):
    peer.window = lambda: value


def acknowledge(peer, window):
    """Acknowledge what the peer holds at once, advertising window."""
    hold_window(peer, window)
    peer.owe_ack(cycle_now(), now=True)


async def arrival(env, arrivals, condition, since, what, limit=1000):
    await env.wait_for(lambda: arrivals.first(condition, since) is not None, what, limit)
    await env.cycles(2)
    return arrivals.first(condition, since)


# What the engine sent
def probes(env, peer, m, since=0):
    """Zero-window probes while m is the last message admitted: ACK only, no data, and
    the sequence number SND.NXT - 1."""
    return [frame for frame, header in frames_of(env, peer, since)
            if header is not None and header[2] == ACK_ONLY and header[4] == 0
            and seq_add(header[0], 1) == m.end_seq]


async def first_probe(env, peer, m, since, limit):
    try:
        await env.wait_for(lambda: probes(env, peer, m, since), "zero-window probe", limit)
    except AssertionError:
        env.error("conn %d: no zero-window probe within %d cycles of edge %d" % (
            peer.conn, cycle_now() - since, since))
        return None
    return probes(env, peer, m, since)[0]


def no_probe(env, peer, m, since, until, what):
    early = [frame.start_cycle for frame in probes(env, peer, m, since)
             if frame.start_cycle < until]
    if early:
        env.error("%s: zero-window probes at edges %s" % (what, early))


# Load on other connections
async def open_load(env):
    for conn in SENDERS + (HOLDER,):
        await env.open(conn, capacity=65535)


async def load(env):
    """Started when M1's frame starts: one 40-byte message on each sender, and then a
    stream of one-word messages on a connection whose peer holds its window closed after
    the first, so the message port stays busy while M1's acknowledgement arrives."""
    sent = [await env.message(conn, payload(40, conn), tag=0x700 + conn) for conn in SENDERS]
    peer = env.peers[HOLDER]
    hold_window(peer, 4)
    peer.ack_delay = HELD
    acknowledge(peer, 4)
    await env.cycles(24)
    for k in range(ADMISSIONS):
        sent.append(await env.message(HOLDER, payload(4, k), tag=0x710 + k))

    # Let the held messages go once the probe has been checked
    await env.cycles(400)
    peer.ack_delay = 8
    acknowledge(peer, 65535)
    return sent


async def one_message(env, conn=2):
    """A message on an idle connection once M1's frame has ended. Its /S/ must follow its
    first beat within 4 cycles, because no other frame is on the wire."""
    await env.wait_for(lambda: env.monitor.current is None, "end of M1's frame", 400)
    pending = await env.message(conn, payload(40, 9), tag=0x7FF)
    m = await env.settle(pending)
    await env.wait_for(lambda: m.frames, "frame of %r" % m, 1000)
    start, taken = m.frames[0][0], pending.taken
    busy = [f.start_cycle for f in env.tx_frames
            if f.start_cycle != start and f.start_cycle <= taken + 4 and f.end_cycle > taken]
    env.log.info("conn %d: first beat at edge %d, /S/ at %d" % (conn, taken, start))
    if busy:
        env.error("conn %d: frames at edges %s around the first beat at edge %d, so the "
                  "transmitter was not idle" % (conn, busy, taken))
    elif start - taken > 4:
        env.error("conn %d: /S/ %d cycles after the first beat at edge %d on an idle "
                  "transmitter" % (conn, start - taken, taken))
    return [pending]


# F fills the window, M1 and M2 wait behind it with removed messages between them
async def behind_removed(env, conn, removed, held=False, length=200, busy=None, before=0):
    """Run the scenario on conn, after before messages that move the ring's tail on, and
    return the acknowledgement's edge, M2, the first probe and the messages that busy
    sent."""
    peer = await env.open(conn, capacity=100)
    hold_window(peer, 100)
    arrivals = Arrivals(peer)
    base = conn << 8
    if before:
        await env.reported([await env.message(conn, payload(2, k), tag=base + 0x80 + k)
                            for k in range(before)])
    await env.drain()
    await env.tx_idle()

    peer.ack_delay = HELD
    if held:
        env.reports_to_take = 0
    since = cycle_now()
    first = await env.message(conn, payload(100, 1), tag=base)
    f = await env.settle(first)
    await env.wait_for(lambda: f.frames, "F on the wire", 400)

    m1 = await env.message(conn, payload(60, 2), tag=base + 1)
    gone = [await env.message(conn, payload(1, k), tag=base + 2 + k, spec=True, group=GROUP)
            for k in range(removed)]
    if removed:
        await env.resolve(GROUP, commit=False)
    last = await env.message(conn, payload(length, 3), tag=base + 0xFF)
    a, m2 = await env.settle(m1), await env.settle(last)
    cancelled = [await env.settle(p) for p in gone]
    assert all(m.reason == M.CANCELLED for m in cancelled), cancelled
    assert m2.seq == a.end_seq, "M2 at 0x%x, M1 ends at 0x%x" % (m2.seq, a.end_seq)
    assert not a.frames and not m2.frames, "M1 or M2 sent while F fills the window"

    # F acknowledged with a window of 60, M1 goes and its acknowledgement follows
    peer.ack_delay = 8
    acknowledge(peer, 60)
    await env.wait_for(lambda: env.monitor.current is not None, "M1 on the wire", 400)
    task = cocotb.start_soon(busy(env)) if busy else None
    await env.wait_for(lambda: a.frames, "end of M1", 400)
    acked = await arrival(env, arrivals, lambda ack, _: ack == a.end_seq, since,
                          "acknowledgement of M1")
    no_probe(env, peer, m2, since, acked, "data in flight")

    probe = None
    if length > 60:
        probe = await first_probe(env, peer, m2, acked, 2000)
        if probe is not None:
            await env.until(probe.end_cycle + 1)
        if m2.frames:
            env.error("%r sent into a window of 60 bytes" % m2)

    env.reports_to_take = None
    acknowledge(peer, 1000)
    extra = await task if task else []
    done = await env.reported([first, m1, last] + gone + extra, limit=8000)
    assert [m.reason for m in done[:3]] == [M.ACKED] * 3, done[:3]
    return acked, m2, probe, extra


def check_late(env, what, acked, probe, reference=None):
    """The first probe against the Timers bound, and against the same scenario without
    removed messages."""
    if probe is None:
        return
    late = probe.start_cycle - acked
    bound = persist_bound(env)
    env.log.info("%s: acknowledgement at edge %d, probe /S/ at %d, %d cycles (bound %d%s)" % (
        what, acked, probe.start_cycle, late, bound,
        "" if reference is None else ", without removed messages %d" % reference))
    if late > bound:
        env.error("%s: first probe %d cycles after the acknowledgement, bound %d" % (
            what, late, bound))
    if reference is not None and late > reference + SPREAD:
        env.error("%s: first probe %d cycles after the acknowledgement, %d without the "
                  "removed messages" % (what, late, reference))


async def against_reference(dut, seed, held, removed=REMOVED, before=0):
    env = await engine(dut, seed)
    acked, _, probe, _ = await behind_removed(env, 1, 0, held=held, before=before)
    if probe is None:
        raise AssertionError("no probe without removed messages")
    reference = probe.start_cycle - acked
    check_late(env, "without removed messages", acked, probe)

    acked, _, probe, _ = await behind_removed(env, 0, removed, held=held, before=before)
    check_late(env, "behind %d cancelled messages" % removed, acked, probe, reference)
    await env.finish()


@cocotb.test()
async def probe_after_removed_messages(dut):
    """Rule (Timers): the persist timer runs while nothing is in flight and the message at
    SND.PTR does not fit the window, and expires within one tick and 40 cycles after
    PERSIST_TIME ticks. F (100 bytes) fills the window. M1 (60 bytes), 60 one-byte
    messages of group 3, a cancel of the group and M2 (200 bytes) follow. F is
    acknowledged with a window of 60, M1 goes, and its acknowledgement leaves M2 outside
    the window. The first probe must follow within the bound, and no later than on a
    connection without the cancelled messages. Reports are taken at once."""
    await against_reference(dut, 81, held=False)


@cocotb.test()
async def probe_after_removed_messages_reports_held(dut):
    """probe_after_removed_messages with rep_ready held low until the first probe."""
    await against_reference(dut, 82, held=True)


@cocotb.test()
async def probe_after_removed_messages_across_the_ring_end(dut):
    """probe_after_removed_messages with rep_ready held low, after 40 messages that move
    the ring's tail to descriptor 40 of the 64, and with 61 cancelled messages. The
    removed messages run past the end of the region, and M2 takes its last free
    descriptor, so the ring is full."""
    await against_reference(dut, 88, held=True, removed=61, before=40)


@cocotb.test()
async def probe_after_removed_messages_on_four_connections(dut):
    """Rule (Timers): the scenario of probe_after_removed_messages on connections 0 to 3
    at once, with 60 one-byte messages of group 3 behind each M1 and one cancel that
    removes all 240. The four M1 frames go back to back, so their look-ups and
    acknowledgements overlap. Each first probe must follow its connection's
    acknowledgement within the Timers bound, or once the frames then on the wire have
    ended."""
    env = await engine(dut, 89)
    peers, arrivals = {}, {}
    for conn in FOUR:
        peers[conn] = await env.open(conn, capacity=100)
        hold_window(peers[conn], 100)
        arrivals[conn] = Arrivals(peers[conn])
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    for peer in peers.values():
        peer.ack_delay = HELD
    firsts = [await env.message(conn, payload(100, conn), tag=conn << 8) for conn in FOUR]
    fs = [await env.settle(p) for p in firsts]
    await env.wait_for(lambda: all(f.frames for f in fs), "every F on the wire", 600)

    ones, gone = [], []
    for conn in FOUR:
        ones.append(await env.message(conn, payload(60, 2), tag=(conn << 8) + 1))
        gone += [await env.message(conn, payload(1, k), tag=(conn << 8) + 2 + k, spec=True,
                                   group=GROUP) for k in range(REMOVED)]
    await env.resolve(GROUP, commit=False)
    lasts = [await env.message(conn, payload(200, 3), tag=(conn << 8) + 0xFF) for conn in FOUR]
    m1s = [await env.settle(p) for p in ones]
    m2s = [await env.settle(p) for p in lasts]
    removed = [await env.settle(p) for p in gone]
    assert all(m.reason == M.CANCELLED for m in removed), removed
    assert all(b.seq == a.end_seq for a, b in zip(m1s, m2s)), (m1s, m2s)

    for peer in peers.values():
        peer.ack_delay = 8
        acknowledge(peer, 60)
    for conn, a, m2 in zip(FOUR, m1s, m2s):
        peer = peers[conn]
        acked = await arrival(env, arrivals[conn], lambda ack, _: ack == a.end_seq, since,
                              "acknowledgement of M1 on conn %d" % conn)
        no_probe(env, peer, m2, since, acked, "conn %d, data in flight" % conn)
        probe = await first_probe(env, peer, m2, acked, 2000)
        if probe is None:
            continue
        deadline = wire_free(env, acked + persist_bound(env), probe) + START_SLACK
        env.log.info("conn %d: acknowledgement at edge %d, probe /S/ at %d, %d cycles, "
                     "deadline %d" % (conn, acked, probe.start_cycle,
                                      probe.start_cycle - acked, deadline))
        if probe.start_cycle > deadline:
            env.error("conn %d: first probe at edge %d, %d cycles after the acknowledgement, "
                      "deadline %d" % (conn, probe.start_cycle, probe.start_cycle - acked,
                                       deadline))
    await env.cycles(40)
    if any(m2.frames for m2 in m2s):
        env.error("M2 sent into a window of 60 bytes: %s" % [m2 for m2 in m2s if m2.frames])

    for peer in peers.values():
        acknowledge(peer, 1000)
    done = await env.reported(firsts + ones + lasts + gone, limit=8000)
    assert all(m.reason == M.ACKED for m in done[:12]), done[:12]
    await env.finish()


@cocotb.test()
async def probe_after_removed_messages_under_load(dut):
    """Rule (Timers): as probe_after_removed_messages, while two other connections send
    and the message port admits one-word messages from the start of M1's frame until
    after its acknowledgement has arrived. The probe must follow the bound or, when
    a frame is then on the wire, the end of that frame."""
    env = await engine(dut, 84)
    await open_load(env)
    for conn, removed in ((1, 0), (0, REMOVED)):
        what = "under load, %d cancelled messages" % removed
        acked, _, probe, sent = await behind_removed(env, conn, removed, busy=load)
        held = [p.taken for p in sent if p.value.conn == HOLDER]
        if not held[0] < acked < held[-1]:
            env.error("%s: admissions from edge %d to %d, the acknowledgement at %d" % (
                what, held[0], held[-1], acked))
        if probe is None:
            continue
        deadline = next_start(env, acked + persist_bound(env), probe) + START_SLACK
        env.log.info("%s: acknowledgement at edge %d, probe /S/ at %d, %d cycles, deadline "
                     "%d" % (what, acked, probe.start_cycle, probe.start_cycle - acked,
                             deadline))
        if probe.start_cycle > deadline:
            env.error("%s: first probe at edge %d, %d cycles after the acknowledgement, "
                      "deadline %d" % (what, probe.start_cycle, probe.start_cycle - acked,
                                       deadline))
    await env.finish()


@cocotb.test()
async def first_transmission_after_removed_messages(dut):
    """Rule (Latency): as probe_after_removed_messages, and a 40-byte message of an idle
    connection arrives as soon as M1's frame has ended. The transmitter is idle and the
    connection has no backlog, so its /S/ follows the first beat within 4 cycles, also
    while the 60 cancelled messages lie behind M1."""
    env = await engine(dut, 87)
    await env.open(2, capacity=65535)
    for conn, removed in ((1, 0), (0, REMOVED)):
        await behind_removed(env, conn, removed, busy=one_message)
    await env.finish()


@cocotb.test()
async def no_probe_when_the_next_message_fits(dut):
    """Rule (Timers): as probe_after_removed_messages with M2 of 50 bytes, which fits the
    window of 60 left by M1's acknowledgement. No probe may go, and M2 goes within
    WAIT_BOUND of that acknowledgement."""
    env = await engine(dut, 85)
    acked, m2, _, _ = await behind_removed(env, 0, REMOVED, length=50)
    no_probe(env, env.peers[0], m2, 0, cycle_now(), "M2 fits")
    start = m2.frames[0][0]
    limit = acked + env.model.regs["WAIT_BOUND"] + SLACK + START_SLACK
    if start > limit:
        env.error("%r left at edge %d, %d cycles after the acknowledgement at %d" % (
            m2, start, start - acked, acked))
    await env.finish()


# M1 resent behind messages a gate reject removed
async def behind_rejected(env, conn, removed):
    """M1 (60 bytes) and X (1 byte) go under a window of 61 bytes, and removed - 1 one-byte
    messages wait behind X. The gate drops X's frame and rejects it, which removes X and
    the ones behind, and M2 (200 bytes) takes X's sequence numbers. The peer holds its
    acknowledgement of M1 until the retransmission timeout resends M1, and then
    acknowledges it with a window of 60. Return (acknowledgement edge, first probe)."""
    peer = await env.open(conn, capacity=61, session=conn)
    hold_window(peer, 61)
    arrivals = Arrivals(peer)
    await env.drain()
    await env.tx_idle()

    base = conn << 8
    peer.ack_delay = HELD
    rejected = []
    first = await env.message(conn, payload(60, 1), tag=base)
    a = await env.settle(first)
    target = a.end_seq

    def gate(frame, body):
        header = tcp_header(body)
        if header and header[2] == DATA and header[0] == target and not rejected:
            rejected.append(frame)
            return True
        return False

    if removed:
        env.gate_hold[conn] = gate
    behind = [await env.message(conn, payload(1, k), tag=base + 1 + k) for k in range(removed)]
    if removed:
        await env.wait_for(lambda: rejected, "X held by the gate", 400)
        await env.until(rejected[0].end_cycle + 8)
        assert await env.gate_reject(conn, target) == "rewind"
    last = await env.message(conn, payload(200, 3), tag=base + 0xFF)
    m2 = await env.settle(last)
    assert m2.seq == target, "M2 at 0x%x, M1 ends at 0x%x" % (m2.seq, target)

    hold_window(peer, 60)
    await env.wait_for(lambda: len(a.frames) >= 2, "resend of M1",
                       2 * env.model.regs["RTO_INIT"] + 400)
    resent = a.frames[1][0]
    acked = await arrival(env, arrivals, lambda ack, _: ack == target, resent,
                          "acknowledgement of M1")
    no_probe(env, peer, m2, 0, acked, "data in flight")
    probe = await first_probe(env, peer, m2, acked, 2000)
    if probe is not None:
        await env.until(probe.end_cycle + 1)
    if m2.frames:
        env.error("%r sent into a window of 60 bytes" % m2)

    peer.ack_delay = 8
    acknowledge(peer, 1000)
    done = await env.reported([first, last] + behind, limit=8000)
    reasons = [m.reason for m in done]
    want = [M.ACKED, M.ACKED] + ([M.GATE_REJECTED] + [M.BEHIND_REJECT] * (removed - 1)
                                 if removed else [])
    assert reasons == want, reasons
    return acked, probe


@cocotb.test()
async def probe_after_gate_rejected_messages(dut):
    """Rule (Timers, Gate rejects): M1's resend moves SND.MAX to the end of M1, behind
    which lie X and 59 messages that a gate reject of X removed, and then M2. The
    acknowledgement of the resend leaves a window of 60 bytes, which M2 (200 bytes) does
    not fit, so the first probe must follow within the Timers bound and no later than
    on a connection where M2 follows M1 directly. RTO_INIT is 600 ticks of one cycle."""
    env = await engine(dut, 83, rto=600)
    await env.reg_write(REG["CTRL"], 1)
    await env.reg_write(REG["GATE_WINDOW"], 255)
    acked, probe = await behind_rejected(env, 1, 0)
    if probe is None:
        raise AssertionError("no probe without removed messages")
    reference = probe.start_cycle - acked
    check_late(env, "M2 behind M1", acked, probe)

    acked, probe = await behind_rejected(env, 0, REMOVED)
    check_late(env, "behind %d rejected messages" % REMOVED, acked, probe, reference)
    if await env.counter("RTO") != 2:
        env.error("RTO counts %d, one timeout on each connection" % env.model.counters["RTO"])
    await env.finish()


# Timer registers lowered while a connection is open
@cocotb.test()
async def rto_registers_lowered_while_open(dut):
    """Rules (Registers, Timers): RTO_INIT and RTO_MAX may be written at any time, and an
    acknowledgement that moves SND.UNA resets the timeout to RTO_INIT. With TICK_PERIOD 10,
    RTO_INIT 200 and RTO_MAX 6,400, a message is acknowledged, and then RTO_INIT is written
    with 20 and RTO_MAX with 40. The timeout stays 200 ticks until the next message is
    acknowledged, and then reads 20. A message lost three times is resent 20, 40 and 40
    ticks after each of its frames."""
    env = await start_env(dut, seed=86, watchdog_cycles=30000)
    await env.setup()
    period = 10
    await env.reg_write(REG["TICK_PERIOD"], period)
    await env.reg_write(REG["RTO_INIT"], 200)
    await env.reg_write(REG["RTO_MAX"], 6400)
    peer = await env.open(0)
    done = await env.reported([await env.message(0, payload(40, 1), tag=1)])
    assert done[0].reason == M.ACKED, done

    await env.reg_write(REG["RTO_INIT"], 20)
    await env.reg_write(REG["RTO_MAX"], 40)
    await env.cycles(20)
    timeout = await env.live(0, 10)
    if timeout != 200:
        env.error("timeout %d ticks after the writes, 200 expected" % timeout)
    done = await env.reported([await env.message(0, payload(40, 2), tag=2)])
    assert done[0].reason == M.ACKED, done
    timeout = await env.live(0, 10)
    if timeout != 20:
        env.error("timeout %d ticks after the acknowledgement, 20 expected" % timeout)

    target = env.model.conns[0].snd_nxt
    for _ in range(3):
        peer.drop_plan.append(lambda seq, data, flags: seq == target and data)
    lost = await env.message(0, payload(40, 3), tag=3)
    m, = await env.reported([lost], limit=4000)
    assert m.reason == M.ACKED and len(m.frames) == 4, m.frames
    starts = [start for start, _, _ in m.frames]
    frame = next(f for f in env.tx_frames if f.start_cycle == starts[0])
    length = frame.end_cycle - frame.start_cycle
    for ticks, before, after in zip((20, 40, 40), starts, starts[1:]):
        gap = after - before
        low = (ticks - 1) * period
        high = (ticks + 1) * period + M.TIMER_SCAN + length + START_SLACK
        env.log.info("resend %d cycles after the frame before, %d ticks" % (gap, ticks))
        if not low <= gap <= high:
            env.error("resend %d cycles after the frame before, %d to %d for %d ticks" % (
                gap, low, high, ticks))
    if await env.counter("RTO") != 3:
        env.error("RTO counts %d, three timeouts" % env.model.counters["RTO"])
    await env.finish()
