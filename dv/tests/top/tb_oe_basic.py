"""Order-entry engine top: connections, messages, groups, reports, receive, timers and host."""

import struct

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.all import ARP, IP, TCP, Ether

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add
from tb.oe_env import LOCAL_IP, LOCAL_MAC, cycle_now, start_env
from tb.oe_peer import fcs_state, ip_text, mac_text, pad, with_fcs


def payload(n, fill=0):
    return bytes((fill + 7 * i) & 0xFF for i in range(n))


def tcp_seq(body):
    offset = 18 if body[12:14] == b"\x81\x00" else 14
    return struct.unpack_from("!I", body, offset + 24)[0]


async def opened(env, conns=(0,), **peer_args):
    await env.setup()
    return [await env.open(conn, **peer_args) for conn in conns]


@cocotb.test()
async def handshake_and_one_message(dut):
    env = await start_env(dut, seed=1)
    peer, = await opened(env)
    live = await env.check_live(0)
    assert live[0] == M.ESTABLISHED, "state %d after the handshake" % live[0]
    assert live[9] == peer.mss, "peer MSS %d" % live[9]
    sent = await env.message(0, payload(64), tag=0x1234)
    m, = await env.reported([sent])
    assert m.reason == M.ACKED, m
    assert bytes(peer.stream) == m.payload
    assert len(m.frames) == 1 and m.frames[0][2], "frames %s" % m.frames
    await env.check_live(0)
    await env.finish()


@cocotb.test()
async def latency(dut):
    """First beat to /S/ in at most 4 cycles on an idle transmitter, over lengths, phases,
    connections and tagged frames."""
    env = await start_env(dut, seed=2, watchdog_cycles=60000)
    await env.setup()
    conns = ((0, None), (6, 0x0123), (15, 0x2FFF))
    for conn, vlan in conns:
        await env.open(conn, vlan=vlan)
    worst = (0, None)
    tag = 0
    for length in (1, 2, 3, 4, 5, 8, 17, 63, 64, 65, 200, 1460):
        for conn, vlan in conns:
            tag += 1
            await env.drain()
            await env.tx_idle()
            await env.cycles(tag % 4)
            sent = await env.message(conn, payload(length, tag), tag=tag)
            m = await env.settle(sent)
            await env.wait_for(lambda: m.frames, "frame of %r" % m, 600)
            delay = m.frames[0][0] - sent.taken
            if delay > worst[0]:
                worst = (delay, (length, conn, vlan))
            if delay > 4:
                env.error("/S/ %d cycles after the first beat, length %d conn %d vlan %s"
                          % (delay, length, conn, vlan))
    env.log.info("worst first beat to /S/: %d cycles at %s" % worst)
    assert worst[0] >= 1, "no latency measured"
    await env.finish()


@cocotb.test()
async def drops_of_every_reason(dut):
    env = await start_env(dut, seed=3)
    await env.setup()
    closed = await env.message(1, payload(10), tag=1)
    regions = list(env.model.conns[0].entry[6:])
    regions[0] = 0 | (7 << 16)          # 128 transmit rows
    regions[1] = 0 | (2 << 16)          # 4 message descriptors
    peer = await env.open(0, regions=regions, mss=600)
    empty = await env.message(0, b"", tag=2, length=0)
    long = await env.message(0, payload(601), tag=3)
    limit = await env.message(0, payload(600), tag=4)
    await env.reported([closed, empty, long, limit])
    assert [p.value.reason for p in (closed, empty, long)] == [
        M.DROP_STATE, M.DROP_LENGTH, M.DROP_LENGTH]

    # Held reports hold room, and three held drop reports stop the message port
    env.rep_ready_prob = 0.0
    spec = await env.message(0, payload(8), tag=5, spec=True, group=2)
    busy = await env.message(0, payload(8), tag=6)
    await env.resolve(2, True)
    big = [await env.message(0, payload(400, k), tag=7 + k) for k in range(2)]
    no_rows = await env.message(0, payload(300), tag=9)
    last = await env.message(0, payload(8), tag=10)
    await env.message(0, payload(8), tag=11)
    no_desc = env.model.messages[-1]
    for _ in range(3):
        await RisingEdge(dut.clk)
    await ReadOnly()
    if int(dut.msg_ready.value) != 0:
        env.error("msg_ready high with drop reports %s held, rep_valid %d reason %d" % (
            [M.REASON_NAMES[m.reason] for m in env.model.drop_queue],
            int(dut.rep_valid.value), int(dut.rep_reason.value)))
    await env.wait_for(lambda: all(p.value.reason == M.ACKED for p in [spec] + big + [last]),
                       "acknowledgements", 3000)
    await RisingEdge(dut.clk)
    await ReadOnly()
    if int(dut.msg_ready.value) != 0:
        env.error("msg_ready high with the drop reports still held")
    await RisingEdge(dut.clk)
    env.rep_ready_prob = 0.7
    reasons = [busy.value.reason, no_rows.value.reason, no_desc.reason]
    assert reasons == [M.DROP_SPEC_BUSY, M.DROP_BUFFER, M.DROP_DESC], reasons
    await env.reported([spec, busy, no_rows, last] + big)
    await env.wait_for(lambda: no_desc.reported_edge is not None, "last drop report")
    assert peer.errors == []
    await env.finish()


@cocotb.test()
async def speculative_commit_and_cancel(dut):
    env = await start_env(dut, seed=4)
    peer, = await opened(env)
    held = await env.message(0, payload(30), tag=1, spec=True, group=1)
    await env.cycles(40)
    assert env.monitor.current is not None, "unresolved frame not held on the wire"
    await env.resolve(1, True)
    cancelled = await env.message(0, payload(30, 3), tag=2, spec=True, group=2)
    await env.cycles(30)
    await env.resolve(2, False)
    reuse = await env.message(0, payload(20, 9), tag=3)
    first, second, third = await env.reported([held, cancelled, reuse])
    assert (first.reason, second.reason, third.reason) == (M.ACKED, M.CANCELLED, M.ACKED)
    assert third.seq == second.seq, "the cancel did not give its sequence numbers back"
    assert second.frames and not any(f[2] for f in second.frames), second.frames
    assert bytes(peer.stream) == first.payload + third.payload
    await env.finish()


@cocotb.test()
async def resolve_with_the_first_beat(dut):
    env = await start_env(dut, seed=5)
    await opened(env, conns=(0, 1))
    commit = await env.message(0, payload(40), tag=1, spec=True, group=4, resolve=(4, True))
    cancel = await env.message(1, payload(40), tag=2, spec=True, group=5, resolve=(5, False))
    after = await env.message(1, payload(12), tag=3)
    a, b, c = await env.reported([commit, cancel, after])
    assert a.reason == M.ACKED and b.reason == M.CANCELLED and c.reason == M.ACKED
    assert c.seq == b.seq
    assert all(not f[2] for f in b.frames), "a cancelled message left with a good FCS"
    await env.finish()


@cocotb.test()
async def group_reused_at_once(dut):
    """A resolve covers what was admitted by its edge only, so a group reused in the next
    cycle is open again and waits for its own resolve."""
    env = await start_env(dut, seed=6)
    await opened(env, conns=(0, 1))
    first = await env.message(0, payload(24), tag=1, spec=True, group=3)
    edge = await env.resolve(3, True)
    again = await env.message(0, payload(24, 1), tag=2, spec=True, group=3)
    other = await env.message(1, payload(24, 2), tag=3, spec=True, group=3)
    assert again.taken <= edge + 3, "reuse not at once (edge %d, taken %d)" % (edge,
                                                                            again.taken)
    await env.cycles(60)
    for p in (again, other):
        assert not p.value.resolved and p.value.live, p.value
    await env.resolve(3, False)
    third = await env.message(0, payload(16, 3), tag=4, spec=True, group=3, resolve=(3, True))
    msgs = await env.reported([first, again, other, third])
    assert [m.reason for m in msgs] == [M.ACKED, M.CANCELLED, M.CANCELLED, M.ACKED]
    assert msgs[3].seq == msgs[1].seq
    assert env.model.counters["CANCELLED"] == 2
    await env.finish()


@cocotb.test()
async def one_ack_ends_64_messages(dut):
    """One acknowledgement ends 64 messages while rep_ready is low. Every report comes out,
    in order, once the port is taken again."""
    env = await start_env(dut, seed=7, watchdog_cycles=30000)
    peer, = await opened(env, ack_delay=2500)
    env.rep_ready_prob = 0.0
    sent = [await env.message(0, payload(48, k), tag=0x100 + k) for k in range(64)]
    full = await env.message(0, payload(8), tag=0x200)
    await env.settle(full)
    assert full.value.reason == M.DROP_DESC, full.value
    held = len(env.reports)
    await env.wait_for(lambda: all(p.value.reason == M.ACKED for p in sent), "one ACK", 6000)
    ends = {p.value.end_edge for p in sent}
    assert len(ends) == 1, "the messages ended at %d different edges" % len(ends)
    await env.cycles(100)
    assert len(env.reports) == held, "report taken while rep_ready was low"
    await ReadOnly()
    assert int(dut.msg_ready.value) == 1, "msg_ready low with only final reports held"
    await RisingEdge(dut.clk)
    env.rep_ready_prob = 0.5
    msgs = await env.reported(sent + [full])
    tags = [r["tag"] for r in env.reports if r["reason"] == M.ACKED]
    assert tags[-64:] == [0x100 + k for k in range(64)], "reports out of order"
    assert all(m.reason == M.ACKED for m in msgs[:64])
    await env.finish()


@cocotb.test()
async def receive_overlap_and_out_of_order(dut):
    env = await start_env(dut, seed=8)
    peer, = await opened(env)
    peer.manual = True
    data = payload(400, 5)
    peer.send(data)
    now = cycle_now()
    peer.segment(now, 0, 100)
    peer.segment(now, 50, 100)
    peer.segment(now, 200, 100)
    peer.segment(now, 150, 50)
    peer.segment(now, 200, 200)
    c = env.model.conns[0]
    await env.wait_for(lambda: len(c.delivered) == 400, "delivery of 400 bytes", 3000)
    sizes = [len(b.data) for b in env.bursts if b.conn == 0]
    assert sizes == [100, 50, 50, 200], sizes
    assert bytes(c.delivered) == data
    assert env.model.counters["RX_OUT_OF_ORDER"] == 1
    assert env.model.counters["RX_SEGMENTS"] == 4
    await env.wait_for(lambda: peer.dut_ack == seq_add(peer.iss, 401), "ACK of 400 bytes")
    await env.finish()


@cocotb.test()
async def close_and_peer_fin(dut):
    env = await start_env(dut, seed=9, watchdog_cycles=30000)
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 4)
    await env.reg_write(REG["TIME_WAIT"], 25)
    await env.reg_write(REG["IRQ_MASK"], 1)
    ours = await env.open(0)
    theirs = await env.open(1)
    c0, c1 = env.model.conns[0], env.model.conns[1]

    # We close first
    first = await env.message(0, payload(20), tag=1)
    await env.command(0, M.CMD_CLOSE)
    late = await env.message(0, payload(20), tag=2)
    await env.reported([first, late])
    assert late.value.reason == M.DROP_STATE
    await env.wait_for(lambda: c0.state == M.FIN_WAIT_2, "FIN_WAIT_2")
    assert int(dut.irq.value) == 1, "no state interrupt"
    await env.reg_write(REG["IRQ_STATUS"], 1)
    ours.send(b"", fin=True)
    await env.wait_for(lambda: c0.state == M.TIME_WAIT, "TIME_WAIT")
    await env.time_wait_end(0)

    # The peer closes first
    theirs.send(payload(30, 1), fin=True)
    await env.wait_for(lambda: c1.state == M.CLOSE_WAIT and c1.rx_eos, "CLOSE_WAIT", 2000)
    assert [b.eos for b in env.bursts if b.conn == 1] == [False, True]
    after = await env.message(1, payload(10), tag=3)
    await env.reported([after])
    assert after.value.reason == M.ACKED
    await env.command(1, M.CMD_CLOSE)
    assert c1.state == M.LAST_ACK
    await env.wait_for(lambda: c1.state == M.CLOSED, "LAST_ACK to CLOSED", 2000)
    await env.cycles(20)
    await env.live(1, 0)
    await env.finish()


@cocotb.test()
async def abort_with_messages_outstanding(dut):
    env = await start_env(dut, seed=10)
    peer, = await opened(env, ack_delay=20000)
    await env.reg_write(REG["IRQ_MASK"], 2)
    sent = [await env.message(0, payload(30, k), tag=k) for k in range(3)]
    await env.wait_for(lambda: all(p.value.frames for p in sent), "frames sent")
    await env.command(0, M.CMD_ABORT)
    msgs = await env.reported(sent)
    assert [m.reason for m in msgs] == [M.ABORTED] * 3
    c = env.model.conns[0]
    await env.wait_for(lambda: peer.rst_received, "RST at the peer", 500)
    rst = [x for x in c.controls if x[0] == "RST"]
    assert rst and rst[0][1] == msgs[-1].end_seq, "RST %s, SND.MAX 0x%x" % (
        rst, msgs[-1].end_seq)
    assert int(dut.irq.value) == 1, "no abort interrupt"
    status = await env.reg_read(REG["IRQ_STATUS"])
    assert status & 2
    await env.reg_write(REG["IRQ_STATUS"], 2)
    assert not await env.reg_read(REG["IRQ_STATUS"]) & 2
    dropped = await env.message(0, payload(8), tag=9)
    await env.reported([dropped])
    assert dropped.value.reason == M.DROP_STATE
    await env.command(0, M.CMD_ABORT, expect_err=1)
    await env.finish()


@cocotb.test()
async def retransmission_after_timeout(dut):
    env = await start_env(dut, seed=11, watchdog_cycles=20000)
    await env.setup()
    period, rto = 8, 25
    await env.reg_write(REG["TICK_PERIOD"], period)
    await env.reg_write(REG["RTO_INIT"], rto)
    await env.reg_write(REG["RTO_MAX"], 100)
    peer = await env.open(0)
    first = await env.message(0, payload(40), tag=1)
    await env.reported([first])
    target = env.model.conns[0].snd_nxt
    peer.drop_plan.append(lambda seq, data, flags: seq == target and data)
    lost = await env.message(0, payload(40, 1), tag=2)
    m, = await env.reported([lost])
    assert m.reason == M.ACKED and len(m.frames) == 2, m.frames
    gap = m.frames[1][0] - m.frames[0][0]
    low, high = rto * period - period, (rto + 1) * period + M.TIMER_SCAN + 60
    assert low <= gap <= high, "resend %d cycles after the first frame, not %d to %d" % (
        gap, low, high)
    assert peer.dropped and env.model.counters["RTO"] == 1
    timeout = await env.live(0, 10)
    assert timeout == rto, "timeout %d after the acknowledgement" % timeout
    await env.finish()


@cocotb.test()
async def host_message_and_report(dut):
    env = await start_env(dut, seed=12)
    peer, = await opened(env)
    await env.reg_write(REG["IRQ_MASK"], 8)
    data = payload(18, 2)
    for k in range(0, 8, 4):
        await env.reg_write(REG["HMSG_DATA"], int.from_bytes(data[k:k + 4], "little"))
    await env.reg_write(REG["HMSG_SEND"], 18 | (0 << 12) | (0xBEEF << 16), expect_err=1)
    for k in range(8, 20, 4):
        await env.reg_write(REG["HMSG_DATA"], int.from_bytes(data[k:k + 4].ljust(4, b"\0"),
                                                             "little"))
    await env.reg_write(REG["HMSG_SEND"], 18 | (0 << 12) | (0xBEEF << 16), expect_err=0)
    status = await env.reg_read(REG["HMSG_STATUS"])
    assert status & 0x3FF == 0, "staging not emptied: 0x%x" % status
    m = env.model.messages[-1]
    assert m.host and m.admitted
    await env.wait_for(lambda: m.reason == M.ACKED, "host message acknowledged", 2000)
    await env.cycles(40)
    assert int(dut.irq.value) == 1, "no host report interrupt"
    await env.reg_read(REG["HREP_STATUS"])
    value = await env.reg_read(REG["HREP_POP"])
    assert value == (0xBEEF | (M.ACKED << 20) | (1 << 31)), hex(value)
    assert await env.reg_read(REG["HREP_POP"]) == 0
    assert bytes(peer.stream) == data
    await env.finish()


@cocotb.test()
async def raw_frames_both_ways(dut):
    env = await start_env(dut, seed=13)
    await opened(env)
    await env.reg_write(REG["IRQ_MASK"], 4)

    # Transmit
    arp = bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src=mac_text(LOCAL_MAC))
                / ARP(op=2, psrc=ip_text(LOCAL_IP), pdst="10.0.1.1"))
    await env.reg_write(REG["RAW_TX_SEND"], len(arp), expect_err=1)
    for k in range(0, len(arp), 4):
        await env.reg_write(REG["RAW_TX_DATA"], int.from_bytes(arp[k:k + 4].ljust(4, b"\0"),
                                                               "little"))
    await env.reg_write(REG["RAW_TX_SEND"], 13, expect_err=1)
    frames = len(env.tx_frames)
    await env.reg_write(REG["RAW_TX_SEND"], len(arp), expect_err=0)
    await env.wait_for(lambda: len(env.tx_frames) > frames, "raw frame out", 500)
    await env.cycles(4)
    assert bytes(env.tx_frames[-1].raw[7:-4]) == pad(arp)

    # Receive: not TCP, then TCP for no connection
    request = pad(bytes(Ether(dst=mac_text(LOCAL_MAC), src="02:00:00:00:09:09")
                        / ARP(op=1, psrc="10.0.9.9", pdst=ip_text(LOCAL_IP))))
    stray = pad(bytes(Ether(dst=mac_text(LOCAL_MAC), src="02:00:00:00:09:09")
                      / IP(src="10.0.9.9", dst=ip_text(LOCAL_IP)) / TCP(sport=5, dport=6)))
    for frame in (request, stray):
        await env.rx_wait(env.send_frame(with_fcs(frame)))
    await env.cycles(20)
    assert int(dut.irq.value) == 1, "no raw receive interrupt"
    info = await env.reg_read(REG["RAW_RX_INFO"])
    assert info == (1 << 31) | len(request), hex(info)
    words = [await env.reg_read(REG["RAW_RX_DATA"]) for _ in range(M.words_of(len(request)))]
    got = b"".join(w.to_bytes(4, "little") for w in words)[:len(request)]
    assert got == request
    info = await env.reg_read(REG["RAW_RX_INFO"])
    assert info == (1 << 31) | (1 << 16) | len(stray), hex(info)
    await env.reg_read(REG["RAW_RX_DATA"])
    await env.reg_write(REG["RAW_RX_DROP"], 1)
    assert await env.reg_read(REG["RAW_RX_INFO"]) == 0
    await env.finish()


@cocotb.test()
async def register_defaults_and_refusals(dut):
    env = await start_env(dut, seed=14)
    for name in ("ID", "VERSION", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_MASK", "MAX_FRAME",
                 "MSS", "TICK_PERIOD", "RTO_INIT", "RTO_MAX", "RETRY_LIMIT", "PERSIST_TIME",
                 "TIME_WAIT", "GATE_WINDOW", "WAIT_BOUND", "LOCAL_MAC_LO", "LOCAL_MAC_HI",
                 "LOCAL_IP", "CONN_SEL", "HMSG_STATUS", "HREP_STATUS", "RAW_TX_STATUS",
                 "RAW_RX_INFO"):
        await env.reg_read(REG[name])
    for name, value in (("MAX_FRAME", 63), ("MAX_FRAME", 1523), ("MSS", 63), ("MSS", 1461),
                        ("TICK_PERIOD", 0), ("RTO_INIT", 0), ("RETRY_LIMIT", 0),
                        ("PERSIST_TIME", 0), ("TIME_WAIT", 0)):
        await env.reg_write(REG[name], value, expect_err=1)
        await env.reg_read(REG[name])
    for name, value in (("MAX_FRAME", 64), ("MAX_FRAME", 1522), ("MSS", 64), ("MSS", 1460),
                        ("RTO_MAX", 0xFFFF), ("RETRY_LIMIT", 15), ("GATE_WINDOW", 0xFF),
                        ("WAIT_BOUND", 0xFFF), ("IRQ_MASK", 0xF), ("CTRL", 1),
                        ("LOCAL_MAC_HI", 0xFFFF)):
        await env.reg_write(REG[name], value, expect_err=0)
        await env.reg_read(REG[name])
    for name in ("ID", "VERSION", "STATUS", "HMSG_STATUS", "HREP_STATUS", "RAW_TX_STATUS",
                 "RAW_RX_INFO"):
        await env.reg_write(REG[name], 0x55, expect_err=1)
    await env.reg_write(REG["LIVE"] + 4, 1, expect_err=1)
    await env.reg_write(REG["CNT_BASE"] + 8, 1, expect_err=1)
    for name in ("CNT_CLEAR", "CONN_CMD", "HMSG_DATA", "HMSG_SEND", "RAW_TX_DATA",
                 "RAW_TX_SEND", "RAW_RX_DROP"):
        await env.reg_read(REG[name], expect_err=1)
    for addr in (0x050, 0x0FC, 0x128, 0x13C, 0x148, 0x1B0, 0x214, 0x30C, 0x31C, 0x48C,
                 0xFFFC):
        await env.reg_read(addr, expect_err=1)
        await env.reg_write(addr, 1, expect_err=1)

    # Connection entries: the reset split reads back, and refusals
    for conn in (0, 7, 15):
        await env.command(conn, M.CMD_READ)
        for word in range(M.STAGE_WORDS):
            await env.reg_read(REG["CONN_STAGE"] + 4 * word)
    words = env.entry(3)
    words[6] = 100 | (9 << 16)
    await env.write_entry(3, words, expect_err=1)
    await env.command(3, M.CMD_CLOSE, expect_err=1)
    await env.command(3, M.CMD_ABORT, expect_err=1)
    await env.command(3, M.CMD_OPEN)
    await env.command(3, M.CMD_OPEN, expect_err=1)
    await env.write_entry(3, env.entry(3), expect_err=1)
    for conn in range(M.CONNS):
        await env.live(conn, 0)
    await env.check_counters()
    assert env.model.counters["TX_CONTROL"] == 1, "the SYN of conn 3 not counted"
    await env.reg_write(REG["CNT_CLEAR"], 0)
    await env.check_counters()
    await env.finish(drain=False)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env = await start_env(dut, seed=15)
    peer, = await opened(env, ack_delay=4000)
    task = cocotb.start_soon(env.message(0, payload(1400), tag=1))
    await env.wait_for(lambda: env.monitor.current is not None, "frame on the wire", 500)
    await env.cycles(60)
    await env.assert_reset()
    await env.release_reset()
    await env.wait_init()
    sent = await task
    assert env.cut_frames, "no frame was cut by the reset"
    start, data = env.cut_frames[-1]
    assert fcs_state(data) != "good" and len(data) < 1400, "cut frame of %d bytes" % len(data)
    assert sent.value.admitted
    await env.check_counters()
    assert await env.live(0, 0) == M.CLOSED
    peer, = await opened(env)
    again = await env.message(0, payload(100, 3), tag=2)
    await env.reported([again])
    assert again.value.reason == M.ACKED
    await env.finish()


@cocotb.test()
async def access_in_the_first_cycle_after_reset(dut):
    env = await start_env(dut, seed=16)
    await env.assert_reset()
    await env.release_reset()
    value = await env.reg_read(REG["ID"], setup_now=True)
    assert value == M.REGMAP["AMB_OE_ID_VALUE"], hex(value)
    await env.reg_read(REG["STATUS"])
    await env.assert_reset()
    await env.release_reset()
    await env.reg_write(REG["IRQ_MASK"], 0x5, setup_now=True)
    assert await env.reg_read(REG["IRQ_MASK"]) == 0x5
    await env.reg_write(REG["MAX_FRAME"], 700)
    assert await env.reg_read(REG["MAX_FRAME"]) == 700
    await env.wait_init()
    await env.setup()
    await env.open(2)
    sent = await env.message(2, payload(33), tag=5)
    await env.reported([sent])
    await env.finish()


@cocotb.test()
async def gate_reject_rewinds(dut):
    env = await start_env(dut, seed=17)
    await env.setup()
    await env.reg_write(REG["CTRL"], 1)
    await env.reg_write(REG["GATE_WINDOW"], 200)
    peer = await env.open(0, session=3)
    target = []
    rejected = []

    def gate(frame, body):
        data = body[47] == 0x18 if body[12:14] == b"\x08\x00" else False
        if data and target and tcp_seq(body) == target[0] and not rejected:
            rejected.append(frame)
            return True
        return False

    env.gate_hold[0] = gate
    first = await env.message(0, payload(20), tag=1)
    await env.settle(first)
    target.append(seq_add(first.value.seq, 20))
    second = await env.message(0, payload(20, 1), tag=2)
    third = await env.message(0, payload(20, 2), tag=3)
    await env.wait_for(lambda: rejected, "the gate holding the second frame", 500)
    await env.until(rejected[0].end_cycle + 8)
    assert await env.gate_reject(3, target[0]) == "rewind"
    assert await env.gate_reject(3, target[0] + 1) == "ignored"
    again = await env.message(0, payload(20, 3), tag=4)
    msgs = await env.reported([first, second, third, again])
    assert [m.reason for m in msgs] == [M.ACKED, M.GATE_REJECTED, M.BEHIND_REJECT, M.ACKED]
    assert msgs[3].seq == msgs[1].seq

    # With the input off nothing is queued or counted
    await env.reg_write(REG["CTRL"], 0)
    assert await env.gate_reject(3, target[0]) is None
    assert bytes(peer.stream) == msgs[0].payload + msgs[3].payload
    await env.finish()


@cocotb.test()
async def late_payload_and_wrong_sum(dut):
    env = await start_env(dut, seed=18)
    peer, = await opened(env)
    late = await env.message(0, payload(64), tag=1, timing="late", late_word=3, late_by=20)
    wrong = await env.message(0, payload(64, 1), tag=2, sum_value=0x1234)
    inside = await env.message(0, payload(200, 2), tag=3, timing="random")
    stored = await env.message(0, payload(64, 3), tag=4, supply_sum=False, timing="random")
    msgs = await env.reported([late, wrong, inside, stored])
    assert [m.reason for m in msgs] == [M.ACKED] * 4

    # A wrong sum on an idle transmitter, where the frame starts before the message is whole
    await env.tx_idle()
    idle = await env.message(0, payload(64, 4), tag=5, sum_value=0x4321)
    msgs += await env.reported([idle])
    if [len(m.frames) for m in msgs] != [2, 2, 1, 1, 2]:
        env.error("frames (start, FCS, good) per message: %s" % [m.frames for m in msgs])
    for name, count in (("UNDERRUN", 1), ("SUM_MISMATCH", 2)):
        if env.model.counters[name] != count:
            env.error("%s %d, not %d" % (name, env.model.counters[name], count))
    if peer.poisoned_seen != 3:
        env.error("the peer saw %d poisoned frames, not 3" % peer.poisoned_seen)
    await env.finish()


@cocotb.test()
async def zero_window_and_probe(dut):
    env = await start_env(dut, seed=19, watchdog_cycles=30000)
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 8)
    await env.reg_write(REG["PERSIST_TIME"], 10)
    peer = await env.open(0, capacity=200)
    full = [await env.message(0, payload(100, k), tag=k) for k in range(2)]
    await env.reported(full)
    waiting = await env.message(0, payload(50, 5), tag=3)
    c = env.model.conns[0]
    await env.wait_for(lambda: any(x[0] == "ACK" and x[1] == seq_add(c.snd_nxt, M.MASK32)
                                   for x in c.controls), "zero-window probe", 1500)
    assert not waiting.value.frames, "data sent into a zero window"
    peer.read(edge=cycle_now())
    m, = await env.reported([waiting])
    assert m.reason == M.ACKED
    await env.finish()


@cocotb.test()
async def resolve_timeout(dut):
    """An unresolved frame that reaches MAX_FRAME leaves poisoned and cancels its group on
    every connection."""
    env = await start_env(dut, seed=20)
    await opened(env, conns=(0, 1))
    await env.reg_write(REG["MAX_FRAME"], 200)
    first = await env.message(0, payload(30), tag=1, spec=True, group=6)
    other = await env.message(1, payload(30, 1), tag=2, spec=True, group=6)
    a, b = await env.reported([first, other])
    assert a.reason == b.reason == M.RESOLVE_TIMEOUT, (a, b)
    cut = [f for f in env.tx_frames if f.start_cycle == a.frames[0][0]]
    assert cut and len(cut[0].raw) - 7 == 200, "poisoned frame of %d bytes" % (
        len(cut[0].raw) - 7)
    again = await env.message(0, payload(20, 2), tag=3)
    c, = await env.reported([again])
    assert c.reason == M.ACKED and c.seq == a.seq
    assert env.model.counters["RESOLVE_TIMEOUT"] == 2
    await env.finish()


def corrupt(frame, offset, data, ip_checksum=True):
    """Overwrite bytes of a frame with its FCS and refresh the IPv4 checksum and FCS."""
    body = bytearray(frame[:-4])
    body[offset:offset + len(data)] = data
    if ip_checksum:
        body[24:26] = b"\0\0"
        body[24:26] = (~M.oc_sum(bytes(body[14:34])) & 0xFFFF).to_bytes(2, "big")
    return with_fcs(bytes(body))


@cocotb.test()
async def receive_checks_and_stray_segments(dut):
    env = await start_env(dut, seed=21)
    peer, other = await opened(env, conns=(0, 1))
    peer.manual = True
    data = payload(40, 9)
    peer.send(data)
    good = peer.segment(cycle_now(), 0, 40)
    peer.outbox.remove(good)
    frame = good.data
    bad_fcs = bytes(frame[:-4]) + bytes(4)
    cases = [
        (bad_fcs, "mac"),
        (corrupt(frame, 24, b"\x12\x34", ip_checksum=False), "ip"),
        (corrupt(frame, 20, b"\x20\x00"), "fragment"),
        (corrupt(frame, 46, b"\x40"), "malformed"),
        (corrupt(frame, 60, b"\xff"), "tcp"),
    ]
    for data_bytes, want in cases:
        got = await env.rx_wait(env.send_frame(data_bytes))
        assert got == want, "%s check gave %s" % (want, got)
    c = env.model.conns[0]
    assert not c.rx_pending and not c.delivered

    # Stray segments on a synchronized connection
    strays = (lambda: peer.raw(cycle_now(), "R", seq_add(c.rcv_nxt, 5), ack=0),
              lambda: peer.raw(cycle_now(), "SA", c.rcv_nxt),
              lambda: peer.raw(cycle_now(), "A", c.rcv_nxt, ack=seq_add(c.snd_max, 100)))
    for build in strays:
        out = build()
        peer.outbox.remove(out)
        await env.rx_wait(env.send_frame(out.data, peer=peer, out=out))
    for name in ("RX_RST_DROP", "RX_SYN_DROP", "RX_ACK_UNSENT"):
        assert env.model.counters[name] == 1, name
    assert c.state == M.ESTABLISHED
    await env.rx_wait(env.send_frame(frame))
    await env.wait_for(lambda: bytes(c.delivered) == data, "delivery after the errors", 500)

    # An acceptable RST aborts without an RST of ours
    other.ack_delay = 10000
    held = await env.message(1, payload(16), tag=7)
    await env.wait_for(lambda: held.value.frames, "frame on conn 1")
    await env.cycles(4)
    other.rst(cycle_now())
    m, = await env.reported([held])
    assert m.reason == M.ABORTED
    await env.cycles(100)
    assert not [x for x in env.model.conns[1].controls if x[0] == "RST"], "RST sent"
    await env.finish()


@cocotb.test()
async def fast_retransmit(dut):
    env = await start_env(dut, seed=22)
    peer, = await opened(env, ack_delay=4)
    target = env.model.conns[0].snd_nxt
    peer.drop_plan.append(lambda seq, data, flags: seq == target and data)
    sent = [await env.message(0, payload(40, k), tag=k) for k in range(5)]
    msgs = await env.reported(sent)
    assert all(m.reason == M.ACKED for m in msgs)
    assert len(msgs[0].frames) == 2, msgs[0].frames
    counters = env.model.counters
    assert counters["FAST_RETRANSMIT"] == 1 and counters["RTO"] == 0, counters
    assert counters["DUP_ACKS"] >= 3
    await env.finish()


@cocotb.test()
async def message_ended_early(dut):
    """A first beat before the last payload beat ends the message with zero bytes."""
    env = await start_env(dut, seed=23)
    peer, = await opened(env)
    short = await env.message(0, payload(40, 4), tag=1, stop_after=4)
    follow = await env.message(0, payload(12, 5), tag=2)
    a, b = await env.reported([short, follow])
    assert a.reason == b.reason == M.ACKED
    assert a.payload == payload(40, 4)[:16] + bytes(24)
    assert bytes(peer.stream) == a.payload + b.payload
    await env.finish()


@cocotb.test()
async def simultaneous_close(dut):
    """Both ends close at once, through CLOSING or FIN_WAIT_2, and TIME_WAIT ends it."""
    env = await start_env(dut, seed=24, watchdog_cycles=30000)
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 4)
    await env.reg_write(REG["TIME_WAIT"], 20)
    peer = await env.open(0, ack_delay=200)
    sent = await env.message(0, payload(24), tag=1)
    await env.reported([sent])
    await env.command(0, M.CMD_CLOSE)
    peer.send(b"", fin=True)
    c = env.model.conns[0]
    await env.wait_for(lambda: c.state == M.TIME_WAIT, "TIME_WAIT", 2000)
    await env.time_wait_end(0)
    assert peer.fin_received
    await env.finish()


@cocotb.test()
async def window_update_after_delivery(dut):
    """A receive window that grows back to the send limit as the consumer drains is
    advertised at once, without data to carry it."""
    env = await start_env(dut, seed=25)
    await env.setup()
    regions = list(env.model.conns[0].entry[6:])
    regions[2] = 0 | (3 << 16)          # 8 receive rows, a 64 byte window
    peer = await env.open(0, regions=regions, mss=40)
    env.cons_ready_prob = 0.0
    peer.send(payload(56, 3))
    c = env.model.conns[0]
    await env.wait_for(lambda: len(c.rx_stream) == 56, "56 bytes received", 1000)
    await env.cycles(100)
    assert c.rcv_wnd() == 8, c.rcv_wnd()
    frames = len(env.tx_frames)
    released = cycle_now()
    env.cons_ready_prob = 1.0
    await env.wait_for(lambda: len(c.delivered) == 56, "delivery", 500)

    def window_of(frame):
        body = bytes(frame.raw[7:-4])
        return struct.unpack_from("!H", body, 14 + 20 + 14)[0]

    limit = c.send_limit
    try:
        await env.wait_for(lambda: any(window_of(f) >= limit for f in env.tx_frames[frames:]),
                           "window update", 400)
    except AssertionError:
        raise AssertionError("no window update of at least %d after the consumer was released "
                             "at edge %d; frames since (start, window): %s" % (
                                 limit, released, [(f.start_cycle, window_of(f))
                                                   for f in env.tx_frames[frames:]]))
    update = next(f for f in env.tx_frames[frames:] if window_of(f) >= limit)
    assert update.start_cycle > released and len(update.raw) - 7 == 64, "update %d bytes" % (
        len(update.raw) - 7)
    await env.finish()
