"""Order-entry engine top: the persist timer and zero-window probes."""

import random
import cocotb

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add, seq_lt
from tb.oe_env import LOCAL_MAC, cycle_now, start_env
from tb.oe_frames import tcp_header
from tb.oe_peer import Peer

# A 64-byte frame with its preamble and the shortest gap, in cycles
CONTROL_SLOT = 21
# Segment pipeline ahead of the connection unit, and a probe's way to /S/
SLACK = 16
PROBE = 0x10


def payload(n, fill=0):
    return bytes((fill + 29 * i + 7) & 0xFF for i in range(n))


class FixedWindowPeer(Peer):
    """A peer whose application reads at once, so it always advertises the same window."""

    def __init__(self, *args, fixed=1000, **kwargs):
        self.fixed = fixed
        super().__init__(*args, **kwargs)

    def window(self):
        return self.fixed


async def open_fixed(env, conn, window):
    await env.write_entry(conn, env.entry(conn))
    c = env.model.conns[conn]
    peer = FixedWindowPeer(env.model, conn, c.peer_ip, c.peer_port, c.peer_mac,
                           env.model.regs["LOCAL_IP"], c.local_port, LOCAL_MAC, fixed=window)
    env.peers[conn] = peer
    await env.command(conn, M.CMD_OPEN)
    await env.wait_for(lambda: peer.state == "established"
                       and env.model.conns[conn].state == M.ESTABLISHED,
                       "conn %d established" % conn, limit=3000)
    return peer


async def timers(env, tick, persist):
    await env.reg_write(REG["TICK_PERIOD"], tick)
    await env.reg_write(REG["PERSIST_TIME"], persist)
    # No data frame may outlast the retransmission timer at one cycle a tick
    await env.reg_write(REG["RTO_INIT"], 20000)


def probes_on_the_wire(env, peer, messages, since=0):
    """Start edges of the engine's zero-window probes to a peer: ACK only, no data, and
    the sequence number one before the end of an admitted message (SND.NXT - 1)."""
    ends = {m.end_seq for m in messages}
    found = []
    for frame in env.tx_frames:
        body = bytes(frame.raw[7:-4])
        if frame.start_cycle < since or env._peer_of(body) is not peer:
            continue
        header = tcp_header(body)
        if header and header[2] == PROBE and header[4] == 0 and seq_add(header[0], 1) in ends:
            found.append(frame.start_cycle)
    return found


def timer_bound(env):
    """Latest /S/ of a probe after the persist condition starts: the timer expires within
    one tick and 40 cycles after PERSIST_TIME ticks."""
    regs = env.model.regs
    return (regs["PERSIST_TIME"] + 1) * regs["TICK_PERIOD"] + M.TIMER_SCAN + SLACK


# The message at SND.PTR fits the window: no probe
async def fits_behind_busy_connections(dut, others, seed):
    env = await start_env(dut, seed=seed, watchdog_cycles=30000)
    env.rep_ready_prob = 1.0
    await env.setup()
    await timers(env, tick=1, persist=1)
    peer = await open_fixed(env, 0, 1000)
    for conn in range(1, others + 1):
        await env.open(conn, capacity=65535)
    await env.drain()
    c = env.model.conns[0]
    assert c.snd_wnd == 1000 and c.snd_una == c.snd_max == c.snd_nxt, \
        "conn 0 before the messages: SND.WND %d, %d bytes outstanding" % (
            c.snd_wnd, M.seq_diff(c.snd_nxt, c.snd_una))

    rng = random.Random(seed)
    busy = []
    for k in range(4):
        for conn in range(1, others + 1):
            busy.append(await env.message(conn, payload(rng.randint(100, 300), conn + k),
                                          tag=16 * conn + k))
    first = await env.message(0, payload(600, 1), tag=0xA)
    second = await env.message(0, payload(600, 2), tag=0xB)
    a, b = await env.settle(first), await env.settle(second)
    assert a.admitted and b.admitted and seq_lt(seq_add(a.seq, 1000), b.end_seq), (a, b)
    await env.reported(busy + [first, second], limit=4000 + 300 * len(busy))

    probes = probes_on_the_wire(env, peer, [a, b])
    env.log.info("A first beat %d, /S/ %d; B first beat %d, /S/ %d; probes %s" % (
        first.taken, a.frames[0][0], second.taken, b.frames[0][0], probes))
    # The case needs A to wait for its turn for longer than the persist time
    assert a.frames[0][0] - first.taken > timer_bound(env), \
        "A sent %d cycles after its first beat, no wait" % (a.frames[0][0] - first.taken)
    assert not probes, \
        "conn 0: %d zero-window probes at edges %s while the message at SND.PTR fits " \
        "the window of 1,000 (A first beat %d, /S/ %d; B /S/ %d)%s" % (
            len(probes), probes, first.taken, a.frames[0][0], b.frames[0][0],
            "".join("\n" + e for e in env.errors[:8]))
    assert a.reason == b.reason == M.ACKED, (a, b)
    assert bytes(peer.stream) == a.payload + b.payload, "conn 0 stream differs"
    await env.finish()


@cocotb.test()
async def no_probe_behind_seven_busy_connections(dut):
    """Messages A and B of 600 bytes on connection 0, behind 28 messages on connections 1
    to 7, with a window of 1,000. A fits the window while it waits for its turn and B fits
    once A is acknowledged, so the persist timer never runs and no probe is sent (Timers)."""
    await fits_behind_busy_connections(dut, 7, seed=61)


@cocotb.test()
async def no_probe_behind_fifteen_busy_connections(dut):
    """The same as no_probe_behind_seven_busy_connections with 60 messages on connections
    1 to 15 ahead of A and B."""
    await fits_behind_busy_connections(dut, 15, seed=62)


# The message at SND.PTR does not fit: probes until the window opens
async def probes_until_the_window_opens(env, peer, message, since, widen, count=4):
    """Check that probes start within the timer bound from edge since and repeat every
    PERSIST_TIME, then open the window with widen() and check that the message goes."""
    m = await env.settle(message)
    c = env.model.conns[m.conn]
    bound = timer_bound(env)
    period = env.model.persist_cycles()
    await env.wait_for(lambda: len(probes_on_the_wire(env, peer, [m], since)) >= count,
                       "%d probes" % count, since + count * bound + 400 - cycle_now())
    probes = probes_on_the_wire(env, peer, [m], since)
    env.log.info("persist from edge %d, probes at %s" % (since, probes))
    assert not m.frames, "%r sent into the window" % m
    assert probes[0] <= since + bound, \
        "first probe at edge %d, %d cycles after the persist timer started at %d, bound %d" % (
            probes[0], probes[0] - since, since, bound)
    for before, after in zip(probes, probes[1:]):
        assert period - SLACK <= after - before <= bound, \
            "probes at edges %d and %d, %d cycles apart, PERSIST_TIME is %d cycles" % (
                before, after, after - before, period)

    widen()
    await env.wait_for(lambda: not seq_lt(seq_add(c.snd_una, c.snd_wnd), m.end_seq),
                       "window open", 400)
    opened = cycle_now()
    await env.wait_for(lambda: m.frames, "frame of %r" % m, 2000)
    start = m.frames[0][0]
    assert opened - 1 <= start <= opened + env.model.regs["WAIT_BOUND"] + CONTROL_SLOT + SLACK, \
        "%r sent at edge %d, window open at %d" % (m, start, opened)
    done, = await env.reported([message])
    assert done.reason == M.ACKED, done
    # A probe owed when the window opened may still follow the message's frame
    late = probes_on_the_wire(env, peer, [m], opened)
    assert len(late) <= 1 and all(p <= m.frames[0][1] + CONTROL_SLOT + SLACK for p in late), \
        "probes at %s after the window opened at edge %d, %r sent at %d" % (
            late, opened, m, start)
    return probes


async def too_long_behind_nothing(dut, tick, persist, seed):
    env = await start_env(dut, seed=seed)
    await env.setup()
    await timers(env, tick, persist)
    peer = await open_fixed(env, 0, 500)
    await env.drain()
    await env.tx_idle()
    sent = await env.message(0, payload(600, 3), tag=1)

    def widen():
        peer.fixed = 1000
        peer.owe_ack(cycle_now(), now=True)
    await probes_until_the_window_opens(env, peer, sent, sent.taken + 1, widen)
    assert bytes(peer.stream) == sent.value.payload
    await env.finish()


@cocotb.test()
async def probe_while_the_message_exceeds_the_window(dut):
    """A 600-byte message behind nothing, window 500, TICK_PERIOD 10 and PERSIST_TIME 20.
    The message does not fit, so probes start within the timer bound of its admission and
    repeat every PERSIST_TIME until the window opens, and then the message is sent (Timers)."""
    await too_long_behind_nothing(dut, tick=10, persist=20, seed=63)


@cocotb.test()
async def probe_while_the_message_exceeds_the_window_fast_timer(dut):
    """probe_while_the_message_exceeds_the_window with TICK_PERIOD 1 and PERSIST_TIME 1."""
    await too_long_behind_nothing(dut, tick=1, persist=1, seed=64)


async def second_after_the_first(dut, tick, persist, seed):
    env = await start_env(dut, seed=seed)
    env.rep_ready_prob = 1.0
    await env.setup()
    await timers(env, tick, persist)
    peer = await env.open(0, capacity=1000)
    await env.drain()
    await env.tx_idle()
    first = await env.message(0, payload(600, 4), tag=1)
    second = await env.message(0, payload(600, 5), tag=2)
    a, = await env.reported([first])
    c = env.model.conns[0]
    assert a.reason == M.ACKED and c.snd_wnd < 600, \
        "%r, SND.WND %d after it, below 600 expected" % (a, c.snd_wnd)
    b = await env.settle(second)
    earlier = [p for p in probes_on_the_wire(env, peer, [a, b]) if p < a.end_edge]
    assert not earlier, "probes at %s before A was acknowledged at edge %d" % (
        earlier, a.end_edge)
    await probes_until_the_window_opens(env, peer, second, a.end_edge,
                                        lambda: peer.read(edge=cycle_now()))
    assert bytes(peer.stream) == a.payload + b.payload
    await env.finish()


@cocotb.test()
async def probe_after_the_first_message_is_acknowledged(dut):
    """Messages A and B of 600 bytes with a window of 1,000 whose peer does not read. A
    goes, and its acknowledgement leaves a window of 400, so B at SND.PTR does not fit.
    Probes start within the timer bound of that acknowledgement and repeat every
    PERSIST_TIME until the peer reads, and then B is sent (Timers). TICK_PERIOD 10 and
    PERSIST_TIME 20."""
    await second_after_the_first(dut, tick=10, persist=20, seed=65)


@cocotb.test()
async def probe_after_the_first_message_is_acknowledged_fast_timer(dut):
    """probe_after_the_first_message_is_acknowledged with TICK_PERIOD 1 and PERSIST_TIME 1."""
    await second_after_the_first(dut, tick=1, persist=1, seed=66)
