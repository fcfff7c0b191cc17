"""The engine and the risk gate on one link: both environments, the rejects between them
and the peers behind the gate."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from model import amb_oe_model as M
from model import amb_rg_model as RM
from model.amb_oe_model import REG, seq_le
from tb import oe_env
from tb.oe_env import GATE, TRANSMIT, OeEnv
from tb.oe_peer import fcs_state
from tb.rg_env import RgApb, RgEnv
from tb.xgmii import PREAMBLE, XgmiiMonitor

# Wrapper ports of each block, by the name its environment uses
OE_PORTS = {
    "psel": "oe_psel", "penable": "oe_penable", "pwrite": "oe_pwrite", "paddr": "oe_paddr",
    "pwdata": "oe_pwdata", "prdata": "oe_prdata", "pready": "oe_pready",
    "pslverr": "oe_pslverr", "irq": "oe_irq",
    "xgmii_txd": "link_xgmii_d", "xgmii_txc": "link_xgmii_c",
}
OE_GATE_INPUTS = ("gate_rej_valid", "gate_rej_session", "gate_rej_tcp", "gate_rej_seq")
RG_PORTS = {
    "psel": "rg_psel", "penable": "rg_penable", "pwrite": "rg_pwrite", "paddr": "rg_paddr",
    "pwdata": "rg_pwdata", "prdata": "rg_prdata", "pready": "rg_pready",
    "pslverr": "rg_pslverr", "irq": "rg_irq", "kill": "rg_kill",
    "xgmii_rxd": "link_xgmii_d", "xgmii_rxc": "link_xgmii_c",
}
RG_PORTS.update({name: "rg_" + name for name in (
    "rej_valid", "rej_reason", "rej_class", "rej_msg_index", "rej_msg_valid", "rej_session",
    "rej_session_valid", "rej_instr", "rej_instr_valid", "rej_tcp", "rej_seq", "rej_ts")})

EARLY_PORT = "a datapath port is active during initialization"

# A queue entry is added as the frame's last FCS byte leaves, a cycle before the /T/ the
# monitor reports at the latest, so the order check allows that much.
ENTRY_SLACK = 2


class _Unconnected:
    """Stands for an input that the wrapper drives itself, so writes go nowhere."""

    def __init__(self):
        self.value = 0


class Renamed:
    """The wrapper seen through one block's port names."""

    def __init__(self, dut, names, unconnected=()):
        self._dut = dut
        self._names = names
        self._unconnected = {name: _Unconnected() for name in unconnected}

    def __getattr__(self, name):
        if name in self._unconnected:
            return self._unconnected[name]
        return getattr(self._dut, self._names.get(name, name))


class SystemOeEnv(OeEnv):
    """The engine's environment with its transmit port on the link: frames there go to the
    model only, and the peers take theirs from the gate's output."""

    def __init__(self, dut, seed=1, watchdog_cycles=40000):
        super().__init__(dut, seed=seed, watchdog_cycles=watchdog_cycles)
        self.gate_frames = []
        self.order_checked = 0
        self.early_ports = []

    def error(self, text):
        # The base environment flags a datapath port in the first 8 cycles after reset,
        # but the sweep is bounded only from above, so wait_init judges these edges.
        if text == EARLY_PORT:
            self.early_ports.append(oe_env.cycle_now())
            return
        super().error(text)

    async def wait_init(self):
        """Poll STATUS until INIT_DONE. A datapath port active at or before a read that
        showed INIT_DONE low is an error."""
        bound = self.model.init_done_edge
        low = self.resets[-1][1]
        while True:
            value, _, edge = await self.apb._transfer(REG["STATUS"], False, 0)
            if value & 1:
                break
            low = edge
            if edge > bound + 2:
                raise AssertionError("INIT_DONE clear %d cycles after reset" % M.INIT_CYCLES)
        self.model.init_done_edge = min(bound, edge)
        for early in self.early_ports:
            if early <= low:
                super().error("a datapath port is active at edge %d, INIT_DONE low at %d"
                              % (early, low))
        self.early_ports = []
        if int(self.dut.msg_ready.value) != 1:
            await self.cycles(2)

    def _tx_frame(self, edge, frame):
        body = bytes(frame.raw[7:-4])
        whole = bytes(frame.raw[7:])
        state = fcs_state(whole)
        if state == "wrong":
            self.error("frame from edge %d has an FCS neither good nor inverted"
                       % frame.start_cycle)
        self._check_gate_order(frame, body)
        for problem in self.model.tx_frame(frame.start_cycle, frame.fcs_edge, frame.end_cycle,
                                           body, state == "good"):
            self.error(problem)
        self.checked_frames += 1

    def _check_gate_order(self, frame, body):
        """A data frame must not start while an open queue entry of its connection has a
        sequence number at or after its own."""
        if not self.model.regs["CTRL"] & 1:
            return
        fields = data_frame_fields(body)
        if fields is None:
            return
        ip_dst, sport, dport, seq = fields
        c = self.model.find_conn(ip_dst, dport, sport)
        if c is None:
            return
        window = self.model.regs["GATE_WINDOW"]
        self.order_checked += 1
        for entry in self.model.gate_queue:
            if entry.session != c.session or (entry.closed
                                               and entry.closed_edge <= frame.start_cycle):
                continue
            if entry.edge + window - ENTRY_SLACK <= frame.start_cycle:
                continue
            if seq_le(seq, entry.seq):
                self.error("conn %d data frame seq 0x%x started at edge %d while the queue "
                           "entry of seq 0x%x from edge %d was open" % (
                               c.index, seq, frame.start_cycle, entry.seq, entry.edge))

    def gate_frame_seen(self, frame):
        """A frame on the gate's output, handed to its peer in edge order."""
        if self.in_reset:
            return
        frame.start_cycle = int(frame.start_cycle)
        frame.end_cycle = int(frame.end_cycle)
        for problem in frame.errors:
            self.error("gate output frame from edge %d: %s" % (frame.start_cycle, problem))
        self.gate_frames.append(frame)
        self.at(frame.end_cycle + 1, TRANSMIT, self._to_peer, frame)

    def _to_peer(self, edge, frame):
        whole = bytes(frame.raw[7:])
        state = fcs_state(whole)
        if state == "wrong":
            self.error("gate output frame from edge %d has an FCS neither good nor inverted"
                       % frame.start_cycle)
        peer = self._peer_of(whole[:-4])
        if peer is not None:
            peer.on_frame(frame.start_cycle, frame.end_cycle, whole)


def data_frame_fields(body):
    """(peer address, local port, peer port, sequence number) of a TCP frame with data."""
    l3 = 18 if body[12:14] == b"\x81\x00" else 14
    if len(body) < l3 + 40 or body[l3 - 2:l3] != b"\x08\x00" or body[l3 + 9] != 6:
        return None
    total = int.from_bytes(body[l3 + 2:l3 + 4], "big")
    ihl = 4 * (body[l3] & 0xF)
    offset = 4 * (body[l3 + ihl + 12] >> 4)
    if total - ihl - offset <= 0:
        return None
    tcp = l3 + ihl
    return (int.from_bytes(body[l3 + 16:l3 + 20], "big"),
            int.from_bytes(body[tcp:tcp + 2], "big"),
            int.from_bytes(body[tcp + 2:tcp + 4], "big"),
            int.from_bytes(body[tcp + 4:tcp + 8], "big"))


class LinkRgEnv(RgEnv):
    """The gate's environment fed from the link: its frames are registered with the model
    as the engine's monitor sees their /T/, and nothing drives the gate's receive port."""

    def attach(self, reset_start, reset_end):
        """Start sampling after the reset that the engine's environment gave both blocks."""
        self.reset_start = reset_start
        self.reset_end = reset_end
        self.reset_windows.append([reset_start, reset_end])
        self.check_from = reset_start + 1
        self.shadow_from = reset_start
        self.shadow_until = reset_end + self.delay
        self.model.reset(reset_end)
        cocotb.start_soon(self._sample())

    def link_frame_seen(self, frame):
        raw = bytes(frame.raw)
        preamble = raw[:7] if len(raw) >= 7 else PREAMBLE
        rx = self.model.rx_frame(raw[7:], int(frame.start_cycle), preamble=preamble)
        rx.allowed_reasons = self.allowed_reasons
        rx.either = None
        self.awaiting_override.append(rx)
        self.by_start[int(frame.start_cycle)] = rx

    async def quiet(self, cycles=None):
        await self.cycles(cycles or (self.LAG + 40))


class SystemEnv:
    """Both environments on the wrapper, one clock and one reset."""

    def __init__(self, dut, seed=1, watchdog_cycles=60000, delay=14):
        self.dut = dut
        self.log = dut._log
        self.oe = SystemOeEnv(Renamed(dut, OE_PORTS, OE_GATE_INPUTS), seed=seed,
                              watchdog_cycles=watchdog_cycles)
        self.rg = LinkRgEnv(Renamed(dut, RG_PORTS), delay=delay)
        self.rejects = []
        self.reject_delays = []

    async def start(self):
        dut = self.dut
        dut.rg_kill.value = 0
        self.rg.apb = RgApb(self.rg.dut)
        await self.oe.start()
        start, end = self.oe.resets[-1]
        self.rg.attach(start, end)
        self.oe.monitor.callbacks.append(self.rg.link_frame_seen)
        self.gate_monitor = XgmiiMonitor(dut.clk, dut.xgmii_txd, dut.xgmii_txc)
        self.gate_monitor.callbacks.append(self.oe.gate_frame_seen)
        cocotb.start_soon(self._watch_rejects())
        await self.rg.wait_init()

    async def _watch_rejects(self):
        """Each rej_valid beat is taken by the engine at the next edge."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.oe.in_reset or not int(dut.rg_rej_valid.value):
                continue
            now = oe_env.cycle_now()
            record = {"cycle": now, "session": int(dut.rg_rej_session.value),
                      "tcp": int(dut.rg_rej_tcp.value), "seq": int(dut.rg_rej_seq.value),
                      "reason": int(dut.rg_rej_reason.value)}
            record["result"] = self.oe.at(now + 1, GATE, self._reject, record)
            self.rejects.append(record)

    def _reject(self, edge, record):
        model = self.oe.model
        result = model.gate_reject(edge, record["session"], record["seq"], record["tcp"])
        record["match"] = model.last_match
        if model.last_match is not None:
            self.reject_delays.append(edge - model.last_match.edge)
        if result is not None and model.last_match is None:
            self.oe.error("gate reject of session %d seq 0x%x (%s) at edge %d matched no "
                          "queue entry" % (record["session"], record["seq"],
                                           RM.REASONS.get(record["reason"], "?"), edge))
        return result

    async def finish(self):
        """The engine's checks, then the gate's, and every error of both."""
        errors = []
        try:
            await self.oe.finish()
        except AssertionError as problem:
            errors.append(str(problem))
        self.rg.errors += self.gate_monitor.errors
        try:
            await self.rg.finish()
        except AssertionError as problem:
            errors.append(str(problem))
        self.log.info("engine data frames checked against the gate queue: %d, gate rejects "
                      "taken: %d, at most %s cycles after their frame's end" % (
                          self.oe.order_checked, len(self.rejects),
                          max(self.reject_delays, default="-")))
        assert not errors, "\n".join(errors)

