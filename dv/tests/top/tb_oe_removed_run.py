"""Order-entry engine top: a backlog message behind a long run of removed descriptors."""

import cocotb

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add
from tb.oe_env import cycle_now, start_env
from tb.oe_frames import frames_of, wire_free
from tb.oe_peer import fcs_state

GROUP = 3
# Long enough that the peer acknowledges only when the test tells it to
HELD = 1 << 30
WAIT_BOUND = 100
# From a frame falling due at a boundary to its /S/: the choice, the transmitter's first
# stage and the stale cycles of a transmit event on its way to the connection unit
START_SLACK = 8
# The parser, receive and connection unit registers between a segment's /T/ and the
# acknowledgement it owes
APPLY = 8
# Two descriptor reads and one look-up find the message at SND.PTR (Backlog reads)
SEARCH = 13
# Conn 8's message and segment come this long after M1's /S/, by the size of the run
LATER = {60: 200, 400: 400}
RESET_RING = 64
# A run too long for the reset ring: conn 0 gets 512 descriptors at 0, conn 8 keeps 64 at
# 512, and the rest get 32 each above it
WIDE = 9
NARROW = 5
NARROW_BASE = 576
KEPT = 8


def payload(n, fill=0):
    return bytes((fill + 29 * i + 3) & 0xFF for i in range(n))


# Peer behaviour
def hold_window(peer, value):
    peer.window = lambda: value


def acknowledge(peer, window):
    hold_window(peer, window)
    peer.owe_ack(cycle_now(), now=True)


# Registers and regions
async def engine(dut, seed):
    env = await start_env(dut, seed=seed, watchdog_cycles=40000)
    env.rep_ready_prob = 1.0
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 1)
    await env.reg_write(REG["RTO_INIT"], 20000)
    await env.reg_write(REG["RTO_MAX"], 40000)
    await env.reg_write(REG["RETRY_LIMIT"], 8)
    await env.reg_write(REG["WAIT_BOUND"], WAIT_BOUND)
    return env


async def wide_region(env):
    """Give conn 0 half the descriptor store and squeeze every other connection but
    conn 8 into 32 descriptors above conn 8's region, so that no regions overlap."""
    others = [conn for conn in range(M.CONNS) if conn not in (0, KEPT)]
    for index, conn in enumerate(others):
        regions = list(env.model.conns[conn].entry[6:])
        regions[1] = (NARROW_BASE + (index << NARROW)) | (NARROW << 16)
        await env.write_entry(conn, env.entry(conn, regions=regions))
    regions = list(env.model.conns[0].entry[6:])
    regions[1] = WIDE << 16
    await env.write_entry(0, env.entry(0, regions=regions))
    assert env.model.conns[0].region("MDESC") == (0, 1 << WIDE)


# Frames on both ports
def watch_receive(env):
    """Keep every frame the bench puts on the receive pins, for its first word's cycle."""
    sent = []
    original = env.send_frame

    def send_frame(data, **kwargs):
        rx = original(data, **kwargs)
        sent.append(rx)
        return rx

    env.send_frame = send_frame
    return sent


def first_frame(env, peer, since, condition):
    for frame, header in frames_of(env, peer, since):
        if header is not None and fcs_state(bytes(frame.raw[7:])) == "good" \
                and condition(header):
            return frame
    return None


def frame_at(env, start):
    return next(f for f in env.tx_frames if f.start_cycle == start)


def idle_limit(env, due, skip):
    """Latest /S/ of a frame due from edge due if the wire never idles while it waits:
    every frame sent meanwhile must follow the last one's end within START_SLACK."""
    free = due
    for frame in sorted(env.tx_frames, key=lambda f: f.start_cycle):
        if frame is not skip and frame.start_cycle <= free + START_SLACK \
                and free <= frame.end_cycle + 3:
            free = frame.end_cycle + 4
    return free + START_SLACK


async def wait_or_none(env, condition, what, limit):
    try:
        await env.wait_for(condition, what, limit)
    except AssertionError:
        env.error("%s: not seen within %d cycles" % (what, limit))
        return False
    return True


@cocotb.test()
@cocotb.parametrize(n=[60, 400])
async def message_behind_a_removed_run(dut, n):
    """Rules (Scheduling, Latency): F (100 bytes) fills conn 0's window. M1 (60 bytes),
    n one-byte messages of group 3, a cancel of the group and M2 (60 bytes) wait behind
    it, so n removed descriptors lie between M1 and M2. F is acknowledged with a window of
    65,535, and M1 leaves at T. M2 must leave at the first frame boundary after M1's
    frame. Later, with the wire idle, conn 8 gets an 8-byte message, which must leave
    within 4 cycles of its first beat, and 20 bytes from its peer, whose acknowledgement
    must leave within the wait bound and never behind an idle wire. n = 400 gives conn 0
    a region of 512 descriptors. None of the bounds depends on n."""
    env = await engine(dut, 91)
    if n + 3 > RESET_RING:
        await wide_region(env)
    peer = await env.open(0, capacity=100)
    hold_window(peer, 100)
    other = await env.open(KEPT)
    other.manual = True
    other.send(payload(20, 8))
    target = seq_add(other.snd_nxt, 20)
    received = watch_receive(env)
    await env.drain()
    await env.tx_idle()

    # F fills the window, and the peer holds its acknowledgement
    peer.ack_delay = HELD
    first = await env.message(0, payload(100, 1), tag=0x100)
    f = await env.settle(first)
    await env.wait_for(lambda: f.frames, "F on the wire", 400)
    await env.until(frame_at(env, f.frames[0][0]).end_cycle + 20)

    # M1, the run to be removed, the cancel and M2
    ones = await env.message(0, payload(60, 2), tag=0x101)
    gone = [await env.message(0, payload(1, k), tag=0x200 + k, spec=True, group=GROUP)
            for k in range(n)]
    await env.cycles(5)
    await env.resolve(GROUP, commit=False)
    await env.cycles(10)
    last = await env.message(0, payload(60, 3), tag=0x102)
    m1, m2 = await env.settle(ones), await env.settle(last)
    removed = [await env.settle(p) for p in gone]
    assert all(m.reason == M.CANCELLED for m in removed), removed
    assert m2.seq == m1.end_seq, "M2 at 0x%x, M1 ends at 0x%x" % (m2.seq, m1.end_seq)
    assert not m1.frames and not m2.frames, "M1 or M2 sent while F fills the window"

    # F acknowledged, M1 leaves at T, and the peer holds M1's acknowledgement, so the
    # removed run stays in the ring until the figures are taken
    await env.cycles(20)
    acknowledge(peer, 65535)
    await env.wait_for(lambda: env.monitor.current is not None, "M1 on the wire", 400)
    start = env.monitor.current.start_cycle
    await env.wait_for(lambda: m1.frames, "end of M1", 400)
    if m1.frames[0][0] != start:
        env.error("the frame after F's acknowledgement at edge %d is not M1, which left at "
                  "%d" % (start, m1.frames[0][0]))
    m1_frame = frame_at(env, m1.frames[0][0])
    t = m1_frame.start_cycle

    # Conn 8 gets a message and 20 bytes at once, with the wire idle since M1's frame
    await env.until(t + LATER[n])
    since = cycle_now()
    busy = [frame.start_cycle for frame in env.tx_frames
            if frame.start_cycle > m1_frame.end_cycle
            and frame.start_cycle not in [edge for edge, _, _ in m2.frames]]
    if busy:
        env.error("frames other than M2 after M1's frame, at edges %s" % busy)
    sending = cocotb.start_soon(env.message(KEPT, payload(8, 9), tag=0x800))
    out = other.segment(since, 0, 20)
    await env.wait_for(lambda: any(rx.data == out.data for rx in received),
                       "conn 8's segment on the receive pins", 50)
    segment = next(rx for rx in received if rx.data == out.data)
    await segment.done.wait()
    arrived, ended = int(segment.start_cycle), int(segment.term_cycle)

    # Three figures
    limit = 6000
    seen = await wait_or_none(env, lambda: m2.frames, "M2's frame", limit)
    m2_start = m2.frames[0][0] if seen else None
    pending = await sending
    message = await env.settle(pending)
    seen = await wait_or_none(env, lambda: message.frames, "conn 8's message", limit)
    message_start = message.frames[0][0] if seen else None
    seen = await wait_or_none(
        env, lambda: first_frame(env, other, arrived, lambda header: header[1] == target),
        "acknowledgement of conn 8's segment", limit)
    ack = first_frame(env, other, arrived, lambda header: header[1] == target) \
        if seen else None
    env.log.info("n %d: M2 /S/ T + %s, conn 8's message first beat to /S/ %s, conn 8's "
                 "acknowledgement from the segment's first word %s" % (
                     n, None if m2_start is None else m2_start - t,
                     None if message_start is None else message_start - pending.taken,
                     None if ack is None else ack.start_cycle - arrived))

    # Scheduling: M2 is the only frame due when M1's frame ends, so it follows the
    # shortest gap of 12 to 15 bytes (Transmitted frames). Its search starts when M1 is
    # chosen and is over long before M1's 31 cycles on the wire
    if m2_start is not None:
        latest = max(wire_free(env, m1_frame.end_cycle), t + SEARCH) + START_SLACK
        if m2_start > latest:
            env.error("M2 left at T + %d, M1's frame ended at T + %d, bound T + %d" % (
                m2_start - t, m1_frame.end_cycle - t, latest - t))

    # Latency: idle transmitter, no backlog, and the window admits the message. M2 can
    # only be due by then if it missed its own boundary, which the check above shows
    if message_start is not None:
        taken = pending.taken
        busy = [frame.start_cycle for frame in env.tx_frames
                if frame.start_cycle != message_start and frame.start_cycle <= taken + 4
                and frame.end_cycle > taken]
        if busy:
            env.error("frames at edges %s around conn 8's first beat at edge %d, so the "
                      "transmitter was not idle" % (busy, taken))
        elif message_start - taken > 4:
            env.error("conn 8's message /S/ %d cycles after its first beat at edge %d on an "
                      "idle transmitter" % (message_start - taken, taken))

    # Scheduling: the acknowledgement goes within WAIT_BOUND of falling due and the
    # frame then on the wire. No other wait can pass the bound here. A connection still
    # finding its frame holds nothing back, so the acknowledgement never waits behind
    # an idle wire either
    if ack is not None:
        due = ended + 1 + APPLY
        bound = wire_free(env, due + WAIT_BOUND, ack) + START_SLACK
        latest = min(bound, idle_limit(env, due, ack))
        if ack.start_cycle > latest:
            env.error("conn 8's acknowledgement at edge %d, %d cycles after the segment's "
                      "first word at %d; due by edge %d, wait bound %d, latest %d" % (
                          ack.start_cycle, ack.start_cycle - arrived, arrived, due, bound,
                          latest))

    # Streams and reports
    peer.ack_delay = 8
    acknowledge(peer, 65535)
    done = await env.reported([first, ones, last, pending] + gone, limit=8000)
    reasons = [m.reason for m in done]
    if reasons != [M.ACKED] * 4 + [M.CANCELLED] * n:
        env.error("reports %s" % reasons[:8])
    want = payload(100, 1) + payload(60, 2) + payload(60, 3)
    if bytes(peer.stream) != want:
        env.error("conn 0's peer holds %d bytes, F, M1 and M2 are %d" % (len(peer.stream),
                                                                          len(want)))
    if bytes(other.stream) != payload(8, 9):
        env.error("conn 8's peer holds %r" % bytes(other.stream))
    if len(m2.frames) != 1 or not m2.frames[0][2]:
        env.error("M2 left in frames %s" % m2.frames)
    await env.finish()
