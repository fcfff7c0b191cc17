"""Order-entry engine top: corners of the persist timer rule."""

import random
import cocotb
from cocotb.triggers import RisingEdge

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add, seq_diff, seq_lt
from tb.oe_env import REPORT_LAG, cycle_now, start_env
from tb.oe_frames import Arrivals, frames_of, tcp_header, wire_free

ACK_ONLY = 0x10
# From a control frame falling due on an idle transmitter to its /S/
START_SLACK = 8
# A 64-byte frame with its preamble and the shortest gap, in cycles
CONTROL_SLOT = 21
CROWD = tuple(range(1, 8))


def payload(n, fill=0):
    return bytes((fill + 11 * i + 3) & 0xFF for i in range(n))


# Registers and limits
async def timers(env, rto=20000, persist=1, tick=1):
    await env.reg_write(REG["TICK_PERIOD"], tick)
    await env.reg_write(REG["PERSIST_TIME"], persist)
    await env.reg_write(REG["RTO_INIT"], rto)


def persist_limit(env):
    """Latest expiry of a persist timer after its condition began, in cycles."""
    regs = env.model.regs
    return (regs["PERSIST_TIME"] + 1) * regs["TICK_PERIOD"] + M.TIMER_SCAN


def probe_deadline(env, began, probe):
    """Latest /S/ of a probe whose condition began at edge began, with nothing else due on
    the transmitter: the expiry bound, then any frame on the wire, then the scheduler."""
    return wire_free(env, began + persist_limit(env), probe) + START_SLACK


def check_probe(env, began, probe, what, walked=None):
    """Log how late the probe was and fail it past the Timers bound."""
    late = probe.start_cycle - began
    deadline = probe_deadline(env, began, probe)
    regs = env.model.regs
    text = "%s: probe /S/ at edge %d, %d cycles after the condition began at edge %d, %d " \
        "past PERSIST_TIME. Bound edge %d (expiry allowance %d cycles, wire free from %d)" % (
            what, probe.start_cycle, late, began,
            late - regs["PERSIST_TIME"] * regs["TICK_PERIOD"], deadline, persist_limit(env),
            wire_free(env, began, probe))
    if walked is not None:
        text += ", look-up walk of %d messages at three cycles each %d cycles" % (walked,
                                                                               3 * walked)
    env.log.info(text)
    if probe.start_cycle > deadline:
        env.error("%s: probe %d cycles after the condition began, %d past the bound" % (
            what, late, probe.start_cycle - deadline))
    return late


# Peer behaviour
def hold_window(peer, value):
    """Advertise exactly value from now on, whatever the peer holds."""
    peer.window = lambda: value


class Mute:
    """Loses the peer's own acknowledgements on the way to the engine while on. Segments
    the test builds with peer.raw still arrive."""

    def __init__(self, peer):
        self.on = False
        original = peer.due

        def due(edge):
            frames = original(edge)
            if not self.on:
                return frames
            return [f for f in frames if f.what.startswith("raw")]

        peer.due = due


# What the engine sent
def probes(env, conn, since=0, until=None):
    """Zero-window probes to conn's peer. Every message and partial acknowledgement in
    these tests is an even number of bytes, so SND.PTR keeps the parity of ISS + 1 and a
    segment without data at SND.NXT - 1 has the other one."""
    first = seq_add(env.model.conns[conn].iss, 1)
    return [(frame, header) for frame, header in frames_of(env, env.peers[conn], since, until)
            if header is not None and header[2] == ACK_ONLY and header[4] == 0
            and seq_diff(header[0], first) % 2 == 1]


def resend_started(env, m):
    """The frame on the wire is a resend of m."""
    frame = env.monitor.current
    if frame is None or not m.frames or frame.start_cycle <= m.frames[0][0]:
        return False
    header = tcp_header(bytes(frame.raw[7:]))
    return bool(header) and header[0] == m.seq


def starts_of(env, m, since=0):
    """/S/ edges of m's data frames, the one on the wire included."""
    edges = [start for start, _, _ in m.frames if start >= since]
    frame = env.monitor.current
    if frame is not None and frame.start_cycle >= since and frame.start_cycle not in edges:
        header = tcp_header(bytes(frame.raw[7:]))
        if header and header[0] == m.seq and header[2] == 0x18 \
                and env._peer_of(bytes(frame.raw[7:])) is env.peers.get(m.conn):
            edges.append(frame.start_cycle)
    return edges


async def message(env, conn, length, tag, fill=0, **kwargs):
    assert length % 2 == 0, "odd lengths would hide probes"
    return await env.message(conn, payload(length, fill), tag=tag, **kwargs)


async def crowd(env, rounds, seed, tag=0x4000):
    """Back-to-back cut-through messages of 100 to 300 bytes on every crowd connection."""
    rng = random.Random(seed)
    sent = []
    for k in range(rounds):
        for conn in CROWD:
            size = 2 * rng.randrange(50, 151)
            sent.append(await message(env, conn, size, tag + len(sent), fill=k + conn))
    return sent


async def open_crowd(env):
    for conn in CROWD:
        await env.open(conn, capacity=65535)


def no_probes(env, conn, since, until=None, what=""):
    found = probes(env, conn, since, until)
    if found:
        frame, header = found[0]
        env.error("%s: %d zero-window probes on conn %d, the first at edge %d with seq 0x%x"
                  % (what, len(found), conn, frame.start_cycle, header[0]))


async def first_probe(env, conn, since, limit):
    await env.wait_for(lambda: probes(env, conn, since), "zero-window probe on conn %d" % conn,
                       limit)
    return probes(env, conn, since)[0][0]


def open_window(env, peer, value=65535):
    """Advertise value at once with an acknowledgement."""
    hold_window(peer, value)
    peer.owe_ack(cycle_now(), now=True)


async def counters_after_go_back(env, rto):
    """Every counter against the model, and RTO must read rto."""
    await env.check_counters()
    value = await env.counter("RTO")
    if value != rto:
        env.error("RTO reads %d after %d timeouts" % (value, rto))


async def held_long_enough(env, m, began, limit=3000):
    """Wait for m's first frame and fail the scenario unless m waited past the point where
    a running persist timer would have sent a probe."""
    await env.wait_for(lambda: m.frames, "frame of %r" % m, limit)
    held = m.frames[0][0] - began
    if held <= persist_limit(env) + START_SLACK + CONTROL_SLOT:
        env.error("%r left %d cycles after edge %d, too soon for a probe to be due" % (
            m, held, began))
    env.log.info("%r held %d cycles with nothing in flight" % (m, held))
    return held


# Go-back and an acknowledgement that passes SND.PTR
async def go_back(dut, seed, count, size, first, crowded):
    """count messages of size bytes go out on conn 0 under a window of 1,000 bytes and the
    peer's acknowledgements are lost, so the retransmission timeout sends SND.PTR back.
    The first resend reaches the peer, which acknowledges everything, past SND.PTR.
    Behind them wait a message of first bytes and one of 600, which together never fit."""
    window = 1000
    env = await start_env(dut, seed=seed, watchdog_cycles=40000)
    await env.setup()
    await timers(env, rto=1500, persist=1 if crowded else 64)
    if crowded:
        await open_crowd(env)
    peer = await env.open(0, capacity=window)
    hold_window(peer, window)
    arrivals = Arrivals(peer)
    mute = Mute(peer)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    mute.on = True
    flight = [await message(env, 0, size, k, fill=k) for k in range(count)]
    backlog = [await message(env, 0, first, 0x100, fill=40),
               await message(env, 0, 600, 0x101, fill=41)]
    msgs = [await env.settle(p) for p in flight]
    await env.wait_for(lambda: all(m.frames for m in msgs), "first frames", 3000)
    await env.wait_for(lambda: resend_started(env, msgs[0]), "resend after the timeout", 4000)
    busy = cocotb.start_soon(crowd(env, 4, seed)) if crowded else None
    mute.on = False
    end = msgs[-1].end_seq
    await env.wait_for(lambda: arrivals.first(lambda ack, _: ack == end, since),
                       "acknowledgement of every message", 1000)
    edge = arrivals.first(lambda ack, _: ack == end, since)

    # Resends chosen by then moved SND.PTR, the rest are passed by the acknowledgement
    resent = [m for m in msgs if len(starts_of(env, m)) >= 2 and starts_of(env, m)[1] <= edge]
    passed = count - len(resent)
    if passed < 2:
        env.error("only %d messages were left to resend when the acknowledgement arrived at "
                  "edge %d" % (passed, edge))
    no_probes(env, 0, since, edge, "data in flight")
    extra = await busy if crowded else []
    return env, peer, backlog, edge, passed, extra


@cocotb.test()
async def go_back_first_message_fits(dut):
    """Rule (Timers): the persist timer runs only while the message at SND.PTR does not fit
    the window. After the go-back, the acknowledgement passes SND.PTR, and the first message
    behind fits but waits behind other connections' first transmissions. No probe."""
    env, peer, backlog, edge, passed, extra = await go_back(dut, 61, count=4, size=150,
                                                            first=600, crowded=True)
    await held_long_enough(env, await env.settle(backlog[0]), edge)
    done = await env.reported(backlog + extra)
    assert all(m.reason == M.ACKED for m in done), done
    no_probes(env, 0, 0, None, "first message fits")
    await counters_after_go_back(env, 1)
    await env.finish(counters=False)


async def go_back_too_long(dut, seed, count, size):
    env, peer, backlog, edge, passed, _ = await go_back(dut, seed, count=count, size=size,
                                                        first=1200, crowded=False)
    probe = await first_probe(env, 0, edge, 2000)
    check_probe(env, edge, probe, "go-back, acknowledgement past %d messages" % passed,
                walked=passed + 1)
    b1 = await env.settle(backlog[0])
    if b1.frames:
        env.error("%r sent into a window of 1,000 bytes" % b1)
    await env.until(probe.end_cycle + 1)
    open_window(env, peer)
    done = await env.reported(backlog)
    assert all(m.reason == M.ACKED for m in done), done
    await counters_after_go_back(env, 1)
    await env.finish(counters=False)


@cocotb.test()
async def go_back_first_message_too_long(dut):
    """Rule (Timers): with nothing in flight and the message at SND.PTR outside the window,
    a probe goes within one tick and 40 cycles after PERSIST_TIME ticks. Four messages of
    150 bytes are in flight, and the 1,200-byte message behind them is longer than the
    window."""
    await go_back_too_long(dut, 62, count=4, size=150)


@cocotb.test()
async def go_back_long_walk(dut):
    """Rule (Timers): as above, but 24 messages of 24 bytes are in flight, so the
    acknowledgement passes SND.PTR by about twenty messages and the connection unit's
    look-up walks them before the timer may start."""
    await go_back_too_long(dut, 73, count=24, size=24)


# A partial acknowledgement after the go-back
async def partial_ack(dut, seed, first, crowded):
    """Three messages of 300 bytes are in flight on conn 0 under a window of 1,000 bytes,
    the peer's acknowledgements are lost and the timeout sends SND.PTR back. During the
    first resend the peer acknowledges 100 bytes of the third message, which moves SND.PTR
    into it. The rest of that message is in flight, so only the retransmission timer may
    run, and the message goes again whole. Once the peer acknowledges it, a message of first
    bytes waits at SND.PTR with one of 400 behind, and the two never fit together."""
    window = 1000
    env = await start_env(dut, seed=seed, watchdog_cycles=40000)
    await env.setup()
    await timers(env, rto=1500, persist=1 if crowded else 64)
    if crowded:
        await open_crowd(env)
    peer = await env.open(0, capacity=window)
    hold_window(peer, window)
    arrivals = Arrivals(peer)
    mute = Mute(peer)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    mute.on = True
    flight = [await message(env, 0, 300, k, fill=k) for k in range(3)]
    backlog = [await message(env, 0, first, 0x100, fill=40),
               await message(env, 0, 400, 0x101, fill=41)]
    msgs = [await env.settle(p) for p in flight]
    await env.wait_for(lambda: all(m.frames for m in msgs), "first frames", 3000)
    await env.wait_for(lambda: resend_started(env, msgs[0]), "resend after the timeout", 4000)
    busy = cocotb.start_soon(crowd(env, 4, seed)) if crowded else None

    middle = seq_add(msgs[2].seq, 100)
    peer.raw(cycle_now(), "A", peer.snd_nxt, ack=middle, window=window)
    await env.wait_for(lambda: arrivals.first(lambda ack, _: ack == middle, since),
                       "partial acknowledgement", 600)
    partial = arrivals.first(lambda ack, _: ack == middle, since)
    if any(start <= partial for start in starts_of(env, msgs[1])[1:]):
        env.error("the second message was resent before the partial acknowledgement at edge "
                  "%d, which then did not pass SND.PTR" % partial)

    # The third message goes again from its first byte
    third = msgs[2]
    await env.wait_for(lambda: len(starts_of(env, third)) >= 2, "resend of %r" % third, 2000)
    mute.on = False
    await env.wait_for(lambda: arrivals.first(lambda ack, _: ack == third.end_seq, since),
                       "acknowledgement of the third message", 1000)
    edge = arrivals.first(lambda ack, _: ack == third.end_seq, since)
    no_probes(env, 0, since, edge, "rest of a message in flight")
    return env, peer, msgs, backlog, edge, busy


@cocotb.test()
async def partial_ack_first_message_fits(dut):
    """Rule (Timers): the persist timer needs nothing in flight, and then it tests the
    message at SND.PTR alone. A partial acknowledgement leaves SND.PTR inside a message
    whose rest is in flight, which is resent whole. After the full acknowledgement the
    950-byte message at SND.PTR fits, waits behind other connections, and no probe goes."""
    env, peer, msgs, backlog, edge, busy = await partial_ack(dut, 63, first=950, crowded=True)
    await held_long_enough(env, await env.settle(backlog[0]), edge)
    extra = await busy
    done = await env.reported(backlog + extra)
    assert all(m.reason == M.ACKED for m in done), done
    third = msgs[2]
    assert len(third.frames) == 2 and third.frames[1][2], third.frames
    no_probes(env, 0, 0, None, "first message fits after a partial acknowledgement")
    await counters_after_go_back(env, 1)
    await env.finish(counters=False)


@cocotb.test()
async def partial_ack_first_message_too_long(dut):
    """Rule (Timers): as above, but the 1,100-byte message at SND.PTR is longer than the
    window, so once the rest of the partly acknowledged message is acknowledged a probe
    must go within the bound."""
    env, peer, msgs, backlog, edge, _ = await partial_ack(dut, 64, first=1100, crowded=False)
    probe = await first_probe(env, 0, edge, 2000)
    check_probe(env, edge, probe, "after a partial acknowledgement")
    open_window(env, peer)
    done = await env.reported(backlog)
    assert all(m.reason == M.ACKED for m in done), done
    await counters_after_go_back(env, 1)
    await env.finish(counters=False)


# A gate reject that removes the messages behind SND.PTR
async def admit_all(env, conn, lengths, tag):
    return [await message(env, conn, length, tag + k, fill=tag + k)
            for k, length in enumerate(lengths)]


async def gate_rewind(dut, seed, first):
    """Under a window of 1,000 bytes a message of 900 bytes goes, and two of 200 wait
    behind SND.PTR. The gate takes the first frame off the wire, so the peer never sees it,
    and its reject removes all three, leaving nothing in flight. Right after it a message
    of first bytes and one of 600 are admitted at the rewound sequence numbers. They wait
    for the gate's window because they reuse them, and they never fit together."""
    window = 1000
    env = await start_env(dut, seed=seed, watchdog_cycles=30000)
    await env.setup()
    await env.reg_write(REG["CTRL"], 1)
    await env.reg_write(REG["GATE_WINDOW"], 200)
    fits = first <= window
    await timers(env, persist=1 if fits else 64)
    peer = await env.open(0, session=3, capacity=window)
    hold_window(peer, window)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    target = env.model.conns[0].snd_nxt
    taken = []

    def gate(frame, body):
        header = tcp_header(body)
        if header and header[4] and not taken and header[0] == target:
            taken.append(frame)
            return True
        return False

    env.gate_hold[0] = gate
    old = await admit_all(env, 0, (900, 200, 200), 0)
    await env.wait_for(lambda: taken, "the gate taking the first frame", 600)
    await env.until(max(taken[0].end_cycle, cycle_now()) + 4)
    assert await env.gate_reject(3, target) == "rewind"
    new = [await message(env, 0, first, 0x10, fill=20),
           await message(env, 0, 600, 0x11, fill=21)]
    n1 = await env.settle(new[0])
    assert n1.seq == target, n1
    no_probes(env, 0, since, n1.edge, "before the re-admission")

    if fits:
        await held_long_enough(env, n1, n1.edge)
    else:
        probe = await first_probe(env, 0, n1.edge, 2000)
        check_probe(env, n1.edge, probe, "re-admission after a gate reject")
        if n1.frames:
            env.error("%r sent into a window of 1,000 bytes" % n1)
        await env.until(probe.end_cycle + 1)
        open_window(env, peer)
    done = await env.reported(old + new)
    assert [m.reason for m in done] == [M.GATE_REJECTED, M.BEHIND_REJECT, M.BEHIND_REJECT,
                                        M.ACKED, M.ACKED], done
    if fits:
        no_probes(env, 0, 0, None, "re-admitted message fits")
    await env.finish()


@cocotb.test()
async def gate_reject_first_message_fits(dut):
    """Rule (Timers, Gate rejects): after a rewind the message at SND.PTR is the first one
    admitted again. It fits and is held for the gate, and no probe may go."""
    await gate_rewind(dut, 65, first=600)


@cocotb.test()
async def gate_reject_first_message_too_long(dut):
    """Rule (Timers): the first message admitted after the rewind is longer than the window,
    so a probe must go within the bound of its admission."""
    await gate_rewind(dut, 66, first=1200)


# The peer moves its window
@cocotb.test()
async def window_shrinks_and_grows(dut):
    """Rule (Timers): the timer follows the window. A 1,400-byte message without a sum sits
    at SND.PTR while its payload arrives. It fits a window of 2,000 bytes until the peer
    advertises 1,000, and then a probe must go within the bound. When the window grows back
    the probes stop and the message is sent. Then a message goes out with a second one
    behind, and the acknowledgement of the first moves the right edge back so that the
    second stops fitting. A probe follows within the bound, and sending resumes once the
    window grows."""
    env = await start_env(dut, seed=67, watchdog_cycles=30000)
    await env.setup()
    await timers(env, persist=64)
    peer = await env.open(0, capacity=2000)
    hold_window(peer, 2000)
    arrivals = Arrivals(peer)
    await env.drain()
    await env.tx_idle()

    # Shrink by a window update while the message is written
    since = cycle_now()
    writing = cocotb.start_soon(message(env, 0, 1400, 1, fill=1, supply_sum=False))
    await env.cycles(120)
    open_window(env, peer, 1000)
    await env.wait_for(lambda: arrivals.first(lambda _, wnd: wnd == 1000, since),
                       "window of 1,000", 300)
    shrunk = arrivals.first(lambda _, wnd: wnd == 1000, since)
    no_probes(env, 0, since, shrunk, "1,400 bytes in a window of 2,000")
    probe = await first_probe(env, 0, shrunk, 1000)
    check_probe(env, shrunk, probe, "window update to 1,000 bytes")
    await env.until(probe.end_cycle + 1)
    open_window(env, peer, 2000)
    await env.wait_for(lambda: arrivals.first(lambda _, wnd: wnd == 2000, probe.end_cycle),
                       "window of 2,000", 300)
    grown = arrivals.first(lambda _, wnd: wnd == 2000, probe.end_cycle)
    pending = await writing
    big, = await env.reported([pending])
    assert big.reason == M.ACKED and big.frames, big
    no_probes(env, 0, grown + START_SLACK, cycle_now(), "window grown back")

    # Shrink with the acknowledgement of the message in flight
    await env.tx_idle()
    mark = cycle_now()
    open_window(env, peer, 1000)
    await env.wait_for(lambda: arrivals.first(lambda _, wnd: wnd == 1000, mark),
                       "window of 1,000", 300)
    hold_window(peer, 300)
    ahead = await message(env, 0, 600, 2, fill=2)
    behind = await message(env, 0, 600, 3, fill=3)
    a = await env.settle(ahead)
    await env.wait_for(lambda: arrivals.first(lambda ack, _: ack == a.end_seq, since),
                       "acknowledgement of %r" % a, 600)
    acked = arrivals.first(lambda ack, _: ack == a.end_seq, since)
    probe = await first_probe(env, 0, acked, 1000)
    check_probe(env, acked, probe, "right edge moved back by an acknowledgement")
    b = await env.settle(behind)
    if b.frames:
        env.error("%r sent past the right edge" % b)
    await env.until(probe.end_cycle + 1)
    open_window(env, peer, 2000)
    done = await env.reported([ahead, behind])
    assert all(m.reason == M.ACKED for m in done), done
    await env.finish()


# Host messages and CLOSE_WAIT
async def host_message(env, conn, length, tag, fill=0):
    """Stage and send a host message and return the model's message."""
    assert length % 2 == 0, "odd lengths would hide probes"
    data = payload(length, fill)
    for k in range(0, length, 4):
        await env.reg_write(REG["HMSG_DATA"], int.from_bytes(data[k:k + 4].ljust(4, b"\0"),
                                                             "little"))
    await env.reg_write(REG["HMSG_SEND"], length | (conn << 12) | (tag << 16), expect_err=0)
    m = env.model.messages[-1]
    assert m.host and m.admitted and m.tag == tag, m
    return m


async def pop_host_reports(env, msgs):
    """Pop one host report for each message and check it is ACKED."""
    await env.wait_for(lambda: all(m.reason is not None for m in msgs), "host messages ended",
                       4000)
    await env.cycles(REPORT_LAG)
    for m in msgs:
        value = await env.reg_read(REG["HREP_POP"])
        want = m.tag | (m.conn << 16) | (M.ACKED << 20) | (1 << 31)
        if value != want:
            env.error("host report 0x%08x, 0x%08x expected for %r" % (value, want, m))


@cocotb.test()
async def host_message_fits(dut):
    """Rule (Timers): a host message at SND.PTR is tested like any other. A 600-byte host
    message is sent while other connections keep the transmitter busy, and a 600-byte
    source message is admitted behind it. The first fits a window of 1,000 bytes, the two
    together do not, and no probe may go while the host message waits."""
    env = await start_env(dut, seed=68, watchdog_cycles=40000)
    await env.setup()
    await timers(env, persist=1)
    await open_crowd(env)
    peer = await env.open(0, capacity=1000)
    hold_window(peer, 1000)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    busy = cocotb.start_soon(crowd(env, 5, 68))
    await env.cycles(200)
    h = await host_message(env, 0, 600, 0x51, fill=5)
    behind = await message(env, 0, 600, 0x52, fill=6)
    s = await env.settle(behind)
    await held_long_enough(env, h, s.edge)
    extra = await busy
    done = await env.reported([behind] + extra)
    assert all(m.reason == M.ACKED for m in done), done
    await pop_host_reports(env, [h])
    no_probes(env, 0, since, None, "host message fits")
    await env.finish()


@cocotb.test()
async def host_message_too_long(dut):
    """Rule (Timers): a 1,200-byte host message at SND.PTR is longer than the window of
    1,000 bytes, so a probe must go within the bound of its admission."""
    env = await start_env(dut, seed=69, watchdog_cycles=30000)
    await env.setup()
    await timers(env, persist=64)
    peer = await env.open(0, capacity=1000)
    hold_window(peer, 1000)
    await env.drain()
    await env.tx_idle()

    h = await host_message(env, 0, 1200, 0x61, fill=7)
    probe = await first_probe(env, 0, h.edge, 1000)
    check_probe(env, h.edge, probe, "host message of 1,200 bytes")
    if h.frames:
        env.error("%r sent into a window of 1,000 bytes" % h)
    await env.until(probe.end_cycle + 1)
    open_window(env, peer)
    await pop_host_reports(env, [h])
    await env.finish()


@cocotb.test()
async def close_wait(dut):
    """Rule (Timers): CLOSE_WAIT sends data, so the rule holds there. After the peer's FIN,
    28 messages of other connections are admitted, then a 600-byte message and a second
    one of 600 under a window of 1,000 bytes. The first waits for its class 1 turn and no
    probe may go. Then a 1,200-byte message is longer than the window, and a probe must go
    within the bound of its admission. Once the window opens the connection closes."""
    env = await start_env(dut, seed=70, watchdog_cycles=40000)
    await env.setup()
    await timers(env, persist=1)
    await open_crowd(env)
    peer = await env.open(0, capacity=1000)
    hold_window(peer, 1000)
    peer.send(b"", fin=True)
    c = env.model.conns[0]
    await env.wait_for(lambda: c.state == M.CLOSE_WAIT, "CLOSE_WAIT", 2000)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    extra = await crowd(env, 4, 70)
    pair = [await message(env, 0, 600, 0x71, fill=8), await message(env, 0, 600, 0x72, fill=9)]
    second = await env.settle(pair[1])
    await held_long_enough(env, await env.settle(pair[0]), second.edge)
    done = await env.reported(pair + extra)
    assert all(m.reason == M.ACKED for m in done), done
    no_probes(env, 0, since, None, "CLOSE_WAIT, first message fits")

    await env.tx_idle()
    await env.reg_write(REG["PERSIST_TIME"], 64)
    long = await message(env, 0, 1200, 0x73, fill=10)
    m = await env.settle(long)
    probe = await first_probe(env, 0, m.edge, 1000)
    check_probe(env, m.edge, probe, "CLOSE_WAIT, 1,200 bytes")
    await env.until(probe.end_cycle + 1)
    open_window(env, peer)
    done = await env.reported([long])
    assert done[0].reason == M.ACKED, done
    await env.command(0, M.CMD_CLOSE)
    await env.wait_for(lambda: c.state == M.CLOSED, "LAST_ACK to CLOSED", 2000)
    await env.finish()


# Small descriptor regions under a moving window
class UnaLog:
    """SND.UNA of a connection at every edge it changed, from the model."""

    def __init__(self, env, conn):
        self.env = env
        self.changes = []
        cocotb.start_soon(self._watch(conn))

    async def _watch(self, conn):
        last = None
        while True:
            await RisingEdge(self.env.dut.clk)
            una = self.env.model.conns[conn].snd_una
            if una != last:
                self.changes.append((cycle_now(), una))
                last = una

    def at(self, edge):
        value = None
        for changed, una in self.changes:
            if changed > edge:
                break
            value = una
        return value


def busy_since(env, edge, skip):
    """Start of the run of frames that kept the transmitter busy up to edge."""
    begin = edge
    moved = True
    while moved:
        moved = False
        for frame in env.tx_frames:
            if frame is not skip and frame.start_cycle < begin \
                    <= frame.end_cycle + 4 + START_SLACK:
                begin = frame.start_cycle
                moved = True
    return begin


def longest_unfit(c, end_seq, first, last):
    """Longest run of cycles in [first, last] in which SND.UNA + SND.WND was before
    end_seq."""
    before = [right for edge, right in c.edge_history if edge <= first]
    start = first if before and seq_lt(before[-1], end_seq) else None
    best = 0
    for edge, right in c.edge_history:
        if edge <= first:
            continue
        if edge > last:
            break
        fits = not seq_lt(right, end_seq)
        if start is not None and fits:
            best = max(best, edge - start)
            start = None
        elif start is None and not fits:
            start = edge
    if start is not None:
        best = max(best, last - start)
    return best


def unjustified(env, conn, una, probe):
    """Why a probe had no cause, or None. The timer may have run from PERSIST_TIME ticks
    and the expiry allowance before the transmitter was last free, and in that time one
    message at SND.UNA, which is SND.PTR with nothing in flight, must have been outside
    the window for PERSIST_TIME ticks less one."""
    c = env.model.conns[conn]
    regs = env.model.regs
    start = probe.start_cycle
    first = busy_since(env, start, probe) - START_SLACK - persist_limit(env)
    heads = {una.at(first)} | {value for edge, value in una.changes if first < edge <= start}
    held = [m for m in c.messages if m.admitted and not m.removed and m.seq in heads
            and m.edge <= start]
    if not held:
        return "no message at SND.UNA from edge %d" % first
    run = max(longest_unfit(c, m.end_seq, first, start) for m in held)
    if run < regs["PERSIST_TIME"] * regs["TICK_PERIOD"] - regs["TICK_PERIOD"]:
        return "%s outside the window for at most %d cycles from edge %d" % (held, run, first)
    return None


async def move_window(env, peer, seed, stop):
    """Advertise a new window of 300 to 2,400 bytes every 300 to 1,200 cycles."""
    rng = random.Random(seed)
    value = None
    while not stop:
        await env.cycles(rng.randrange(300, 1200))
        new = value
        while new == value:
            new = 2 * rng.randrange(150, 1201)
        value = new
        open_window(env, peer, value)


async def feed(env, conn, descriptors, count, seed):
    """count messages of 100 to 1,000 bytes, each admitted once a descriptor is free."""
    rng = random.Random(seed)
    c = env.model.conns[conn]
    sent = []
    for k in range(count):
        try:
            await env.wait_for(lambda: len(c.held) < descriptors,
                               "free descriptor on conn %d" % conn, 4000)
        except AssertionError:
            oldest = c.held[0]
            raise AssertionError("conn %d: no descriptor free for 4,000 cycles after %d "
                                 "messages, the oldest %r ended at edge %s and was never "
                                 "reported" % (conn, k, oldest, oldest.end_edge)) from None
        length = 2 * rng.randrange(50, 501)
        sent.append(await message(env, conn, length, (conn << 12) | k, fill=k))
    return sent


async def small_region(dut, seed, conn, log2, count):
    """count messages of 100 to 1,000 bytes on conn, whose message descriptor region has
    2**log2 descriptors, so each is freed and taken again at once. The peer advertises
    windows of 300 to 2,400 bytes that move at random every 300 to 1,200 cycles. Every
    probe must follow PERSIST_TIME ticks in which the message at SND.PTR was outside the
    window, and every message must be delivered in order. Nothing is lost and no timer
    other than the persist timer expires, so every message goes exactly once."""
    env = await start_env(dut, seed=seed, watchdog_cycles=400000)
    await env.setup()
    # A probe can wait behind a data frame of 1,000 bytes, and the model's own probe check
    # looks back PERSIST_TIME ticks from it, so they must cover that frame
    await timers(env, persist=400)
    regions = list(env.model.conns[conn].entry[6:])
    regions[1] = (conn * 64) | (log2 << 16)
    peer = await env.open(conn, regions=regions, capacity=2000)
    hold_window(peer, 2000)
    una = UnaLog(env, conn)
    await env.drain()

    since = cycle_now()
    stop = []
    cocotb.start_soon(move_window(env, peer, seed + 100, stop))
    sent = await feed(env, conn, 1 << log2, count, seed + 200)
    stop.append(True)
    open_window(env, peer)
    done = await env.reported(sent, limit=20000)
    assert all(m.reason == M.ACKED for m in done), [m for m in done if m.reason != M.ACKED]

    again = [m for m in done if len(m.frames) != 1]
    for m in again[:5]:
        env.error("%r sent %d times, at edges %s" % (m, len(m.frames),
                                                    [start for start, _, _ in m.frames]))
    found = probes(env, conn, since)
    bad = [(frame.start_cycle, why) for frame, why in
           ((frame, unjustified(env, conn, una, frame)) for frame, _ in found) if why]
    late = sum(1 for m in done if any(seq_lt(right, m.end_seq) for edge, right
                                      in env.model.conns[conn].edge_history
                                      if m.edge <= edge <= m.frames[0][0]))
    env.log.info("conn %d: %d messages, %d sent more than once, %d met a window they did "
                 "not fit, %d probes, %d without cause" % (conn, len(done), len(again), late,
                                                           len(found), len(bad)))
    if not found or not late:
        env.error("the windows never held a message back, so the test checked nothing")
    for start, why in bad[:10]:
        env.error("conn %d probe at edge %d: %s" % (conn, start, why))
    await env.finish()


@cocotb.test()
async def one_descriptor_region(dut):
    """Rule (Timers): no probe while the message at SND.PTR fits, and every message
    delivered in order, with a message descriptor region of one descriptor and a window
    that moves at random."""
    await small_region(dut, 71, conn=0, log2=0, count=300)


@cocotb.test()
async def two_descriptor_region(dut):
    """Rule (Timers): as above with two descriptors, so a second message often waits
    behind the one at SND.PTR and the two together do not fit."""
    await small_region(dut, 72, conn=1, log2=1, count=300)
