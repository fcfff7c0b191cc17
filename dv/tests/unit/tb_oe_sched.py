"""Cocotb tests of amb_oe_sched wired to amb_oe_conn, with the other units played here."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CONNS = 16
MASK = 0xFFFF_FFFF
RING = 64
# A descriptor position: the index in bits 9:0 and the ring's wrap bit in bit 10
INDEX = 0x3FF
WRAP = 0x400
LOOK_LAT = 3
# Late queue entries of the scheduler and its backlog candidate states
WAIT_IW = 6
PF_HOLD = 2

CLOSED, SYN_SENT, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2 = 0, 1, 2, 3, 4
TIME_WAIT, CLOSE_WAIT = 6, 7
K_NONE, K_DATA, K_RESEND, K_ACK, K_PROBE, K_SYN, K_FIN, K_RST, K_RAW = range(9)
F_FIN, F_SYN, F_RST, F_PSH, F_ACK = 1, 2, 4, 8, 16
P_NONE, P_UNDERRUN = 0, 3
CMD_OPEN, CMD_CLOSE, CMD_ABORT = 3, 4, 5
IRS = 0x7000_0000


def lt(a, b):
    diff = (b - a) & MASK
    return 0 < diff < 0x8000_0000


def field(value, i, width):
    return (value >> (i * width)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for i, v in enumerate(values):
        out |= (v & ((1 << width) - 1)) << (i * width)
    return out


class Desc:
    def __init__(self, conn, pos, seq, length, ready):
        self.conn = conn
        self.pos = pos
        self.seq = seq
        self.len = length
        self.sum = (seq * 7 + length) & 0xFFFF
        self.row = (seq >> 3) & 0x1FFF
        self.ready = ready
        self.live = True
        self.sent = False
        self.freed = False

    def end(self):
        return (self.seq + self.len) & MASK


class Env:
    """The accept, transmit, receive and register units around the two units."""

    def __init__(self, dut, seed=1, tick=8, rto=40, peer_wnd=3000, ack_delay=30,
                 wait_bound=256, gate_window=0):
        self.dut = dut
        self.gate_window = gate_window
        self.rng = random.Random(seed)
        self.tick = tick
        self.rto = rto
        self.peer_wnd = peer_wnd
        self.ack_delay = ack_delay
        self.wait_bound = wait_bound
        self.cycle = 0
        self.iss = [(0xFFFF_FF00 + 0x0100_0000 * c) & MASK for c in range(CONNS)]
        self.nxt = [0] * CONNS
        self.log2 = [6] * CONNS
        self.tail = [c * RING for c in range(CONNS)]
        self.ring = [[] for _ in range(CONNS)]
        self.descs = {}
        self.looks = []
        self.look_reqs = []
        # Scheduler look-ups past removed descriptors, answered as the persist look-ups
        self.finds = []
        self.find_reqs = []
        self.find_log = []
        self.group_open = [0] * CONNS
        # Gate queue hold as accept keeps it: the newest data frame's window and number
        self.gate_left = [0] * CONNS
        self.gate_seq = [0] * CONNS
        self.gate_held = 0
        # Inputs of the coming cycle
        self.adm = None
        self.ready_q = []
        self.cmd_q = []
        self.rewind = None
        self.raw_pending = 0
        self.raw_len = 0
        # Descriptor reads in flight and segments to the connection unit
        self.reads = []
        self.returns = []
        self.segs = []
        self.last_seg = [-100] * CONNS
        # Transmitter
        self.busy = 0
        self.frame = None
        self.end = None
        self.poison_rate = 0.0
        self.poison_descs = set()
        self.poisoned = []
        # Peer
        self.peer_next = [0] * CONNS
        self.peer_quiet = False
        self.peer_wnds = [peer_wnd] * CONNS
        self.frames = []
        self.first_end = {}
        self.adm_cycle = {}
        self.latency = []
        self.raw_frames = 0
        self.admitted = 0
        self.skips = 0
        self.jumps = []
        # Per cycle, the connection of a late class 2 front: still looking, or holding
        self.watch_front = False
        self.looking = {}
        self.holding = {}
        self.due_peer_data = []

    def con(self, name, c, width):
        return field(int(getattr(self.dut, name).value), c, width)

    def state(self, c):
        return self.con("con_state", c, 4)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        dut.or_rto_init.value = self.rto
        dut.or_rto_max.value = self.rto * 8
        dut.or_retry_limit.value = 15
        dut.or_persist_time.value = 20
        dut.or_time_wait.value = 10
        dut.or_iss.value = pack(self.iss, 32)
        dut.or_mdesc_log2.value = pack(self.log2, 4)
        dut.or_wait_bound.value = self.wait_bound
        dut.rcv_wnd.value = pack([4096] * CONNS, 16)
        self.drive()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def ring_next(self, c, pos):
        """The next position round connection c's ring, flipping the wrap bit at its end."""
        base = c * RING
        if (pos & INDEX) - base + 1 == 1 << self.log2[c]:
            return (pos & WRAP) ^ WRAP | base
        return pos + 1

    def head(self, c):
        """Free every acknowledged or removed message at the front of the ring, as the walker
        does with reports taken at once, and give the oldest one left, or the tail."""
        if self.cycle == 0:
            return self.tail[c]
        una = self.con("con_snd_una", c, 32)
        ring = self.ring[c]
        while ring and (not self.descs[ring[0] & INDEX].live or
                        not lt(una, self.descs[ring[0] & INDEX].end())):
            self.descs[ring.pop(0) & INDEX].freed = True
        return ring[0] if ring else self.tail[c]

    def room(self, c):
        self.head(c)
        return (1 << self.log2[c]) - len(self.ring[c])

    def look_up(self, c, pos):
        """The first live descriptor from pos on and before the ring tail."""
        for _ in range(1 << self.log2[c]):
            if pos == self.tail[c]:
                break
            desc = self.descs.get(pos & INDEX)
            if desc and desc.pos == pos and desc.live and not desc.freed:
                return 1, pos
            pos = self.ring_next(c, pos)
        return 0, 0

    def late_front(self):
        """The connection of a class 2 wait at the late queue's front, and whether its
        candidate is held, or None."""
        sched = self.dut.u_sched
        if not int(sched.late_count.value):
            return None
        front = int(sched.late_queue.value) & ((1 << WAIT_IW) - 1)
        if front >= CONNS or not int(sched.late.value) >> front & 1:
            return None
        held = int(sched.pf_state.value) == PF_HOLD and int(sched.pf_conn.value) == front
        return front, held

    def outstanding(self, c):
        una = self.con("con_snd_una", c, 32)
        return sum(1 for d in self.descs.values() if d.conn == c and lt(una, d.end()))

    def drive(self):
        dut = self.dut
        dut.or_tick.value = int(self.cycle % self.tick == 0)
        cmd = self.cmd_q.pop(0) if self.cmd_q else None
        dut.or_cmd_valid.value = int(cmd is not None)
        dut.or_cmd.value = cmd[0] if cmd else 0
        dut.or_cmd_conn.value = cmd[1] if cmd else 0
        dut.acc_snd_nxt.value = pack(self.nxt, 32)
        dut.acc_head.value = pack([self.head(c) for c in range(CONNS)], 11)
        dut.acc_group_open.value = pack(self.group_open, 1)
        adm = self.adm
        dut.acc_adm_write.value = int(adm is not None)
        dut.acc_adm_valid.value = int(adm is not None)
        if adm:
            dut.acc_adm_conn.value = adm[0]
            desc = self.descs[adm[1] & INDEX]
            dut.acc_adm_desc.value = adm[1]
            dut.acc_adm_seq.value = desc.seq
            dut.acc_adm_len.value = desc.len
            dut.acc_adm_sum.value = desc.sum
            dut.acc_adm_row.value = desc.row
            dut.acc_adm_ready.value = int(desc.ready)
        # Persist look-ups answered LOOK_LAT cycles after the request
        answer = None
        if self.looks and self.looks[0][0] == self.cycle:
            answer = self.looks.pop(0)
        dut.acc_look_valid.value = int(answer is not None)
        dut.acc_look_found.value = answer[1] if answer else 0
        dut.acc_look_desc.value = answer[2] if answer else 0
        found = None
        if self.finds and self.finds[0][0] == self.cycle:
            found = self.finds.pop(0)
            self.find_log.append({"cycle": self.cycle, "conn": found[1], "from": found[2],
                                  "found": found[3], "desc": found[4]})
        dut.acc_find_valid.value = int(found is not None)
        dut.acc_find_found.value = found[3] if found else 0
        dut.acc_find_desc.value = found[4] if found else 0
        ready = None
        if self.ready_q and self.ready_q[0][0] <= self.cycle:
            ready = self.ready_q.pop(0)[1]
            self.descs[ready].ready = True
        dut.acc_ready_valid.value = int(ready is not None)
        dut.acc_ready_desc.value = ready or 0
        rw = self.rewind
        dut.acc_rewind_valid.value = int(rw is not None)
        dut.acc_rewind_conn.value = rw[0] if rw else 0
        dut.acc_rewind_seq.value = rw[1] if rw else 0
        dut.acc_rewind_desc.value = rw[2] if rw else 0
        self.rewind = None
        # Descriptor read data, two cycles after the read
        resp = None
        if self.reads and self.reads[0][0] == self.cycle:
            idx = self.reads.pop(0)[1]
            assert idx in self.descs, f"cycle {self.cycle}: read of descriptor {idx} never written"
            resp = self.descs[idx]
            pf_conn = int(dut.u_sched.pf_conn.value)
            self.returns.append({"cycle": self.cycle, "conn": pf_conn,
                                 "pos": int(dut.u_sched.pf_pos.value),
                                 "ptr": self.con("con_ptr_desc", pf_conn, 11)})
        dut.acc_desc_valid.value = int(resp is not None)
        if resp:
            dut.acc_desc_live.value = int(resp.live)
            dut.acc_desc_seq.value = resp.seq
            dut.acc_desc_len.value = resp.len
            dut.acc_desc_sum.value = resp.sum
            dut.acc_desc_row.value = resp.row
            dut.acc_desc_ready.value = int(resp.ready)
            dut.acc_desc_sent.value = int(resp.sent)
        # One segment a cycle
        seg = None
        for i, s in enumerate(self.segs):
            if s["at"] <= self.cycle and self.cycle - self.last_seg[s["conn"]] >= 4:
                seg = self.segs.pop(i)
                self.last_seg[seg["conn"]] = self.cycle
                break
        dut.rcv_ev_valid.value = int(seg is not None)
        seg = seg or {}
        for name, width in (("conn", 4), ("seq", 32), ("ack", 32), ("flags", 6), ("wnd", 16),
                            ("mss_valid", 1), ("mss", 16), ("len", 11), ("taken", 11),
                            ("data", 2), ("fin", 1), ("drop", 1)):
            getattr(dut, f"rcv_ev_{name}").value = seg.get(name, 0)
        dut.rcv_wnd_open.value = 0
        dut.rcv_wnd_open_conn.value = 0
        # With the gate on, the transmitter reports a frame's end a cycle before it takes
        # the next one, as amb_oe_tx does, and the gate hold relies on that order
        dut.otx_idle.value = int(self.busy == 0 and not (self.gate_window and self.end))
        end = self.end
        self.end = None
        dut.otx_end_valid.value = int(end is not None)
        end = end or {}
        dut.otx_end_conn.value = end.get("conn", 0)
        dut.otx_end_kind.value = end.get("kind", 0)
        dut.otx_end_desc.value = end.get("desc", 0)
        dut.otx_end_seq.value = end.get("seq", 0)
        dut.otx_end_poison.value = end.get("poison", 0)
        dut.acc_rewind_wait.value = 0
        self.gate_seen = [(n > 0, q) for n, q in zip(self.gate_left, self.gate_seq)]
        dut.acc_gate_hold.value = pack([int(n > 0) for n in self.gate_left], 1)
        dut.acc_gate_seq.value = pack(self.gate_seq, 32)
        for c in range(CONNS):
            self.gate_left[c] = max(self.gate_left[c] - 1, 0)
        if end.get("kind") in (K_DATA, K_RESEND) and self.gate_window:
            c = end["conn"]
            if not self.gate_left[c] or not lt(end["seq"], self.gate_seq[c]):
                self.gate_seq[c] = end["seq"]
            self.gate_left[c] = max(self.gate_left[c], self.gate_window)
        dut.or_raw_pending.value = self.raw_pending
        dut.or_raw_len.value = self.raw_len
        # The look-up sees the descriptors and tails after this cycle's events
        for c, pos in self.look_reqs:
            self.looks.append((self.cycle + LOOK_LAT, *self.look_up(c, pos)))
        self.look_reqs = []
        for c, pos in self.find_reqs:
            self.finds.append((self.cycle + LOOK_LAT, c, pos, *self.look_up(c, pos)))
        self.find_reqs = []

    def admit(self, c, length, ready=True, ready_after=10):
        """Admit a message in the coming cycle, as the accept unit would at its edge n + 1."""
        assert self.room(c), f"no free descriptor on connection {c}"
        pos = self.tail[c]
        idx = pos & INDEX
        desc = Desc(c, pos, self.nxt[c], length, ready)
        self.descs[idx] = desc
        self.ring[c].append(pos)
        self.tail[c] = self.ring_next(c, pos)
        self.nxt[c] = (self.nxt[c] + length) & MASK
        self.adm = (c, pos)
        self.adm_cycle[idx] = self.cycle
        self.admitted += 1
        if not ready:
            self.ready_q.append((self.cycle + ready_after, idx))
            self.ready_q.sort()
        return idx

    def segment(self, c, at, **fields):
        seg = {"conn": c, "at": at, "seq": (IRS + 1) & MASK, "ack": 0, "flags": F_ACK,
               "wnd": self.peer_wnds[c], "mss_valid": 0, "mss": 0, "len": 0, "taken": 0,
               "data": 0, "fin": 0, "drop": 0}
        seg.update(fields)
        self.segs.append(seg)

    def observe(self):
        """Outputs of the cycle that just started."""
        dut = self.dut
        sched = dut.u_sched
        if int(sched.sch_ev_valid.value) and int(sched.sch_ev_skip.value):
            self.skips += 1
            if int(sched.sch_ev_jump.value):
                self.jumps.append({"cycle": self.cycle, "conn": int(sched.sch_ev_conn.value),
                                   "from": int(sched.sch_ev_desc.value),
                                   "to": int(sched.sch_ev_to.value)})
        if int(dut.con_look_valid.value):
            self.look_reqs.append((int(dut.con_look_conn.value), int(dut.con_look_desc.value)))
        if int(dut.sch_find_valid.value):
            self.find_reqs.append((int(dut.sch_find_conn.value), int(dut.sch_find_desc.value)))
        if self.watch_front:
            front = self.late_front()
            if front:
                (self.holding if front[1] else self.looking)[self.cycle] = front[0]
        if int(dut.sch_desc_rd.value):
            self.reads.append((self.cycle + 2, int(dut.sch_desc_idx.value)))
        if int(dut.sch_frm_valid.value):
            assert self.busy == 0, "frame chosen while the transmitter was busy"
            frm = {name: int(getattr(dut, f"sch_frm_{name}").value)
                   for name in ("kind", "conn", "seq", "ack", "wnd", "flags", "desc", "len",
                                "sum", "row", "first")}
            frm["cycle"] = self.cycle
            frm["pos"] = int(dut.u_sched.sch_ev_desc.value)
            self.frames.append(frm)
            self.check_frame(frm)
            length = frm["len"] if frm["kind"] in (K_DATA, K_RESEND, K_RAW) else 0
            self.busy = 21 + length // 4
            self.frame = frm

    def check_frame(self, frm):
        c = frm["conn"]
        if frm["kind"] in (K_DATA, K_RESEND):
            desc = self.descs[frm["desc"]]
            assert desc.live and desc.ready, f"frame of a removed or unready message {frm}"
            assert (frm["seq"], frm["len"], frm["sum"], frm["row"]) == \
                (desc.seq, desc.len, desc.sum, desc.row), f"frame {frm} against its descriptor"
            assert frm["first"] == int(not desc.sent), f"first flag of {frm}"
            assert frm["flags"] == F_ACK | F_PSH
            hold, top = self.gate_seen[c]
            assert not (hold and not lt(top, frm["seq"])), \
                f"frame {frm} started under an open gate entry at {top:#x}"
            if frm["first"]:
                want = self.first_end.get(c, (self.iss[c] + 1) & MASK)
                assert frm["seq"] == want, f"first transmission out of order {frm}, want {want:#x}"
                self.first_end[c] = desc.end()
                if frm["desc"] in self.adm_cycle:
                    self.latency.append(self.cycle - self.adm_cycle[frm["desc"]])
            desc.sent = True
        elif frm["kind"] == K_SYN:
            assert frm["flags"] == F_SYN and frm["ack"] == 0 and frm["seq"] == self.iss[c]
        elif frm["kind"] == K_RAW:
            self.raw_frames += 1
        if frm["kind"] not in (K_SYN, K_RAW):
            assert frm["ack"] == self.con("con_rcv_nxt", c, 32)

    def transmitter(self):
        """Count down the frame on the wire and end it, as seen by the peer."""
        if self.busy == 0:
            return
        self.busy -= 1
        if self.busy:
            return
        frm = self.frame
        c = frm["conn"]
        poison = P_NONE
        if frm["kind"] in (K_DATA, K_RESEND) and self.rng.random() < self.poison_rate:
            poison = P_UNDERRUN
        if frm["kind"] == K_DATA and frm["desc"] in self.poison_descs:
            self.poison_descs.discard(frm["desc"])
            self.poisoned.append((self.cycle, frm))
            poison = P_UNDERRUN
        if frm["kind"] != K_RAW:
            self.end = {"conn": c, "kind": frm["kind"], "desc": frm["desc"], "seq": frm["seq"],
                        "poison": poison, "first": frm["first"]}
        else:
            self.raw_pending = 0
        if poison:
            return
        # Peer. A quiet peer takes the data but sends nothing until the test acknowledges it.
        if frm["kind"] == K_SYN:
            self.peer_next[c] = (frm["seq"] + 1) & MASK
            self.segment(c, self.cycle + self.ack_delay, seq=IRS, ack=self.peer_next[c],
                         flags=F_SYN | F_ACK, mss_valid=1, mss=1460)
        elif frm["kind"] in (K_DATA, K_RESEND, K_FIN):
            length = frm["len"] if frm["kind"] != K_FIN else 1
            if frm["seq"] == self.peer_next[c]:
                self.peer_next[c] = (self.peer_next[c] + length) & MASK
            if not self.peer_quiet:
                self.segment(c, self.cycle + self.ack_delay, ack=self.peer_next[c])

    async def step(self):
        self.drive()
        self.adm = None
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        await ReadOnly()
        self.observe()
        await FallingEdge(self.dut.clk)
        self.transmitter()

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def open(self, c):
        self.cmd_q.append((CMD_OPEN, c))
        await self.step()
        await self.step()
        self.nxt[c] = (self.iss[c] + 1) & MASK
        for _ in range(300):
            await self.step()
            if self.state(c) == ESTABLISHED:
                return
        raise AssertionError(f"connection {c} did not open")

    async def settle(self, limit=20000):
        """Run until every admitted byte is acknowledged and nothing is owed."""
        for _ in range(limit):
            await self.step()
            done = all(self.con("con_snd_una", c, 32) == self.nxt[c] for c in range(CONNS)
                       if self.state(c) != CLOSED)
            owed = any(int(getattr(self.dut, f"con_due_{n}").value)
                       for n in ("ack", "dupack", "syn", "fin", "rst"))
            if done and not owed and not self.segs and self.busy == 0:
                return
        raise AssertionError("traffic did not settle: " + ", ".join(
            f"{c}: una {self.con('con_snd_una', c, 32):#x} nxt {self.nxt[c]:#x}"
            for c in range(CONNS) if self.state(c) != CLOSED))


@cocotb.test()
async def cut_through_latency(dut):
    """A ready admission with an idle transmitter is chosen at the next edge."""
    env = Env(dut)
    await env.start()
    await env.open(2)
    await env.settle()
    for length in (8, 100, 1460):
        env.peer_wnds[2] = 4000
        await env.idle(5)
        env.admit(2, length)
        await env.step()
        assert env.frames[-1]["cycle"] == env.cycle, "no frame at the edge after the admission"
        assert env.frames[-1]["kind"] == K_DATA and env.frames[-1]["len"] == length
        await env.settle()
    assert env.latency == [1, 1, 1], env.latency


@cocotb.test()
async def backlog_and_order(dut):
    """Messages arriving faster than the wire, unready ones and a small window, in order."""
    env = Env(dut, seed=7, peer_wnd=600)
    await env.start()
    for c in (0, 5, 9):
        await env.open(c)
    await env.settle()
    rng = env.rng
    for _ in range(3000):
        if rng.random() < 0.3:
            c = rng.choice((0, 5, 9))
            if env.outstanding(c) < RING - 2:
                env.admit(c, rng.randint(1, 300), ready=rng.random() < 0.7,
                          ready_after=rng.randint(1, 60))
        await env.step()
    await env.settle()
    # Every admitted message went out exactly once as a first transmission
    firsts = [f for f in env.frames if f["kind"] == K_DATA]
    assert len(firsts) == env.admitted, (len(firsts), env.admitted)


@cocotb.test()
async def losses_and_go_back(dut):
    """Poisoned frames and timeouts resend from the oldest message, and all is acknowledged."""
    env = Env(dut, seed=11, tick=4, rto=30)
    env.poison_rate = 0.1
    await env.start()
    for c in range(0, CONNS, 3):
        await env.open(c)
    await env.settle()
    rng = env.rng
    for _ in range(4000):
        if rng.random() < 0.25:
            c = rng.choice(range(0, CONNS, 3))
            if env.outstanding(c) < RING - 2:
                env.admit(c, rng.randint(1, 120), ready=rng.random() < 0.8)
        await env.step()
    env.poison_rate = 0.0
    await env.settle(40000)
    assert any(f["kind"] == K_RESEND for f in env.frames)


@cocotb.test()
async def control_segments(dut):
    """Owed ACKs, FIN after the data, raw frames once each, and an RST after ABORT."""
    env = Env(dut, seed=3)
    await env.start()
    await env.open(4)
    await env.open(6)
    await env.settle()
    # Peer data owes an ACK
    env.segment(4, env.cycle, ack=env.nxt[4], len=40, taken=40, data=1)
    await env.idle(40)
    acks = [f for f in env.frames if f["kind"] == K_ACK and f["conn"] == 4]
    assert acks and acks[-1]["ack"] == (IRS + 1 + 40) & MASK
    # FIN waits for the data and for an open group
    env.group_open[4] = 1
    for _ in range(3):
        env.admit(4, 50, ready=False, ready_after=80)
        await env.step()
    env.cmd_q.append((CMD_CLOSE, 4))
    await env.idle(60)
    assert not any(f["kind"] == K_FIN for f in env.frames)
    env.group_open[4] = 0
    await env.idle(300)
    fins = [f for f in env.frames if f["kind"] == K_FIN and f["conn"] == 4]
    assert len(fins) >= 1 and fins[0]["seq"] == env.nxt[4]
    last_data = max(f["cycle"] for f in env.frames if f["kind"] == K_DATA and f["conn"] == 4)
    assert fins[0]["cycle"] > last_data
    # Raw frames, one per pending flag
    for length in (60, 200):
        env.raw_pending, env.raw_len = 1, length
        await env.idle(120)
    assert env.raw_frames == 2
    # ABORT sends one RST at SND.MAX
    env.cmd_q.append((CMD_ABORT, 6))
    await env.idle(60)
    rsts = [f for f in env.frames if f["kind"] == K_RST]
    assert len(rsts) == 1 and rsts[0]["conn"] == 6 and rsts[0]["flags"] == F_RST | F_ACK


@cocotb.test()
async def wait_bound(dut):
    """First transmissions back to back at every boundary let an owed ACK out after the bound."""
    env = Env(dut, seed=5, wait_bound=40, peer_wnd=60000)
    await env.start()
    await env.open(1)
    await env.open(3)
    await env.settle()
    env.admit(1, 8)
    await env.step()
    env.segment(3, env.cycle, ack=env.nxt[3], len=8, taken=8, data=1)
    owed = None
    for _ in range(600):
        # One message waits at every frame boundary
        if env.busy == 3 and env.outstanding(1) < RING - 2:
            env.admit(1, 8)
        await env.step()
        if owed is None and env.con("con_due_ack", 0, 16) >> 3 & 1:
            owed = env.cycle
    assert owed is not None, "the ACK was never owed"
    acks = [f for f in env.frames if f["kind"] == K_ACK and f["conn"] == 3 and f["cycle"] > owed]
    assert acks, "the ACK never went out"
    firsts = [f for f in env.frames if f["kind"] == K_DATA and owed < f["cycle"] < acks[0]["cycle"]]
    assert firsts, "no first transmission was chosen while the ACK waited"
    assert acks[0]["cycle"] - owed <= 40 + 2 * 24, (owed, acks[0]["cycle"])
    await env.settle()


@cocotb.test()
async def gate_hold(dut):
    """Resends wait for the gate window of their connection, first transmissions do not."""
    env = Env(dut, seed=13, tick=4, rto=30, gate_window=60)
    env.poison_rate = 0.2
    await env.start()
    for c in (1, 2):
        await env.open(c)
    await env.settle()
    rng = env.rng
    for _ in range(3000):
        if rng.random() < 0.2:
            c = rng.choice((1, 2))
            if env.outstanding(c) < RING - 2:
                env.admit(c, rng.randint(1, 120))
        await env.step()
    env.poison_rate = 0.0
    await env.settle(40000)
    resends = [f for f in env.frames if f["kind"] == K_RESEND]
    assert resends, "no resend to hold"
    # A resend waits out the window of the frame it repeats
    for r in resends:
        before = [f for f in env.frames if f["conn"] == r["conn"] and f["seq"] == r["seq"]
                  and f["kind"] in (K_DATA, K_RESEND) and f["cycle"] < r["cycle"]]
        assert r["cycle"] - before[-1]["cycle"] > 60, (before[-1], r)
    # A new message right behind an open entry of its connection is not held
    env.admit(1, 100)
    await env.step()
    while env.busy:
        await env.step()
    await env.step()
    assert env.gate_left[1], "the first frame left no open entry"
    env.admit(1, 100)
    await env.step()
    assert env.frames[-1]["cycle"] == env.cycle and env.frames[-1]["kind"] == K_DATA
    await env.settle()


@cocotb.test()
async def rewind_removes(dut):
    """A cancel of the last messages: they never start after it and are passed in one skip."""
    env = Env(dut, seed=9, peer_wnd=100)
    await env.start()
    await env.open(8)
    await env.settle()
    idxs = [env.admit(8, 40, ready=True)]
    await env.step()
    for _ in range(4):
        idxs.append(env.admit(8, 40, ready=True))
        await env.step()
    await env.idle(3)
    # Cancel the last three, as accept would: SND.NXT back, descriptors removed
    start = env.descs[idxs[2]].seq
    for i in idxs[2:]:
        env.descs[i].live = False
    env.nxt[8] = start
    if lt(start, env.first_end[8]):
        env.first_end[8] = start
    env.rewind = (8, start, env.tail[8])
    cut = env.cycle
    await env.idle(400)
    late = [f for f in env.frames if f["cycle"] > cut + 1 and f["desc"] in idxs[2:]
            and f["kind"] in (K_DATA, K_RESEND)]
    assert not late, f"removed messages started after the cancel: {late}"
    more = env.admit(8, 24)
    await env.step()
    await env.settle()
    assert env.descs[more].sent
    # The three are passed in one skip, from the first of them to the new message
    assert env.skips == 1, f"{env.skips} skips over the three removed descriptors"
    assert [(j["from"], j["to"]) for j in env.jumps] == \
        [(env.descs[idxs[2]].pos, env.descs[more].pos)], f"jumps {env.jumps}"


def frame_cycles(frm):
    """Cycles from a frame's choice to the next possible choice in this testbench."""
    return 21 + frm["len"] // 4 + 2


def check_wait(frames, what, due, chosen, bound, ahead):
    """Once a wait has passed the bound, its frame follows the frame then on the wire and at
    most one frame for each of the other waits that passed the bound before it."""
    passed = due + bound + 1
    # The late flag and the queue take two edges before the choice sees them
    queued = passed + 2
    if chosen <= queued:
        return
    over = [f for f in frames if queued <= f["cycle"] < chosen]
    assert len(over) <= ahead, \
        f"{what}: due at {due}, chosen at {chosen} after {len(over)} frames chosen late: {over}"
    # The longest frame of these tests is the 64-byte raw frame. A class-2 frame from the
    # queue may wait for its descriptor read with the wire idle.
    limit = queued + 40 + sum(frame_cycles(f) + 6 for f in over)
    assert chosen <= limit, f"{what}: due at {due}, chosen at {chosen}, limit {limit}"


@cocotb.test()
async def starved_classes(dut):
    """Class 2 stays busy on four connections: a raw frame, an owed ACK and every backlog
    connection still leave within the wait bound."""
    env = Env(dut, seed=17, peer_wnd=60000)
    await env.start()
    busy = (0, 1, 2, 3)
    for c in busy + (7,):
        await env.open(c)
    await env.settle()
    peer_seq = (IRS + 1) & MASK

    # At bound 200 only the two requests pass the bound. At bound 30 the backlog
    # connections pass it too, and each wait can have the five others ahead of it.
    for bound, ahead, backlog_ahead in ((200, 1, 2), (30, 5, 5)):
        dut.or_wait_bound.value = bound
        start = len(env.frames)
        raw_due = ack_due = None
        # A message takes a first beat and at least one payload beat on the message port,
        # so first beats come every other cycle at most
        for k in range(4 * 40):
            if k == 100:
                env.raw_pending, env.raw_len = 1, 64
                raw_due = env.cycle
                env.segment(7, env.cycle, seq=peer_seq, ack=env.nxt[7], len=20, taken=20,
                            data=1)
                peer_seq = (peer_seq + 20) & MASK
            env.admit(busy[k % len(busy)], 8)
            for _ in range(2):
                await env.step()
                if ack_due is None and raw_due is not None and \
                        env.con("con_due_ack", 0, 16) >> 7 & 1:
                    ack_due = env.cycle
            if ack_due is None and raw_due is not None and env.con("con_due_ack", 0, 16) >> 7 & 1:
                ack_due = env.cycle

        def request(kind, conn, due):
            return [f for f in env.frames[start:] if f["kind"] == kind and f["conn"] == conn
                    and f["cycle"] > due]

        for _ in range(1500):
            if request(K_RAW, 0, raw_due) and request(K_ACK, 7, ack_due):
                break
            await env.step()
        raws, acks = request(K_RAW, 0, raw_due), request(K_ACK, 7, ack_due)
        assert raws, f"bound {bound}: the raw frame due at {raw_due} did not leave"
        assert acks, f"bound {bound}: the ACK owed at {ack_due} did not leave"
        frames = env.frames[start:]
        dut._log.info("bound %d: raw frame waited %d cycles, ACK %d", bound,
                      raws[0]["cycle"] - raw_due, acks[0]["cycle"] - ack_due)
        # Class 2 always has a frame, so neither request goes before its bound
        assert raws[0]["cycle"] - raw_due > bound and acks[0]["cycle"] - ack_due > bound, \
            f"bound {bound}: a request went ahead of class 2 before its bound"
        check_wait(frames, f"bound {bound} raw frame", raw_due, raws[0]["cycle"], bound, ahead)
        check_wait(frames, f"bound {bound} ACK", ack_due, acks[0]["cycle"], bound, ahead)
        await env.settle()
        burst = [f for f in env.frames[start:] if f["kind"] in (K_DATA, K_RESEND)]
        assert max(raws[0]["cycle"], acks[0]["cycle"]) < burst[-20]["cycle"], \
            "the backlog was not busy while the requests waited"
        # Every backlog connection: each data frame's wait starts at the one before
        for c in busy:
            own = [f for f in env.frames[start:] if f["kind"] in (K_DATA, K_RESEND)
                   and f["conn"] == c]
            for before, after in zip(own, own[1:]):
                check_wait(env.frames[start:], f"bound {bound} conn {c}", before["cycle"],
                           after["cycle"], bound, backlog_ahead)


@cocotb.test()
async def queued_first_transmissions(dut):
    """Six connections keep about twelve first transmissions queued, which class 1 sends in
    admission order, so each connection's turn comes later than the bound. A raw frame, an
    owed ACK and a resend under that burst still leave within the bound and the frame then
    on the wire."""
    bound, resend_bound = 100, 50
    env = Env(dut, seed=19, peer_wnd=60000, wait_bound=bound)
    await env.start()
    busy = tuple(range(6))
    for c in busy + (7,):
        await env.open(c)
    await env.settle()
    peer_seq = (IRS + 1) & MASK
    start = len(env.frames)
    order = []
    raw_due = ack_due = None
    for k in range(2400):
        if k == 600:
            env.raw_pending, env.raw_len = 1, 64
            raw_due = env.cycle
        if k == 900:
            env.segment(7, env.cycle, seq=peer_seq, ack=env.nxt[7], len=20, taken=20, data=1)
        # A bound well under a connection's turn, and the newest message of connection 0
        # leaves poisoned and is owed again
        if k == 1150:
            dut.or_wait_bound.value = resend_bound
        if k == 1200:
            env.poison_descs.add(max(i for i in order if env.descs[i].conn == 0
                                     and not env.descs[i].sent))
        if int(dut.u_sched.aq_count.value) < 12:
            order.append(env.admit(busy[len(order) % len(busy)], 8))
        await env.step()
        if ack_due is None and k >= 900 and env.con("con_due_ack", 0, 16) >> 7 & 1:
            ack_due = env.cycle
    assert ack_due is not None, "the ACK was never owed"
    assert env.poisoned, "the marked message was never sent"
    await env.settle()
    frames = env.frames[start:]

    # Class 1 carried the burst up to the poisoned frame
    cut, poisoned = env.poisoned[0]
    firsts = [f["desc"] for f in frames if f["kind"] == K_DATA and f["cycle"] < cut]
    assert firsts == order[:len(firsts)], "first transmissions left out of admission order"
    assert len(firsts) > 40, f"only {len(firsts)} first transmissions before the poisoned one"

    def first(kind, conn, due, seq=None):
        found = [f for f in frames if f["kind"] == kind and f["conn"] == conn
                 and f["cycle"] > due and (seq is None or f["seq"] == seq)]
        assert found, f"no frame of kind {kind} on connection {conn} after {due}"
        return found[0]["cycle"]

    # The end of the poisoned frame reaches the connection unit at the next edge
    resend_due = cut + 1
    waits = (("raw frame", raw_due, first(K_RAW, 0, raw_due), bound),
             ("ACK", ack_due, first(K_ACK, 7, ack_due), bound),
             ("resend", resend_due, first(K_RESEND, 0, resend_due, poisoned["seq"]),
              resend_bound))
    for what, due, chosen, limit in waits:
        dut._log.info("%s waited %d cycles", what, chosen - due)
        check_wait(frames, what, due, chosen, limit, 0)
    assert waits[0][2] - raw_due > bound and waits[1][2] - ack_due > bound, \
        "a request went before its bound while class 1 was busy"


def data_frames(env, c, seq=None):
    return [f for f in env.frames if f["conn"] == c and f["kind"] in (K_DATA, K_RESEND)
            and (seq is None or f["seq"] == seq)]


@cocotb.test()
async def ring_of_one(dut):
    """A region of one descriptor: each message is admitted once the one before is freed,
    flips the wrap bit of every position, and leaves once, or again after a poisoned frame."""
    env = Env(dut, seed=23, peer_wnd=4000)
    env.log2[0] = 0
    await env.start()
    await env.open(0)
    await env.settle()
    rng = env.rng
    for poison_rate in (0.0, 0.3):
        env.poison_rate = poison_rate
        start = len(env.frames)
        sent = []
        for _ in range(24):
            for _ in range(2000):
                if env.room(0):
                    break
                await env.step()
            sent.append(env.descs[env.admit(0, rng.randint(1, 300))])
            await env.step()
        env.poison_rate = 0.0
        await env.settle()
        assert env.con("con_ptr_desc", 0, 11) == env.tail[0], \
            f"PTR.DESC {env.con('con_ptr_desc', 0, 11):#x}, tail {env.tail[0]:#x}"
        for desc in sent:
            firsts = [f for f in env.frames[start:] if f["kind"] == K_DATA and f["seq"] == desc.seq]
            assert len(firsts) == 1 and firsts[0]["pos"] == desc.pos, (desc.pos, firsts)
        resends = [f for f in env.frames[start:] if f["kind"] == K_RESEND]
        assert bool(resends) == bool(poison_rate), f"{len(resends)} resends at rate {poison_rate}"
        assert all(f["pos"] in (0, WRAP) for f in data_frames(env, 0))


@cocotb.test()
async def full_ring(dut):
    """A full region whose messages have all left: the peer acknowledges the oldest, and the
    next message takes its descriptor. PTR.DESC stays at the tail, so nothing is sent again."""
    env = Env(dut, seed=29, rto=2000, peer_wnd=60000)
    for c, log2 in ((1, 1), (2, 2)):
        env.log2[c] = log2
    await env.start()
    for c in (1, 2):
        await env.open(c)
    await env.settle()
    for c in (1, 2):
        size = 1 << env.log2[c]
        start = len(env.frames)
        env.peer_quiet = True
        msgs = []
        for _ in range(size):
            msgs.append(env.descs[env.admit(c, 100)])
            await env.step()
        while env.busy or len([f for f in env.frames[start:] if f["kind"] == K_DATA]) < size:
            await env.step()
        await env.idle(5)
        assert env.room(c) == 0 and env.con("con_ptr_desc", c, 11) == env.tail[c]
        assert env.tail[c] == msgs[0].pos ^ WRAP
        # Acknowledge the oldest only, and queue the next message as soon as it is freed
        env.segment(c, env.cycle, ack=msgs[0].end())
        for _ in range(100):
            await env.step()
            if env.room(c):
                break
        assert env.room(c) == 1, "the oldest message was never freed"
        late = env.descs[env.admit(c, 100)]
        await env.idle(200)
        frames = [f for f in env.frames[start:] if f["kind"] in (K_DATA, K_RESEND)]
        assert [f["seq"] for f in frames] == [m.seq for m in msgs] + [late.seq], frames
        assert frames[-1]["pos"] == late.pos and frames[-1]["kind"] == K_DATA
        env.peer_quiet = False
        env.segment(c, env.cycle, ack=late.end())
        await env.settle()


@cocotb.test()
async def wrap_only_read(dut):
    """A read of the descriptor at PTR.DESC returns after the walker has freed it and the
    next message has taken its index with the other wrap bit. PTR.DESC has followed the head
    to the new position, so the read must not be used even though the index matches."""
    env = Env(dut, seed=31, tick=2, rto=20)
    c = 3
    env.log2[c] = 0
    await env.start()
    await env.open(c)
    await env.settle()
    env.peer_quiet = True
    first = env.descs[env.admit(c, 8)]
    await env.step()
    for _ in range(400):
        await env.step()
        if int(dut.sch_desc_rd.value) and int(dut.sch_desc_idx.value) == first.pos & INDEX:
            break
    else:
        raise AssertionError("no go-back read of the unacknowledged message")
    read_cycle = env.cycle
    # The acknowledgement reaches the connection unit while the read is in flight, the
    # message is freed, and the next one takes the descriptor a cycle later
    env.segment(c, env.cycle, ack=first.end())
    await env.step()
    assert env.room(c), "the acknowledged message was not freed"
    second = env.descs[env.admit(c, 8)]
    assert second.pos == first.pos ^ WRAP
    env.peer_quiet = False
    await env.idle(2)
    back = [r for r in env.returns if r["cycle"] == read_cycle + 2]
    assert back and back[0]["pos"] == first.pos and back[0]["ptr"] == second.pos, \
        f"the read did not return after PTR.DESC moved on: {back}"
    # The edge after the return neither holds the read as a candidate nor skips it
    sched = dut.u_sched
    assert env.cycle == read_cycle + 3
    assert int(sched.pf_state.value) != 2, "the stale read was held as a candidate"
    assert not int(sched.sch_ev_valid.value), "the stale read gave a transmit event"
    await env.settle()
    frames = data_frames(env, c, second.seq)
    assert len(frames) == 1 and frames[0]["kind"] == K_DATA, frames
    assert frames[0]["pos"] == second.pos, \
        f"the message left on the stale read of position {frames[0]['pos']:#x}"


@cocotb.test()
async def probe_behind_removed(dut):
    """A message that does not fit the window sits behind many removed descriptors, with
    nothing in flight. One look-up passes the removed descriptors, and while the persist
    timer runs, class 2 has nothing to send, so its wait must not pass the bound and hold
    the wire. The probe leaves as soon as it is owed."""
    env = Env(dut, seed=37, tick=1, rto=2000, wait_bound=40)
    c = 5
    await env.start()
    dut.or_persist_time.value = 4
    await env.open(c)
    await env.settle()

    # The peer's window shrinks to 100 before any message is admitted
    env.peer_wnds[c] = 100
    env.segment(c, env.cycle, ack=env.con("con_snd_una", c, 32))
    await env.idle(10)
    assert env.con("con_snd_wnd", c, 16) == 100, "the window update was not taken"

    # A first message that is not ready until the group of short messages behind it is
    # cancelled, so the look-up must pass the removed descriptors after it has left
    env.admit(c, 40, ready=False, ready_after=120)
    await env.step()
    group = []
    for _ in range(50):
        await env.step()
        group.append(env.admit(c, 2, ready=False, ready_after=100000))
        await env.step()
    start = env.descs[group[0]].seq
    for idx in group:
        env.descs[idx].live = False
    env.nxt[c] = start
    env.rewind = (c, start, env.tail[c])
    await env.step()
    second = env.descs[env.admit(c, 200)]
    await env.step()

    owed = None
    for _ in range(600):
        await env.step()
        if owed is None and env.con("con_due_probe", 0, 16) >> c & 1:
            owed = env.cycle
        if owed is not None and env.cycle > owed + 40:
            break
    assert owed is not None, "no probe was owed"
    assert [(j["from"], j["to"]) for j in env.jumps] == [(env.descs[group[0]].pos, second.pos)], \
        f"the removed descriptors were not passed in one skip: {env.jumps}"
    probes = [f for f in env.frames if f["kind"] == K_PROBE and f["conn"] == c
              and f["cycle"] >= owed]
    assert probes and probes[0]["cycle"] <= owed + 4, \
        f"probe owed at {owed} on an idle wire, chosen at {probes[0]['cycle'] if probes else None}"
    assert not data_frames(env, c, second.seq), "the message left outside the window"


@cocotb.test()
async def control_not_first(dut):
    """Every kind of segment without data, and a raw frame, follows a first transmission on
    the wire. None of them carries a message, so sch_frm_first is low on each."""
    env = Env(dut, seed=41, tick=1, rto=2000)
    await env.start()
    dut.or_persist_time.value = 4
    c, other = 2, 6
    start = len(env.frames)
    await env.open(c)
    await env.open(other)
    await env.settle()
    peer_seq = (IRS + 1) & MASK

    # ACK owed for peer data
    env.admit(c, 40)
    await env.step()
    env.segment(c, env.cycle, seq=peer_seq, ack=env.nxt[c], len=20, taken=20, data=1)
    peer_seq = (peer_seq + 20) & MASK
    await env.settle()

    # Probe of a message outside a small window, then the window opens
    env.peer_wnds[c] = 100
    env.admit(c, 40)
    await env.step()
    await env.settle()
    env.admit(c, 200)
    for _ in range(200):
        await env.step()
        if any(f["kind"] == K_PROBE for f in env.frames[start:]):
            break
    env.peer_wnds[c] = 60000
    env.segment(c, env.cycle, seq=peer_seq, ack=env.con("con_snd_una", c, 32))
    await env.settle()

    # Raw frame
    env.admit(c, 60)
    await env.step()
    env.raw_pending, env.raw_len = 1, 60
    await env.idle(120)

    # RST after ABORT, FIN after CLOSE
    env.admit(other, 40)
    await env.step()
    env.cmd_q.append((CMD_ABORT, other))
    await env.idle(60)
    env.admit(c, 40)
    await env.step()
    env.cmd_q.append((CMD_CLOSE, c))
    await env.idle(120)

    frames = env.frames[start:]
    kinds = {f["kind"] for f in frames}
    for kind in (K_SYN, K_ACK, K_PROBE, K_FIN, K_RST, K_RAW):
        assert kind in kinds, f"no frame of kind {kind}: {sorted(kinds)}"
    for frm in frames:
        if frm["kind"] not in (K_DATA, K_RESEND):
            assert frm["first"] == 0, f"first transmission flag on a frame without data {frm}"

    # The flag must fall right after a first transmission, not only stay low
    after_first = {now["kind"] for before, now in zip(frames, frames[1:])
                   if before["kind"] == K_DATA and before["first"]}
    for kind in (K_ACK, K_PROBE, K_FIN, K_RST, K_RAW):
        assert kind in after_first, f"no frame of kind {kind} right after a first transmission"


async def removed_run(env, c, n):
    """Leave PTR.DESC of connection c on the first of n removed descriptors, with nothing
    to send. A message that is not ready holds SND.PTR while n short messages are admitted
    behind it and cancelled, and then leaves. The peer stays quiet, so it stays unacknowledged
    and its descriptor keeps the removed ones from being freed."""
    env.peer_quiet = True
    lead = env.descs[env.admit(c, 40, ready=False, ready_after=10**9)]
    await env.step()
    group = []
    for _ in range(n):
        await env.step()
        group.append(env.descs[env.admit(c, 2, ready=False, ready_after=10**9)])
        await env.step()
    for desc in group:
        desc.live = False
    env.nxt[c] = group[0].seq
    env.rewind = (c, group[0].seq, env.tail[c])
    await env.step()
    env.ready_q.insert(0, (env.cycle, lead.pos & INDEX))
    for _ in range(200):
        await env.step()
        if lead.sent and not env.busy:
            break
    await env.idle(4)
    assert lead.sent, "the message in front of the removed ones never left"
    assert env.con("con_ptr_desc", c, 11) == group[0].pos, \
        f"PTR.DESC {env.con('con_ptr_desc', c, 11):#x}, first removed {group[0].pos:#x}"
    return lead, group


async def until_sent(env, c, desc, kind=K_DATA, limit=400):
    for _ in range(limit):
        frames = [f for f in data_frames(env, c, desc.seq) if f["kind"] == kind]
        if frames:
            return frames[0]
        await env.step()
    raise AssertionError(f"message at {desc.seq:#x} on connection {c} never left as {kind}")


# A message admitted ready behind removed descriptors, with the wire idle, fails its class 1
# turn in its admission cycle a, and its connection is read at once. The read answers at
# a + 3, the look-up leaves at a + 4 and answers at a + 7, the skip is applied at the edge
# after a + 8, the second read leaves at a + 9 and answers at a + 12, and the held candidate
# is chosen at a + 13, so the frame shows at a + 14. The number of removed descriptors does
# not appear.
LOOKUP_CYCLES = 14


@cocotb.test()
async def removed_run_lookup(dut):
    """60 and then 400 removed descriptors lie between PTR.DESC and a ready message. One
    look-up passes each run in a single skip, and the message is chosen in the same bounded
    time for both."""
    env = Env(dut, seed=43, rto=2000, peer_wnd=60000)
    c = 8
    env.log2[c] = 9
    await env.start()
    await env.open(c)
    await env.settle()
    latency = {}
    for n in (60, 400):
        lead, group = await removed_run(env, c, n)
        finds, jumps, skips = len(env.find_log), len(env.jumps), env.skips
        admitted = env.cycle
        target = env.descs[env.admit(c, 8)]
        frame = await until_sent(env, c, target)
        latency[n] = frame["cycle"] - admitted
        dut._log.info("%d removed descriptors: chosen %d cycles after its admission", n,
                      latency[n])
        assert frame["kind"] == K_DATA and frame["pos"] == target.pos, frame
        assert [(j["from"], j["to"]) for j in env.jumps[jumps:]] == \
            [(group[0].pos, target.pos)], f"jumps {env.jumps[jumps:]}"
        assert env.skips - skips == 1, f"{env.skips - skips} skips over {n} removed descriptors"
        assert len(env.find_log) - finds == 1, env.find_log[finds:]
        assert latency[n] <= LOOKUP_CYCLES, \
            f"{n} removed descriptors: chosen {latency[n]} cycles after its admission"
        env.peer_quiet = False
        env.segment(c, env.cycle, ack=target.end())
        await env.settle()
    assert latency[60] == latency[400], latency


@cocotb.test()
async def late_front_looking(dut):
    """Connection 1's class 2 wait passes a bound of 2 while its read and look-up find its
    message behind removed descriptors. While it looks, an ACK owed on connection 4 and then
    a first transmission on connection 9 are chosen at once, and connection 1's frame follows
    the frame then on the wire."""
    env = Env(dut, seed=47, rto=2000, peer_wnd=60000)
    env.watch_front = True
    a, b, other = 1, 4, 9
    await env.start()
    for c in (a, b, other):
        await env.open(c)
    await env.settle()
    dut.or_wait_bound.value = 2
    for what in ("ACK", "first transmission"):
        lead, group = await removed_run(env, a, 8)
        target = env.descs[env.admit(a, 8)]
        for _ in range(LOOKUP_CYCLES):
            await env.step()
            if env.looking.get(env.cycle) == a:
                break
        else:
            raise AssertionError("connection 1 never became a late front still looking")
        seen = env.cycle
        if what == "ACK":
            env.segment(b, env.cycle, ack=env.nxt[b], len=20, taken=20, data=1)
            kind, conn = K_ACK, b
        else:
            env.admit(other, 8)
            kind, conn = K_DATA, other
        mine = await until_sent(env, a, target)
        ahead = [f for f in env.frames if seen <= f["cycle"] < mine["cycle"]]
        dut._log.info("%s: connection 1 looking from %d, frames ahead %s, its own at %d", what,
                      seen, [(f["kind"], f["conn"], f["cycle"]) for f in ahead], mine["cycle"])
        assert len(ahead) == 1 and (ahead[0]["kind"], ahead[0]["conn"]) == (kind, conn), \
            f"{what}: frames chosen ahead of connection 1: {ahead}"
        # The frame shows at the edge after its choice, which fell while connection 1 looked
        assert env.looking.get(ahead[0]["cycle"] - 1) == a, \
            f"{what}: chosen at {ahead[0]['cycle'] - 1}, not while connection 1 looked"
        assert ahead[0]["cycle"] <= seen + 3, f"{what} waited for connection 1's frame"
        assert mine["cycle"] <= ahead[0]["cycle"] + frame_cycles(ahead[0]), \
            f"connection 1's frame at {mine['cycle']} did not follow the {what}"
        env.peer_quiet = False
        env.segment(a, env.cycle, ack=target.end())
        env.segment(other, env.cycle, ack=env.nxt[other])
        await env.settle()
    held = [f for f in env.frames if env.holding.get(f["cycle"] - 1) is not None]
    assert all(f["conn"] == env.holding[f["cycle"] - 1] and f["kind"] == K_DATA for f in held), \
        f"frames chosen while a late front held: {held}"


@cocotb.test()
async def late_front_held(dut):
    """Connection 1 is a late class 2 front. While a long frame of connection 9 is on the
    wire its candidate becomes held, and an ACK owed on connection 4 and a first
    transmission on connection 9 become due. At the boundary only connection 1's frame is
    chosen, and the other two follow it."""
    env = Env(dut, seed=53, rto=2000, peer_wnd=60000)
    env.watch_front = True
    a, b, other = 1, 4, 9
    await env.start()
    for c in (a, b, other):
        await env.open(c)
    await env.settle()
    dut.or_wait_bound.value = 2
    lead, group = await removed_run(env, a, 8)
    target = env.descs[env.admit(a, 8)]
    for _ in range(LOOKUP_CYCLES):
        await env.step()
        if env.looking.get(env.cycle) == a:
            break
    else:
        raise AssertionError("connection 1 never became a late front still looking")
    long_frame = env.descs[env.admit(other, 400)]
    await env.step()
    assert env.frames[-1]["seq"] == long_frame.seq, "the long frame did not start at once"
    for _ in range(2 * LOOKUP_CYCLES):
        await env.step()
        if env.holding.get(env.cycle) == a:
            break
    else:
        raise AssertionError("connection 1's candidate was never held")
    assert env.busy, "the long frame ended before connection 1's candidate was held"
    env.segment(b, env.cycle, ack=env.nxt[b], len=20, taken=20, data=1)
    second = env.descs[env.admit(other, 8)]
    start = len(env.frames)
    await env.step()
    assert env.con("con_due_ack", 0, 16) >> b & 1, "no ACK owed during the long frame"
    assert len(env.frames) == start and env.busy, "a frame was chosen during the long one"
    await until_sent(env, other, second)
    await env.idle(40)
    order = [(f["kind"], f["conn"]) for f in env.frames[start:]]
    dut._log.info("after the long frame: %s", order)
    assert order[:1] == [(K_DATA, a)], f"connection 1's held frame was not chosen first: {order}"
    assert sorted(order[1:3]) == sorted([(K_ACK, b), (K_DATA, other)]), order
    held = [f for f in env.frames if env.holding.get(f["cycle"] - 1) is not None]
    assert held and all(f["conn"] == env.holding[f["cycle"] - 1] and f["kind"] == K_DATA
                        for f in held), f"frames chosen while a late front held: {held}"
    env.peer_quiet = False
    env.segment(a, env.cycle, ack=target.end())
    env.segment(other, env.cycle, ack=env.nxt[other])
    await env.settle()


@cocotb.test()
async def lookup_answer_dropped(dut):
    """PTR.DESC moves while a look-up is in flight, first by a fast retransmit and then by a
    cancel of the message the look-up finds. Each answer comes back found, and no skip
    moves PTR.DESC. A jump that lands behind the go-back's head is sent and dropped by the
    connection unit, and one met by the cancel is not sent. After the go-back the message
    is found again and sent once."""
    env = Env(dut, seed=59, rto=2000, peer_wnd=60000)
    c = 6
    await env.start()
    await env.open(c)
    await env.settle()

    async def until_look_up():
        for _ in range(LOOKUP_CYCLES):
            await env.step()
            if int(dut.sch_find_valid.value):
                return env.cycle
        raise AssertionError("no look-up left for the removed descriptors")

    def answered(asked):
        answer = [f for f in env.find_log if f["cycle"] == asked + LOOK_LAT]
        assert answer and answer[0]["found"], f"look-up at {asked}: answer {answer}"
        return answer[0]

    # Fast retransmit: two duplicate acknowledgements first, the third in flight
    lead, group = await removed_run(env, c, 6)
    for k in range(2):
        env.segment(c, env.cycle + 6 * k, ack=lead.seq)
    await env.idle(20)
    target = env.descs[env.admit(c, 8)]
    asked = await until_look_up()
    env.segment(c, env.cycle, ack=lead.seq)
    await env.idle(LOOK_LAT + 1)
    answer = answered(asked)
    assert answer["desc"] == target.pos
    assert env.con("con_ptr_desc", c, 11) == lead.pos, "no go-back while the look-up was out"
    resend = await until_sent(env, c, lead, K_RESEND)
    frame = await until_sent(env, c, target)
    assert frame["pos"] == target.pos and resend["cycle"] < frame["cycle"]
    late = [(j["from"], j["to"]) for j in env.jumps if j["cycle"] > asked]
    assert late and set(late) == {(group[0].pos, target.pos)}, f"jumps {late}"
    env.peer_quiet = False
    env.segment(c, env.cycle, ack=target.end())
    await env.settle()

    # Cancel: the message found is removed and SND.NXT rewound in the cycle after the
    # look-up searched, which moves PTR.DESC to the tail
    lead, group = await removed_run(env, c, 6)
    target = env.descs[env.admit(c, 8)]
    asked = await until_look_up()
    jumps = len(env.jumps)
    await env.step()
    target.live = False
    env.nxt[c] = target.seq
    env.rewind = (c, target.seq, env.tail[c])
    await env.idle(LOOK_LAT)
    answer = answered(asked)
    assert answer["desc"] == target.pos
    assert env.con("con_ptr_desc", c, 11) == env.tail[c], "the cancel did not move PTR.DESC"
    await env.idle(40)
    assert len(env.jumps) == jumps, f"jump after a cancel {env.jumps[jumps:]}"
    assert not data_frames(env, c, target.seq), "the cancelled message left"
    env.peer_quiet = False
    env.segment(c, env.cycle, ack=lead.end())
    await env.settle()
