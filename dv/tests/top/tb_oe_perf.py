"""Order-entry engine top: latency and throughput against the engine's targets."""

import struct
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.all import Ether, Raw

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add
from tb.oe_env import LOCAL_MAC, cycle_now, start_env
from tb.oe_peer import Peer, mac_text

ROOT = Path(__file__).resolve().parents[3]
FIGURES = ROOT / "build" / "perf"

LATENCY_TARGET = 4
MAX_GAP = 15
MIN_GAP = 12
LATE_ACK = 6250
EQUAL_DESCRIPTORS = 64
BURST_WAIT_BOUND = 100
FRAME_GAP = 4
DUE_SLACK = 8
CHOICE_LEAD = 8


def payload(n, fill=0):
    return bytes((fill + 11 * i + 3) & 0xFF for i in range(n))


def frame_bytes(length, vlan):
    """Bytes after the SFD of a data frame, FCS included."""
    return max(60, 54 + 4 * int(vlan) + length) + 4


def report(env, name, line):
    print(line)
    env.log.info(line)
    FIGURES.mkdir(parents=True, exist_ok=True)
    (FIGURES / f"{name}.txt").write_text(line + "\n")


class GapMeter:
    """Every /S/ and /T/ on xgmii_txd, and the idle bytes between them, /T/ included."""

    def __init__(self, dut):
        self.dut = dut
        self.starts = []
        self.terms = []
        self.gaps = []
        cocotb.start_soon(self._run())

    async def _run(self):
        gap = None
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            try:
                data = int(self.dut.xgmii_txd.value)
                ctrl = int(self.dut.xgmii_txc.value)
            except ValueError:
                continue
            now = cycle_now()
            for lane in range(4):
                byte = (data >> (8 * lane)) & 0xFF
                is_ctrl = (ctrl >> lane) & 1
                if is_ctrl and byte == 0xFD:
                    self.terms.append((now, lane))
                    gap = 1
                elif is_ctrl and byte == 0xFB:
                    self.starts.append(now)
                    if gap is not None:
                        self.gaps.append((now, gap))
                    gap = None
                elif is_ctrl and gap is not None:
                    gap += 1

    def gaps_between(self, first, last):
        """Gaps before every /S/ after cycle first up to cycle last."""
        return [gap for start, gap in self.gaps if first < start <= last]


class LateAckPeer(Peer):
    """A peer that acknowledges every segment on its own, late cycles after its end."""

    def __init__(self, *args, late=0, **kwargs):
        self.late = late
        self.late_acks = []
        super().__init__(*args, **kwargs)

    def owe_ack(self, edge, now=False):
        if now or not self.late or self.state != "established":
            super().owe_ack(edge, now)
            return
        self.late_acks.append((edge + self.late, self.rcv_nxt))

    def due(self, edge):
        while self.late_acks and self.late_acks[0][0] <= edge:
            _, ack = self.late_acks.pop(0)
            frame = self.raw(edge, "A", self.snd_nxt, ack=ack, window=self.window())
            frame.what = "late ACK"
        return super().due(edge)


async def open_late(env, conn, late, regions=None):
    """Open conn with a peer that acknowledges late cycles after each segment."""
    await env.write_entry(conn, env.entry(conn, regions=regions))
    c = env.model.conns[conn]
    env.peers[conn] = LateAckPeer(env.model, conn, c.peer_ip, c.peer_port, c.peer_mac,
                                  env.model.regs["LOCAL_IP"], c.local_port,
                                  LOCAL_MAC, late=late, capacity=65535)
    peer = env.peers[conn]
    await env.command(conn, M.CMD_OPEN)
    await env.wait_for(lambda: peer.state == "established"
                       and env.model.conns[conn].state == M.ESTABLISHED,
                       "conn %d established" % conn, limit=3000)
    return peer


async def prompt_env(dut, seed, watchdog):
    env = await start_env(dut, seed=seed, watchdog_cycles=watchdog)
    env.rep_ready_prob = 1.0
    env.cons_ready_prob = 1.0
    await env.setup()
    return env


async def line_rate_source(env, meter, conns, count, ahead=3, length=8, first_tag=0):
    """Offer messages back to back while keeping ahead of them admitted and not yet on the
    wire, so the transmitter never waits on the source."""
    sent = []
    base = len(meter.starts)
    for k in range(count):
        while k - (len(meter.starts) - base) >= ahead:
            await RisingEdge(env.dut.clk)
        conn = conns[k % len(conns)]
        sent.append(await env.message(conn, payload(length, k), tag=first_tag + k))
    return sent


def outstanding_peak(messages):
    """Most messages admitted and not yet reported at any admission edge."""
    admitted = [m for m in messages if m.admitted]
    peak = 0
    for m in admitted:
        held = sum(1 for other in admitted if other.edge <= m.edge
                   and (other.reported_edge is None or other.reported_edge > m.edge))
        peak = max(peak, held)
    return peak


def check_line_rate(env, meter, messages, label):
    """Every gap from the first data frame to the last is at most MAX_GAP bytes, and
    every message left in exactly one good frame."""
    starts = [m.frames[0][0] for m in messages if m.frames]
    if len(starts) != len(messages):
        env.error("%s: %d of %d messages never left" % (label, len(messages) - len(starts),
                                                        len(messages)))
        return None
    first, last = min(starts), max(starts)
    gaps = meter.gaps_between(first, last)
    frames = sum(1 for start in meter.starts if first <= start <= last)
    for m in messages:
        if len(m.frames) != 1 or not m.frames[0][2]:
            env.error("%s: %r left in frames %s" % (label, m, m.frames))
    over = [gap for gap in gaps if gap > MAX_GAP]
    if over:
        env.error("%s: %d gaps over %d bytes, widest %d" % (label, len(over), MAX_GAP,
                                                            max(over)))
    if frames != len(messages):
        env.error("%s: %d frames between the first and last data frame for %d messages"
                  % (label, frames, len(messages)))
    slots = sum(-(-(8 + frame_bytes(m.length, env.model.conns[m.conn].vlan) + MIN_GAP) // 4)
                for m in messages)
    return first, last, max(gaps), min(gaps), slots


@cocotb.test()
async def latency_sweep(dut):
    """First beat to /S/ over lengths, connections, VLAN and the first beat's phase after
    the previous frame's /T/."""
    env = await prompt_env(dut, seed=41, watchdog=40000)
    conns = ((0, None), (5, 0x0123), (10, None), (15, 0x2FFF))
    for conn, vlan in conns:
        await env.open(conn, vlan=vlan, capacity=65535)
    await env.drain()
    await env.tx_idle()
    meter = GapMeter(dut)

    # The previous frame's /T/ is worked out from its /S/ and length, and checked at the end
    async def frame_of(count, length, vlan):
        await env.wait_for(lambda: len(meter.starts) > count, "frame %d" % count, 600)
        start = meter.starts[count]
        return start, start + (8 + frame_bytes(length, vlan)) // 4

    lengths = (1, 2, 3, 4, 5, 8, 60, 61, 1460)
    phases = (0, 1, 2, 3, 4, 7)
    count = len(meter.starts)
    await env.message(0, payload(30), tag=0)
    _, previous_term = await frame_of(count, 30, False)
    terms = [previous_term]
    results = []
    tag = 0
    for phase in phases:
        for conn, vlan in conns:
            for length in lengths:
                tag += 1
                target = previous_term + phase
                if cycle_now() > target - 2:
                    env.error("case %d planned for edge %d, now %d" % (tag, target, cycle_now()))
                await env.until(target - 2)
                count = len(meter.starts)
                sent = await env.message(conn, payload(length, tag), tag=tag)
                if sent.taken != target:
                    env.error("first beat taken at edge %d, planned %d" % (sent.taken, target))
                start, previous_term = await frame_of(count, length, vlan is not None)
                terms.append(previous_term)
                delay = start - sent.taken
                results.append((delay, -tag, length, conn, sent.taken - terms[-2]))
                if delay > LATENCY_TARGET:
                    env.error("/S/ %d cycles after the first beat: length %d conn %d vlan %s "
                              "phase %d" % (delay, length, conn, vlan is not None, phase))
    await env.tx_idle()
    seen = {cycle for cycle, _ in meter.terms}
    if not set(terms) <= seen:
        env.error("/T/ not where worked out at %s" % sorted(set(terms) - seen)[:8])

    worst = max(results)
    best = min(results)
    report(env, "latency_sweep", "latency: worst %d cycles, best %d cycles over %d cases "
           "(%d lengths, %d connections, VLAN on and off, phases %d to %d after /T/), first "
           "worst at length %d conn %d" % (worst[0], best[0], len(results), len(lengths),
                                           len(conns), min(r[4] for r in results),
                                           max(r[4] for r in results), worst[2], worst[3]))
    small = [gap for _, gap in meter.gaps if gap < MIN_GAP]
    if small:
        env.error("%d gaps under %d bytes" % (len(small), MIN_GAP))
    await env.finish()
    assert worst[0] <= LATENCY_TARGET


@cocotb.test()
async def throughput_send(dut):
    """8-byte messages on six connections at line rate while the peers' acknowledgements
    fill the receive port at line rate."""
    env = await prompt_env(dut, seed=42, watchdog=30000)
    conns = (0, 3, 6, 9, 12, 15)
    peers = []
    for conn in conns:
        vlan = 0x0042 if conn == 9 else None
        peers.append(await env.open(conn, vlan=vlan, capacity=60000, ack_delay=10 ** 9))
    await env.drain()
    await env.tx_idle()
    meter = GapMeter(dut)

    # Acknowledgements from the peers, round robin, back to back at the minimum gap. Each
    # one moves the right edge on by a byte so that none counts as a duplicate.
    running = True
    acks = []
    last_window = {}

    async def acknowledge():
        turn = 0
        window = 60000
        while running:
            await RisingEdge(dut.clk)
            if env.driver.queue:
                continue
            peer = peers[turn % len(peers)]
            turn += 1
            window += 1
            out = peer.raw(cycle_now(), "A", peer.snd_nxt, ack=peer.rcv_nxt, window=window)
            last_window[peer.conn] = window
            peer.outbox.remove(out)
            acks.append(env.send_frame(out.data, gap_words=2))

    cocotb.start_soon(acknowledge())
    sent = await line_rate_source(env, meter, conns, 240)
    messages = [await env.settle(s) for s in sent]
    await env.wait_for(lambda: all(m.reason is not None for m in messages), "acks", 4000)
    running = False
    await env.cycles(30)
    for peer in peers:
        peer.ack_due = None
    await env.drain()

    first, last, widest, narrowest, slots = check_line_rate(env, meter, messages, "send")
    not_acked = [m for m in messages if m.reason != M.ACKED]
    if not_acked:
        env.error("%d messages not ACKED, first %r" % (len(not_acked), not_acked[0]))
    received = [rx for rx in acks if rx.term_cycle is not None]
    inside = [rx for rx in received if first <= rx.start_cycle and rx.term_cycle + 2 <= last]
    busy = sum(rx.term_cycle - rx.start_cycle + 3 for rx in inside)
    taken = [rx for rx in received if getattr(rx, "result", None) is not None and rx.result.done]
    cycles = last - first + slots // len(messages)
    report(env, "throughput_send", "send: %d messages of 8 bytes in %d cycles (%.1f%% of line "
           "rate), gaps %d to %d bytes, %d acknowledgements received (%.0f%% of the "
           "receive port), %d not ACKED, peak %d outstanding" % (
               len(messages), cycles, 100.0 * slots / cycles, narrowest, widest,
               len(received), 100.0 * busy / max(1, last - first), len(not_acked),
               outstanding_peak(messages)))
    if len(taken) != len(received):
        env.error("%d acknowledgements not applied" % (len(received) - len(taken)))

    # The last acknowledgement of each peer set SND.UNA and SND.WND
    for peer in peers:
        live = await env.check_live(peer.conn)
        if live[1] != live[3] or live[5] != last_window[peer.conn]:
            env.error("conn %d: SND.UNA 0x%x, SND.NXT 0x%x, SND.WND %d, last window %d" % (
                peer.conn, live[1], live[3], live[5], last_window[peer.conn]))
    for name in ("DROP_STATE", "DROP_LENGTH", "DROP_BUFFER", "DROP_DESC", "DROP_SPEC_BUSY",
                 "RX_MAC_FAIL", "TX_RESEND"):
        if await env.counter(name):
            env.error("%s counted" % name)
    await env.finish()


def ack_of(body):
    offset = 18 if body[12:14] == b"\x81\x00" else 14
    return struct.unpack_from("!I", body, offset + 20 + 8)[0]


def latest_start(frames, due, bound, own_start, passed_at):
    """Latest /S/ the wait bound allows a frame due at edge due: the rest of the frame on
    the wire when its wait passes the bound, then every frame whose wait passed the bound
    earlier (passed_at maps a frame's /S/ to that edge)."""
    passed = due + bound
    # The next frame is chosen some cycles before its /S/, and a segment is owed some
    # cycles after its frame ends, so a frame that starts just after the wait passes the
    # bound was already chosen and counts as the one on the wire
    on_wire = [frame for frame in frames if frame.start_cycle != own_start
               and frame.start_cycle <= passed + CHOICE_LEAD
               and passed <= frame.end_cycle + FRAME_GAP]
    latest = max([passed] + [frame.end_cycle + FRAME_GAP for frame in on_wire])
    for frame in frames:
        if passed <= frame.start_cycle < own_start and frame not in on_wire \
                and passed_at.get(frame.start_cycle, passed) < passed:
            latest += frame.end_cycle - frame.start_cycle + FRAME_GAP
    return latest + DUE_SLACK


@cocotb.test()
async def wait_bound_under_a_burst(dut):
    """300 cycles into a burst of 8-byte messages at line rate on six connections, the
    host sends a raw frame and the peer of a seventh connection sends 20 bytes. Neither
    the raw frame nor the acknowledgement may wait for the end of the burst."""
    env = await prompt_env(dut, seed=46, watchdog=30000)
    await env.reg_write(REG["WAIT_BOUND"], BURST_WAIT_BOUND)
    conns = tuple(range(6))
    for conn in conns:
        await env.open(conn, capacity=60000)
    quiet = await env.open(7)
    quiet.manual = True
    quiet.send(payload(20, 7))
    target = seq_add(quiet.snd_nxt, 20)
    raw = bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src=mac_text(LOCAL_MAC), type=0x88B5)
                / Raw(payload(50, 9)))
    for k in range(0, len(raw), 4):
        await env.reg_write(REG["RAW_TX_DATA"], int.from_bytes(raw[k:k + 4], "little"))
    await env.drain()
    await env.tx_idle()
    meter = GapMeter(dut)

    start = cycle_now()
    source = cocotb.start_soon(line_rate_source(env, meter, conns, 240))
    await env.until(start + 300)
    await env.reg_write(REG["RAW_TX_SEND"], len(raw), expect_err=0)
    raw_due = env.apb.last_access_cycle
    quiet.segment(cycle_now(), 0, 20)
    sent = await source
    messages = [await env.settle(s) for s in sent]
    await env.wait_for(lambda: all(m.reason is not None for m in messages), "acks", 4000)
    await env.drain()

    # When each became due and when it left
    c = env.model.conns[7]
    ack_due = next(edge for edge, value in c.rcv_history if value == target)
    raw_frame = next(f for f in env.tx_frames if bytes(f.raw[7:-4]) == raw)
    ack_frame = next(f for f in env.tx_frames if f.start_cycle >= ack_due - M.HEADER_CYCLES
                     and env._peer_of(bytes(f.raw[7:-4])) is quiet
                     and ack_of(bytes(f.raw[7:-4])) == target)
    passed_at = {m.frames[0][0]: m.edge + BURST_WAIT_BOUND for m in messages
                 if m.frames and m.frames[0][0] - m.edge > BURST_WAIT_BOUND}
    passed_at[raw_frame.start_cycle] = raw_due + BURST_WAIT_BOUND
    passed_at[ack_frame.start_cycle] = ack_due + BURST_WAIT_BOUND
    frames = sorted(env.tx_frames, key=lambda f: f.start_cycle)
    burst_end = max(m.frames[0][0] for m in messages if m.frames)
    results = []
    for name, due, frame in (("raw frame", raw_due, raw_frame),
                             ("acknowledgement on conn 7", ack_due, ack_frame)):
        latest = latest_start(frames, due, BURST_WAIT_BOUND, frame.start_cycle, passed_at)
        results.append("%s %d cycles after it was due (at most %d)" % (
            name, frame.start_cycle - due, latest - due))
        if frame.start_cycle > latest:
            env.error("%s due at edge %d started at edge %d, after the latest start %d; the "
                      "burst's last frame started at %d" % (name, due, frame.start_cycle, latest,
                                                          burst_end))
    report(env, "wait_bound_under_a_burst", "wait bound %d under a burst of %d messages: %s" % (
        BURST_WAIT_BOUND, len(messages), ", ".join(results)))

    # The burst itself
    for m in messages:
        if m.reason != M.ACKED or len(m.frames) != 1 or not m.frames[0][2]:
            env.error("%r left in frames %s" % (m, m.frames))
    await env.finish()


def rx_gap_words(frame_len):
    """Idle words after a frame for a gap of at least 12 bytes, /T/ included."""
    used = 8 + frame_len + 1
    pad = (-used) % 4
    return max(0, -(-(MIN_GAP - 1 - pad) // 4))


def window_of(body):
    offset = 18 if body[12:14] == b"\x81\x00" else 14
    return struct.unpack_from("!H", body, offset + 20 + 14)[0]


@cocotb.test()
async def throughput_receive(dut):
    """Full-size and minimum-size segments back to back on one and on three connections,
    with the consumer always ready."""
    env = await prompt_env(dut, seed=43, watchdog=40000)
    conns = (2, 4, 7, 11)
    peers = {}
    for conn in conns:
        peers[conn] = await env.open(conn)
        peers[conn].manual = True
    await env.drain()
    await env.tx_idle()
    opened_frames = len(env.tx_frames)

    # Segment plans: a burst of full-size, a burst of minimum-size, then the two mixed
    def plan(on):
        sizes = [1460] * 6 + [6] * 36 + [1460, 6, 6, 1460, 6, 1460] * 2
        return [(on[k % len(on)], size) for k, size in enumerate(sizes)]

    segments = plan((2,)) + plan((4, 7, 11))
    offsets = {conn: 0 for conn in conns}
    for conn, size in segments:
        offsets[conn] += size
    for conn in conns:
        peers[conn].send(payload(offsets[conn], conn))
        offsets[conn] = 0
    # The peer sends without waiting for the engine's window, because a consumer that is
    # always ready must keep the window open at line rate
    sent = []
    for conn, size in segments:
        peer = peers[conn]
        out = peer.segment(cycle_now(), offsets[conn], size)
        peer.outbox.remove(out)
        offsets[conn] += size
        sent.append((conn, size, env.send_frame(out.data, peer=peer, out=out,
                                                gap_words=rx_gap_words(len(out.data)))))
    await env.driver.wait_idle()
    first = sent[0][2].start_cycle
    last = sent[-1][2].term_cycle
    await env.drain()

    # Every byte delivered, in order, one burst a segment
    total = 0
    for conn in conns:
        c = env.model.conns[conn]
        want = peers[conn].sent_data()
        total += len(want)
        if bytes(c.delivered) != want:
            env.error("conn %d delivered %d of %d bytes" % (conn, len(c.delivered), len(want)))
    lags = []
    for conn in conns:
        bursts = [b for b in env.bursts if b.conn == conn and not b.eos]
        terms = [rx.term_cycle for c, _, rx in sent if c == conn]
        if len(bursts) != len(terms):
            env.error("conn %d: %d bursts for %d segments" % (conn, len(bursts), len(terms)))
        lags += [burst.start - term for burst, term in zip(bursts, terms)]
    windows = [window_of(f.data) for f in env.tx_frames[opened_frames:]]
    if not windows:
        env.error("no acknowledgement from the engine")
    elif min(windows) == 0:
        env.error("RCV.WND advertised as 0 in %d frames" % windows.count(0))
    wire = sum(8 + len(rx.data) for _, _, rx in sent)
    span = 4 * (last - first + 1)
    report(env, "throughput_receive", "receive: %d bytes in %d segments on 4 connections over "
           "%d cycles (%.0f%% of the port busy with frames), frame end to first consumer "
           "beat %d to %d cycles, smallest advertised RCV.WND %d bytes" % (
               total, len(sent), last - first + 1, 100.0 * wire / span, min(lags), max(lags),
               min(windows) if windows else -1))
    for name in ("RX_OUT_OF_ORDER", "RX_DUPLICATE", "RX_MAC_FAIL", "RX_MALFORMED"):
        if await env.counter(name):
            env.error("%s counted" % name)
    if await env.counter("RX_SEGMENTS") != len(sent):
        env.error("RX_SEGMENTS is not %d" % len(sent))
    await env.finish()


def whole_store_regions():
    return [0 | (13 << 16), 0 | (10 << 16), 0 | (9 << 16), 0 | (5 << 16)]


@cocotb.test()
async def oe1_whole_store(dut):
    """One connection owns the whole transmit buffer and all 1,024 descriptors and sends at
    line rate with every acknowledgement 6,250 cycles late."""
    env = await prompt_env(dut, seed=44, watchdog=40000)

    # The other connections keep one row and one descriptor each at the top of the stores
    for conn in range(1, 16):
        regions = list(env.model.conns[conn].entry[6:])
        regions[0] = 8192 - conn
        regions[1] = 1024 - conn
        await env.write_entry(conn, env.entry(conn, regions=regions))
    peer = await open_late(env, 0, LATE_ACK, regions=whole_store_regions())
    await env.drain()
    await env.tx_idle()
    meter = GapMeter(dut)

    count = 440
    sent = await line_rate_source(env, meter, (0,), count)
    messages = [await env.settle(s) for s in sent]
    await env.wait_for(lambda: all(m.reason is not None for m in messages), "late acks",
                       LATE_ACK + 2000)
    await env.drain()

    first, last, widest, narrowest, slots = check_line_rate(env, meter, messages,
                                                            "whole store")
    dropped = [m for m in messages if not m.admitted]
    not_acked = [m for m in messages if m.reason != M.ACKED]
    peak = outstanding_peak(messages)
    cycles = last - first + slots // len(messages)
    report(env, "oe1_whole_store", "whole store: %d messages in %d cycles (%.1f%% of line "
           "rate), gaps %d to %d bytes, acknowledgements %d cycles late, peak %d "
           "outstanding, %d dropped" % (len(messages), cycles, 100.0 * slots / cycles,
                                        narrowest, widest, LATE_ACK, peak, len(dropped)))
    if dropped or not_acked:
        env.error("%d dropped, %d not ACKED" % (len(dropped), len(not_acked)))
    if peak <= EQUAL_DESCRIPTORS:
        env.error("peak of %d outstanding never passed the equal split" % peak)
    if peer.errors:
        env.errors += peer.errors[:5]
    await env.finish()


@cocotb.test()
async def oe1_equal_split(dut):
    """The equal split with acknowledgements 6,250 cycles late drops with DROP_DESC from
    the message that finds 64 outstanding."""
    env = await prompt_env(dut, seed=45, watchdog=20000)
    await open_late(env, 0, LATE_ACK)
    await env.drain()
    await env.tx_idle()

    # Messages at one per frame time, past the region's size
    sent = []
    for k in range(96):
        start = cycle_now()
        sent.append(await env.message(0, payload(8, k), tag=k))
        await env.until(start + 22)
    messages = [await env.settle(s) for s in sent]
    await env.wait_for(lambda: all(m.reason is not None for m in messages), "late acks",
                       LATE_ACK + 2000)
    await env.drain()

    dropped = [k for k, m in enumerate(messages) if not m.admitted]
    reasons = sorted({M.REASON_NAMES[messages[k].reason] for k in dropped})
    first = dropped[0] if dropped else None
    held = None
    if first is not None:
        edge = messages[first].edge
        held = sum(1 for m in messages[:first] if m.admitted
                   and (m.reported_edge is None or m.reported_edge > edge))
    report(env, "oe1_equal_split", "equal split: first drop at message %s with %s outstanding, "
           "%d dropped (%s), %d ACKED" % (first, held, len(dropped), ", ".join(reasons),
                                          sum(m.reason == M.ACKED for m in messages)))
    if first != EQUAL_DESCRIPTORS or held != EQUAL_DESCRIPTORS:
        env.error("first drop at message %s with %s outstanding, not at %d" % (
            first, held, EQUAL_DESCRIPTORS))
    if reasons != ["DROP_DESC"]:
        env.error("drop reasons %s" % reasons)
    if dropped != list(range(EQUAL_DESCRIPTORS, len(messages))):
        env.error("admissions after the region filled: %s" % [
            k for k in range(EQUAL_DESCRIPTORS, len(messages)) if k not in dropped])
    if await env.counter("DROP_DESC") != len(dropped):
        env.error("DROP_DESC is not %d" % len(dropped))
    await env.finish()
