"""Order-entry engine top: the persist timer next to removed messages and go-backs."""

import cocotb

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add
from tb.oe_env import cycle_now, start_env
from tb.oe_frames import Arrivals, frames_of, wire_free

ACK_ONLY = 0x10
# From a control frame falling due on an idle transmitter to its /S/
START_SLACK = 8
# A 64-byte frame with its preamble and the shortest gap, in cycles
CONTROL_SLOT = 21
# A probe chosen before the connection unit applied a window update may still follow it
FORMED = 32


def payload(n, fill=0):
    return bytes((fill + 17 * i + 9) & 0xFF for i in range(n))


# Registers and bounds
async def timers(env, persist, rto):
    await env.reg_write(REG["TICK_PERIOD"], 1)
    await env.reg_write(REG["PERSIST_TIME"], persist)
    await env.reg_write(REG["RTO_INIT"], rto)


def persist_cycles(env):
    return env.model.regs["PERSIST_TIME"] * env.model.regs["TICK_PERIOD"]


def expiry_limit(env, count):
    """Latest expiry of a timer armed for count ticks, in cycles after it was armed."""
    return (count + 1) * env.model.regs["TICK_PERIOD"] + M.TIMER_SCAN


# What the peer sent and the engine sent
async def arrival(env, arrivals, condition, since, what, limit):
    """Wait until a segment that meets condition has reached the engine and the model
    has applied it, and return the edge at which it arrived."""
    await env.wait_for(lambda: arrivals.first(condition, since) is not None, what, limit)
    await env.cycles(2)
    return arrivals.first(condition, since)


def probes(env, peer, since=0, until=None):
    """Zero-window probes to a peer: ACK only, no data, and a sequence number one before
    the end of a message admitted on the connection (SND.NXT - 1 at some time)."""
    ends = {m.end_seq for m in env.model.conns[peer.conn].messages if m.admitted}
    return [frame for frame, header in frames_of(env, peer, since, until)
            if header is not None and header[2] == ACK_ONLY and header[4] == 0
            and seq_add(header[0], 1) in ends]


async def first_probe(env, peer, since, limit):
    await env.wait_for(lambda: probes(env, peer, since), "zero-window probe after edge %d"
                       % since, limit)
    return probes(env, peer, since)[0]


def check_persist_expiry(env, began, probe, what):
    """The first probe after the persist condition began at edge began: no sooner than
    PERSIST_TIME ticks, and no later than one tick and 40 cycles more, then any frame on
    the wire and the start of a control frame (Timers)."""
    late = probe.start_cycle - began
    deadline = wire_free(env, began + expiry_limit(env, env.model.regs["PERSIST_TIME"]),
                         probe) + START_SLACK
    env.log.info("%s: condition from edge %d, probe /S/ at %d (%d cycles, PERSIST_TIME %d "
                 "cycles, bound edge %d)" % (what, began, probe.start_cycle, late,
                                            persist_cycles(env), deadline))
    if probe.start_cycle > deadline:
        env.error("%s: first probe at edge %d, %d cycles after the persist condition began "
                  "at %d, %d past the Timers bound" % (what, probe.start_cycle, late, began,
                                                       probe.start_cycle - deadline))
    if late < persist_cycles(env) - START_SLACK:
        env.error("%s: first probe at edge %d, only %d cycles after the persist condition "
                  "began at %d, PERSIST_TIME is %d cycles" % (what, probe.start_cycle, late,
                                                              began, persist_cycles(env)))


def check_rearm(env, first, second, what):
    """A persist timeout rearms, so the next probe follows PERSIST_TIME ticks later."""
    gap = second.start_cycle - first.start_cycle
    low = persist_cycles(env) - START_SLACK
    deadline = wire_free(env, first.start_cycle + expiry_limit(
        env, env.model.regs["PERSIST_TIME"]), second) + START_SLACK
    if not (low <= gap and second.start_cycle <= deadline):
        env.error("%s: probes at edges %d and %d, %d cycles apart, PERSIST_TIME is %d "
                  "cycles and the next expiry is due by edge %d" % (
                      what, first.start_cycle, second.start_cycle, gap, persist_cycles(env),
                      deadline))


def busy_since(env, frame):
    """First edge of the run of frames that kept the transmitter busy up to frame's /S/."""
    begin = frame.start_cycle
    for other in sorted(env.tx_frames, key=lambda f: f.start_cycle, reverse=True):
        if other is not frame and other.start_cycle < begin <= other.end_cycle + 4 \
                + START_SLACK:
            begin = other.start_cycle
    return begin


def check_after_opening(env, peer, opened, m, what):
    """Once the window admits m the timer stops. A probe chosen before the update was
    applied may still leave, and so may one owed by an expiry before it, once the frames
    ahead of it are gone. Any other probe came from a timer that kept running."""
    late = probes(env, peer, opened)
    owed = [p for p in late if busy_since(env, p) <= opened + FORMED]
    if len(owed) > 2 or len(owed) < len(late):
        env.error("%s: probes at edges %s after the window admitted %r at edge %d" % (
            what, [p.start_cycle for p in late], m, opened))


# A message removed between the one sent last and the one at SND.PTR
async def cancelled_between(dut, seed, removed, waiting, written_slowly=False):
    """P (300 bytes) fills the peer's 300-byte buffer, so the window is 0. W (100 bytes)
    waits, R (removed bytes, speculative) is admitted behind it and cancelled, and Z
    (waiting bytes) takes R's sequence numbers. The peer then reads P, W goes, and W's
    acknowledgement leaves a window of 200 bytes, which Z does not fit."""
    env = await start_env(dut, seed=seed, watchdog_cycles=60000)
    await env.setup()
    await timers(env, persist=600, rto=20000)
    peer = await env.open(0, capacity=300)
    arrivals = Arrivals(peer)
    await env.drain()

    first = await env.message(0, payload(300, 1), tag=1)
    await env.reported([first])
    w = await env.message(0, payload(100, 2), tag=2)
    r = await env.message(0, payload(removed, 3), tag=3, spec=True, group=1)
    await env.cycles(4)
    await env.resolve(1, commit=False)
    await env.cycles(30)
    if written_slowly:
        # Z's last word comes long after the window update below, so Z stays at SND.PTR
        # and not ready while it fits
        words = M.words_of(waiting)
        writing = cocotb.start_soon(env.message(0, payload(waiting, 4), tag=4,
                                                supply_sum=False, timing="late",
                                                late_word=words - 1, late_by=1700))
        await env.wait_for(lambda: env.model.messages[-1].tag == 4, "Z admitted", 100)
        z = env.model.messages[-1]
    else:
        writing = await env.message(0, payload(waiting, 4), tag=4)
        z = await env.settle(writing)
    rm = await env.settle(r)
    assert rm.reason == M.CANCELLED and z.admitted and z.seq == rm.seq, (rm, z)
    await env.cycles(60)

    wm = await env.settle(w)
    opened = cycle_now()
    peer.read(edge=opened)
    acked = await arrival(env, arrivals, lambda ack, _: ack == wm.end_seq, opened,
                          "acknowledgement of W", 1000)
    c = env.model.conns[0]
    assert c.snd_wnd == 200 and c.snd_una == z.seq, \
        "after W's acknowledgement SND.WND %d and SND.UNA 0x%x, 200 and 0x%x expected" % (
            c.snd_wnd, c.snd_una, z.seq)
    if z.frames:
        env.error("%r sent into a window of 200 bytes" % z)
    return env, peer, arrivals, z, writing, acked


@cocotb.test()
async def probe_behind_a_cancelled_shorter_message(dut):
    """Rule (Timers): the persist timer runs while nothing is in flight and the message at
    SND.PTR does not fit the window. The message at SND.PTR is Z (300 bytes), admitted at
    the sequence number of the cancelled R (100 bytes), and the window left after W's
    acknowledgement is 200 bytes. Probes must start within the Timers bound of that
    acknowledgement and repeat every PERSIST_TIME, and Z goes once the window opens."""
    env, peer, arrivals, z, writing, acked = await cancelled_between(dut, 61, 100, 300)
    what = "Z (300 bytes) behind a cancelled message of 100"
    limit = wire_free(env, acked + expiry_limit(env, 600)) + START_SLACK + 400 - cycle_now()
    try:
        probe = await first_probe(env, peer, acked, limit)
    except AssertionError:
        probe = None
        env.error("%s: no zero-window probe within %d cycles of W's acknowledgement at edge "
                  "%d, with SND.WND 200" % (what, cycle_now() - acked, acked))
    if probe is not None:
        check_persist_expiry(env, acked, probe, what)
        second = await first_probe(env, peer, probe.start_cycle + 1,
                                   expiry_limit(env, 600) + 400)
        check_rearm(env, probe, second, what)
        await env.until(second.end_cycle + 1)
    if z.frames:
        env.error("%r sent into a window of 200 bytes" % z)

    opened = cycle_now()
    peer.read(edge=opened)
    fits = await arrival(env, arrivals, lambda ack, window: window >= 300, opened,
                         "window of 300", 1000)
    done, = await env.reported([writing])
    assert done.reason == M.ACKED and len(done.frames) == 1, done
    check_after_opening(env, peer, fits, done, what)
    await env.finish()


@cocotb.test()
async def no_probe_behind_a_cancelled_longer_message(dut):
    """Rule (Timers): as probe_behind_a_cancelled_shorter_message, with R 400 bytes and
    Z 250. Z does not fit the window of 200 bytes, so a probe must go within the Timers
    bound of W's acknowledgement. Then the peer reads and the window of 300 bytes admits Z.
    Z has no supplied sum and its last word comes more than PERSIST_TIME later, so Z stays
    at SND.PTR, not ready, while it fits: the timer must stop and at most one probe
    already formed may follow the update. Z goes once it is written."""
    env, peer, arrivals, z, writing, acked = await cancelled_between(
        dut, 62, 400, 250, written_slowly=True)
    what = "Z (250 bytes) behind a cancelled message of 400"
    limit = wire_free(env, acked + expiry_limit(env, 600)) + START_SLACK + 400 - cycle_now()
    probe = await first_probe(env, peer, acked, limit)
    check_persist_expiry(env, acked, probe, what)
    await env.until(probe.end_cycle + 1)
    if z.frames:
        env.error("%r sent into a window of 200 bytes" % z)

    opened = cycle_now()
    peer.read(edge=opened)
    fits = await arrival(env, arrivals, lambda ack, window: window >= 250, opened,
                         "window of 300", 1000)
    pending = await writing
    done, = await env.reported([pending])
    assert done.reason == M.ACKED and len(done.frames) == 1, done
    start = done.frames[0][0]
    assert start > fits + expiry_limit(env, 600) + CONTROL_SLOT, \
        "Z left at edge %d, %d cycles after the update, too soon for the timer to show" % (
            start, start - fits)
    check_after_opening(env, peer, fits, done, what)
    await env.finish()


# An acknowledgement that passes SND.PTR after a go-back
async def ack_past_the_resends(dut, seed, count, size):
    """count messages of size bytes go out on conn 0 while the peer holds its
    acknowledgements back, and a 300-byte message waits behind them. The retransmission
    timer goes back, and the resend of the first message makes the peer acknowledge them
    all at once, past SND.PTR, with a window of 200 bytes."""
    env = await start_env(dut, seed=seed, watchdog_cycles=60000)
    env.rep_ready_prob = 1.0
    await env.setup()
    await timers(env, persist=1, rto=700)
    peer = await env.open(0, capacity=count * size + 200)
    arrivals = Arrivals(peer)
    await env.drain()
    await env.tx_idle()
    peer.ack_delay = 5000

    since = cycle_now()
    sent = [await env.message(0, payload(size, k), tag=k) for k in range(count)]
    waiting = await env.message(0, payload(300, 0x20), tag=0x20)
    msgs = [await env.settle(p) for p in sent]
    w = await env.settle(waiting)
    end = msgs[-1].end_seq
    acked = await arrival(env, arrivals, lambda ack, _: ack == end, since,
                          "acknowledgement of every message", 6000)
    peer.ack_delay = 8
    early = probes(env, peer, since, acked)
    if early:
        env.error("probes at edges %s while data was in flight" % [p.start_cycle
                                                                   for p in early])

    what = "acknowledgement of %d messages after a go-back" % count
    limit = wire_free(env, acked + expiry_limit(env, 1)) + START_SLACK + 400 - cycle_now()
    try:
        probe = await first_probe(env, peer, acked, limit)
    except AssertionError:
        probe = None
        env.error("%s: no zero-window probe within %d cycles, with the 300-byte message "
                  "at SND.PTR and SND.WND 200" % (what, cycle_now() - acked))
    if probe is not None:
        check_persist_expiry(env, acked, probe, what)
        await env.until(probe.end_cycle + 1)
    if w.frames:
        env.error("%r sent into a window of 200 bytes" % w)

    opened = cycle_now()
    peer.read(edge=opened)
    fits = await arrival(env, arrivals, lambda ack, window: window >= 300, opened,
                         "window of 300", 1000)
    done = await env.reported(sent + [waiting])
    assert all(m.reason == M.ACKED for m in done), done
    assert len(w.frames) == 1, w.frames
    check_after_opening(env, peer, fits, w, what)
    # The case needs a go-back that the acknowledgement overtook
    passed = [m for m in msgs if sum(1 for start, _, _ in m.frames if start <= acked) == 1]
    env.log.info("the acknowledgement at edge %d passed %d of %d messages not yet resent" % (
        acked, len(passed), count))
    assert len(msgs[0].frames) >= 2 and len(passed) >= 2, \
        "%d messages left to resend when the acknowledgement came at edge %d" % (
            len(passed), acked)
    # The model counts the timeout once, and the counters are checked against it
    await env.finish()


@cocotb.test()
async def probe_after_an_ack_past_the_resends(dut):
    """Rule (Timers): a timer expires within one tick and 40 cycles after its programmed
    count. Twelve 100-byte messages are acknowledged at once after a go-back, past SND.PTR,
    and the 300-byte message at SND.PTR does not fit the window of 200 bytes left, so a
    probe must follow within that bound. Then the message goes when the window opens, and
    RTO counts the one timeout."""
    await ack_past_the_resends(dut, 63, count=12, size=100)


@cocotb.test()
async def probe_after_an_ack_past_the_short_resends(dut):
    """Rule (Timers): as probe_after_an_ack_past_the_resends with 24 messages of 24 bytes,
    so the acknowledgement passes about twenty messages."""
    await ack_past_the_resends(dut, 65, count=24, size=24)


# A go-back onto a removed message whose report is held
@cocotb.test()
async def go_back_onto_a_removed_descriptor(dut):
    """Rules (Timers, Reports): W (100 bytes) is acknowledged, Q and R (100 bytes each,
    speculative) are cancelled, and Z (300 bytes) takes Q's sequence numbers. Z's first
    frame is lost. The reports of W and Q are taken and R's is held, so R's descriptor
    stays in the ring while the retransmission timer goes back to Z. Z must be resent
    within the Timers bound and acknowledged, every report must arrive in order once R's
    is taken, and RTO counts one timeout. The window of 16,384 bytes always admits Z, so
    no probe may go, which PERSIST_TIME 1 would show at once."""
    env = await start_env(dut, seed=64, watchdog_cycles=60000)
    await env.setup()
    await timers(env, persist=1, rto=400)
    peer = await env.open(0, capacity=16384)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    env.reports_to_take = 2
    w = await env.message(0, payload(100, 1), tag=1)
    q = await env.message(0, payload(100, 2), tag=2, spec=True, group=1)
    r = await env.message(0, payload(100, 3), tag=3, spec=True, group=1)
    await env.resolve(1, commit=False)
    await env.cycles(20)
    qm, rm = await env.settle(q), await env.settle(r)
    assert qm.reason == rm.reason == M.CANCELLED, (qm, rm)
    target = env.model.conns[0].snd_nxt
    assert target == qm.seq, "SND.NXT 0x%x after the cancel, Q at 0x%x" % (target, qm.seq)
    peer.drop_plan.append(lambda seq, data, flags: seq == target and data)
    z = await env.message(0, payload(300, 4), tag=4)
    zm = await env.settle(z)
    assert zm.seq == target, zm

    await env.wait_for(lambda: peer.dropped, "loss of Z's first frame", 1000)
    await env.wait_for(lambda: zm.reason is not None, "acknowledgement of Z", 2000)
    wm = await env.settle(w)
    held = [m for m in (wm, qm, rm) if m.reported_edge is None]
    assert held == [rm], "reports still held when Z was acknowledged: %s" % held
    assert zm.reason == M.ACKED and len(zm.frames) == 2 and zm.frames[1][2], zm.frames
    first, resend = zm.frames[0][0], zm.frames[1][0]
    frame = next(f for f in env.tx_frames if f.start_cycle == first)
    rto = env.model.regs["RTO_INIT"]
    if not first + rto - START_SLACK <= resend <= frame.end_cycle + expiry_limit(env, rto) \
            + START_SLACK:
        env.error("Z's resend at edge %d, %d cycles after its first frame at %d, RTO_INIT "
                  "is %d cycles" % (resend, resend - first, first, rto))

    env.reports_to_take = None
    done = await env.reported([w, q, r, z])
    assert [m.reason for m in done] == [M.ACKED, M.CANCELLED, M.CANCELLED, M.ACKED], done
    found = probes(env, peer, since)
    if found:
        env.error("%d zero-window probes, the first at edge %d, while the window of 16,384 "
                  "bytes admitted every message" % (len(found), found[0].start_cycle))
    assert await env.counter("RTO") == 1
    await env.finish()
