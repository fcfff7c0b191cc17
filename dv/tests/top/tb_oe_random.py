"""Order-entry engine top: mixed random traffic on three connections against the model."""

import collections
import random

import cocotb
from cocotb.triggers import Lock

from model import amb_oe_model as M
from model.amb_oe_model import REG, seq_add, seq_diff
from tb.oe_env import cycle_now, start_env
from tb.oe_frames import frames_of, tcp_header

LENGTHS = (1, 2, 7, 16, 33, 64, 200, 700)


def payload(n, fill):
    return bytes((fill * 13 + 5 * i) & 0xFF for i in range(n))


@cocotb.test()
async def random_traffic(dut):
    """Plain, stored and speculative messages, commits and cancels, report and consumer
    backpressure and received data, all checked by the model, the peers and the counters."""
    rng = random.Random(31)
    env = await start_env(dut, seed=31, watchdog_cycles=60000)
    env.rep_ready_prob = 0.6
    env.cons_ready_prob = 0.8
    await env.setup()
    conns = (0, 3, 9)
    peers = {}
    for conn in conns:
        peers[conn] = await env.open(conn, vlan=0x0100 + conn if conn == 3 else None,
                                     ack_delay=rng.randint(2, 40))
        peers[conn].send(payload(rng.randint(100, 900), conn))
    sent = []
    for n in range(90):
        conn = rng.choice(conns)
        length = rng.choice(LENGTHS)
        if rng.random() < 0.2:
            group = rng.randrange(M.DEFS["AMB_OE_GROUPS"])
            sent.append(await env.message(conn, payload(length, n), tag=n, spec=True,
                                          group=group))
            await env.cycles(rng.randint(0, 12))
            await env.resolve(group, commit=rng.random() < 0.6)
        else:
            sent.append(await env.message(conn, payload(length, n), tag=n,
                                          timing=rng.choice(("prompt", "random")),
                                          supply_sum=rng.random() < 0.7))
        if rng.random() < 0.1:
            await env.cycles(rng.randint(10, 120))
    msgs = await env.reported(sent, limit=20000)
    reasons = {M.REASON_NAMES[m.reason] for m in msgs}
    env.log.info("reasons seen: %s" % sorted(reasons))
    assert {"ACKED", "CANCELLED"} <= reasons, reasons
    for conn in conns:
        c = env.model.conns[conn]
        await env.wait_for(lambda: len(c.delivered) == len(peers[conn].sent_data()),
                           "conn %d delivery" % conn, 3000)
    await env.finish()


@cocotb.test()
async def small_regions_and_backpressure(dut):
    """Regions of 64 rows and 8 descriptors, slow report and consumer ports, small peer
    windows and short timers, so that drops for room, zero windows and probes happen."""
    rng = random.Random(2)
    env = await start_env(dut, seed=2, watchdog_cycles=80000)
    env.rep_ready_prob = 0.3
    env.cons_ready_prob = 0.5
    await env.setup()
    await env.reg_write(M.REG["TICK_PERIOD"], 8)
    await env.reg_write(M.REG["PERSIST_TIME"], 6)
    await env.reg_write(M.REG["RTO_INIT"], 60)
    conns = (1, 4)
    peers = {}
    for conn in conns:
        regions = list(env.model.conns[conn].entry[6:])
        regions[0] = (conn * 512) | (6 << 16)
        regions[1] = (conn * 64) | (3 << 16)
        peers[conn] = await env.open(conn, regions=regions, ack_delay=rng.randint(2, 60),
                                     capacity=rng.choice((400, 1000, 16384)))
        peers[conn].send(payload(rng.randint(100, 900), conn))
    sent = []
    for n in range(70):
        conn = rng.choice(conns)
        length = rng.choice((1, 5, 16, 40, 64, 120, 300))
        if rng.random() < 0.25:
            group = rng.randrange(4)
            together = (group, True) if rng.random() < 0.2 else None
            sent.append(await env.message(conn, payload(length, n), tag=n, spec=True,
                                          group=group, resolve=together))
            await env.cycles(rng.randint(0, 20))
            await env.resolve(group, commit=rng.random() < 0.6)
        else:
            sent.append(await env.message(conn, payload(length, n), tag=n,
                                          timing=rng.choice(("prompt", "random")),
                                          supply_sum=rng.random() < 0.7))
        if rng.random() < 0.05:
            for peer in peers.values():
                peer.read(edge=cycle_now())
        if rng.random() < 0.1:
            await env.cycles(rng.randint(10, 200))
    for peer in peers.values():
        peer.read(edge=cycle_now())
    env.rep_ready_prob = 0.8
    msgs = await env.reported(sent, limit=30000)
    reasons = {M.REASON_NAMES[m.reason] for m in msgs}
    env.log.info("reasons seen: %s" % sorted(reasons))
    assert {"ACKED", "CANCELLED", "DROP_BUFFER", "DROP_DESC"} <= reasons, reasons
    await env.finish()


# Small rings, removals and windows that close
PSH_ACK = 0x18


class Traffic:
    """Background peers, report port and gate for the ring and persist cases."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.stopped = False
        self.rejects = []
        self.reject_lock = Lock()
        self.held_low = 0
        self.paused = set()

    async def read_at_random(self, peer, hold_chance):
        """The peer's application reads everything at random times, and now and then not
        for a long while, so its window closes. A read with nothing unread would send a
        duplicate acknowledgement, so none is made."""
        while not self.stopped:
            wait = self.rng.randint(1000, 2500) if self.rng.random() < hold_chance \
                else self.rng.randint(40, 400)
            await self.env.cycles(wait)
            if peer.conn not in self.paused and len(peer.stream) > peer.app_read:
                peer.read(edge=cycle_now())

    async def report_phases(self):
        """Spells of rep_ready held low between spells of random readiness."""
        env = self.env
        while not self.stopped:
            if self.rng.random() < 0.3:
                env.rep_ready_prob = 0.0
                spell = self.rng.randint(300, 1500)
                self.held_low += spell
            else:
                env.rep_ready_prob = self.rng.choice((0.2, 0.5, 0.9, 1.0))
                spell = self.rng.randint(100, 800)
            await env.cycles(spell)

    def no_duplicate_acks(self, peer):
        """Hold back every pure acknowledgement that repeats the peer's last acknowledgement
        number and window. Without duplicates the engine has no cause for a fast
        retransmit, so any resend in these cases is a fault."""
        last = {}
        original = peer.due

        def due(edge):
            kept = []
            for frame in original(edge):
                header = tcp_header(bytes(frame.data[:-4]))
                if header is not None and header[2] & 0x10:
                    if header[2] == 0x10 and header[4] == 0 \
                            and last.get("view") == (header[1], header[3]):
                        continue
                    last["view"] = (header[1], header[3])
                kept.append(frame)
            return kept

        peer.due = due

    def gate_on(self, conn, chance):
        """Let the gate reject some first good frames of committed messages: the frame
        never reaches the peer and the reject follows its end."""
        env = self.env

        def gate(frame, body):
            header = tcp_header(body)
            if header is None or header[2] != PSH_ACK or self.stopped:
                return False
            c = env.model.conns[conn]
            m = next((x for x in c.messages if x.live and x.seq == header[0]
                      and not x.spec and x.frames and x.frames[-1][0] == frame.start_cycle
                      and x.good_frames == 1), None)
            if m is None or self.rng.random() >= chance:
                return False
            cocotb.start_soon(self._reject(c, m))
            return True

        env.gate_hold[conn] = gate

    async def _reject(self, c, m):
        async with self.reject_lock:
            result = await self.env.gate_reject(c.session, m.seq)
        self.rejects.append((m, result))
        if result != "rewind" and m.live:
            self.env.error("gate reject of %r's first good frame: %s" % (m, result))


def even_payload(length, fill):
    """Even lengths only: a probe carries SND.NXT - 1, which a one-byte message at SND.PTR
    would make look like a plain acknowledgement."""
    return payload(length + (length & 1), fill)


def resent(msgs):
    """Every message that went more than once, each as a readable line."""
    return ["%r: frames (start, FCS edge, good) %s" % (m, m.frames)
            for m in msgs if m.admitted and len(m.frames) > 1]


def probe_count(env, peer):
    ends = {m.end_seq for m in env.model.conns[peer.conn].messages if m.admitted}
    return sum(1 for _, header in frames_of(env, peer)
               if header is not None and header[2] == 0x10 and header[4] == 0
               and seq_add(header[0], 1) in ends)


async def wind_down(env, traffic, peers, sent, limit):
    """Stop the background, open every window and take every report."""
    traffic.stopped = True
    env.rep_ready_prob = 1.0
    for peer in peers.values():
        peer.capacity = 65535
        peer.read(edge=cycle_now())
    try:
        return await env.reported(sent, limit=limit)
    except AssertionError:
        stuck = [p.value for p in sent if p.value.reported_edge is None][:6]
        raise AssertionError("never reported: %s%s" % (
            "; ".join("%r frames %s" % (m, m.frames) for m in stuck),
            "".join("\n" + e for e in env.errors[:20]))) from None


def check_once(env, msgs):
    """Nothing is lost on the way to the peer and no timer may expire in this time, and no
    payload is late or has a wrong sum, so every message goes at most once and nothing
    counts as resent (TX_RESEND, RTO and FAST_RETRANSMIT)."""
    twice = resent(msgs)
    for line in twice[:8]:
        env.error("sent more than once without a loss or timeout: " + line)
    for name in ("TX_RESEND", "RTO", "FAST_RETRANSMIT", "UNDERRUN", "SUM_MISMATCH"):
        if env.model.counters[name]:
            env.error("%s is %d in the model, 0 expected" % (name, env.model.counters[name]))


@cocotb.test()
async def small_rings_and_removals(dut):
    """Message regions of 1, 2 and 4 descriptors beside 8 and 64, so regions fill and
    admissions drop with DROP_DESC. Speculative groups of many messages are cancelled or
    committed, some left to the resolve timeout, the gate rejects first frames, the
    peers' windows close and reopen, and reports are held back for long spells."""
    rng = random.Random(41)
    env = await start_env(dut, seed=41, watchdog_cycles=150000)
    env.cons_ready_prob = 0.8
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 4)
    await env.reg_write(REG["PERSIST_TIME"], 10)
    await env.reg_write(REG["RTO_INIT"], 20000)
    await env.reg_write(REG["RTO_MAX"], 40000)
    await env.reg_write(REG["MAX_FRAME"], 1000)
    await env.reg_write(REG["CTRL"], 1)
    await env.reg_write(REG["GATE_WINDOW"], 160)
    rings = {0: 0, 1: 1, 2: 2, 5: 3, 9: 6}
    capacity = {0: 700, 1: 600, 2: 1200, 5: 900, 9: 4000}
    peers = {}
    traffic = Traffic(env, rng)
    for conn, log2 in rings.items():
        regions = list(env.model.conns[conn].entry[6:])
        regions[1] = (conn * 64) | (log2 << 16)
        peers[conn] = await env.open(conn, regions=regions, capacity=capacity[conn],
                                     ack_delay=rng.randint(4, 40))
    peers[9].send(payload(500, 9))
    for conn in (2, 5, 9):
        traffic.gate_on(conn, 0.06)
    for peer in peers.values():
        traffic.no_duplicate_acks(peer)
    await env.drain()
    for peer in peers.values():
        cocotb.start_soon(traffic.read_at_random(peer, 0.25))
    cocotb.start_soon(traffic.report_phases())

    sent = []
    left_open = {}
    tag = 0
    for _ in range(110):
        conn = rng.choice(tuple(rings))
        if conn in left_open:
            # Left alone, an unresolved frame reaches MAX_FRAME
            await env.cycles(300)
            await env.resolve(left_open.pop(conn), commit=False)
            continue
        if rng.random() < 0.2:
            for _ in range(rng.randint(1, 8 if rings[conn] < 3 else 30)):
                tag += 1
                sent.append(await env.message(conn, even_payload(rng.randint(2, 16), tag),
                                              tag=tag, spec=True, group=conn))
            if rng.random() < 0.15:
                left_open[conn] = conn
            else:
                await env.cycles(rng.randint(0, 40))
                await env.resolve(conn, commit=rng.random() < 0.35)
        else:
            tag += 1
            length = rng.choice((2, 8, 40, 100, 240, 400, 520))
            sent.append(await env.message(conn, even_payload(length, tag), tag=tag,
                                          timing=rng.choice(("prompt", "random")),
                                          supply_sum=rng.random() < 0.7))
        if rng.random() < 0.15:
            await env.cycles(rng.randint(20, 600))
    for group in left_open.values():
        await env.resolve(group, commit=rng.random() < 0.5)

    msgs = await wind_down(env, traffic, peers, sent, 40000)
    reasons = collections.Counter(M.REASON_NAMES[m.reason] for m in msgs)
    probes = {conn: probe_count(env, peer) for conn, peer in peers.items()}
    env.log.info("reasons %s, gate rejects %s, probes %s, rep_ready held low %d cycles" % (
        dict(reasons), [r for _, r in traffic.rejects], probes, traffic.held_low))
    for needed in ("ACKED", "CANCELLED", "DROP_DESC", "GATE_REJECTED"):
        if not reasons[needed]:
            env.error("no message ended %s, so the case missed what it is for" % needed)
    if not sum(probes.values()):
        env.error("no zero-window probe was sent, so the persist checks saw nothing")
    for conn in rings:
        if not any(m.reason == M.ACKED for m in msgs if m.conn == conn):
            env.error("conn %d never had a message acknowledged" % conn)
    check_once(env, msgs)
    await env.finish()


@cocotb.test()
async def persist_behind_cancelled_groups(dut):
    """A message, a group of many short speculative messages that is cancelled, and a
    longer message, again and again on four connections, while the peers' windows close
    and reopen and the report port is held back. With PERSIST_TIME one tick of one cycle,
    the model checks every probe against the window and that none is missing once the
    message at SND.PTR stops fitting, however many removed descriptors lie before it."""
    rng = random.Random(42)
    env = await start_env(dut, seed=42, watchdog_cycles=150000)
    env.cons_ready_prob = 0.9
    await env.setup()
    await env.reg_write(REG["TICK_PERIOD"], 1)
    await env.reg_write(REG["PERSIST_TIME"], 1)
    await env.reg_write(REG["RTO_INIT"], 20000)
    await env.reg_write(REG["RTO_MAX"], 40000)
    conns = (0, 3, 6, 12)
    peers = {}
    traffic = Traffic(env, rng)
    for conn in conns:
        peers[conn] = await env.open(conn, capacity=rng.choice((400, 500, 640)),
                                     ack_delay=rng.randint(2, 24))
        traffic.no_duplicate_acks(peers[conn])
    await env.drain()
    for peer in peers.values():
        cocotb.start_soon(traffic.read_at_random(peer, 0.3))
    cocotb.start_soon(traffic.report_phases())

    sent = []
    tag = 0
    for _ in range(30):
        conn = rng.choice(conns)
        peer = peers[conn]
        c = env.model.conns[conn]
        closed = rng.random() < 0.7
        if closed:
            # Fill what is left of the window, so the next messages wait for a read
            traffic.paused.add(conn)
            for _ in range(100):
                if c.snd_una == c.snd_nxt and peer.ack_due is None and not peer.outbox:
                    break
                if len(peer.stream) > peer.app_read:
                    peer.read(edge=cycle_now())
                await env.cycles(60)
            else:
                raise AssertionError("conn %d never acknowledged up to SND.NXT" % conn)
            await env.cycles(40)
            room = seq_diff(seq_add(c.snd_una, c.snd_wnd), c.snd_nxt) & ~1
            if room > 0:
                tag += 1
                sent.append(await env.message(conn, payload(room, tag), tag=tag))
        first = rng.randint(20, 90) * 2
        tag += 1
        sent.append(await env.message(conn, payload(first, tag), tag=tag))
        for _ in range(rng.randint(20, 58)):
            tag += 1
            sent.append(await env.message(conn, even_payload(2, tag), tag=tag, spec=True,
                                          group=conn))
        await env.cycles(rng.randint(0, 30))
        await env.resolve(conn, commit=rng.random() < 0.15)
        tag += 1
        # The second message fits the whole buffer but not beside the first
        second = min(peer.capacity, rng.randint(peer.capacity - first + 2, peer.capacity))
        sent.append(await env.message(conn, payload(second & ~1, tag), tag=tag))
        if closed:
            await env.cycles(rng.randint(20, 200))
            peer.read(edge=cycle_now())
            await env.cycles(rng.randint(300, 900))
            traffic.paused.discard(conn)
        await env.cycles(rng.randint(20, 400))

    msgs = await wind_down(env, traffic, peers, sent, 40000)
    reasons = collections.Counter(M.REASON_NAMES[m.reason] for m in msgs)
    probes = {conn: probe_count(env, peer) for conn, peer in peers.items()}
    env.log.info("reasons %s, probes %s, rep_ready held low %d cycles" % (
        dict(reasons), probes, traffic.held_low))
    for needed in ("ACKED", "CANCELLED"):
        if not reasons[needed]:
            env.error("no message ended %s, so the case missed what it is for" % needed)
    if not sum(probes.values()):
        env.error("no zero-window probe was sent, so the persist checks saw nothing")
    check_once(env, msgs)
    await env.finish()
