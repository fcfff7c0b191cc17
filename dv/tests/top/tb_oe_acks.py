"""Order-entry engine top: acknowledgements, window updates and probes the peer is owed."""

import cocotb

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add, seq_le
from tb.oe_env import cycle_now, start_env
from tb.oe_frames import frames_of, tcp_header

# A 64-byte frame with its preamble and the shortest gap, in cycles
CONTROL_SLOT = 21
SLACK = 8


def payload(n, fill=0):
    return bytes((fill + 13 * i + 5) & 0xFF for i in range(n))


async def on_the_wire(env, seq, limit=300):
    """Wait until the frame on the transmit port carries sequence number seq."""
    def started():
        frame = env.monitor.current
        header = frame is not None and tcp_header(bytes(frame.raw[7:]))
        return bool(header) and header[0] == seq
    await env.wait_for(started, "frame of seq 0x%x on the wire" % seq, limit)


def wait_bound(env):
    """Latest /T/ of an owed segment after it became due on an idle transmitter."""
    return env.model.regs["WAIT_BOUND"] + CONTROL_SLOT + SLACK


async def peer_view(env, peer, condition, since, what, limit):
    """Wait for the first good frame at the peer whose (ack, window) meets condition, and
    return the edge of its /T/, or None."""
    def seen():
        return any(edge >= since and condition(ack, window) for edge, ack, window in peer.views)
    try:
        await env.wait_for(seen, what, limit)
    except AssertionError:
        return None
    return next(edge for edge, ack, window in peer.views
                if edge >= since and condition(ack, window))


@cocotb.test()
async def window_counts_the_acknowledged_segment(dut):
    """The consumer is never ready and the peer sends 100-byte segments, each after the
    last one's acknowledgement and inside the window it advertised. Every acknowledgement
    advertises the window with its own segment counted, down to 0 at the 32nd."""
    env = await start_env(dut, seed=51)
    env.cons_ready_prob = 0.0
    await env.setup()
    peer = await env.open(0)
    peer.manual = True
    c = env.model.conns[0]
    rows, descriptors = c.region("RXB")[1], c.region("RSEG")[1]
    assert (rows, descriptors) == (512, 32)
    size = 100
    peer.send(payload(size * (descriptors + 2)))
    await env.drain()

    windows = []
    for k in range(descriptors + 2):
        end = seq_add(peer.snd_nxt, size)
        right = seq_add(peer.dut_ack, peer.dut_wnd)
        if not seq_le(end, right):
            break
        since = cycle_now()
        peer.segment(since, size * k, size)
        edge = await peer_view(env, peer, lambda ack, window: ack == end, since,
                               "acknowledgement of segment %d" % (k + 1), 600)
        if edge is None:
            env.error("segment %d, inside the advertised window, was not acknowledged"
                      % (k + 1))
            break
        await env.cycles(4)

        # No delivery, so the model's window is exact
        used = k + 1
        want = 0 if used >= descriptors else 8 * (rows - used * M.rows_of(size))
        if c.rcv_wnd() != want:
            env.error("model RCV.WND %d after %d segments, %d worked out" % (c.rcv_wnd(),
                                                                            used, want))
        sent = [window for _, ack, window in peer.views if ack == end]
        windows.append(sent[0])
        if any(window != want for window in sent):
            env.error("acknowledgement of segment %d advertised %s, not %d" % (used, sent, want))

    if len(windows) != descriptors or windows[-1] != 0:
        env.error("%d segments taken, windows advertised %s" % (len(windows), windows))
    env.cons_ready_prob = 1.0
    await env.finish()


async def ack_after_a_poisoned_frame(dut, seed, cancel):
    """10 bytes from the peer arrive while a 300-byte message is on the wire. The
    speculative message admitted during it goes next with the acknowledgement and leaves
    poisoned, by a cancel or at MAX_FRAME. The acknowledgement must still reach the peer."""
    env = await start_env(dut, seed=seed)
    await env.setup()
    await env.reg_write(REG["MAX_FRAME"], 400)
    peer = await env.open(0)
    peer.manual = True
    peer.send(payload(10, seed))
    target = seq_add(peer.snd_nxt, 10)
    await env.drain()
    await env.tx_idle()

    since = cycle_now()
    long = cocotb.start_soon(env.message(0, payload(300), tag=1))
    await env.wait_for(lambda: env.monitor.current is not None, "300-byte frame", 50)
    peer.segment(cycle_now(), 0, 10)
    spec = await env.message(0, payload(20, 1), tag=2, spec=True, group=1)
    first = await long
    m = await env.settle(spec)
    await on_the_wire(env, m.seq)
    if cancel:
        await env.cycles(30)
        await env.resolve(1, False)
    await env.wait_for(lambda: m.frames, "end of the speculative frame", 600)
    frame, header = next((f, h) for f, h in frames_of(env, peer, since)
                         if f.start_cycle == m.frames[0][0])

    # The poisoned frame carried the acknowledgement, and nothing good did before it
    if m.frames[0][2] or header[1] != target:
        env.error("speculative frame good %d with ack 0x%x, acknowledgement 0x%x expected" % (
            m.frames[0][2], header[1], target))
    early = [edge for edge, ack, _ in peer.views if edge >= since and ack == target
             and edge <= frame.end_cycle]
    if early:
        env.error("the 10 bytes were acknowledged at edge %d, before the poisoned frame" %
                  early[0])

    edge = await peer_view(env, peer, lambda ack, window: ack == target, frame.end_cycle,
                           "acknowledgement", 1500)
    if edge is None:
        env.error("the 10 bytes are not acknowledged 1,500 cycles after the poisoned frame "
                  "ended at edge %d" % frame.end_cycle)
    elif edge > frame.end_cycle + wait_bound(env):
        env.error("the 10 bytes acknowledged at edge %d, %d cycles after the poisoned frame"
                  % (edge, edge - frame.end_cycle))
    msgs = await env.reported([first, spec])
    reason = M.CANCELLED if cancel else M.RESOLVE_TIMEOUT
    assert [x.reason for x in msgs] == [M.ACKED, reason], msgs
    await env.finish()


@cocotb.test()
async def ack_after_a_cancelled_frame(dut):
    await ack_after_a_poisoned_frame(dut, 52, cancel=True)


@cocotb.test()
async def ack_after_a_resolve_timeout(dut):
    await ack_after_a_poisoned_frame(dut, 53, cancel=False)


@cocotb.test()
async def window_update_after_a_cancelled_frame(dut):
    """The peer fills the window to under the send limit with the consumer held. The
    consumer is released while a 300-byte frame is on the wire, and the speculative frame
    that goes next carries the opened window but is cancelled. The update must still
    reach the peer."""
    env = await start_env(dut, seed=54)
    env.cons_ready_prob = 0.0
    await env.setup()
    peer = await env.open(0)
    peer.manual = True
    c = env.model.conns[0]
    size, count = 100, 27
    peer.send(payload(size * count, 3))
    now = cycle_now()
    for k in range(count):
        peer.segment(now, size * k, size)
    target = peer.snd_nxt
    await env.wait_for(lambda: peer.dut_ack == target, "acknowledgement of every segment",
                       3000)
    await env.tx_idle()
    threshold = c.update_threshold
    assert c.rcv_wnd() == 8 * (512 - count * M.rows_of(size)) < threshold, c.rcv_wnd()
    if peer.dut_wnd >= threshold:
        env.error("peer's view of the window is %d before the release" % peer.dut_wnd)

    since = cycle_now()
    long = cocotb.start_soon(env.message(0, payload(300), tag=1))
    await env.wait_for(lambda: env.monitor.current is not None, "300-byte frame", 50)
    env.cons_ready_prob = 1.0
    spec = await env.message(0, payload(20, 1), tag=2, spec=True, group=1)
    first = await long
    m = await env.settle(spec)
    await on_the_wire(env, m.seq)
    await env.cycles(30)
    await env.resolve(1, False)
    await env.wait_for(lambda: m.frames, "end of the speculative frame", 600)
    frame, header = next((f, h) for f, h in frames_of(env, peer, since)
                         if f.start_cycle == m.frames[0][0])
    if m.frames[0][2] or header[3] < threshold:
        env.error("speculative frame good %d with window %d, at least %d expected" % (
            m.frames[0][2], header[3], threshold))

    edge = await peer_view(env, peer, lambda ack, window: window >= threshold, since,
                           "window update", 1500)
    if edge is None:
        env.error("no window of at least %d reached the peer in 1,500 cycles after the "
                  "poisoned frame ended at edge %d; the peer's view is %d and RCV.WND %d" % (
                      threshold, frame.end_cycle, peer.dut_wnd, c.rcv_wnd()))
    elif edge > frame.end_cycle + wait_bound(env):
        env.error("window update reached the peer at edge %d, %d cycles after the poisoned "
                  "frame" % (edge, edge - frame.end_cycle))
    msgs = await env.reported([first, spec])
    assert [x.reason for x in msgs] == [M.ACKED, M.CANCELLED], msgs
    await env.finish()


@cocotb.test()
async def window_update_of_a_small_region(dut):
    """A 1,024-byte receive region can never open to the send limit of 1,460, so its
    window update is owed at half the region. The peer fills it with 128-byte segments,
    then the consumer takes everything."""
    env = await start_env(dut, seed=55)
    env.cons_ready_prob = 0.0
    await env.setup()
    regions = list(env.model.conns[2].entry[6:])
    regions[2] = 1024 | (7 << 16)
    peer = await env.open(2, regions=regions, mss=1460)
    peer.manual = True
    c = env.model.conns[2]
    assert c.send_limit == 1460 and c.update_threshold == 512
    size = 128
    peer.send(payload(1024, 7))
    await env.drain()

    taken = 0
    while taken < 1024 // size:
        end = seq_add(peer.snd_nxt, size)
        if not seq_le(end, seq_add(peer.dut_ack, peer.dut_wnd)):
            break
        since = cycle_now()
        peer.segment(since, size * taken, size)
        edge = await peer_view(env, peer, lambda ack, window: ack == end, since,
                               "acknowledgement", 600)
        if edge is None:
            env.error("segment %d inside the advertised window not acknowledged" % taken)
            break
        taken += 1
    await env.tx_idle()
    assert c.rcv_wnd() == 1024 - size * taken and peer.dut_wnd < 512, (c.rcv_wnd(),
                                                                       peer.dut_wnd)

    # RCV.WND reaches 512 with the delivery of the fourth segment
    released = cycle_now()
    env.cons_ready_prob = 1.0
    await env.wait_for(lambda: len(c.delivered) == size * taken, "delivery", 1500)
    needed = -(-(512 - (1024 - size * taken)) // size)
    crossing = c.rx_segments[needed - 1].delivered_edge
    edge = await peer_view(env, peer, lambda ack, window: window >= 512, released,
                           "window update", 3000)
    if edge is None:
        env.error("no window of at least 512 reached the peer in 3,000 cycles after the "
                  "consumer took the region; the peer's view is %d and RCV.WND %d" % (
                      peer.dut_wnd, c.rcv_wnd()))
    elif edge > crossing + wait_bound(env):
        env.error("window update reached the peer at edge %d, %d cycles after RCV.WND "
                  "reached 512" % (edge, edge - crossing))
    await env.finish()


@cocotb.test()
async def no_probe_while_the_message_is_written(dut):
    """A 1,400-byte message without a supplied sum is ready only at its last word, more
    than PERSIST_TIME after its first beat. It fits the peer's window, so the persist
    timer must not run and no probe may go before the message's own frame."""
    env = await start_env(dut, seed=56)
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 1)
    await env.reg_write(REG["PERSIST_TIME"], 100)
    # The 1,400-byte frame lasts longer than the default timeout at one cycle a tick
    await env.reg_write(REG["RTO_INIT"], 4000)
    peers = {0: await env.open(0, capacity=65535), 1: await env.open(1, capacity=1516)}
    await env.drain()
    for conn, window in ((0, 65535), (1, 1516)):
        peer = peers[conn]
        await env.tx_idle()
        c = env.model.conns[conn]
        if c.snd_wnd != window:
            env.error("conn %d SND.WND %d before the message, %d expected" % (conn, c.snd_wnd,
                                                                          window))
        sent = await env.message(conn, payload(1400, conn), tag=conn, supply_sum=False)
        m, = await env.reported([sent])
        assert m.reason == M.ACKED and m.frames, m
        probes = [(f.start_cycle, h) for f, h in frames_of(env, peer, sent.taken)
                  if f.start_cycle < m.frames[0][0] and h[4] == 0]
        if probes:
            env.error("conn %d window %d: %d segments without data between the first beat "
                      "at edge %d and the message's frame at %d, the first at %d with seq "
                      "0x%x" % (conn, window, len(probes), sent.taken, m.frames[0][0],
                                probes[0][0], probes[0][1][0]))
    await env.finish()
