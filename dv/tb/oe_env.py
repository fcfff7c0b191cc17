"""Order-entry engine top-level testbench: drivers, monitors, the peers and the scoreboard."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from model import amb_oe_model as M
from model.amb_net import oc_sum
from model.amb_oe_model import MASK32, REG
from tb import xgmii
from tb.apb import ApbMaster
from tb.oe_peer import Peer, fcs_state
from tb.xgmii import CLK_PERIOD_PS, RxFrame, XgmiiDriver, XgmiiMonitor

# Event priorities inside one edge, in the order of Events that meet
FIRST_BEAT, RESOLVE, GATE, SEGMENT, TRANSMIT, TIMER, HOST, REPORT, CHECK = range(9)

# A report taken at an edge frees its descriptor and rows for a first beat of that edge
TAKE = -1

LOCAL_MAC = bytes.fromhex("020000000a01")
LOCAL_IP = 0x0A000002
REPORT_LAG = 96


def cycle_now():
    return int(xgmii.cycle_now())


def peer_ip(conn):
    return 0x0A000100 + conn + 1


def peer_mac(conn):
    return bytes.fromhex("0200000001%02x" % (conn + 1))


class Pending:
    """The model's answer to an event, filled in when the event is applied."""

    def __init__(self):
        self.done = False
        self.value = None


class Burst:
    def __init__(self, conn, start):
        self.conn = conn
        self.start = start
        self.data = bytearray()
        self.eos = False


class OeEnv:
    def __init__(self, dut, seed=1, watchdog_cycles=40000):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.model = M.OeModel()
        self.watchdog_cycles = watchdog_cycles
        self.errors = []
        self.events = []
        self.order = 0
        self.peers = {}
        self.rep_ready_prob = 0.7
        # Reports the port may still take, or None for no limit
        self.reports_to_take = None
        self.cons_ready_prob = 0.7
        self.reports = []
        self.bursts = []
        self.tx_frames = []
        self.cut_frames = []
        self.resets = []
        self.in_reset = False
        self.msg_lock = Lock()
        self.gate_hold = {}
        self.checked_reports = 0
        self.checked_frames = 0

    # Clock, reset and background tasks
    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("msg_valid", "msg_first", "msg_data", "msg_conn", "msg_len", "msg_tag",
                     "msg_spec", "msg_group", "msg_sum_valid", "msg_sum", "res_valid",
                     "res_group", "res_commit", "rep_ready", "gate_rej_valid",
                     "gate_rej_session", "gate_rej_tcp", "gate_rej_seq", "cons_ready"):
            getattr(dut, name).value = 0
        self.apb = ApbMaster(dut)
        self.driver = XgmiiDriver(dut.clk, dut.xgmii_rxd, dut.xgmii_rxc)
        xgmii.clock_origin_ps = get_sim_time("ps")
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        self.monitor = XgmiiMonitor(dut.clk, dut.xgmii_txd, dut.xgmii_txc)
        self.monitor.callbacks.append(self._tx_frame_seen)
        cocotb.start_soon(self._watchdog())
        cocotb.start_soon(self._apply())
        cocotb.start_soon(self._ports())
        cocotb.start_soon(self._pump())
        cocotb.start_soon(self._apb_waits())
        await RisingEdge(dut.clk)
        await self.reset()

    async def _watchdog(self):
        await Timer(self.watchdog_cycles * CLK_PERIOD_PS, unit="ps")
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def until(self, edge):
        while cycle_now() < edge:
            await RisingEdge(self.dut.clk)

    async def reset(self, hold=4, wait_init=True):
        await self.assert_reset(hold)
        await self.release_reset()
        if wait_init:
            await self.wait_init()

    async def assert_reset(self, hold=4):
        """Drop rst_n mid-cycle and check that the next transmit word is idle."""
        dut = self.dut
        await RisingEdge(dut.clk)
        start = cycle_now()
        cut = self.monitor.current
        await Timer(CLK_PERIOD_PS // 4, unit="ps")
        dut.rst_n.value = 0
        self.in_reset = True
        self.resets.append((start, None))
        if cut is not None:
            self.cut_frames.append((cut.start_cycle, bytes(cut.raw[7:])))
        self.monitor.enabled = False
        await RisingEdge(dut.clk)
        await ReadOnly()
        if (int(dut.xgmii_txd.value), int(dut.xgmii_txc.value)) != (0x07070707, 0xF):
            self.error("transmit word after rst_n fell is not idle")
        await RisingEdge(dut.clk)
        self.events = []
        self.driver.queue.clear()
        await self.cycles(hold)

    async def release_reset(self):
        """Raise rst_n and return at the edge the engine leaves reset, in the cycle where
        a first APB setup phase can be driven."""
        dut = self.dut
        dut.rst_n.value = 1
        release = cycle_now()
        self.resets[-1] = (self.resets[-1][0], release + 2)
        self.model.reset(release + 2)
        for peer in self.peers.values():
            peer.reset()
        self.reports = [r for r in self.reports if r["done"]]
        self.current_burst = None
        self.monitor.current = None
        self.monitor.gap = None
        self.monitor.enabled = True
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        self.in_reset = False
        return release

    async def wait_init(self):
        """Poll STATUS until INIT_DONE, which must come within the sweep's bound."""
        bound = self.model.init_done_edge
        while True:
            value, err, edge = await self.apb._transfer(REG["STATUS"], False, 0)
            if value & 1:
                break
            if edge > bound + 2:
                raise AssertionError("INIT_DONE clear %d cycles after reset" % M.INIT_CYCLES)
        self.model.init_done_edge = min(bound, edge)
        if int(self.dut.msg_ready.value) != 1:
            await self.cycles(2)

    def error(self, text):
        self.errors.append("edge %d: %s" % (cycle_now(), text))
        self.log.error(text)

    # Events, applied to the model in edge order at the end of each edge
    def at(self, edge, prio, fn, *args):
        pending = Pending()
        self.order += 1
        self.events.append((edge, prio, self.order, fn, args, pending))
        return pending

    async def _apply(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            now = cycle_now()
            due = sorted((e for e in self.events if e[0] <= now), key=lambda e: e[:3])
            if not due:
                continue
            self.events = [e for e in self.events if e[0] > now]
            for edge, _, _, fn, args, pending in due:
                try:
                    pending.value = fn(edge, *args)
                except M.ModelError as problem:
                    self.error(str(problem))
                pending.done = True

    async def settle(self, pending, limit=200):
        for _ in range(limit):
            if pending.done:
                return pending.value
            await RisingEdge(self.dut.clk)
        raise AssertionError("model event never applied")

    # Registers, each checked against the model at its access edge
    async def reg_write(self, addr, value, expect_err=None, setup_now=False):
        _, err, edge = await self.apb._transfer(addr, True, value & MASK32, setup_now)
        pending = self.at(edge, HOST, self._check_write, addr, value, err, expect_err)
        await self.settle(pending)
        return err

    def _check_write(self, edge, addr, value, err, expect_err):
        want = self.model.reg_write(edge, addr, value)
        if err != want:
            self.error("write 0x%03x = 0x%x: pslverr %d, model %d" % (addr, value, err, want))
        if expect_err is not None and want != expect_err:
            self.error("write 0x%03x: model pslverr %d, test expects %d" % (
                addr, want, expect_err))
        return want

    async def reg_read(self, addr, expect_err=None, setup_now=False):
        value, err, edge = await self.apb._transfer(addr, False, 0, setup_now)
        pending = self.at(edge, HOST, self._check_read, addr, value, err, expect_err)
        await self.settle(pending)
        return value

    def _check_read(self, edge, addr, value, err, expect_err):
        want, want_err, mask = self.model.reg_read(edge, addr)
        index = (addr - REG["CNT_BASE"]) // 4
        if not mask and 0 <= index < len(M.COUNTERS) and not err:
            low, high = self.model.counter_range(M.COUNTERS[index])
            if not low <= value <= high:
                self.error("%s reads %d, model %d to %d" % (M.COUNTERS[index], value, low,
                                                            high))
        if err != want_err:
            self.error("read 0x%03x: pslverr %d, model %d" % (addr, err, want_err))
        elif not err and (value & mask) != (want & mask):
            self.error("read 0x%03x = 0x%08x, model 0x%08x under 0x%08x" % (
                addr, value, want, mask))
        if expect_err is not None and want_err != expect_err:
            self.error("read 0x%03x: model pslverr %d, test expects %d" % (
                addr, want_err, expect_err))
        return want

    async def _apb_waits(self):
        """Writes complete in their first access cycle and reads in their second."""
        dut = self.dut
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.in_reset or not (int(dut.psel.value) and int(dut.penable.value)):
                waited = 0
                continue
            if not int(dut.pready.value):
                waited += 1
                continue
            want = 0 if int(dut.pwrite.value) else 1
            if waited != want:
                self.error("APB %s of 0x%03x took %d wait states" % (
                    "write" if want == 0 else "read", int(dut.paddr.value), waited))
            waited = 0

    async def counter(self, name):
        return await self.reg_read(REG["CNT_BASE"] + 4 * M.CNT_INDEX[name])

    async def check_counters(self):
        for name in M.COUNTERS:
            await self.counter(name)

    async def live(self, conn, word):
        if self.model.regs["CONN_SEL"] != conn:
            await self.reg_write(REG["CONN_SEL"], conn)
        return await self.reg_read(REG["LIVE"] + 4 * word)

    async def check_live(self, conn):
        return [await self.live(conn, word) for word in range(M.LIVE_WORDS)]

    async def wait_cmd(self, limit=50):
        for _ in range(limit):
            value, err, edge = await self.apb._transfer(REG["STATUS"], False, 0)
            if not value & 2:
                await self.settle(self.at(edge, HOST, lambda e: self.model.cmd_done(e)))
                return
            issued = self.model.cmd_busy_until
            if issued is not None and edge > issued + 1:
                self.error("CMD_BUSY still high %d cycles after the command" % (
                    edge - issued + M.CMD_CYCLES))
                return
        self.error("CMD_BUSY never cleared")

    async def command(self, conn, cmd, expect_err=0):
        err = await self.reg_write(REG["CONN_CMD"], conn | (cmd << 8), expect_err=expect_err)
        await self.wait_cmd()
        return err

    # Connections
    async def setup(self):
        """Program the local addresses."""
        await self.reg_write(REG["LOCAL_MAC_LO"], int.from_bytes(LOCAL_MAC[:4], "little"))
        await self.reg_write(REG["LOCAL_MAC_HI"], int.from_bytes(LOCAL_MAC[4:], "little"))
        await self.reg_write(REG["LOCAL_IP"], LOCAL_IP)

    def entry(self, conn, vlan=None, iss=None, session=None, regions=None):
        iss = (0x2000_0000 + 0x0100_0000 * conn) if iss is None else iss
        mac = peer_mac(conn)
        words = [peer_ip(conn), (9000 + conn) | ((40000 + conn) << 16),
                 int.from_bytes(mac[:4], "little"),
                 int.from_bytes(mac[4:], "little") | ((vlan or 0) << 16),
                 int(vlan is not None) | (((conn if session is None else session) & 0x1F) << 8),
                 iss]
        defaults = self.model.conns[conn].entry[6:] if regions is None else regions
        return words + list(defaults)

    async def write_entry(self, conn, words, expect_err=0):
        for index, word in enumerate(words):
            await self.reg_write(REG["CONN_STAGE"] + 4 * index, word)
        return await self.command(conn, M.CMD_WRITE, expect_err=expect_err)

    def peer(self, conn, **kwargs):
        c = self.model.conns[conn]
        if conn not in self.peers:
            self.peers[conn] = Peer(self.model, conn, c.peer_ip, c.peer_port, c.peer_mac,
                                    self.model.regs["LOCAL_IP"], c.local_port, LOCAL_MAC,
                                    vlan=c.tci if c.vlan else None, **kwargs)
        return self.peers[conn]

    async def open(self, conn, vlan=None, iss=None, session=None, regions=None, wait=True,
                   **peer_args):
        """Write the entry, OPEN, and complete the handshake through the peer."""
        await self.write_entry(conn, self.entry(conn, vlan, iss, session, regions))
        self.peers.pop(conn, None)
        peer = self.peer(conn, **peer_args)
        await self.command(conn, M.CMD_OPEN)
        if wait:
            await self.wait_for(lambda: peer.state == "established"
                                and self.model.conns[conn].state == M.ESTABLISHED,
                                "conn %d established" % conn, limit=3000)
        return peer

    async def wait_for(self, condition, what, limit=5000):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError("%s: not reached in %d cycles%s" % (
            what, limit, "".join("\n" + e for e in self.errors[:20])))

    # Message port
    async def message(self, conn, payload, tag=0, spec=False, group=0, supply_sum=True,
                      sum_value=None, length=None, timing="prompt", late_word=None,
                      late_by=12, stop_after=None, resolve=None, reject=None):
        """Drive one message and return its Pending model message. timing is 'prompt',
        'random' (gaps inside the payload deadline) or 'late' (late_word after it)."""
        payload = bytes(payload)
        length = len(payload) if length is None else length
        if sum_value is None:
            sum_value = oc_sum(payload[:length])
        dut = self.dut
        async with self.msg_lock:
            await RisingEdge(dut.clk)
            dut.msg_valid.value = 1
            dut.msg_first.value = 1
            dut.msg_conn.value = conn
            dut.msg_len.value = length
            dut.msg_tag.value = tag
            dut.msg_spec.value = int(spec)
            dut.msg_group.value = group
            dut.msg_sum_valid.value = int(supply_sum)
            dut.msg_sum.value = sum_value & 0xFFFF
            dut.msg_data.value = 0
            if resolve is not None:
                self._drive_resolve(*resolve)
            if reject is not None:
                self._drive_reject(*reject)
            while True:
                await ReadOnly()
                ready = int(dut.msg_ready.value)
                await RisingEdge(dut.clk)
                if ready:
                    break
                if resolve is not None or reject is not None:
                    self.error("msg_ready low under a first beat with a resolve or reject")
            taken = cycle_now()
            if resolve is not None:
                self._resolve_taken(taken, *resolve)
                self._drive_resolve(None)
            if reject is not None:
                self._reject_taken(taken, *reject)
                self._drive_reject(None)
            planned_late = None
            if timing == "late" and late_word is not None and late_word < M.words_of(length):
                planned_late = taken + 1 + late_word + M.SLACK + late_by
            if stop_after is not None and stop_after < M.words_of(length):
                planned_late = taken + 1 + stop_after
            pending = self.at(taken, FIRST_BEAT, self._admit, conn, length, tag, payload,
                              spec, group, supply_sum, sum_value, planned_late)
            pending.taken = taken

            # Payload words, word k due by edge taken + 1 + k + SLACK
            words = M.words_of(length)
            count = words if stop_after is None else min(stop_after, words)
            delay = 0
            late_edge = None
            for k in range(count):
                if timing == "random" and delay < M.SLACK and self.rng.random() < 0.3:
                    delay += 1
                if timing == "late" and k == late_word:
                    delay = M.SLACK + late_by
                target = taken + 1 + k + delay
                dut.msg_first.value = 0
                if cycle_now() + 1 < target:
                    dut.msg_valid.value = 0
                    await self.until(target - 1)
                word = payload[4 * k:4 * k + 4].ljust(4, b"\0")
                dut.msg_valid.value = 1
                dut.msg_data.value = int.from_bytes(word, "little")
                await RisingEdge(dut.clk)
                if cycle_now() > taken + 1 + k + M.SLACK and late_edge is None:
                    late_edge = cycle_now()
            dut.msg_valid.value = 0
            dut.msg_first.value = 0
            kept = payload[:4 * count] if stop_after is not None else payload
            self.at(cycle_now(), FIRST_BEAT, self._payload_done, pending, kept, late_edge,
                    stop_after is not None and stop_after < words)
        return pending

    def _admit(self, edge, conn, length, tag, payload, spec, group, supply_sum, sum_value,
               planned_late):
        m = self.model.first_beat(edge, conn, length, tag, payload, spec, group, supply_sum,
                                  sum_value)
        m.late_edge = planned_late
        return m

    def _payload_done(self, edge, pending, payload, late_edge, early):
        m = pending.value
        if m is not None and m.admitted:
            self.model.payload_done(m, payload, m.late_edge or late_edge, early)

    # Resolves and gate rejects
    def _drive_resolve(self, group, commit=True):
        self.dut.res_valid.value = int(group is not None)
        self.dut.res_group.value = group or 0
        self.dut.res_commit.value = int(bool(commit))

    def _resolve_taken(self, edge, group, commit=True):
        self.at(edge, RESOLVE, lambda e: self.model.resolve(e, group, commit)
                if self.model.ready(e) else [])

    async def resolve(self, group, commit=True):
        await RisingEdge(self.dut.clk)
        self._drive_resolve(group, commit)
        await RisingEdge(self.dut.clk)
        edge = cycle_now()
        self._drive_resolve(None)
        self._resolve_taken(edge, group, commit)
        return edge

    def _drive_reject(self, session, seq=0, tcp=1):
        self.dut.gate_rej_valid.value = int(session is not None)
        self.dut.gate_rej_session.value = session or 0
        self.dut.gate_rej_tcp.value = tcp
        self.dut.gate_rej_seq.value = seq & MASK32

    def _reject_taken(self, edge, session, seq=0, tcp=1):
        return self.at(edge, GATE, lambda e: self.model.gate_reject(e, session, seq, bool(tcp)))

    async def gate_reject(self, session, seq, tcp=1):
        await RisingEdge(self.dut.clk)
        self._drive_reject(session, seq, tcp)
        await RisingEdge(self.dut.clk)
        edge = cycle_now()
        self._drive_reject(None)
        return await self.settle(self._reject_taken(edge, session, seq, tcp))

    # Report and consumer ports, with random backpressure
    async def _ports(self):
        dut = self.dut
        held_rep = None
        held_cons = None
        self.current_burst = None
        while True:
            await RisingEdge(dut.clk)
            ready = self.rng.random() < self.rep_ready_prob
            dut.rep_ready.value = int(ready and self.reports_to_take != 0)
            dut.cons_ready.value = int(self.rng.random() < self.cons_ready_prob)
            await ReadOnly()
            now = cycle_now()
            if self.in_reset or not int(dut.rst_n.value):
                held_rep = held_cons = None
                continue
            try:
                rep_valid = int(dut.rep_valid.value)
                cons_valid = int(dut.cons_valid.value)
            except ValueError:
                self.error("rep_valid or cons_valid unknown")
                continue
            if self.resets and now <= self.resets[-1][1] \
                    and (rep_valid or cons_valid or int(dut.msg_ready.value)):
                self.error("a datapath port is active during initialization")

            # Reports
            if rep_valid:
                fields = (int(dut.rep_conn.value), int(dut.rep_tag.value),
                          int(dut.rep_reason.value))
                if held_rep is not None and held_rep[0] != fields:
                    self.error("report changed from %s to %s while held" % (held_rep[0], fields))
                presented = held_rep[1] if held_rep is not None else now
                if int(dut.rep_ready.value):
                    self.at(now + 1, TAKE, self._report_taken, presented, *fields)
                    held_rep = None
                    if self.reports_to_take:
                        self.reports_to_take -= 1
                else:
                    held_rep = (fields, presented)
            elif held_rep is not None:
                self.error("report %s withdrawn before it was taken" % (held_rep[0],))
                held_rep = None

            # Consumer beats
            if cons_valid:
                beat = (int(dut.cons_conn.value), int(dut.cons_data.value),
                        int(dut.cons_bytes.value), int(dut.cons_last.value),
                        int(dut.cons_eos.value))
                if held_cons is not None and held_cons != beat:
                    self.error("consumer beat changed from %s to %s while held" % (held_cons,
                                                                                   beat))
                if int(dut.cons_ready.value):
                    self._beat(now + 1, *beat)
                    held_cons = None
                else:
                    held_cons = beat
            elif held_cons is not None:
                self.error("consumer beat withdrawn before it was taken")
                held_cons = None

            # The interrupt follows the unmasked causes
            want_irq = self.model.irq_level()
            if int(dut.irq.value) != want_irq and not self._near_event(now):
                self.irq_mismatch = getattr(self, "irq_mismatch", 0) + 1
                if self.irq_mismatch > 40:
                    self.error("irq %d, model %d for 40 cycles" % (int(dut.irq.value),
                                                                   want_irq))
                    self.irq_mismatch = 0
            else:
                self.irq_mismatch = 0

    def _near_event(self, now):
        return any(e[0] >= now - 2 for e in self.events)

    def _report_taken(self, edge, presented, conn, tag, reason):
        record = {"edge": edge, "presented": presented, "conn": conn, "tag": tag,
                  "reason": reason, "done": False}
        self.reports.append(record)
        message = self.model.take_report(edge, presented, conn, tag, reason)
        self.at(edge + REPORT_LAG, CHECK, self._check_report, record, message)

    def _check_report(self, edge, record, message):
        for problem in self.model.check_report(message, record["conn"], record["tag"],
                                               record["reason"]):
            self.error(problem)
        record["done"] = True
        record["message"] = message
        self.checked_reports += 1

    def _beat(self, edge, conn, data, nbytes, last, eos):
        burst = self.current_burst
        if burst is None:
            burst = self.current_burst = Burst(conn, edge)
            self.at(edge, REPORT, lambda e: self.model.burst_started(e, conn))
        elif burst.conn != conn:
            self.error("consumer burst of conn %d interleaved with conn %d" % (burst.conn, conn))
        if eos:
            if nbytes or not last or burst.data:
                self.error("end-of-stream beat with %d bytes, last %d" % (nbytes, last))
            burst.eos = True
        elif not last and nbytes != 4 or not 1 <= nbytes <= 4:
            self.error("consumer beat of %d bytes, last %d" % (nbytes, last))
        burst.data += data.to_bytes(4, "little")[:nbytes]
        if last:
            self.bursts.append(burst)
            self.current_burst = None
            self.at(edge, REPORT, self._deliver, burst)

    def _deliver(self, edge, burst):
        for problem in self.model.deliver(edge, burst.conn, bytes(burst.data), burst.eos):
            self.error(problem)

    # Transmit frames
    def _tx_frame_seen(self, frame):
        if self.in_reset:
            return
        frame.start_cycle = int(frame.start_cycle)
        frame.end_cycle = int(frame.end_cycle)
        for problem in frame.errors:
            self.error("frame from edge %d: %s" % (frame.start_cycle, problem))
        raw = bytes(frame.raw)
        frame.fcs_edge = frame.start_cycle + (len(raw) - 4 + 1) // 4
        self.tx_frames.append(frame)
        self.at(frame.end_cycle + 1, TRANSMIT, self._tx_frame, frame)

    def _tx_frame(self, edge, frame):
        body = bytes(frame.raw[7:-4])
        whole = bytes(frame.raw[7:])
        state = fcs_state(whole)
        if state == "wrong":
            self.error("frame from edge %d has an FCS neither good nor inverted"
                       % frame.start_cycle)
        good = state == "good"
        for problem in self.model.tx_frame(frame.start_cycle, frame.fcs_edge, frame.end_cycle,
                                           body, good):
            self.error(problem)
        self.checked_frames += 1
        peer = self._peer_of(body)
        if peer is not None:
            hold = self.gate_hold.get(peer.conn)
            if hold is not None and good and hold(frame, body):
                return
            peer.on_frame(frame.start_cycle, frame.end_cycle, whole)

    def _peer_of(self, body):
        for peer in self.peers.values():
            c = self.model.conns[peer.conn]
            offset = 18 if body[12:14] == b"\x81\x00" else 14
            if len(body) >= offset + 24 and body[offset + 9] == 6 \
                    and int.from_bytes(body[offset + 16:offset + 20], "big") == c.peer_ip \
                    and int.from_bytes(body[offset + 22:offset + 24], "big") == c.peer_port:
                return peer
        return None

    # Frames into the engine
    async def _pump(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.in_reset:
                continue
            now = cycle_now()
            for peer in list(self.peers.values()):
                for out in peer.due(now):
                    self.send_frame(out.data, peer=peer, out=out)

    def send_frame(self, data, peer=None, out=None, gap_words=2, **kwargs):
        """Queue a frame (every byte after the SFD, FCS included) on the receive pins."""
        rx = RxFrame(data, gap_words=gap_words, **kwargs)
        self.driver.send(rx)
        cocotb.start_soon(self._rx_done(rx, peer, out))
        return rx

    async def _rx_done(self, rx, peer, out):
        await rx.done.wait()
        edge = int(rx.term_cycle) + 1
        if any(start <= edge and (end is None or edge <= end) for start, end in self.resets):
            return
        if peer is not None and out is not None:
            peer.frame_sent(out, edge)
        mac_ok = rx.abort_at is None and rx.preamble == xgmii.PREAMBLE
        airborne = self._airborne(edge)
        rx.result = self.at(edge, SEGMENT, lambda e: self.model.rx_frame(e, rx.data, mac_ok,
                                                                         airborne))

    def _airborne(self, edge):
        """Connections whose data frame may be on the wire or just ended, unseen by the
        model."""
        found = set()
        recent = [f for f in self.tx_frames[-4:] if f.end_cycle >= edge - 3]
        bodies = [bytes(f.raw[7:]) for f in recent]
        if self.monitor.current is not None:
            bodies.append(bytes(self.monitor.current.raw[7:]))
        for body in bodies:
            peer = self._peer_of(body) if len(body) >= 42 else None
            if peer is not None:
                found.add(peer.conn)
            elif len(body) < 42:
                found.update(self.peers)
        return found

    async def rx_wait(self, rx):
        await rx.done.wait()
        await self.cycles(3)
        return await self.settle(rx.result)

    async def reported(self, pendings, limit=6000):
        """Wait until the reports of every message in pendings were taken and checked."""
        for pending in pendings:
            await self.settle(pending)
        await self.wait_for(lambda: all(p.value.reported_edge is not None for p in pendings),
                            "reports of %d messages" % len(pendings), limit)
        await self.cycles(REPORT_LAG + 4)
        return [p.value for p in pendings]

    async def tx_idle(self, cycles=32, limit=4000):
        """Wait until the transmit port has been between frames for cycles cycles."""
        quiet = 0
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            quiet = quiet + 1 if self.monitor.current is None else 0
            if quiet >= cycles:
                return
        raise AssertionError("transmit port never went quiet")

    async def time_wait_end(self, conn):
        """Poll the state of a connection in TIME_WAIT until the timer closes it."""
        low, high = self.model.time_wait_bounds(conn)
        await self.reg_write(REG["CONN_SEL"], conn)
        await self.until(low - 4)
        while True:
            value, err, edge = await self.apb._transfer(REG["LIVE"], False, 0)
            if value == M.CLOSED:
                break
            if value != M.TIME_WAIT:
                self.error("conn %d in state %d waiting for TIME_WAIT to end" % (conn, value))
                return
            if edge > high:
                self.error("conn %d still in TIME_WAIT at edge %d, bound %d" % (conn, edge, high))
                return
        if edge < low:
            self.error("conn %d left TIME_WAIT at edge %d, before %d" % (conn, edge, low))
        await self.settle(self.at(edge, TIMER, lambda e: self.model.time_wait_done(e, conn)))

    # Waiting and the checks at the end of every test
    async def drain(self, limit=8000):
        """Wait until every message has ended and been reported, the peers have all their
        data acknowledged and every burst was taken."""
        def quiet():
            model = self.model
            if self.driver.busy() or any(p.outbox for p in self.peers.values()):
                return False
            if any(m.reported_edge is None for m in model.messages
                   if (m.admitted and not m.host) or (m.reason in M.DROPS and not m.host)):
                return False
            if any(c.rx_pending for c in model.conns):
                return False
            return not any(p.ack_due is not None for p in self.peers.values())
        await self.wait_for(quiet, "drain", limit)
        await self.cycles(REPORT_LAG + 8)

    async def finish(self, counters=True, drain=True):
        if drain:
            await self.drain()
        else:
            await self.cycles(REPORT_LAG + 8)
        await self.cycles(64)
        if counters:
            await self.check_counters()
        for peer in self.peers.values():
            self.errors += peer.errors
            self.errors += peer.check_stream()
            c = self.model.conns[peer.conn]
            sent = peer.sent_data()
            if bytes(c.delivered) != sent[:len(c.delivered)]:
                self.error("conn %d delivered data differs from what its peer sent" % peer.conn)
        for m in self.model.messages:
            if m.admitted and not m.host and m.reported_edge is None and drain:
                self.error("%r never reported" % m)
        if drain:
            for problem in self.model.owed_problems():
                self.error(problem)
        # Only a port with no frame on it and every frame applied shows a missing probe
        if self.monitor.current is None and self.checked_frames == len(self.tx_frames):
            for problem in self.model.persist_problems(cycle_now()):
                self.error(problem)
        if self.monitor.errors:
            self.errors += self.monitor.errors
        self.log.info("checked %d frames, %d reports, %d bursts" % (
            self.checked_frames, self.checked_reports, len(self.bursts)))
        assert not self.errors, "\n".join(self.errors[:30])


async def start_env(dut, seed=1, watchdog_cycles=40000):
    env = OeEnv(dut, seed=seed, watchdog_cycles=watchdog_cycles)
    await env.start()
    return env
