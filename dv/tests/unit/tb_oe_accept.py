"""Cocotb tests of amb_oe_accept against a model of the accept rules of the specification."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

PERIOD_PS = 3200
CONNS = 16
MASK32 = 0xFFFF_FFFF
SLACK = 8

ESTABLISHED, CLOSE_WAIT, CLOSED, SYN_SENT = 2, 7, 0, 1
ACKED, CANCELLED, RESOLVE_TIMEOUT, GATE_REJECTED, BEHIND_REJECT, ABORTED = range(6)
DROP_STATE, DROP_LENGTH, DROP_BUFFER, DROP_DESC, DROP_SPEC_BUSY = 8, 9, 10, 11, 12
KIND_DATA, KIND_RESEND, KIND_ACK = 1, 2, 3
POISON_NONE, POISON_CANCEL, POISON_TIMEOUT, POISON_UNDERRUN = 0, 1, 2, 3
POISON_SUM, POISON_REMOVED, POISON_ABORT = 4, 5, 6

EVENTS = ["drop_state", "drop_length", "drop_spec_busy", "drop_desc", "drop_buffer",
          "cancelled", "resolve_timeout", "gate_reject", "gate_ignored", "underrun",
          "sum_mismatch"]


def seq_le(a, b):
    return ((b - a) & MASK32) < (1 << 31)


def step_pos(pos, dbase, dlog2):
    """The next descriptor position in a region, flipping the wrap bit at its end."""
    size = 1 << dlog2
    index = pos & 0x3FF
    step = (index - dbase + 1) % size
    return (pos & 0x400) ^ (0x400 if step == 0 else 0) | (dbase + step)


def ones_sum(data):
    """16-bit ones'-complement sum of big-endian words, odd byte padded with zero."""
    total = 0
    padded = bytes(data) + (b"\0" if len(data) % 2 else b"")
    for i in range(0, len(padded), 2):
        total += (padded[i] << 8) | padded[i + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def words(payload):
    padded = bytes(payload) + b"\0" * (-len(payload) % 4)
    return [int.from_bytes(padded[i:i + 4], "little") for i in range(0, len(padded), 4)]


class Msg:
    def __init__(self, conn, length, tag, spec=0, group=0, cut=0, host=False, payload=None):
        self.conn, self.len, self.tag = conn, length, tag
        self.spec, self.group, self.cut, self.host = spec, group, cut, host
        self.payload = payload if payload is not None else bytes(length)
        self.sum = ones_sum(self.payload)
        self.seq = self.desc = self.pos = self.row = None
        self.live = True
        self.unresolved = bool(spec)
        self.reason = None
        self.reported = False
        self.good = False
        self.received = None
        self.supplied_sum = self.sum
        self.first_edge = None
        self.drops_before = 0
        self.late = False

    @property
    def rows(self):
        return (self.len + 7) // 8

    @property
    def end(self):
        return (self.seq + self.len) & MASK32


class Conn:
    def __init__(self, c):
        self.state = ESTABLISHED
        self.limit = 1460
        self.nxt = 0
        self.dbase, self.dlog2 = c * 64, 6
        self.rbase, self.rlog2 = c * 512, 9
        self.tail, self.rtail = self.dbase, self.rbase
        self.wrap = 0
        self.count = self.rows = 0
        self.open = None
        self.ring = []
        self.una = 0
        self.abort_una = None
        self.session = (c * 7 + 3) % 32
        self.iss = 0x1000_0000 * (c % 8) + 0x55 * c


    @property
    def tail_pos(self):
        return (self.wrap << 10) | self.tail

    def head_pos(self):
        """Position of the oldest message not yet reported, the tail when there is none."""
        return self.ring[0].pos if self.ring else self.tail_pos


class Model:
    """The accept unit's rules, applied per edge in the order of the specification."""

    def __init__(self, window=64, gate=True):
        self.conns = [Conn(c) for c in range(CONNS)]
        self.drops = []
        self.window = window
        self.gate = gate
        self.gq = []
        self.events = {name: 0 for name in EVENTS}
        self.rewinds = {c: [] for c in range(CONNS)}
        self.reject_conn = None
        self.admitted = []
        self.by_tag = {}

    def mark_acked(self, c):
        con = self.conns[c]
        for m in con.ring:
            if m.live and m.reason is None and seq_le(m.end, con.una):
                m.reason = ACKED

    def admit(self, m):
        con = self.conns[m.conn]
        dsize, rsize = 1 << con.dlog2, 1 << con.rlog2
        if con.state not in (ESTABLISHED, CLOSE_WAIT):
            reason = DROP_STATE
        elif m.len == 0 or m.len > con.limit:
            reason = DROP_LENGTH
        elif con.open is not None and not (m.spec and m.group == con.open[0]):
            reason = DROP_SPEC_BUSY
        elif con.count >= dsize:
            reason = DROP_DESC
        elif rsize - con.rows < m.rows:
            reason = DROP_BUFFER
        else:
            reason = None
        if reason is not None:
            self.drops.append((m.conn, m.tag, reason, m.host))
            self.events[["drop_state", "drop_length", "drop_buffer", "drop_desc",
                         "drop_spec_busy"][reason - 8]] += 1
            m.reason = reason
            m.live = False
            return False
        m.seq, m.desc, m.pos, m.row = con.nxt, con.tail, con.tail_pos, con.rtail
        m.drops_before = len(self.drops)
        con.nxt = (con.nxt + m.len) & MASK32
        step = (con.tail - con.dbase + 1) % dsize
        con.wrap ^= int(step == 0)
        con.tail = con.dbase + step
        con.rtail = con.rbase + ((con.rtail - con.rbase + m.rows) % rsize)
        con.count += 1
        con.rows += m.rows
        con.ring.append(m)
        if m.spec and con.open is None:
            con.open = (m.group, m.seq)
        self.admitted.append(m)
        self.by_tag[m.tag] = m
        return True

    def rewind(self, c, seq):
        con = self.conns[c]
        con.nxt = seq
        self.rewinds[c].append((seq, con.tail_pos))

    def resolve(self, group, commit):
        for c, con in enumerate(self.conns):
            if con.open is None or con.open[0] != group:
                continue
            for m in con.ring:
                if m.live and m.reason is None and m.unresolved and m.group == group:
                    m.unresolved = False
                    if not commit:
                        m.reason, m.live = CANCELLED, False
            if not commit:
                self.rewind(c, con.open[1])
            con.open = None

    def timeout(self, m):
        if not (m.live and m.reason is None and m.unresolved):
            return
        group = m.group
        for c, con in enumerate(self.conns):
            if con.open is None or con.open[0] != group:
                continue
            for x in con.ring:
                if x.live and x.reason is None and x.unresolved and x.group == group:
                    x.unresolved = False
                    x.reason, x.live = RESOLVE_TIMEOUT, False
            self.rewind(c, con.open[1])
            con.open = None

    def reject(self, edge, session, seq):
        """Apply a reject, and return the connection of the frame it matched, or None."""
        for e in self.gq:
            if e["used"] or not (e["edge"] <= edge < e["edge"] + self.window):
                continue
            if e["session"] == session and e["seq"] == seq:
                e["used"] = True
                m = e["msg"]
                self.reject_conn = m.conn
                con = self.conns[m.conn]
                if e["first"] and e["live"] and m.live and m.reason is None and \
                        seq_le(con.una, m.seq):
                    idx = con.ring.index(m)
                    for x in con.ring[idx:]:
                        if x.live and x.reason is None:
                            x.reason = GATE_REJECTED if x is m else BEHIND_REJECT
                            x.live = False
                            x.unresolved = False
                    self.rewind(m.conn, m.seq)
                    con.open = None
                    self.events["gate_reject"] += 1
                    return True
                break
        self.events["gate_ignored"] += 1
        return False

    def abort(self, c):
        con = self.conns[c]
        con.abort_una = con.una
        for m in con.ring:
            if m.live and m.reason is None:
                m.reason, m.live = ABORTED, False
                m.unresolved = False
        con.open = None

    def open(self, c):
        con = self.conns[c]
        con.nxt = (con.iss + 1) & MASK32
        con.open = None

    def frame_end(self, edge, m, poison):
        if poison == POISON_UNDERRUN:
            self.events["underrun"] += 1
        if poison == POISON_SUM:
            self.events["sum_mismatch"] += 1
        first = poison == POISON_NONE and not m.good
        if poison == POISON_NONE:
            m.good = True
        if self.gate:
            self.gq.append(dict(edge=edge, session=self.conns[m.conn].session, seq=m.seq,
                                msg=m, first=first, live=m.live and m.reason is None,
                                used=False))

    def free(self, m):
        con = self.conns[m.conn]
        assert con.ring and con.ring[0] is m, f"freed out of order: tag {m.tag:#x}"
        con.ring.pop(0)
        con.count -= 1
        con.rows -= m.rows
        for e in self.gq:
            if e["msg"] is m:
                e["live"] = False


class Env:
    """Drives the unit cycle by cycle and checks every output against the model."""

    def __init__(self, dut, seed=1, window=64, gate=True, rep_ready_rate=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model(window=window, gate=gate)
        self.window = window
        self.gate = gate
        self.rep_ready_rate = rep_ready_rate
        self.beats = []
        self.edge = 0
        self.pending = None
        self.reports = []
        self.hreports = []
        self.report_order = {c: [] for c in range(CONNS)}
        self.drop_seen = 0
        self.events = {name: 0 for name in EVENTS}
        self.adm_expect = []
        self.ready_seen = set()
        self.dut_rewinds = []
        self.reject_expect = None
        self.rejects_seen = 0
        self.direct = {}
        self.next_tag = 1
        self.errors = []
        self.staging = None
        self.nxt_expect = []
        self.host_next = None
        self.report_edges = []
        self.look_expect = {}
        self.looks_seen = 0
        self.find_expect = {}
        self.finds_seen = 0
        self.wire_desc = None
        self.wire_seen = []
        self.wire_at = {}
        self.taken_at = {}
        self.queued_at = {}

    # Setup

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        for name in ["msg_valid", "msg_first", "msg_data", "msg_conn", "msg_len", "msg_tag",
                     "msg_spec", "msg_group", "msg_sum_valid", "msg_sum", "res_valid",
                     "res_group", "res_commit", "gate_rej_valid", "gate_rej_session",
                     "gate_rej_tcp", "gate_rej_seq", "or_init_done", "or_hmsg_valid",
                     "or_hmsg_conn", "or_hmsg_len", "or_hmsg_tag", "or_hmsg_rdata",
                     "con_open_valid", "con_open_conn", "con_abort_valid", "con_abort_conn",
                     "con_look_valid", "con_look_conn", "con_look_desc", "sch_desc_rd",
                     "sch_desc_idx", "sch_find_valid", "sch_find_conn", "sch_find_desc",
                     "otx_txb_rd", "otx_txb_row",
                     "otx_wire_valid", "otx_wire_desc", "otx_end_valid", "otx_end_conn",
                     "otx_end_kind", "otx_end_desc", "otx_end_seq", "otx_end_poison",
                     "otx_end_first", "otx_timeout_valid", "otx_timeout_desc"]:
            getattr(dut, name).value = 0
        dut.rep_ready.value = 1
        dut.or_gate_enable.value = int(self.gate)
        dut.or_gate_window.value = self.window
        self.drive_config()
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.or_init_done.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    def drive_config(self):
        cons = self.model.conns
        pack = lambda vals, w: sum((v & ((1 << w) - 1)) << (i * w) for i, v in enumerate(vals))
        self.dut.or_session.value = pack([c.session for c in cons], 5)
        self.dut.or_iss.value = pack([c.iss for c in cons], 32)
        self.dut.or_txb_base.value = pack([c.rbase for c in cons], 13)
        self.dut.or_txb_log2.value = pack([c.rlog2 for c in cons], 4)
        self.dut.or_mdesc_base.value = pack([c.dbase for c in cons], 10)
        self.dut.or_mdesc_log2.value = pack([c.dlog2 for c in cons], 4)
        self.dut.con_state.value = pack([c.state for c in cons], 4)
        self.dut.con_send_limit.value = pack([c.limit for c in cons], 11)
        self.dut.con_snd_una.value = pack([c.una for c in cons], 32)

    def check(self, cond, text):
        if not cond:
            self.errors.append(f"edge {self.edge}: {text}")
            self.dut._log.error(f"edge {self.edge}: {text}")

    # Stimulus

    def tag(self):
        self.next_tag += 1
        return self.next_tag

    def send(self, conn, length, spec=0, group=0, cut=1, payload=None, gaps=None, cut_at=None,
             bad_sum=False):
        """Queue a message: first beat and payload words, with idle gaps before some words."""
        payload = payload if payload is not None else bytes(
            self.rng.randrange(256) for _ in range(length))
        m = Msg(conn, length, self.tag(), spec, group, cut, payload=payload)
        supplied = m.sum ^ (0x0101 if bad_sum else 0)
        m.supplied_sum = supplied
        self.beats.append(("first", m, supplied))
        ws = words(payload)
        if cut_at is not None:
            ws = ws[:cut_at]
        for k, w in enumerate(ws):
            for _ in range((gaps or {}).get(k, 0)):
                self.beats.append(("idle",))
            self.beats.append(("word", m, w, k))
        return m

    def idle(self, n=1):
        for _ in range(n):
            self.beats.append(("idle",))

    def at_next(self, **signals):
        """Drive direct inputs for exactly the next cycle."""
        self.direct.update(signals)

    # One cycle

    async def cycle(self, res=None, rej=None):
        dut = self.dut
        taken_first = None
        dut.msg_valid.value = 0
        dut.msg_first.value = 0
        if self.beats:
            beat = self.beats[0]
            if beat[0] == "first":
                _, m, supplied = beat
                dut.msg_valid.value = 1
                dut.msg_first.value = 1
                dut.msg_conn.value = m.conn
                dut.msg_len.value = m.len
                dut.msg_tag.value = m.tag
                dut.msg_spec.value = m.spec
                dut.msg_group.value = m.group
                dut.msg_sum_valid.value = m.cut
                dut.msg_sum.value = supplied
                if int(dut.msg_ready.value):
                    taken_first = m
                    m.first_edge = self.edge + 1
                    m.received = bytearray(m.len)
                    self.beats.pop(0)
            else:
                self.beats.pop(0)
                if beat[0] == "word":
                    _, m, w, k = beat
                    dut.msg_valid.value = 1
                    dut.msg_data.value = w
                    if m.received is not None:
                        chunk = w.to_bytes(4, "little")[: max(0, min(4, m.len - 4 * k))]
                        m.received[4 * k:4 * k + len(chunk)] = chunk
                        if self.edge + 1 > m.first_edge + 1 + k + SLACK:
                            m.late = True
        dut.res_valid.value = int(res is not None)
        if res is not None:
            dut.res_group.value, dut.res_commit.value = res
        dut.gate_rej_valid.value = int(rej is not None)
        if rej is not None:
            session, seq = rej
            dut.gate_rej_session.value = session
            dut.gate_rej_seq.value = seq
            dut.gate_rej_tcp.value = 1

        # Direct inputs of this cycle
        direct = self.direct
        self.direct = {}
        for name in ["con_abort_valid", "con_open_valid", "otx_timeout_valid", "otx_end_valid",
                     "otx_wire_valid", "sch_desc_rd", "otx_txb_rd", "con_look_valid",
                     "sch_find_valid"]:
            getattr(dut, name).value = 0
        if self.wire_desc is not None:
            dut.otx_wire_valid.value = 1
            dut.otx_wire_desc.value = self.wire_desc
        for name, value in direct.items():
            if not name.startswith("_"):
                getattr(dut, name).value = value

        ready = 1 if self.rng.random() < self.rep_ready_rate else 0
        dut.rep_ready.value = ready
        rep_taken = None
        if int(dut.rep_valid.value) and ready:
            rep_taken = (int(dut.rep_conn.value), int(dut.rep_tag.value),
                         int(dut.rep_reason.value))

        await RisingEdge(dut.clk)
        self.edge += 1
        if rep_taken is not None:
            self.taken_at[rep_taken[1]] = self.edge

        # Model: frees of the previous edge, registered events of the previous edge, then
        # the direct inputs of this edge
        model = self.model
        prev = self.pending
        self.pending = dict(first=taken_first, res=res, rej=rej, take=rep_taken)
        if prev is not None:
            if prev["take"] is not None:
                self.on_report(prev["take"], port="rep")
            if prev["first"] is not None:
                m = prev["first"]
                ok = model.admit(m)
                if ok:
                    self.adm_expect.append(m)
            if prev["res"] is not None:
                model.resolve(*prev["res"])
            if prev["rej"] is not None:
                model.reject_conn = None
                model.reject(self.edge - 1, *prev["rej"])
                self.reject_expect = model.reject_conn
        # A host send is admitted in a cycle without a first beat in the input stage
        host = self.host_next
        if host is not None and (prev is None or prev["first"] is None):
            self.host_next = None
            if model.admit(host):
                self.adm_expect.append(host)
        if direct.get("otx_timeout_valid"):
            model.timeout(direct["_timeout_msg"])
        if direct.get("con_abort_valid"):
            model.abort(direct["con_abort_conn"])
        if direct.get("con_open_valid"):
            model.open(direct["con_open_conn"])
        if direct.get("otx_end_valid") and direct.get("_end_msg") is not None:
            model.frame_end(self.edge, direct["_end_msg"], direct["otx_end_poison"])
        # An admission removed by an event of its own cycle never reaches the scheduler
        self.adm_expect = [m for m in self.adm_expect if m.live and m.reason is None]
        self.nxt_expect.append([c.nxt for c in model.conns])

        # A look-up sees the state after its own cycle, where the model still holds the
        # descriptor of a report taken in that cycle
        taken = None
        if rep_taken is not None and rep_taken[2] < 8:
            ring = model.conns[rep_taken[0]].ring
            if ring and ring[0].tag == rep_taken[1]:
                taken = ring[0]
        if direct.get("con_look_valid"):
            conn, start = direct["con_look_conn"], direct["con_look_desc"]
            self.look_expect[self.edge + 2] = (conn, start,
                                               self.look_reference(conn, start, taken))
        if direct.get("sch_find_valid"):
            conn, start = direct["sch_find_conn"], direct["sch_find_desc"]
            self.find_expect[self.edge + 2] = (conn, start,
                                               self.look_reference(conn, start, taken))

        await FallingEdge(dut.clk)
        self.sample()

    def look_reference(self, conn, start, gone=None):
        """The first live descriptor from start up to the tail, as (found, position)."""
        con = self.model.conns[conn]
        live = {m.desc for m in con.ring if m.live and m is not gone}
        pos = start
        for _ in range((1 << con.dlog2) + 1):
            if pos == con.tail_pos:
                break
            if pos & 0x3FF in live:
                return (1, pos)
            pos = step_pos(pos, con.dbase, con.dlog2)
        return (0, None)

    def sample(self):
        dut = self.dut
        if self.wire_desc is not None:
            status = (int(dut.acc_wire_hold.value), int(dut.acc_wire_poison.value))
            self.wire_seen.append(status)
            self.wire_at[self.edge] = status
        expect = self.look_expect.pop(self.edge, None)
        valid = int(dut.acc_look_valid.value)
        self.check(valid == int(expect is not None), f"look-up answer valid {valid}, "
                   f"expected for {expect}")
        if valid and expect is not None:
            conn, start, (found, pos) = expect
            got = (int(dut.acc_look_found.value), int(dut.acc_look_desc.value))
            self.check(got[0] == found and (not found or got[1] == pos),
                       f"look-up of {conn} from {start:#x}: {got[0]}, {got[1]:#x}, "
                       f"expected {found}, {pos}")
            self.looks_seen += 1
        expect = self.find_expect.pop(self.edge, None)
        valid = int(dut.acc_find_valid.value)
        self.check(valid == int(expect is not None), f"scheduler look-up answer valid {valid}, "
                   f"expected for {expect}")
        if valid and expect is not None:
            conn, start, (found, pos) = expect
            got = (int(dut.acc_find_found.value), int(dut.acc_find_desc.value))
            self.check(got[0] == found and (not found or got[1] == pos),
                       f"scheduler look-up of {conn} from {start:#x}: {got[0]}, {got[1]:#x}, "
                       f"expected {found}, {pos}")
            self.finds_seen += 1
        for name in EVENTS:
            self.events[name] += int(getattr(dut, f"acc_ev_{name}").value)
        if self.staging is not None and int(dut.acc_hmsg_rd_en.value):
            dut.or_hmsg_rdata.value = self.staging.get(int(dut.acc_hmsg_rd_addr.value), 0)
        if int(dut.acc_adm_valid.value):
            conn = int(dut.acc_adm_conn.value)
            match = [m for m in self.adm_expect if m.conn == conn]
            self.check(match, "admission without a model admission")
            if match:
                m = match[0]
                self.adm_expect.remove(m)
                got = (int(dut.acc_adm_conn.value), int(dut.acc_adm_desc.value),
                       int(dut.acc_adm_seq.value), int(dut.acc_adm_len.value),
                       int(dut.acc_adm_row.value))
                self.check(got == (m.conn, m.pos, m.seq, m.len, m.row),
                           f"admission {got} expected {(m.conn, m.pos, m.seq, m.len, m.row)}")
                if m.cut and int(dut.acc_adm_ready.value):
                    self.check(int(dut.acc_adm_sum.value) == m.supplied_sum,
                               "admission sum is not the supplied sum")
        if int(dut.acc_ready_valid.value):
            self.ready_seen.add(int(dut.acc_ready_desc.value))
        if int(dut.acc_rewind_valid.value):
            self.dut_rewinds.append((int(dut.acc_rewind_conn.value),
                                     int(dut.acc_rewind_seq.value),
                                     int(dut.acc_rewind_desc.value)))
        # A reject that found its frame names the frame's connection
        got = int(dut.acc_reject_conn.value) if int(dut.acc_reject_valid.value) else None
        self.check(got == self.reject_expect,
                   f"reject of a frame of {got}, expected {self.reject_expect}")
        self.rejects_seen += int(got is not None)
        self.reject_expect = None
        if int(dut.acc_hrep_valid.value):
            self.queued_at[int(dut.acc_hrep_tag.value)] = self.edge + 1
            self.on_report((int(dut.acc_hrep_conn.value), int(dut.acc_hrep_tag.value),
                            int(dut.acc_hrep_reason.value)), port="hrep")
        # SND.NXT after the edge the model step stands for
        if self.nxt_expect:
            expect = self.nxt_expect.pop()
            self.nxt_expect.clear()
            got = int(dut.acc_snd_nxt.value)
            for c in range(CONNS):
                value = (got >> (32 * c)) & MASK32
                self.check(value == expect[c],
                           f"SND.NXT of {c} is {value:#x}, expected {expect[c]:#x}")

    def on_report(self, report, port):
        conn, tag, reason = report
        model = self.model
        self.reports.append((port, conn, tag, reason))
        self.report_edges.append(self.edge)
        if reason >= 8:
            self.check(self.drop_seen < len(model.drops), f"drop report {report} not expected")
            if self.drop_seen < len(model.drops):
                expect = model.drops[self.drop_seen]
                self.check((expect[0], expect[1], expect[2]) == (conn, tag, reason),
                           f"drop report {report}, expected {expect}")
                self.check((port == "hrep") == expect[3], "drop report on the wrong port")
            self.drop_seen += 1
            return
        con = model.conns[conn]
        self.check(bool(con.ring), f"report {report} with nothing outstanding")
        if not con.ring:
            return
        m = con.ring[0]
        self.check(m.tag == tag, f"report tag {tag:#x} on {conn}, expected {m.tag:#x}")
        self.check(m.drops_before <= self.drop_seen, "a drop report came after a later report")
        expect = m.reason
        if expect == ABORTED and con.abort_una is not None and seq_le(m.end, con.abort_una):
            expect = ACKED
        if expect is None and seq_le(m.end, con.una):
            expect = ACKED
        self.check(reason == expect, f"report of {tag:#x}: reason {reason}, expected {expect}")
        self.check((port == "hrep") == m.host, "report on the wrong port")
        if reason == CANCELLED:
            model.events["cancelled"] += 1
        if reason == RESOLVE_TIMEOUT:
            model.events["resolve_timeout"] += 1
        m.reported = True
        model.free(m)

    async def run(self, cycles=0, until_idle=True, limit=20000):
        for _ in range(cycles):
            await self.cycle()
        n = 0
        while until_idle and self.beats:
            await self.cycle()
            n += 1
            assert n < limit, "stimulus did not drain"

    async def drain(self, limit=4000):
        """Run until every ended message has been reported."""
        for _ in range(limit):
            await self.cycle()
            waiting = any(m.reason is not None or seq_le(m.end, self.model.conns[m.conn].una)
                          for con in self.model.conns for m in con.ring)
            if not self.beats and not waiting and self.drop_seen == len(self.model.drops):
                for _ in range(8):
                    await self.cycle()
                return
        raise AssertionError("reports did not drain")

    def set_una(self, conn, value):
        con = self.model.conns[conn]
        con.una = value & MASK32
        self.model.mark_acked(conn)
        self.drive_config()

    def ack_all(self, conn):
        self.set_una(conn, self.model.conns[conn].nxt)

    def finish(self):
        model = self.model
        for m in model.admitted:
            open_end = m.reason is None and not seq_le(m.end, model.conns[m.conn].una)
            self.check(m.reported or open_end, f"message {m.tag:#x} ended but not reported")
        for name in EVENTS:
            self.check(self.events[name] == model.events[name],
                       f"counter pulses {name}: {self.events[name]}, model {model.events[name]}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[:5]}"

    # Transmitter side

    async def frame_end(self, m, poison=POISON_NONE, kind=KIND_DATA):
        self.at_next(otx_end_valid=1, otx_end_conn=m.conn, otx_end_kind=kind,
                     otx_end_desc=m.desc, otx_end_seq=m.seq, otx_end_poison=poison,
                     otx_end_first=int(kind == KIND_DATA), _end_msg=m)
        await self.cycle()

    async def read_desc(self, m):
        self.at_next(sch_desc_rd=1, sch_desc_idx=m.desc)
        await self.cycle()
        await self.cycle()
        dut = self.dut
        self.check(int(dut.acc_desc_valid.value) == 1, "descriptor read without valid")
        return dict(live=int(dut.acc_desc_live.value), seq=int(dut.acc_desc_seq.value),
                    len=int(dut.acc_desc_len.value), sum=int(dut.acc_desc_sum.value),
                    row=int(dut.acc_desc_row.value), ready=int(dut.acc_desc_ready.value),
                    sent=int(dut.acc_desc_sent.value))

    async def read_rows(self, m):
        """The message's rows through the transmitter's read port, one every 2 cycles."""
        con = self.model.conns[m.conn]
        size = 1 << con.rlog2
        out = bytearray()
        for r in range(m.rows):
            row = con.rbase + ((m.row - con.rbase + r) % size)
            self.at_next(otx_txb_rd=1, otx_txb_row=row)
            await self.cycle()
            data = None
            for _ in range(4):
                await self.cycle()
                if int(self.dut.acc_txb_rvalid.value):
                    data = int(self.dut.acc_txb_rdata.value)
                    break
            self.check(data is not None, "no TX buffer read data")
            out += (data or 0).to_bytes(8, "little")
        return bytes(out[:m.len]), bytes(out[m.len:])

    def look(self, conn, start):
        """Ask for a persist look-up in the next cycle."""
        self.at_next(con_look_valid=1, con_look_conn=conn, con_look_desc=start)

    def find(self, conn, start):
        """Ask for a scheduler look-up in the next cycle."""
        self.at_next(sch_find_valid=1, sch_find_conn=conn, sch_find_desc=start)

    def heads(self):
        value = int(self.dut.acc_head.value)
        return [(value >> (11 * c)) & 0x7FF for c in range(CONNS)]

    def fcs_poison(self, edge):
        """The poison of an FCS that starts after the edge: the transmitter decides it one
        edge earlier on acc_wire_poison as registered one edge before that."""
        return self.wire_at[edge - 2][1]

    async def host_send(self, conn, length):
        """Offer a host message from the staging buffer and wait until it is taken."""
        dut = self.dut
        payload = bytes(self.rng.randrange(256) for _ in range(length))
        self.staging = dict(enumerate(words(payload)))
        m = Msg(conn, length, self.tag(), host=True, payload=payload)
        dut.or_hmsg_valid.value = 1
        dut.or_hmsg_conn.value = conn
        dut.or_hmsg_len.value = length
        dut.or_hmsg_tag.value = m.tag
        self.host_next = m
        for _ in range(3000):
            await self.cycle()
            if int(dut.acc_hmsg_taken.value):
                dut.or_hmsg_valid.value = 0
                await self.cycle()
                return m
        raise AssertionError("host message never taken")

    async def wire(self, m, cycles):
        """Hold the descriptor on the wire and return the registered status seen."""
        seen = []
        for _ in range(cycles):
            self.at_next(otx_wire_valid=1, otx_wire_desc=m.desc)
            await self.cycle()
            seen.append((int(self.dut.acc_wire_hold.value), int(self.dut.acc_wire_poison.value)))
        await self.cycle()
        return seen


# Tests

async def setup(dut, **kwargs):
    env = Env(dut, **kwargs)
    await env.start()
    return env


@cocotb.test()
async def admission_drops(dut):
    """Each drop reason in the specified order, and msg_ready with the report port held."""
    env = await setup(dut, seed=11)
    cons = env.model.conns
    cons[1].state = CLOSED
    cons[2].limit = 100
    cons[3].dlog2 = 1
    cons[4].rlog2 = 2
    cons[4].state = CLOSE_WAIT
    env.drive_config()
    env.send(1, 8)
    env.send(0, 0, cut=0, payload=b"")
    env.send(2, 101)
    env.send(2, 100)
    env.send(5, 16, spec=1, group=3)
    env.send(5, 16)
    env.send(5, 16, spec=1, group=4)
    env.send(5, 16, spec=1, group=3)
    for _ in range(3):
        env.send(3, 8)
    env.send(4, 24)
    env.send(4, 16)
    await env.run()
    await env.cycle(res=(3, 1))
    env.ack_all(2)
    env.ack_all(3)
    env.ack_all(4)
    env.ack_all(5)
    await env.drain()

    # Held report port: drops fill the queue, msg_ready falls and comes back
    env.rep_ready_rate = 0.0
    cons[6].state = CLOSED
    env.drive_config()
    for _ in range(6):
        env.send(6, 4)
    low = 0
    for _ in range(40):
        await env.cycle()
        low += 1 - int(dut.msg_ready.value)
    env.check(low > 0, "msg_ready never went low with the drop queue full")
    env.check(int(dut.msg_ready.value) == 0, "msg_ready high with the drop queue full")
    env.rep_ready_rate = 1.0
    await env.run()
    await env.drain()
    env.check(len([r for r in env.reports if r[3] >= 8]) == len(env.model.drops),
              "drop reports missing")
    env.finish()


@cocotb.test()
async def payload_buffer(dut):
    """Rows, computed sums, ready pulses and descriptor reads of many messages."""
    env = await setup(dut, seed=21)
    msgs = []
    for n in range(40):
        conn = env.rng.randrange(4)
        length = env.rng.choice([1, 3, 4, 5, 7, 8, 9, 15, 16, 17, 60, 255, 1460])
        msgs.append(env.send(conn, length, cut=env.rng.randrange(2)))
        if env.rng.random() < 0.3:
            env.idle(env.rng.randrange(3))
    await env.run()
    await env.run(20)
    for m in msgs:
        if m.reason is not None:
            continue
        data, tail = await env.read_rows(m)
        env.check(data == bytes(m.payload), f"TX rows of {m.tag:#x} differ")
        env.check(tail == bytes(len(tail)), f"bytes past the length of {m.tag:#x} not zero")
        d = await env.read_desc(m)
        env.check((d["seq"], d["len"], d["row"]) == (m.seq, m.len, m.row),
                  f"descriptor fields of {m.tag:#x}: {d}")
        env.check(d["sum"] == m.sum, f"sum of {m.tag:#x}: {d['sum']:#x}, expected {m.sum:#x}")
        env.check(d["live"] == 1 and d["ready"] == 1, f"descriptor state of {m.tag:#x}: {d}")
        if not m.cut:
            env.check(m.desc in env.ready_seen, f"no ready pulse for {m.tag:#x}")
    for c in range(4):
        env.ack_all(c)
    await env.drain()
    env.finish()


@cocotb.test()
async def deadline_and_early_end(dut):
    """Late words poison with UNDERRUN, a wrong sum with SUM, early ends pad with zeros."""
    env = await setup(dut, seed=31)

    # The frame starts right after admission and stays on the wire while words arrive
    for gap, conn in ((SLACK, 0), (SLACK + 1, 4)):
        m = env.send(conn, 40, gaps={3: gap})
        while m.desc is None:
            await env.cycle()
        poisons = []
        while env.beats:
            env.at_next(otx_wire_valid=1, otx_wire_desc=m.desc)
            await env.cycle()
            poisons.append(int(dut.acc_wire_poison.value))
        for _ in range(4):
            env.at_next(otx_wire_valid=1, otx_wire_desc=m.desc)
            await env.cycle()
            poisons.append(int(dut.acc_wire_poison.value))
        await env.cycle()
        if gap == SLACK:
            env.check(set(poisons) == {POISON_NONE}, f"word on its deadline poisoned: {poisons}")
            env.check(m.sum == (await env.read_desc(m))["sum"], "on-time sum")
        else:
            env.check(POISON_UNDERRUN in poisons, f"word after its deadline: {poisons}")
            seen = await env.wire(m, 3)
            env.check(seen[-1][1] == POISON_NONE, "a frame started after the message was whole")

    # A frame on the wire while the payload is late
    slow = env.send(1, 64, gaps={2: 12})
    await env.run(3, until_idle=False)
    poisons = []
    for _ in range(20):
        env.at_next(otx_wire_valid=1, otx_wire_desc=slow.desc)
        await env.cycle()
        poisons.append(int(dut.acc_wire_poison.value))
    env.check(POISON_UNDERRUN in poisons, f"no UNDERRUN poison for a late word: {poisons}")
    await env.run()

    # A wrong supplied sum while on the wire
    bad = env.send(2, 24, bad_sum=True)
    await env.run(3, until_idle=False)
    poisons = []
    for _ in range(12):
        env.at_next(otx_wire_valid=1, otx_wire_desc=bad.desc)
        await env.cycle()
        poisons.append(int(dut.acc_wire_poison.value))
    env.check(POISON_SUM in poisons, f"no SUM poison for a wrong sum: {poisons}")
    d = await env.read_desc(bad)
    env.check(d["sum"] == bad.sum, "the computed sum replaces a wrong supplied one")
    await env.frame_end(bad, poison=POISON_SUM)

    # A first frame that starts after a wrong sum was found carries the supplied sum too,
    # and only its resend is clean
    whole = env.send(2, 24, bad_sum=True)
    await env.run()
    await env.run(10)
    seen = await env.wire(whole, 3)
    env.check(seen[-1][1] == POISON_SUM, f"first frame of a whole wrong-sum message: {seen}")
    await env.frame_end(whole, poison=POISON_SUM)
    seen = await env.wire(whole, 3)
    env.check(seen[-1][1] == POISON_NONE, f"resend of a wrong-sum message poisoned: {seen}")
    await env.frame_end(whole, kind=KIND_RESEND)

    # Early ends, with and without a partial row, then the padded rows read back
    short = [env.send(3, 100, cut_at=5), env.send(3, 60, cut_at=0), env.send(3, 20, cut=0,
                                                                               cut_at=2)]
    env.send(3, 8)
    await env.run()
    await env.run(200)
    for m in short:
        data, _ = await env.read_rows(m)
        expect = bytes(m.received)
        env.check(data == expect, f"early-ended rows of {m.tag:#x} are not zero-filled")
        d = await env.read_desc(m)
        env.check(d["sum"] == ones_sum(expect), f"early-ended sum of {m.tag:#x}")
        env.check(d["ready"] == 1, f"early-ended {m.tag:#x} not ready after padding")
    env.check(short[2].desc in env.ready_seen, "no ready pulse after padding")
    for c in range(4):
        env.ack_all(c)
    await env.drain()
    env.finish()


@cocotb.test()
async def resolve_groups(dut):
    """Commits, cancels, a resolve in the cycle of a first beat and group reuse."""
    env = await setup(dut, seed=41)
    a = env.send(0, 16, spec=1, group=5)
    env.send(0, 8, spec=1, group=5)
    env.send(1, 24, spec=1, group=5)
    env.send(2, 8, spec=1, group=6)
    await env.run()
    await env.cycle(res=(5, 0))
    await env.run(4)
    env.check(env.model.conns[0].nxt == a.seq, "model rewind")

    # A resolve in the cycle of a first beat covers it, a commit and then a cancel
    await env.run(4)
    first = env.send(0, 12, spec=1, group=5)
    await env.cycle(res=(5, 1))
    env.check(first.first_edge == env.edge, "first beat and resolve in one cycle")
    await env.run()
    second = env.send(0, 12, spec=1, group=5)
    await env.cycle(res=(5, 0))
    env.check(second.first_edge == env.edge, "first beat and resolve in one cycle")
    await env.run()
    await env.run(2)
    env.check(first.reason is None and not first.unresolved, "model: commit in the same cycle")
    env.check(second.reason == CANCELLED, "model: cancel in the same cycle")
    # The group number is reused at once after its resolve
    third = env.send(0, 8, spec=1, group=5)
    await env.run()
    await env.cycle(res=(5, 1))
    await env.cycle(res=(6, 1))
    await env.run(6)
    env.check(third.reason is None and not third.unresolved, "model: reused group committed")

    # Two connections cancelled in one cycle reach the connection unit one a cycle
    for c in range(3, 9):
        env.send(c, 8, spec=1, group=9)
    await env.run()
    await env.cycle(res=(9, 0))
    await env.run(30)
    for c in range(CONNS):
        model_rw = env.model.rewinds[c]
        dut_rw = [(s, d) for cc, s, d in env.dut_rewinds if cc == c]
        if model_rw:
            env.check(dut_rw and all(r in model_rw for r in dut_rw),
                      f"rewinds of {c}: {dut_rw}, model {model_rw}")
        else:
            env.check(not dut_rw, f"rewind of {c} not expected")
    for c in range(CONNS):
        env.ack_all(c)
    await env.drain()
    env.finish()


@cocotb.test()
async def gate_rejects(dut):
    """Rewinds for a first good frame only, stale rejects absorbed by their own entry."""
    env = await setup(dut, seed=51, window=40)
    c = 2
    session = env.model.conns[c].session
    m1, m2, m3 = env.send(c, 8), env.send(c, 8), env.send(c, 8)
    await env.run()
    await env.run(3)
    for m in (m1, m2, m3):
        await env.frame_end(m)
    await env.run(5)
    await env.cycle(rej=(session, m1.seq))
    await env.run(3)
    env.check(all(m.reason is not None for m in (m1, m2, m3)), "model rewind")
    m4 = env.send(c, 16)
    m5 = env.send(c, 8)
    await env.run()
    await env.run(3)
    await env.frame_end(m4)
    await env.cycle(rej=(session, m2.seq))
    await env.cycle(rej=(session, m3.seq))
    await env.run(3)

    # A resend of a message whose first frame was poisoned by the engine
    m6 = env.send(c, 8)
    await env.run()
    await env.run(2)
    await env.frame_end(m6, poison=POISON_SUM)
    await env.frame_end(m6, kind=KIND_RESEND)
    await env.frame_end(m6, kind=KIND_RESEND)
    await env.cycle(rej=(session, m6.seq))
    await env.run(2)
    await env.cycle(rej=(session, m6.seq))
    await env.run(2)

    # A reject after the window and one with no entry
    m7 = env.send(c, 8)
    await env.run()
    await env.run(2)
    await env.frame_end(m7)
    await env.run(45)
    await env.cycle(rej=(session, m7.seq))
    await env.cycle(rej=(session ^ 1, 0x1234))
    await env.run(4)

    # A reject in the cycle of an admission on its connection removes the new message too
    m9 = env.send(c, 8)
    await env.run()
    await env.run(2)
    await env.frame_end(m9)
    m10 = env.send(c, 8)
    await env.cycle(rej=(session, m9.seq))
    env.check(m10.first_edge == env.edge, "first beat and reject in one cycle")
    await env.run(4)
    env.check(m10.reason == BEHIND_REJECT, "model: admission and reject in one cycle")

    # A good resend after the first good frame's window: its reject changes nothing
    m8 = env.send(c, 8)
    await env.run()
    await env.run(2)
    await env.frame_end(m8)
    await env.run(45)
    await env.frame_end(m8, kind=KIND_RESEND)
    await env.cycle(rej=(session, m8.seq))
    await env.run(4)
    env.check(m8.reason is None, "model: a resend's reject must not rewind")
    # Every reject but the late one and the one without an entry found its frame
    env.check(env.rejects_seen == 7, f"{env.rejects_seen} rejects found their frames")
    env.ack_all(c)
    await env.drain()
    env.finish()


@cocotb.test()
async def abort_and_acks(dut):
    """One acknowledgement ends many messages with the report port held, then an abort."""
    env = await setup(dut, seed=61, rep_ready_rate=0.0)
    msgs = [env.send(7, 8) for _ in range(64)]
    env.send(7, 8)
    await env.run()
    await env.run(10)
    env.set_una(7, msgs[40].end)
    await env.run(50)
    env.rep_ready_rate = 0.5
    await env.run(60)
    env.rep_ready_rate = 0.0
    env.at_next(con_abort_valid=1, con_abort_conn=7)
    await env.cycle()
    env.model.conns[7].state = CLOSED
    env.drive_config()
    env.rep_ready_rate = 1.0
    await env.drain()
    env.check(len([r for r in env.reports if r[3] == ACKED]) == 41, "ACKED reports")
    env.check(int(dut.acc_conn_idle.value) == 0xFFFF, "connections not idle after reports")
    env.finish()


@cocotb.test()
async def resolve_timeout(dut):
    """A frame reaching MAX_FRAME cancels its group on every connection."""
    env = await setup(dut, seed=71, rep_ready_rate=0.0)
    a = env.send(0, 8, spec=1, group=2)
    env.send(1, 8, spec=1, group=2)
    env.send(1, 8, spec=1, group=2)
    env.send(2, 8, spec=1, group=3)
    await env.run()
    await env.run(3)
    env.at_next(otx_timeout_valid=1, otx_timeout_desc=a.desc, _timeout_msg=a)
    await env.cycle()
    await env.run(3)
    seen = await env.wire(a, 2)
    env.check(seen[-1] == (0, POISON_TIMEOUT), f"wire status after a timeout: {seen}")
    env.rep_ready_rate = 1.0
    await env.cycle(res=(3, 1))
    for c in range(3):
        env.ack_all(c)
    await env.drain()
    env.finish()


@cocotb.test()
async def host_messages(dut):
    """Host messages are copied from the staging buffer and report on the host queue."""
    env = await setup(dut, seed=81)
    staging = {}
    env.staging = staging
    done = []
    for n, (conn, length) in enumerate([(3, 37), (3, 8), (4, 1460), (1, 5)]):
        payload = bytes(env.rng.randrange(256) for _ in range(length))
        staging.clear()
        staging.update(enumerate(words(payload)))
        m = Msg(conn, length, env.tag(), host=True, payload=payload)
        if conn == 1:
            env.model.conns[1].state = SYN_SENT
            env.drive_config()
        dut.or_hmsg_valid.value = 1
        dut.or_hmsg_conn.value = conn
        dut.or_hmsg_len.value = length
        dut.or_hmsg_tag.value = m.tag
        # Source traffic meanwhile has priority on the buffer
        env.send(5, 60)
        taken = False
        env.host_next = m
        for _ in range(3000):
            await env.cycle()
            if int(dut.acc_hmsg_taken.value):
                taken = True
                dut.or_hmsg_valid.value = 0
                await env.cycle()
                break
        env.check(taken, f"host message {n} never taken")
        if m.reason is None:
            data, _ = await env.read_rows(m)
            env.check(data == payload, f"host rows of message {n}")
            d = await env.read_desc(m)
            env.check(d["sum"] == m.sum and d["ready"], f"host descriptor {n}: {d}")
            env.check(m.desc in env.ready_seen, f"no ready pulse for host message {n}")
            done.append(m)
    for c in range(CONNS):
        env.ack_all(c)
    await env.drain()
    env.check(len([r for r in env.reports if r[0] == "hrep"]) == 4, "host reports")
    env.finish()


@cocotb.test()
async def random_mix(dut):
    """Random traffic, resolves, acknowledgements and a held report port."""
    env = await setup(dut, seed=91, rep_ready_rate=0.7)
    rng = env.rng
    for c in range(8):
        env.model.conns[c].dlog2 = 3
    env.drive_config()
    for step in range(300):
        if rng.random() < 0.6:
            c = rng.randrange(8)
            con = env.model.conns[c]
            spec = rng.random() < 0.3
            group = con.open[0] if con.open and rng.random() < 0.8 else rng.randrange(4)
            env.send(c, rng.randrange(1, 200), spec=int(spec), group=group,
                     cut=rng.randrange(2))
        res = None
        if rng.random() < 0.1:
            res = (rng.randrange(4), rng.randrange(2))
        await env.cycle(res=res)
        if rng.random() < 0.05:
            c = rng.randrange(8)
            live = [m for m in env.model.conns[c].ring if m.reason is None and not m.unresolved]
            if live:
                env.set_una(c, live[rng.randrange(len(live))].end)
    await env.run()
    for g in range(4):
        await env.cycle(res=(g, 1))
    await env.run(4)
    for c in range(8):
        env.ack_all(c)
    env.rep_ready_rate = 1.0
    await env.drain()
    env.finish()


@cocotb.test()
async def open_and_bypass(dut):
    """OPEN sets SND.NXT, and reads of a descriptor or row not yet in its RAM."""
    env = await setup(dut, seed=101)
    env.at_next(con_open_valid=1, con_open_conn=9)
    await env.cycle()
    env.set_una(9, env.model.conns[9].iss + 1)
    m = env.send(9, 16)
    while m.desc is None:
        await env.cycle()
    d = await env.read_desc(m)
    env.check((d["seq"], d["len"], d["row"]) == (m.seq, m.len, m.row),
              f"descriptor read at admission: {d}")
    env.check(m.seq == (env.model.conns[9].iss + 1) & MASK32, "model OPEN")
    await env.run()

    # A row still filling is read from the flops
    slow = env.send(10, 64, gaps={3: 20})
    for _ in range(7):
        await env.cycle()
    con = env.model.conns[10]
    for r, expect in ((0, slow.payload[0:8]), (1, slow.payload[8:12] + bytes(4))):
        env.at_next(otx_txb_rd=1, otx_txb_row=slow.row + r)
        await env.cycle()
        data = None
        for _ in range(4):
            await env.cycle()
            if int(dut.acc_txb_rvalid.value):
                data = int(dut.acc_txb_rdata.value).to_bytes(8, "little")
                break
        env.check(data == expect, f"row {r} while filling: {data}, expected {expect}")
    del con
    await env.run()
    await env.run(4)
    data, _ = await env.read_rows(slow)
    env.check(data == slow.payload, "rows after the gap")
    env.ack_all(9)
    env.ack_all(10)
    await env.drain()
    env.finish()


@cocotb.test()
async def random_events(dut):
    """Random traffic with frame ends, gate rejects, aborts, reopens and a held report port."""
    await random_run(dut, seed=111, dlog2=4, rlog2=9, ready=0.6, steps=1500)


@cocotb.test()
async def random_small_regions(dut):
    """The same with regions of 4 descriptors and 16 rows, so rings wrap and fill."""
    await random_run(dut, seed=121, dlog2=2, rlog2=4, ready=0.3, steps=2500)


@cocotb.test()
async def random_tiny_regions(dut):
    """Regions of one, two and four descriptors, with look-ups of both ports asked in most
    cycles."""
    await random_run(dut, seed=181, dlog2=[0, 1, 0, 2, 1, 0], rlog2=4, ready=0.5, steps=4000,
                     look_rate=0.6, find_rate=0.6)


async def random_run(dut, seed, dlog2, rlog2, ready, steps, look_rate=0.0, find_rate=0.0):
    seed = int(os.environ.get("OE_ACCEPT_SEED", seed))
    env = await setup(dut, seed=seed, window=60, rep_ready_rate=ready)
    rng = env.rng
    # Scheduler look-ups draw from their own generator, so the rest of the stimulus is
    # the same with or without them
    find_rng = random.Random(seed + 1)
    model = env.model
    for c in range(6):
        model.conns[c].dlog2 = dlog2[c] if isinstance(dlog2, list) else dlog2
        model.conns[c].rlog2 = rlog2
    env.drive_config()
    for step in range(steps):
        if rng.random() < look_rate:
            c = rng.randrange(6)
            con = model.conns[c]
            env.look(c, rng.choice([m.pos for m in con.ring] + [con.tail_pos]))
        if find_rng.random() < find_rate:
            c = find_rng.randrange(6)
            con = model.conns[c]
            env.find(c, find_rng.choice([m.pos for m in con.ring] + [con.tail_pos]))
        if rng.random() < 0.5 and len(env.beats) < 40:
            c = rng.randrange(6)
            con = model.conns[c]
            spec = rng.random() < 0.25
            group = con.open[0] if con.open and rng.random() < 0.8 else rng.randrange(4)
            length = rng.randrange(1, 48)
            cut_at = rng.randrange((length + 3) // 4) if rng.random() < 0.1 else None
            gaps = {rng.randrange((length + 3) // 4): rng.randrange(1, 12)} \
                if rng.random() < 0.1 else None
            env.send(c, length, spec=int(spec), group=group, cut=rng.randrange(2),
                     cut_at=cut_at, gaps=gaps)
        res = (rng.randrange(4), rng.randrange(2)) if rng.random() < 0.06 else None
        rej = None
        roll = rng.random()
        if roll < 0.05:
            sent = [m for con in model.conns for m in con.ring
                    if m.reason is None and not m.unresolved]
            if sent:
                m = rng.choice(sent)
                poison = POISON_SUM if rng.random() < 0.2 else POISON_NONE
                kind = KIND_RESEND if m.good else KIND_DATA
                env.at_next(otx_end_valid=1, otx_end_conn=m.conn, otx_end_kind=kind,
                            otx_end_desc=m.desc, otx_end_seq=m.seq, otx_end_poison=poison,
                            otx_end_first=int(kind == KIND_DATA), _end_msg=m)
        elif roll < 0.08:
            if model.gq and rng.random() < 0.8:
                e = rng.choice(model.gq[-8:])
                rej = (e["session"], e["seq"])
            else:
                rej = (rng.randrange(32), rng.randrange(1 << 32))
        elif roll < 0.085:
            c = rng.randrange(6)
            if model.conns[c].state == ESTABLISHED:
                model.conns[c].state = CLOSED
                env.drive_config()
                env.at_next(con_abort_valid=1, con_abort_conn=c)
        elif roll < 0.095:
            closed = [c for c in range(6) if model.conns[c].state == CLOSED]
            if closed:
                # OPEN of a CLOSED connection, which takes messages some cycles later
                c = rng.choice(closed)
                model.conns[c].state = SYN_SENT
                model.conns[c].una = (model.conns[c].iss + 1) & MASK32
                env.drive_config()
                env.at_next(con_open_valid=1, con_open_conn=c)
        elif roll < 0.097:
            opening = [c for c in range(6) if model.conns[c].state == SYN_SENT]
            if opening:
                model.conns[rng.choice(opening)].state = ESTABLISHED
                env.drive_config()
        elif roll < 0.1:
            waiting = [m for con in model.conns for m in con.ring
                       if m.reason is None and m.unresolved]
            if waiting:
                m = rng.choice(waiting)
                env.at_next(otx_timeout_valid=1, otx_timeout_desc=m.desc, _timeout_msg=m)
        elif roll < 0.13:
            c = rng.randrange(6)
            live = [m for m in model.conns[c].ring if m.reason is None and not m.unresolved]
            if live and model.conns[c].state == ESTABLISHED:
                env.set_una(c, live[rng.randrange(len(live))].end)
        await env.cycle(res=res, rej=rej)
    await env.run()
    for g in range(4):
        await env.cycle(res=(g, 1))
    await env.run(4)
    for c in range(6):
        if model.conns[c].state == ESTABLISHED:
            env.ack_all(c)
    env.rep_ready_rate = 1.0
    await env.drain()
    reasons = [m.reason for m in model.admitted]
    if look_rate:
        env.check(env.looks_seen > steps * look_rate / 2, f"{env.looks_seen} look-up answers")
    if find_rate:
        env.check(env.finds_seen > steps * find_rate / 2,
                  f"{env.finds_seen} scheduler look-up answers")
    dut._log.info(f"admitted {len(model.admitted)}, drops {len(model.drops)}, reasons "
                  f"{dict((r, reasons.count(r)) for r in set(reasons))}, events {model.events}")
    env.check(len(model.admitted) > 60 and len(set(reasons)) >= 4, "too little variety")
    env.finish()


@cocotb.test()
async def report_rate(dut):
    """One report every 2 cycles on one connection, and one a cycle over two."""
    env = await setup(dut, seed=131, rep_ready_rate=0.0)
    for conns in ((0,), (1, 2)):
        for _ in range(24):
            for c in conns:
                env.send(c, 4)
        await env.run()
        await env.run(4)
        for c in conns:
            env.ack_all(c)
        await env.run(40)
        start = len(env.report_edges)
        env.rep_ready_rate = 1.0
        await env.run(120)
        env.rep_ready_rate = 0.0
        edges = env.report_edges[start:]
        env.check(len(edges) == 24 * len(conns), f"{len(edges)} reports")
        span = edges[-1] - edges[0] + 1
        limit = 2 * 24 + 2 if len(conns) == 1 else 24 * len(conns) + 4
        env.check(span <= limit, f"{len(edges)} reports over {len(conns)} connections took "
                  f"{span} cycles")
    env.finish()


@cocotb.test()
async def one_descriptor_region(dut):
    """A region of one descriptor reports and frees its message and admits the next."""
    env = await setup(dut, seed=141)
    con = env.model.conns[0]
    con.dlog2 = 0
    env.drive_config()
    for n in range(3):
        m = env.send(0, 8)
        full = env.send(0, 8)
        await env.run()
        await env.run(4)
        env.check(m.pos == (n % 2) << 10 and full.reason == DROP_DESC,
                  f"message {n} at {m.pos}, second one {full.reason}")
        env.check(env.heads()[0] == m.pos, f"head {env.heads()[0]:#x} with message {n} out")
        env.ack_all(0)
        await env.drain()
        env.check(m.reported, f"message {n} not reported")
        env.check(env.heads()[0] == con.tail_pos == ((n + 1) % 2) << 10,
                  f"head {env.heads()[0]:#x} after message {n}")
    env.finish()


@cocotb.test()
async def full_region_of_two(dut):
    """A region of two filled, its head freed and refilled while the other message waits."""
    env = await setup(dut, seed=151, rep_ready_rate=0.0)
    con = env.model.conns[1]
    con.dlog2 = 1
    env.drive_config()
    other = env.send(2, 8)
    a, b = env.send(1, 100), env.send(1, 100)
    extra = env.send(1, 8)
    await env.run()
    await env.run(4)
    env.check((a.pos, b.pos, con.tail_pos) == (64, 65, 0x400 | 64),
              f"positions {a.pos:#x} {b.pos:#x}, tail {con.tail_pos:#x}")
    env.check(extra.reason == DROP_DESC, "a full region of two must drop")
    env.check(env.heads()[1] == a.pos, "head of the full region")

    # A is reported in a cycle with an admission write of another connection, so the
    # walker cannot read B ahead and loads it on its own
    env.ack_all(2)
    env.set_una(1, a.end)
    await env.run(20)
    env.send(3, 4)
    await env.cycle()
    await env.cycle()
    env.rep_ready_rate = 1.0
    await env.cycle()
    while not a.reported:
        await env.cycle()
    c = env.send(1, 100)
    await env.run()
    await env.run(4)
    env.check(c.pos == 0x400 | 64 and con.tail_pos == 0x400 | 65,
              f"C at {c.pos:#x}, tail {con.tail_pos:#x}")
    env.check(env.heads()[1] == b.pos, f"head {env.heads()[1]:#x}, expected B at {b.pos:#x}")
    env.check(not b.reported, "B reported before its acknowledgement")
    env.ack_all(1)
    env.ack_all(3)
    await env.drain()
    env.check(b.reported and c.reported and other.reported, "reports after the refill")
    env.check(env.heads()[1] == con.tail_pos, "the region is empty again")
    env.finish()


async def looks(env, requests):
    """Ask for look-ups in consecutive cycles and wait for the last answer."""
    for conn, start in requests:
        env.look(conn, start)
        await env.cycle()
    await env.run(4)


@cocotb.test()
async def persist_lookup(dut):
    """Look-ups over removed runs, a wrapped ring, a full region and an empty range."""
    env = await setup(dut, seed=161, rep_ready_rate=0.0)
    model = env.model
    c = 5
    con = model.conns[c]
    con.dlog2 = 3
    env.drive_config()
    base = con.dbase

    # A live message, a cancelled run of three, then a live one
    first = env.send(c, 8)
    run = [env.send(c, 8, spec=1, group=2) for _ in range(3)]
    await env.run()
    await env.run(2)
    await env.cycle(res=(2, 0))
    await env.run(3)
    last = env.send(c, 8)
    await env.run()
    await env.run(3)
    env.check(all(m.reason == CANCELLED for m in run) and last.pos == base + 4,
              "model: cancelled run")
    tail = con.tail_pos
    await looks(env, [(c, first.pos)] + [(c, m.pos) for m in run] +
                [(c, last.pos), (c, tail), (c, tail ^ 0x400)])

    # A look-up in the cycle a cancel is applied sees the cancel
    spec = [env.send(c, 8, spec=1, group=4) for _ in range(2)]
    await env.run()
    await env.run(3)
    await env.cycle(res=(4, 0))
    for _ in range(3):
        env.look(c, run[0].pos)
        await env.cycle()
    await env.run(4)
    env.check(all(m.reason == CANCELLED for m in spec), "model: second cancel")

    # Free everything, then a cancelled run across the region's end: the answer past the
    # end has the other wrap bit
    env.ack_all(c)
    env.rep_ready_rate = 1.0
    await env.drain()
    env.rep_ready_rate = 0.0
    wrapped = [env.send(c, 8, spec=1, group=6) for _ in range(3)]
    await env.run()
    await env.run(2)
    await env.cycle(res=(6, 0))
    await env.run(3)
    after = [env.send(c, 8) for _ in range(2)]
    await env.run()
    await env.run(3)
    env.check(wrapped[0].pos >> 10 != after[0].pos >> 10,
              f"model: run did not wrap ({wrapped[0].pos:#x} to {after[0].pos:#x})")
    await looks(env, [(c, m.pos) for m in wrapped + after] + [(c, con.tail_pos)])

    # A full region of eight: every request of one cycle after another
    env.ack_all(c)
    env.rep_ready_rate = 1.0
    await env.drain()
    env.rep_ready_rate = 0.0
    spec_run = [env.send(c, 8, spec=1, group=7) for _ in range(3)]
    await env.run()
    await env.run(2)
    await env.cycle(res=(7, 0))
    await env.run(3)
    full = [env.send(c, 8) for _ in range(5)]
    await env.run()
    await env.run(3)
    env.check(con.count == 8 and con.tail_pos & 0x3FF == spec_run[0].pos & 0x3FF,
              f"model: region not full ({con.count})")
    starts = [m.pos for m in spec_run + full]
    await looks(env, [(c, p) for p in starts] + [(c, con.tail_pos)])

    # Two connections asked in turn, with reports taken meanwhile
    env.send(6, 8)
    env.send(6, 8)
    await env.run()
    await env.run(3)
    env.ack_all(6)
    env.rep_ready_rate = 1.0
    other = model.conns[6]
    for n in range(30):
        conn = (c, 6)[n % 2]
        ring = model.conns[conn].ring
        start = ring[0].pos if ring else model.conns[conn].tail_pos
        env.look(conn, start)
        await env.cycle()
    await env.run(4)
    env.check(not other.ring, "connection 6 not drained")
    env.check(env.looks_seen == 7 + 3 + 6 + 9 + 30, f"{env.looks_seen} look-up answers")
    env.ack_all(c)
    await env.drain()
    env.finish()


async def finds(env, requests):
    """Ask for scheduler look-ups in consecutive cycles and wait for the last answer."""
    for conn, start in requests:
        env.find(conn, start)
        await env.cycle()
    await env.run(4)


async def cancelled(env, conn, count, group):
    """Admit a speculative group of count messages and cancel it."""
    run = [env.send(conn, 8, spec=1, group=group) for _ in range(count)]
    await env.run()
    await env.run(2)
    await env.cycle(res=(group, 0))
    await env.run(3)
    env.check(all(m.reason == CANCELLED for m in run), f"model: group {group} not cancelled")
    return run


async def emptied(env, conn):
    """Acknowledge the connection and take every report, leaving its ring empty."""
    env.ack_all(conn)
    env.rep_ready_rate = 1.0
    await env.drain()
    env.rep_ready_rate = 0.0


@cocotb.test()
async def sched_lookup(dut):
    """Scheduler look-ups over a cancelled long group, across the ring's wrap, in a full ring
    and in rings with nothing live, and beside persist look-ups in the same cycles."""
    env = await setup(dut, seed=191, rep_ready_rate=0.0)
    model = env.model
    c = 3
    con = model.conns[c]
    con.dlog2 = 4
    env.drive_config()
    size = 1 << con.dlog2
    asked = 0

    # A live message, a cancelled group of ten, then a live one behind it
    first = env.send(c, 8)
    await env.run()
    run = await cancelled(env, c, 10, group=1)
    behind = env.send(c, 8)
    await env.run()
    await env.run(3)
    env.check(env.look_reference(c, run[0].pos) == (1, behind.pos) and
              behind.pos == con.dbase + 11, f"model: live message at {behind.pos:#x}")
    requests = [(c, first.pos)] + [(c, m.pos) for m in run] + \
        [(c, behind.pos), (c, con.tail_pos), (c, con.tail_pos ^ 0x400)]
    await finds(env, requests)
    asked += len(requests)

    # A look-up in the cycle a cancel is applied sees the cancel
    spec = [env.send(c, 8, spec=1, group=2) for _ in range(3)]
    await env.run()
    await env.run(3)
    await env.cycle(res=(2, 0))
    for _ in range(3):
        env.find(c, spec[0].pos)
        await env.cycle()
    await env.run(4)
    asked += 3
    env.check(all(m.reason == CANCELLED for m in spec), "model: second cancel")

    # A cancelled group of eight across the region's end, two live messages behind it: the
    # answer past the end has the other wrap bit
    await emptied(env, c)
    for _ in range((size - 4 - (con.tail - con.dbase)) % size):
        env.send(c, 8)
    await env.run()
    await env.run(3)
    await emptied(env, c)
    env.check(con.tail == con.dbase + size - 4, f"model: tail at {con.tail:#x}")
    wrapped = await cancelled(env, c, 8, group=3)
    after = [env.send(c, 8) for _ in range(2)]
    await env.run()
    await env.run(3)
    env.check(wrapped[0].pos >> 10 != after[0].pos >> 10 and
              env.look_reference(c, wrapped[0].pos) == (1, after[0].pos),
              f"model: group did not wrap ({wrapped[0].pos:#x} to {after[0].pos:#x})")
    requests = [(c, m.pos) for m in wrapped + after] + [(c, con.tail_pos)]
    await finds(env, requests)
    asked += len(requests)

    # A full ring, a cancelled group of five at its head. From the tail's position the range
    # is empty, from the head's it is the whole ring.
    await emptied(env, c)
    head_run = await cancelled(env, c, 5, group=4)
    full = [env.send(c, 8) for _ in range(size - 5)]
    await env.run()
    await env.run(3)
    env.check(con.count == size and con.tail_pos == head_run[0].pos ^ 0x400,
              f"model: ring not full ({con.count})")
    requests = [(c, m.pos) for m in head_run + full] + [(c, con.tail_pos)]
    await finds(env, requests)
    asked += len(requests)

    # Nothing live, in a full ring and in a part-filled one
    for count, group in ((size, 5), (6, 6)):
        await emptied(env, c)
        dead = await cancelled(env, c, count, group=group)
        env.check(con.count == count and env.look_reference(c, dead[0].pos) == (0, None),
                  f"model: {con.count} removed descriptors")
        requests = [(c, m.pos) for m in dead] + [(c, con.tail_pos)]
        await finds(env, requests)
        asked += len(requests)

    # Both ports in one cycle: the same request, then two connections crossed, with the
    # answers different
    await emptied(env, c)
    other = 7
    mine = await cancelled(env, c, 4, group=8)
    mine_live = [env.send(c, 8) for _ in range(2)]
    theirs_live = env.send(other, 8)
    theirs = await cancelled(env, other, 6, group=9)
    theirs_behind = env.send(other, 8)
    await env.run()
    await env.run(3)
    env.check(env.look_reference(other, theirs[0].pos) == (1, theirs_behind.pos) and
              env.look_reference(c, mine[0].pos) == (1, mine_live[0].pos),
              "model: runs for the crossed look-ups")
    looks_before = env.looks_seen
    pairs = [((c, m.pos), (c, m.pos)) for m in mine] + \
        [((c, m.pos), (other, n.pos)) for m, n in zip(mine + mine_live, theirs)] + \
        [((other, theirs_live.pos), (c, mine[1].pos)), ((other, theirs[2].pos), (c, con.tail_pos))]
    for look, find in pairs:
        env.look(*look)
        env.find(*find)
        await env.cycle()
    await env.run(4)
    asked += len(pairs)
    env.check(env.looks_seen - looks_before == len(pairs),
              f"{env.looks_seen - looks_before} persist answers beside the scheduler's")

    env.check(env.finds_seen == asked, f"{env.finds_seen} scheduler look-up answers of {asked}")
    env.ack_all(c)
    env.ack_all(other)
    env.rep_ready_rate = 1.0
    await env.drain()
    env.finish()


@cocotb.test()
async def freed_while_on_wire(dut):
    """A frame whose descriptor is freed and taken again stays poisoned, and the new message
    in the descriptor is not marked as sent."""
    env = await setup(dut, seed=171)
    c = 4
    con = env.model.conns[c]
    con.dlog2 = 1
    env.drive_config()
    for reuse in (False, True):
        a, b = env.send(c, 100), env.send(c, 8)
        await env.run()
        await env.run(4)
        await env.frame_end(a)
        await env.frame_end(b)

        # A resend of A is on the wire when the peer acknowledges both
        env.wire_desc = a.desc
        env.wire_seen = []
        await env.run(4)
        env.check(env.wire_seen[-1] == (0, POISON_NONE), f"resend of A: {env.wire_seen}")
        env.ack_all(c)
        while not a.reported:
            await env.cycle()
        freed_at = len(env.wire_seen) - 1
        new = None
        if reuse:
            new = env.send(c, 100, spec=1, group=3)
            while new.desc is None:
                await env.cycle()
            env.check(new.desc == a.desc, f"C took {new.desc}, A had {a.desc}")
        await env.run(6)
        seen = env.wire_seen[freed_at:]
        env.wire_desc = None
        await env.cycle()
        env.check(all(s == (0, POISON_REMOVED) for s in seen),
                  f"frame of a freed descriptor (reuse {reuse}): {seen}")
        if reuse:
            d = await env.read_desc(new)
            env.check(d["sent"] == 0 and d["live"] == 1, f"C before its first frame: {d}")
            status = await env.wire(new, 3)
            env.check(status[-1] == (1, POISON_NONE), f"C's own frame: {status}")
            d = await env.read_desc(new)
            env.check(d["sent"] == 1, f"C after its first frame: {d}")
            await env.cycle(res=(3, 1))
            await env.frame_end(new)
            env.ack_all(c)
        await env.drain()
    env.finish()


@cocotb.test()
async def report_poison_edge(dut):
    """A report taken (source) or queued (host) at edge n poisons a frame on the wire whose
    FCS starts after edge n + 3, and one whose FCS starts after edge n + 2 stays good, also
    when the next admission takes the descriptor."""
    env = await setup(dut, seed=191)
    cons = env.model.conns
    cons[8].dlog2 = 0
    cons[9].dlog2 = 0
    env.drive_config()

    async def check_edge(m, conn, edges, reuse):
        env.wire_desc = m.desc
        await env.run(4)
        env.ack_all(conn)
        while m.tag not in edges:
            await env.cycle()
        n = edges[m.tag]
        new = None
        if reuse:
            new = env.send(conn, 40)
            ask = env.edge
        await env.run(6)
        if reuse:
            env.check(new.first_edge == ask + 1 and new.desc == m.desc,
                      f"next message first beat at {new.first_edge}, desc {new.desc}, "
                      f"report at {n}")
        env.wire_desc = None
        await env.cycle()
        label = f"{'host' if m.host else 'source'} report at edge {n}, reuse {reuse}"
        for k in (1, 2):
            env.check(env.fcs_poison(n + k) == POISON_NONE,
                      f"{label}: FCS after edge n + {k} is {env.fcs_poison(n + k)}")
        for k in (3, 4, 5, 6):
            env.check(env.fcs_poison(n + k) == POISON_REMOVED,
                      f"{label}: FCS after edge n + {k} is {env.fcs_poison(n + k)}")
        if new is not None:
            d = await env.read_desc(new)
            env.check(d["sent"] == 0 and d["live"] == 1, f"{label}: next message {d}")
            env.ack_all(conn)
        await env.drain()

    # Source reports, the second in a region of one that the next message takes at once
    for conn, reuse in ((2, False), (8, True)):
        m = env.send(conn, 100)
        await env.run()
        await env.run(4)
        await env.frame_end(m)
        await check_edge(m, conn, env.taken_at, reuse)

    # Host reports, queued one edge after they leave on acc_hrep_*
    for conn, reuse in ((3, False), (9, True)):
        m = await env.host_send(conn, 100)
        await env.run(4)
        await env.frame_end(m)
        await check_edge(m, conn, env.queued_at, reuse)
    env.finish()


@cocotb.test()
async def rewind_merge_equal(dut):
    """Two rewinds of one connection to the same sequence number leave as one with the newer
    ring tail, because the older tail's descriptor may be freed and taken again."""
    env = await setup(dut, seed=201, rep_ready_rate=0.0)
    c = 6
    con = env.model.conns[c]
    first = env.send(c, 8, spec=1, group=1)
    await env.run()
    await env.run(3)

    # Cancel group 1, then admit a message of group 2 at the same sequence number and
    # cancel it at the same edge
    env.idle()
    second = env.send(c, 8, spec=1, group=2)
    await env.cycle(res=(1, 0))
    await env.cycle(res=(2, 0))
    env.check(second.first_edge == env.edge, "first beat and second cancel in one cycle")
    await env.run()
    await env.run(20)
    model_rw = env.model.rewinds[c]
    env.check(len(model_rw) == 2 and model_rw[0][0] == model_rw[1][0] == first.seq and
              model_rw[0][1] != model_rw[1][1], f"model rewinds {model_rw}")
    dut_rw = [(s, d) for cc, s, d in env.dut_rewinds if cc == c]
    env.check(dut_rw == model_rw[1:], f"rewinds {dut_rw}, expected {model_rw[1:]}")
    env.check(second.pos == step_pos(first.pos, con.dbase, con.dlog2) and
              con.tail_pos == step_pos(second.pos, con.dbase, con.dlog2),
              f"positions {first.pos:#x} {second.pos:#x}, tail {con.tail_pos:#x}")
    env.rep_ready_rate = 1.0
    await env.drain()
    env.finish()


@cocotb.test()
async def gate_reject_full_two(dut):
    """Gate rejects in full regions of two: a reject of the older message removes both, also
    when the newer one is admitted in the reject's cycle, and one of the newer message
    removes it alone."""
    env = await setup(dut, seed=211, window=40, rep_ready_rate=0.0)
    cons = env.model.conns
    for c in (10, 11, 12):
        cons[c].dlog2 = 1
    env.drive_config()

    # Older message rejected with the region already full
    c = 10
    a, b = env.send(c, 8), env.send(c, 8)
    await env.run()
    await env.run(3)
    env.check(cons[c].tail_pos == a.pos ^ 0x400, f"region of {c} not full")
    await env.frame_end(a)
    await env.frame_end(b)
    await env.run(3)
    await env.cycle(rej=(cons[c].session, a.seq))
    await env.run(4)
    env.check((a.reason, b.reason) == (GATE_REJECTED, BEHIND_REJECT),
              f"model reasons {a.reason} {b.reason}")
    expect = [(a.seq, a.pos ^ 0x400)]
    got = [(s, d) for cc, s, d in env.dut_rewinds if cc == c]
    env.check(got == expect, f"rewinds of {c}: {got}, expected {expect}")

    # The newer message fills the region in the cycle the reject is applied
    c = 11
    a = env.send(c, 8)
    await env.run()
    await env.run(3)
    await env.frame_end(a)
    await env.run(2)
    b = env.send(c, 8)
    await env.cycle(rej=(cons[c].session, a.seq))
    env.check(b.first_edge == env.edge, "first beat and reject in one cycle")
    await env.run()
    await env.run(4)
    env.check((a.reason, b.reason) == (GATE_REJECTED, BEHIND_REJECT),
              f"model reasons {a.reason} {b.reason}")

    # A reject of the newer message leaves the older one live
    c = 12
    a, b = env.send(c, 8), env.send(c, 8)
    await env.run()
    await env.run(3)
    await env.frame_end(a)
    await env.frame_end(b)
    await env.run(3)
    await env.cycle(rej=(cons[c].session, b.seq))
    await env.run(4)
    env.check((a.reason, b.reason) == (None, GATE_REJECTED),
              f"model reasons {a.reason} {b.reason}")
    env.ack_all(c)

    env.rep_ready_rate = 1.0
    await env.drain()
    got = sorted((r[1], r[3]) for r in env.reports)
    expect = sorted([(10, GATE_REJECTED), (10, BEHIND_REJECT), (11, GATE_REJECTED),
                     (11, BEHIND_REJECT), (12, ACKED), (12, GATE_REJECTED)])
    env.check(got == expect, f"reports {got}, expected {expect}")
    env.finish()


@cocotb.test()
async def ready_while_filling(dut):
    """Descriptor reads while the payload is still arriving are ready only for a cut-through
    message with no late word, and every message reads ready once it is whole."""
    env = await setup(dut, seed=221)

    def words_left(m):
        return sum(1 for b in env.beats if b[0] == "word" and b[1] is m)

    # Cut-through on time, cut-through with a late word, and no supplied sum
    cases = [(0, 1, {8: 6}, False), (1, 1, {2: SLACK + 4, 8: 30}, True), (2, 0, {8: 30}, False)]
    msgs = []
    for conn, cut, gaps, late in cases:
        m = env.send(conn, 64, cut=cut, gaps=gaps)
        msgs.append(m)
        while m.desc is None or words_left(m) > 8:
            await env.cycle()
        d = await env.read_desc(m)
        env.check(words_left(m) == 8 and m.late == late,
                  f"{m.tag:#x} read with {words_left(m)} words left, late {m.late}")
        env.check((d["live"], d["seq"], d["len"]) == (1, m.seq, m.len),
                  f"descriptor of {m.tag:#x} while filling: {d}")
        expect = int(bool(cut) and not late)
        env.check(d["ready"] == expect,
                  f"ready of {m.tag:#x} while filling: {d['ready']}, expected {expect}")
        await env.run()

    # Whole
    await env.run(20)
    for m in msgs:
        d = await env.read_desc(m)
        env.check(d["ready"] == 1 and d["sum"] == m.sum, f"whole {m.tag:#x}: {d}")
    for c in range(3):
        env.ack_all(c)
    await env.drain()
    env.finish()


@cocotb.test()
async def rows_during_host_copy(dut):
    """Source rows read back every 2 cycles while a long host message is copied, then the
    host rows."""
    env = await setup(dut, seed=221)
    source = [env.send(2, 64), env.send(6, 37)]
    await env.run()
    await env.run(8)

    # Requests in ring order over both source messages, bytes past the length not compared
    requests = []
    for m in source:
        con = env.model.conns[m.conn]
        size = 1 << con.rlog2
        for r in range(m.rows):
            row = con.rbase + ((m.row - con.rbase + r) % size)
            requests.append((row, m.payload[8 * r:8 * r + 8]))

    # Offer the host message
    host = Msg(3, 1460, env.tag(), host=True,
               payload=bytes(env.rng.randrange(256) for _ in range(1460)))
    env.staging = dict(enumerate(words(host.payload)))
    dut.or_hmsg_valid.value = 1
    dut.or_hmsg_conn.value = host.conn
    dut.or_hmsg_len.value = host.len
    dut.or_hmsg_tag.value = host.tag
    env.host_next = host

    # One request every 2 cycles until the copy is done
    asked = []
    got = []
    taken = False
    n = 0
    for _ in range(3000):
        if n % 2 == 0:
            row, expect = requests[(n // 2) % len(requests)]
            env.at_next(otx_txb_rd=1, otx_txb_row=row)
            asked.append((row, expect))
        n += 1
        await env.cycle()
        if int(dut.acc_txb_rvalid.value):
            got.append(int(dut.acc_txb_rdata.value).to_bytes(8, "little"))
        if int(dut.acc_hmsg_taken.value):
            taken = True
            dut.or_hmsg_valid.value = 0
            break
    env.check(taken, "host message never taken")
    for _ in range(4):
        await env.cycle()
        if int(dut.acc_txb_rvalid.value):
            got.append(int(dut.acc_txb_rdata.value).to_bytes(8, "little"))
    env.check(len(got) == len(asked), f"{len(got)} rows returned for {len(asked)} requests")
    bad = [(k, row, data.hex(), expect.hex())
           for k, ((row, expect), data) in enumerate(zip(asked, got))
           if data[:len(expect)] != expect]
    env.check(not bad, f"{len(bad)} source rows wrong during the host copy, first "
              f"(request, row, data, expected): {bad[:3]}")

    data, _ = await env.read_rows(host)
    env.check(data == host.payload, "host rows after the copy")
    for c in (2, 3, 6):
        env.ack_all(c)
    await env.drain()
    env.finish()
