"""Order-entry engine behind the risk gate: orders rejected on the wire, rewinds and resends."""

import cocotb

from model import amb_oe_model as M
from model import amb_rg_model as RM
from model.amb_oe_model import REG, seq_add
from tb.oe_env import cycle_now, peer_ip
from tb.oe_rg_env import SystemEnv, data_frame_fields
from model.amb_rg_model import LIMIT
from tb.rg_env import BUY, SELL, cancel, heartbeat, layout_session, open_limit, order

GATE_WINDOW = 48

# Instruments (message value, index): open, small quantity limit, small open buy, restricted
FREE, SMALL_QTY, SMALL_OPEN, RESTRICTED = (1000, 10), (1001, 11), (1002, 12), (1003, 13)
INSTRUMENTS = [FREE, SMALL_QTY, SMALL_OPEN, RESTRICTED]
LIMITS = {
    SMALL_QTY[1]: open_limit(max_qty=50),
    SMALL_OPEN[1]: open_limit(max_open_buy=150),
    RESTRICTED[1]: open_limit(enable=False),
}


def gate_session(conn):
    """The gate's session for a connection: the peer's address and port, our port."""
    return layout_session(dst_addr=peer_ip(conn), dst_port=9000 + conn,
                          src_port=40000 + conn, tcp=True)


def orders(*items):
    """One engine message holding gate order messages back to back."""
    return b"".join(order(value, side, qty=qty) for value, side, qty in items)


def wrong_sum(payload):
    return (M.oc_sum(payload) + 1) & 0xFFFF or 1


async def system(dut, seed, conns=(0, 1, 2), window=GATE_WINDOW, regs=(), vlans=None,
                 watchdog_cycles=40000):
    env = SystemEnv(dut, seed=seed, watchdog_cycles=watchdog_cycles)
    await env.start()
    await env.rg.setup(sessions={conn: gate_session(conn) for conn in conns}, limits=LIMITS,
                       instruments=INSTRUMENTS)
    oe = env.oe
    await oe.setup()
    await oe.reg_write(REG["CTRL"], 1)
    await oe.reg_write(REG["GATE_WINDOW"], window)
    for name, value in regs:
        await oe.reg_write(REG[name], value)
    peers = [await oe.open(conn, vlan=(vlans or {}).get(conn)) for conn in conns]
    return env, peers


def rejects_of(env, conn, since=0):
    return [r for r in env.rejects if r["session"] == conn and r["tcp"] and r["cycle"] >= since]


async def rewound(env, conn, since=0, limit=1500):
    """Wait for the engine to take a reject of the connection that rewinds it."""
    def done():
        return any(r["result"].done and r["result"].value == "rewind"
                   for r in rejects_of(env, conn, since))
    await env.oe.wait_for(done, "rewind on conn %d" % conn, limit)
    return next(r for r in rejects_of(env, conn, since) if r["result"].value == "rewind")


async def on_the_wire(env, pending, limit):
    """Wait until a data frame of the admitted message has started on the link."""
    def started():
        message = pending.value
        frame = env.oe.monitor.current
        if message is None:
            return False
        fields = frame and data_frame_fields(bytes(frame.raw[7:]))
        if not fields:
            return False
        ip_dst, sport, dport, seq = fields
        c = env.oe.model.find_conn(ip_dst, dport, sport)
        return c is not None and c.index == message.conn and seq == message.seq
    await env.oe.wait_for(started, "message frame on the wire", limit)


def ack_field(body):
    l3 = 18 if body[12:14] == b"\x81\x00" else 14
    return int.from_bytes(body[l3 + 28:l3 + 32], "big")


def check_streams(env, peers, messages):
    """The peer holds exactly the messages that were not removed, whole and in order."""
    for peer in peers:
        kept = [m for m in messages if m.conn == peer.conn and m.admitted and not m.removed]
        kept.sort(key=lambda m: M.seq_diff(m.seq, env.oe.model.conns[peer.conn].iss))
        want = b"".join(m.payload for m in kept)
        assert bytes(peer.stream) == want, "conn %d peer holds %d bytes, %d expected" % (
            peer.conn, len(peer.stream), len(want))
        assert [s[0] for s in peer.segments] == [m.seq for m in kept], \
            "conn %d segments are not the kept messages in order" % peer.conn


@cocotb.test()
async def orders_through_the_gate(dut):
    """Per-order and cumulative rejects on three connections, one of them VLAN tagged, the
    messages behind a reject, and a message reusing a rejected one's sequence numbers that
    the gate rejects again."""
    env, peers = await system(dut, seed=1, vlans={1: 0x2123})
    oe = env.oe

    a0 = await oe.message(0, orders((FREE[0], BUY, 10)), tag=0x100)
    b0 = await oe.message(1, orders((SMALL_OPEN[0], BUY, 100)), tag=0x200)

    # Reuse the restricted order's numbers at once, with an order the gate rejects again
    since = cycle_now()
    c0 = await oe.message(2, orders((RESTRICTED[0], BUY, 10)), tag=0x300)
    await rewound(env, 2, since)
    c1 = await oe.message(2, orders((SMALL_QTY[0], BUY, 60)), tag=0x301)

    a1 = await oe.message(0, orders((FREE[0], BUY, 10), (SMALL_QTY[0], BUY, 100)), tag=0x101)
    a2 = await oe.message(0, orders((FREE[0], BUY, 5)), tag=0x102)
    b1 = await oe.message(1, orders((SMALL_OPEN[0], BUY, 100)), tag=0x201)
    first = await oe.reported([a0, b0, c0, c1, a1, a2, b1])
    assert [m.reason for m in first] == [
        M.ACKED, M.ACKED, M.GATE_REJECTED, M.GATE_REJECTED, M.GATE_REJECTED, M.BEHIND_REJECT,
        M.GATE_REJECTED], [M.REASON_NAMES[m.reason] for m in first]

    a3 = await oe.message(0, orders((FREE[0], BUY, 7)) + heartbeat(), tag=0x103)
    b2 = await oe.message(1, orders((SMALL_OPEN[0], SELL, 100)), tag=0x202)
    c2 = await oe.message(2, cancel(FREE[0]), tag=0x302)
    last = await oe.reported([a3, b2, c2])
    assert [m.reason for m in last] == [M.ACKED] * 3, [M.REASON_NAMES[m.reason] for m in last]
    a0, b0, c0, c1, a1, a2, b1 = first
    a3, b2, c2 = last
    assert a3.seq == a1.seq and b2.seq == b1.seq and c1.seq == c0.seq == c2.seq

    # The gate's reasons for the rewinding rejects
    rewinds = [(r["session"], r["reason"]) for r in env.rejects
               if r["result"].done and r["result"].value == "rewind"]
    assert sorted(rewinds) == sorted([(2, RM.R["RESTRICTED"]), (2, RM.R["QTY"]),
                                      (0, RM.R["QTY"]), (1, RM.R["OPEN"])]), rewinds
    assert oe.model.counters["GATE_REJECT"] == 4, oe.model.counters["GATE_REJECT"]

    free = await env.rg.exposure(FREE[1])
    small_open = await env.rg.exposure(SMALL_OPEN[1])
    assert (free.open_buy, free.open_sell) == (17, 0), free
    assert (small_open.open_buy, small_open.open_sell) == (100, 100), small_open
    await env.finish()
    check_streams(env, peers, first + last)


@cocotb.test()
async def wrong_sum_resend_rejected(dut):
    """A message whose first frame the engine poisons for a wrong sum: the gate's reject of
    that frame changes nothing, and its reject of the resend rewinds. A passing message with
    a wrong sum goes through on its resend, which the gate takes as new."""
    env, peers = await system(dut, seed=2, conns=(0,))
    oe = env.oe

    m0 = await oe.message(0, orders((FREE[0], BUY, 10)), tag=1)
    await oe.reported([m0])
    bad = orders((SMALL_QTY[0], BUY, 100))
    since = cycle_now()
    m1 = await oe.message(0, bad, tag=2, sum_value=wrong_sum(bad))
    m2 = await oe.message(0, orders((FREE[0], BUY, 4)), tag=3)
    await rewound(env, 0, since)
    m3 = await oe.message(0, orders((FREE[0], BUY, 6)), tag=4)
    await oe.reported([m1, m2, m3])
    good = orders((FREE[0], BUY, 3))
    m4 = await oe.message(0, good, tag=5, sum_value=wrong_sum(good))
    msgs = await oe.reported([m0, m1, m2, m3, m4])
    assert [m.reason for m in msgs] == [
        M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT, M.ACKED, M.ACKED], \
        [M.REASON_NAMES[m.reason] for m in msgs]
    m0, m1, m2, m3, m4 = msgs
    assert m3.seq == m1.seq

    # The poisoned first frame is rejected and ignored, the resend is rejected and rewinds
    assert len(m1.frames) >= 2 and not m1.frames[0][2] and m1.frames[1][2], m1.frames
    on_m1 = [r for r in rejects_of(env, 0, since) if r["seq"] == m1.seq
             and r["cycle"] < m3.edge]
    assert [r["result"].value for r in on_m1] == ["ignored", "rewind"], on_m1
    assert all(r["reason"] == RM.R["QTY"] for r in on_m1)
    assert len(m4.frames) == 2 and not m4.frames[0][2] and m4.frames[1][2], m4.frames
    assert not rejects_of(env, 0, m4.edge), "the gate rejected a frame of the passing message"
    counters = oe.model.counters
    assert counters["SUM_MISMATCH"] == 2 and counters["GATE_REJECT"] == 1, counters

    free = await env.rg.exposure(FREE[1])
    assert free.open_buy == 10 + 6 + 3, free
    await env.finish()
    check_streams(env, peers, msgs)
    assert env.rg.model.counter("TCP_RETRANS") == 0


@cocotb.test()
async def first_of_three_reuse_at_once(dut):
    """Three back-to-back messages on one connection alone, the first rejected, so nothing
    else fills the link after the rewind. The second message is on the wire when the reject
    arrives and leaves poisoned, and the message reusing the first one's numbers waits for
    that frame's queue entry."""
    env, peers = await system(dut, seed=7, conns=(0,))
    oe = env.oe

    p0 = await oe.message(0, orders((FREE[0], BUY, 1)), tag=1)
    await oe.reported([p0])
    since = cycle_now()
    r1 = await oe.message(0, orders(*[(FREE[0], BUY, 2)] * 3, (SMALL_QTY[0], BUY, 99)),
                          tag=2)
    r2 = await oe.message(0, orders((FREE[0], BUY, 3)), tag=3)
    r3 = await oe.message(0, orders((FREE[0], BUY, 4)), tag=4)
    first = await rewound(env, 0, since)
    r4 = await oe.message(0, orders(*[(FREE[0], BUY, 5)] * 4), tag=5)
    r5 = await oe.message(0, orders((FREE[0], BUY, 6)), tag=6)
    msgs = await oe.reported([p0, r1, r2, r3, r4, r5])
    assert [m.reason for m in msgs] == [
        M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT, M.BEHIND_REJECT, M.ACKED, M.ACKED], \
        [M.REASON_NAMES[m.reason] for m in msgs]
    p0, r1, r2, r3, r4, r5 = msgs
    assert r4.seq == r1.seq and r5.seq == r2.seq
    assert r2.frames and not r2.frames[-1][2], "the second message was not on the wire"

    # Every later reject came before the reusing messages started
    later = [r for r in rejects_of(env, 0, since) if r["cycle"] > first["cycle"]]
    assert later and all(r["result"].value == "ignored" for r in later), later
    assert all(r["cycle"] < r4.frames[0][0] for r in later), (later, r4.frames)

    await env.finish()
    check_streams(env, peers, msgs)


@cocotb.test()
async def wrong_sum_behind_a_waiting_message(dut):
    """After a rewind the message reusing the sequence numbers waits for the gate queue, so
    a wrong-sum message admitted behind it has its whole payload before its first frame.
    That frame must still leave poisoned and the message be resent with the computed sum."""
    env, peers = await system(dut, seed=4, conns=(0,))
    oe = env.oe

    m0 = await oe.message(0, orders((FREE[0], BUY, 10)), tag=1)
    await oe.reported([m0])
    since = cycle_now()
    m1 = await oe.message(0, orders((SMALL_QTY[0], BUY, 100)), tag=2)
    m2 = await oe.message(0, orders((FREE[0], BUY, 4)), tag=3)
    await rewound(env, 0, since)
    m3 = await oe.message(0, orders((FREE[0], BUY, 6)), tag=4)
    good = orders((FREE[0], BUY, 3))
    m4 = await oe.message(0, good, tag=5, sum_value=wrong_sum(good))
    msgs = await oe.reported([m0, m1, m2, m3, m4])
    assert [m.reason for m in msgs] == [
        M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT, M.ACKED, M.ACKED], \
        [M.REASON_NAMES[m.reason] for m in msgs]
    m0, m1, m2, m3, m4 = msgs
    assert m4.frames[0][0] > m4.edge + M.words_of(len(good)), \
        "the first frame started before the last payload word: %s" % m4.frames
    assert len(m4.frames) == 2 and not m4.frames[0][2] and m4.frames[1][2], m4.frames
    assert oe.model.counters["SUM_MISMATCH"] == 1

    await env.finish()
    check_streams(env, peers, msgs)


@cocotb.test()
async def first_of_three_rejected(dut):
    """Three back-to-back messages, the first rejected with the gate's longest verdict delay.
    New messages take the same sequence numbers before the later rejects arrive, and another
    connection's traffic carries on."""
    env, peers = await system(dut, seed=3, conns=(0, 1))
    oe = env.oe

    p0 = await oe.message(0, orders((FREE[0], BUY, 1)), tag=1)
    q0 = await oe.message(1, orders((FREE[0], SELL, 1)), tag=0x10)
    await oe.reported([p0, q0])

    # The failing order is the last of four, so its verdict comes as late as it can
    since = cycle_now()
    r1 = await oe.message(0, orders(*[(FREE[0], BUY, 2)] * 3, (SMALL_QTY[0], BUY, 99)),
                          tag=2)
    r2 = await oe.message(0, orders((FREE[0], BUY, 3)), tag=3)
    r3 = await oe.message(0, orders((FREE[0], BUY, 4)), tag=4)
    q1 = await oe.message(1, orders((FREE[0], SELL, 2)), tag=0x11)
    first = await rewound(env, 0, since)
    r4 = await oe.message(0, orders(*[(FREE[0], BUY, 5)] * 4), tag=5)
    r5 = await oe.message(0, orders((FREE[0], BUY, 6)), tag=6)
    msgs = await oe.reported([p0, q0, r1, r2, r3, q1, r4, r5])
    assert [m.reason for m in msgs] == [
        M.ACKED, M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT, M.BEHIND_REJECT, M.ACKED,
        M.ACKED, M.ACKED], [M.REASON_NAMES[m.reason] for m in msgs]
    p0, q0, r1, r2, r3, q1, r4, r5 = msgs
    assert r4.seq == r1.seq and r5.seq == r2.seq

    # The reject of the first message came after its frame had ended, and later rejects
    # of the removed messages arrived after the new ones were admitted and changed nothing
    assert first["seq"] == r1.seq and first["cycle"] > r1.frames[0][1]
    later = [r for r in rejects_of(env, 0, since) if r["cycle"] > first["cycle"]
             and r["cycle"] < r4.frames[0][0]]
    assert later and all(r["result"].value == "ignored" for r in later), later
    assert later[0]["cycle"] > r4.edge, "no reject arrived after the new message's admission"
    assert oe.model.counters["GATE_REJECT"] == 1
    assert oe.model.counters["GATE_IGNORED"] == len(later)

    free = await env.rg.exposure(FREE[1])
    assert (free.open_buy, free.open_sell) == (1 + 20 + 6, 1 + 2), free
    await env.finish()
    check_streams(env, peers, msgs)


@cocotb.test()
async def wrong_sum_resend_behind_a_charge(dut):
    """A wrong-sum order passes the gate's checks on its poisoned first frame, another
    connection's order then fills the instrument's open limit, and the resend fails OPEN.
    The resend waits for the poisoned frame's queue entry, so the reject rewinds it. The
    long window keeps that entry open past the resend's verdict if the resend goes early."""
    window = 128
    env, peers = await system(dut, seed=6, conns=(0, 1), window=window)
    oe = env.oe

    m0 = await oe.message(0, orders((FREE[0], BUY, 1)), tag=1)
    n0 = await oe.message(1, orders((FREE[0], BUY, 1)), tag=0x10)
    await oe.reported([m0, n0])
    since = cycle_now()
    bad = orders((SMALL_OPEN[0], BUY, 100))
    m1 = await oe.message(0, bad, tag=2, sum_value=wrong_sum(bad))
    n1 = await oe.message(1, orders((SMALL_OPEN[0], BUY, 100)), tag=0x11)

    def settled():
        found = rejects_of(env, 0, since)
        return found and all(r["result"].done for r in found)
    await oe.wait_for(settled, "the gate's reject of the resend", 1000)
    await oe.cycles(window)
    found = rejects_of(env, 0, since)
    assert [(r["reason"], r["result"].value) for r in found] == [
        (RM.R["OPEN"], "rewind")], [(r["reason"], r["result"].value) for r in found]
    msgs = await oe.reported([m0, n0, m1, n1])
    assert [m.reason for m in msgs] == [M.ACKED, M.ACKED, M.GATE_REJECTED, M.ACKED], \
        [M.REASON_NAMES[m.reason] for m in msgs]
    assert not msgs[2].frames[0][2] and msgs[2].frames[1][2], msgs[2].frames

    small_open = await env.rg.exposure(SMALL_OPEN[1])
    assert small_open.open_buy == 100, small_open
    await env.finish()
    check_streams(env, peers, msgs)


@cocotb.test()
async def speculative_groups_behind_the_gate(dut):
    """Speculative messages held on the wire until their group resolves: a committed group
    whose first order the gate rejects rewinds both of its messages, and a cancelled group
    on two connections leaves nothing at the peers or in the exposure."""
    env, peers = await system(dut, seed=8, conns=(0, 1))
    oe = env.oe

    s1 = await oe.message(0, orders((FREE[0], BUY, 10)), tag=1, spec=True, group=1)
    await oe.cycles(30)
    await oe.resolve(1, True)
    await oe.reported([s1])

    since = cycle_now()
    s2 = await oe.message(0, orders((SMALL_QTY[0], BUY, 100)), tag=2, spec=True, group=2)
    s3 = await oe.message(0, orders((FREE[0], BUY, 5)), tag=3, spec=True, group=2)
    await oe.cycles(20)
    await oe.resolve(2, True)
    await rewound(env, 0, since)

    # The reusing message waits behind the poisoned frame's queue entry, so let it reach
    # the wire before conn 1 is given a frame of the group that would hold the wire.
    s4 = await oe.message(0, orders((FREE[0], BUY, 7)), tag=4, spec=True, group=3)
    await on_the_wire(env, s4, GATE_WINDOW + 100)
    t1 = await oe.message(1, orders((FREE[0], SELL, 7)), tag=0x11, spec=True, group=3)
    await oe.cycles(30)
    await oe.resolve(3, False)
    s5 = await oe.message(0, orders((FREE[0], BUY, 9)), tag=5)
    t2 = await oe.message(1, orders((FREE[0], SELL, 2)), tag=0x12)
    msgs = await oe.reported([s1, s2, s3, s4, t1, s5, t2])
    assert [m.reason for m in msgs] == [
        M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT, M.CANCELLED, M.CANCELLED, M.ACKED,
        M.ACKED], [M.REASON_NAMES[m.reason] for m in msgs]
    s1, s2, s3, s4, t1, s5, t2 = msgs
    assert s4.seq == s2.seq and s5.seq == s4.seq and t2.seq == t1.seq
    assert s2.frames and s2.frames[0][2] and len(s2.frames[0]) == 3
    assert s4.frames and not any(f[2] for f in s4.frames), s4.frames

    free = await env.rg.exposure(FREE[1])
    assert (free.open_buy, free.open_sell) == (10 + 9, 2), free
    await env.finish()
    check_streams(env, peers, msgs)


@cocotb.test()
async def retransmission_waits_for_the_first_frame(dut):
    """The peer holds its acknowledgement past a short timeout, so the engine resends a
    message whose first good frame is still in the gate queue. The resend waits for that
    entry, and the gate takes it as a retransmission that charges nothing."""
    window = 128
    timers = (("TICK_PERIOD", 4), ("RTO_INIT", 16), ("RTO_MAX", 1000))
    env, peers = await system(dut, seed=9, conns=(0,), window=window, regs=timers)
    oe = env.oe
    peer, = peers
    peer.ack_delay = 400

    m1 = await oe.message(0, orders((FREE[0], BUY, 12)), tag=1)
    m1, = await oe.reported([m1])
    assert m1.reason == M.ACKED and len(m1.frames) == 2, m1.frames
    first, resend = m1.frames
    assert first[2] and resend[2], m1.frames
    assert oe.model.counters["RTO"] == 1

    free = await env.rg.exposure(FREE[1])
    assert free.open_buy == 12, free
    await env.finish()
    check_streams(env, peers, [m1])
    assert env.rg.model.counter("TCP_RETRANS") == 1


@cocotb.test()
async def rejected_retransmission_keeps_the_message(dut):
    """The instrument is restricted after a message's first frame has passed the gate, so
    the gate rejects its retransmission. The retransmission waits for the first frame's
    queue entry, the reject matches only the retransmission and changes nothing, and the
    message the peer holds is acknowledged."""
    window = 128
    timers = (("TICK_PERIOD", 4), ("RTO_INIT", 16), ("RTO_MAX", 1000))
    env, peers = await system(dut, seed=10, conns=(0,), window=window, regs=timers)
    oe, rg = env.oe, env.rg
    peer, = peers
    peer.ack_delay = 400
    restricted = open_limit(max_qty=50, enable=False)
    await rg._stage(restricted.entry())

    since = cycle_now()
    m1 = await oe.message(0, orders((SMALL_QTY[0], BUY, 10)), tag=1)
    await oe.wait_for(lambda: m1.value.frames, "the first frame", 200)
    await oe.cycles(24)
    assert not rejects_of(env, 0, since), "the gate rejected the first frame"
    await rg.command(LIMIT, SMALL_QTY[1], True)

    m1, = await oe.reported([m1])
    assert m1.reason == M.ACKED, "the peer holds %r" % m1
    found = rejects_of(env, 0, since)
    assert found and all(r["reason"] == RM.R["RESTRICTED"] for r in found), found
    assert [r["result"].value for r in found] == ["ignored"] * len(found), found
    assert oe.model.counters["GATE_REJECT"] == 0

    small_qty = await rg.exposure(SMALL_QTY[1])
    assert small_qty.open_buy == 10, small_qty
    await env.finish()
    check_streams(env, peers, [m1])


@cocotb.test()
async def abort_with_a_reject_in_flight(dut):
    """The connection is aborted between a rejected frame's end and the gate's verdict, so
    the reject finds the message ended and changes nothing. The RST and the new SYN pass the
    gate, and the reopened connection's first message is checked as new."""
    env, peers = await system(dut, seed=11, conns=(0,))
    oe = env.oe

    m0 = await oe.message(0, orders((FREE[0], BUY, 3)), tag=1)
    await oe.reported([m0])
    since = cycle_now()
    m1 = await oe.message(0, orders((SMALL_QTY[0], BUY, 100)), tag=2)
    await oe.wait_for(lambda: m1.value.frames, "the rejected frame", 200)
    await oe.command(0, M.CMD_ABORT)
    m0, m1 = await oe.reported([m0, m1])
    assert m1.reason == M.ABORTED, m1
    found = rejects_of(env, 0, since)
    assert len(found) == 1 and found[0]["result"].value == "ignored", found
    assert found[0]["cycle"] > oe.model.conns[0].abort_edge, "the reject came before the abort"
    await oe.wait_for(lambda: peers[0].rst_received, "RST at the peer", 300)

    peer = await oe.open(0)
    m2 = await oe.message(0, orders((FREE[0], BUY, 4)), tag=3)
    m2, = await oe.reported([m2])
    assert m2.reason == M.ACKED and m2.seq == m0.seq, m2
    assert oe.model.counters["GATE_IGNORED"] == 1 and oe.model.counters["GATE_REJECT"] == 0

    free = await env.rg.exposure(FREE[1])
    assert free.open_buy == 3 + 4, free
    await env.finish()
    check_streams(env, [peer], [m2])


@cocotb.test()
async def mixed_traffic(dut):
    """Random orders on three connections, some rejected by the gate and some with a wrong
    sum, at random spacing and with report backpressure."""
    env, peers = await system(dut, seed=5)
    oe = env.oe
    rng = oe.rng
    sent = []
    for tag in range(40):
        items = []
        for _ in range(rng.randint(1, 3)):
            pick = rng.random()
            if pick < 0.55:
                items.append(order(FREE[0], rng.choice((BUY, SELL)), qty=rng.randint(1, 20)))
            elif pick < 0.7:
                items.append(order(SMALL_QTY[0], BUY, qty=rng.choice((10, 40, 60))))
            elif pick < 0.8:
                items.append(order(SMALL_OPEN[0], BUY, qty=rng.randint(10, 60)))
            elif pick < 0.85:
                items.append(order(RESTRICTED[0], SELL, qty=5))
            else:
                items.append(rng.choice((heartbeat(), cancel(FREE[0]))))
        payload = b"".join(items)
        extra = {"sum_value": wrong_sum(payload)} if rng.random() < 0.1 else {}
        sent.append(await oe.message(rng.choice((0, 1, 2)), payload, tag=tag, **extra))
        if rng.random() < 0.3:
            await oe.cycles(rng.randint(1, 80))
    msgs = await oe.reported(sent, limit=20000)
    reasons = {m.reason for m in msgs}
    assert {M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT} <= reasons, reasons

    for _, index in (FREE, SMALL_QTY, SMALL_OPEN):
        await env.rg.exposure(index)
    await env.finish()
    check_streams(env, peers, msgs)


@cocotb.test()
async def ack_after_a_gate_reject(dut):
    """10 bytes from the peer arrive while a long message is on the link. The next message
    carries their acknowledgement and the gate rejects it, so the acknowledgement never
    reaches the peer and must be sent again once the reject arrives."""
    env, peers = await system(dut, seed=12, conns=(0,))
    oe = env.oe
    peer, = peers
    peer.manual = True
    peer.send(bytes(range(10)))
    target = seq_add(peer.snd_nxt, 10)
    await oe.drain()
    await oe.tx_idle()

    since = cycle_now()
    long = cocotb.start_soon(oe.message(0, orders((FREE[0], BUY, 1)) + heartbeat() * 36, tag=1))
    await oe.wait_for(lambda: oe.monitor.current is not None, "the long frame", 50)
    peer.segment(cycle_now(), 0, 10)
    rejected = await oe.message(0, orders((SMALL_QTY[0], BUY, 100)), tag=2)
    first = await long
    reject = await rewound(env, 0, since)
    m = rejected.value
    frame = next(f for f in oe.tx_frames if f.start_cycle == m.frames[0][0])
    carried = ack_field(bytes(frame.raw[7:-4]))
    if carried != target:
        oe.error("the rejected frame carried ack 0x%x, not 0x%x" % (carried, target))
    early = [edge for edge, ack, _ in peer.views if edge >= since and ack == target]
    if early:
        oe.error("the 10 bytes were acknowledged at edge %d, before the reject" % early[0])

    # A 64-byte frame with its preamble and gap takes 21 cycles
    latest = reject["cycle"] + oe.model.regs["WAIT_BOUND"] + 21 + 8
    try:
        await oe.wait_for(lambda: peer.dut_ack == target, "acknowledgement", 1500)
        edge = next(edge for edge, ack, _ in peer.views if ack == target)
        if edge > latest:
            oe.error("the 10 bytes acknowledged at edge %d, %d cycles after the reject" % (
                edge, edge - reject["cycle"]))
    except AssertionError:
        oe.error("the 10 bytes are not acknowledged 1,500 cycles after the reject at edge %d"
                 % reject["cycle"])
    msgs = await oe.reported([first, rejected])
    assert [x.reason for x in msgs] == [M.ACKED, M.GATE_REJECTED], msgs
    await env.finish()
    check_streams(env, peers, msgs)
