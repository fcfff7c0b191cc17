"""Risk gate top-level testbench: packets, setup, drivers, the delay monitor and the scoreboard."""

import os
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Lock, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from scapy.all import ARP, IP, TCP, UDP, Dot1Q, Ether, IPOption_NOP, Raw

from model import amb_net
from model import amb_rg_model as M
from model.amb_rg_model import (CANCEL, BLOCK, DESC, EXPOSURE, KEY0, LIMIT, NEW, PASS,
                                REPLACE, SESSION, TCP_SEQ, Descriptor, Limit, RgModel,
                                RoleField, Session)
from tb import xgmii
from tb.xgmii import CLK_PERIOD_PS, RxFrame, XgmiiDriver
from tb.xgmii import cycle_now as _sim_cycle

MASK32 = 0xFFFFFFFF
IDLE_WORD = (0x07070707, 0xF)

# Addresses and ports of the standard setup
GATEWAY_IP = "10.0.0.1"
SOURCE_IP = "10.0.0.2"
GATEWAY_ADDR = 0x0A000001
UDP_PORT = 9000
UDP_SOURCE_PORT = 40000
TCP_PORT = 9100
TCP_SOURCE_PORT = 41000
ANY_PORT = 9200
TCP_PORT_B = 9300
TCP_SOURCE_PORT_B = 41001
KEY_SPACE = 0x21
BUY = 0x42
SELL = 0x53

FIRST_PORT = 9400
FIRST3_PORT = 9401

# Sessions of the standard setup
S_UDP, S_TCP, S_ANY, S_TCP_B, S_FIRST, S_FIRST3 = 0, 1, 2, 3, 4, 5

# Message type codes of the test layout
T_NEW, T_REPLACE, T_CANCEL, T_PASS, T_BLOCK = 1, 2, 3, 4, 5
T_PRICE_LAST, T_NO_PRICE, T_PAST_END, T_SIDE3, T_FIXED_SELL, T_CLASS6 = 6, 7, 8, 9, 10, 11
T_SHORT = 12
T_UNKNOWN = 0x7F
ORDER_SIZE = 16
SHORT_SIZE = 8


def cycle_now():
    return int(_sim_cycle())


# Packets
def with_fcs(frame, bad=False):
    crc = zlib.crc32(bytes(frame)) & MASK32
    if bad:
        crc ^= 0x1
    return bytes(frame) + crc.to_bytes(4, "little")


def _pad(frame, pad):
    if pad and len(frame) < 60:
        frame += bytes(60 - len(frame))
    return frame


def udp_frame(payload, dport=UDP_PORT, sport=UDP_SOURCE_PORT, dst=GATEWAY_IP, vlan=None,
              pad=True, fcs=True, bad_fcs=False, trailer=b"", ip_options=0):
    """Ethernet II (optionally tagged), IPv4 and UDP built by scapy, FCS by zlib."""
    eth = Ether(dst="02:00:00:00:00:10", src="02:00:00:00:00:20")
    if vlan is not None:
        eth = eth / Dot1Q(vlan=vlan)
    ip = IP(src=SOURCE_IP, dst=dst, flags="DF", options=[IPOption_NOP()] * ip_options)
    pkt = eth / ip / UDP(sport=sport, dport=dport) / Raw(bytes(payload))
    frame = _pad(bytes(pkt) + trailer, pad)
    return with_fcs(frame, bad_fcs) if fcs else frame


def tcp_frame(payload, seq, flags="PA", dport=TCP_PORT, sport=TCP_SOURCE_PORT,
              dst=GATEWAY_IP, pad=True, bad_fcs=False, tcp_options=0, vlan=None):
    eth = Ether(dst="02:00:00:00:00:10", src="02:00:00:00:00:20")
    if vlan is not None:
        eth = eth / Dot1Q(vlan=vlan)
    pkt = eth / IP(src=SOURCE_IP, dst=dst, flags="DF") \
        / TCP(sport=sport, dport=dport, seq=seq, ack=1, flags=flags, window=1024,
              options=[("NOP", None)] * tcp_options)
    if payload:
        pkt = pkt / Raw(bytes(payload))
    return with_fcs(_pad(bytes(pkt), pad), bad_fcs)


def arp_frame(bad_fcs=False):
    pkt = Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:20") \
        / ARP(op=1, psrc=SOURCE_IP, pdst=GATEWAY_IP)
    return with_fcs(_pad(bytes(pkt), True), bad_fcs)


def l4_payload_offset(frame):
    """Frame offset of the first L4 payload byte of an untagged IPv4 frame."""
    ihl = frame[14] & 0xF
    l4 = 14 + 4 * ihl
    if frame[23] == 6:
        return l4 + 4 * (frame[l4 + 12] >> 4)
    return l4 + 8


def refresh_ip_checksum(frame, l3=14):
    """Recompute the IPv4 header checksum and the FCS after a header edit."""
    body = bytearray(frame[:-4])
    ihl = body[l3] & 0xF
    body[l3 + 10:l3 + 12] = b"\x00\x00"
    body[l3 + 10:l3 + 12] = amb_net.internet_checksum(body[l3:l3 + 4 * ihl]).to_bytes(2, "big")
    return with_fcs(body)


# Messages of the test layout: length, type, instrument (4), side, pad, price (4), qty (4)
def order(instr, side=BUY, price=10000, qty=10, type_code=T_NEW):
    return (bytes([ORDER_SIZE, type_code]) + (instr & MASK32).to_bytes(4, "big")
            + bytes([side, 0]) + (price & MASK32).to_bytes(4, "big")
            + (qty & MASK32).to_bytes(4, "big"))


def replace(instr, side=BUY, price=10000, qty=10):
    return order(instr, side, price, qty, type_code=T_REPLACE)


def price_last(instr, side=BUY, price=10000, qty=10):
    """A NEW order whose price is its last field."""
    return (bytes([ORDER_SIZE, T_PRICE_LAST]) + (instr & MASK32).to_bytes(4, "big")
            + bytes([side, 0]) + (qty & MASK32).to_bytes(4, "big")
            + (price & MASK32).to_bytes(4, "big"))


def short_order(instr, side=BUY, price=10000, qty=1):
    """An 8-byte NEW order: 2-byte instrument, side, 2-byte price, 1-byte quantity."""
    return (bytes([SHORT_SIZE, T_SHORT]) + (instr & 0xFFFF).to_bytes(2, "big") + bytes([side])
            + (price & 0xFFFF).to_bytes(2, "big") + bytes([qty & 0xFF]))


def cancel(instr=0):
    return bytes([SHORT_SIZE, T_CANCEL]) + (instr & MASK32).to_bytes(4, "big") + bytes(2)


def heartbeat():
    return bytes([SHORT_SIZE, T_PASS]) + bytes(6)


def block():
    return bytes([SHORT_SIZE, T_BLOCK]) + bytes(6)


def unknown():
    return bytes([SHORT_SIZE, T_UNKNOWN]) + bytes(6)


# Standard setup
def layout_session(**changes):
    base = dict(dst_addr=GATEWAY_ADDR, dst_port=UDP_PORT, src_port=UDP_SOURCE_PORT,
                enable=True, key_space=KEY_SPACE, multiplier=1, len_offset=0, type_offset=1,
                buy_code=BUY, sell_code=SELL)
    base.update(changes)
    return Session(**base)


def order_descriptor(type_code, cls, side_mode=0, **roles):
    fields = [RoleField(2, 4, enable=True), RoleField(6, 1, enable=True),
              RoleField(8, 4, signed=True, enable=True), RoleField(12, 4, enable=True)]
    for f, role in roles.items():
        fields["instr side price qty".split().index(f)] = role
    return Descriptor(type_code=type_code, valid=True, cls=cls, side_mode=side_mode,
                      fields=fields)


def standard_descriptors():
    """Descriptors 0 to 11 of every standard session."""
    return [order_descriptor(T_NEW, NEW), order_descriptor(T_REPLACE, REPLACE),
            Descriptor(type_code=T_CANCEL, valid=True, cls=CANCEL, fields=[RoleField()] * 4),
            Descriptor(type_code=T_PASS, valid=True, cls=PASS, fields=[RoleField()] * 4),
            Descriptor(type_code=T_BLOCK, valid=True, cls=BLOCK, fields=[RoleField()] * 4),
            order_descriptor(T_PRICE_LAST, NEW, qty=RoleField(8, 4, enable=True),
                             price=RoleField(12, 4, signed=True, enable=True)),
            order_descriptor(T_NO_PRICE, NEW, price=RoleField(8, 4, signed=True)),
            order_descriptor(T_PAST_END, NEW, qty=RoleField(14, 4, enable=True)),
            order_descriptor(T_SIDE3, NEW, side_mode=3),
            order_descriptor(T_FIXED_SELL, NEW, side_mode=2),
            Descriptor(type_code=T_CLASS6, valid=True, cls=6, fields=[RoleField()] * 4),
            order_descriptor(T_SHORT, NEW, instr=RoleField(2, 2, enable=True),
                             side=RoleField(4, 1, enable=True),
                             price=RoleField(5, 2, signed=True, enable=True),
                             qty=RoleField(7, 1, enable=True))]


def standard_sessions():
    return {
        S_UDP: layout_session(),
        S_TCP: layout_session(dst_port=TCP_PORT, src_port=TCP_SOURCE_PORT, tcp=True),
        S_ANY: layout_session(dst_port=ANY_PORT, src_port=0, any_src_port=True,
                              unknown_pass=True),
        S_TCP_B: layout_session(dst_port=TCP_PORT, src_port=TCP_SOURCE_PORT_B, tcp=True),
        S_FIRST: layout_session(dst_port=FIRST_PORT, first_offset=2),
        S_FIRST3: layout_session(dst_port=FIRST3_PORT, first_offset=3),
    }


def open_limit(**changes):
    base = dict(enable=True, ref_valid=True, max_qty=1000000, ref_price=10000,
                buy_band=1000, sell_band=1000, max_notional=1 << 40,
                max_open_buy=1000000, max_open_sell=1000000, max_long=10000000,
                max_short=10000000)
    base.update(changes)
    return Limit(**base)


# Instruments of the standard setup: message value 1000 + i, index 10 + i
INSTRUMENTS = [(1000 + i, 10 + i) for i in range(8)]


def instrument(k):
    """Extra instruments for tests that need one per case: value 3000 + k, index 200 + k."""
    return 3000 + k, 200 + k


# APB
class RgApb:
    """APB master that waits on pready and reports the first access and completion cycles."""

    def __init__(self, dut, max_wait=20000):
        self.dut = dut
        self.clk = dut.clk
        self.lock = Lock()
        self.max_wait = max_wait
        self.free_at = None
        self.idle()

    def idle(self):
        self.dut.psel.value = 0
        self.dut.penable.value = 0
        self.dut.pwrite.value = 0
        self.dut.paddr.value = 0
        self.dut.pwdata.value = 0

    async def transfer(self, addr, write, wdata=0, setup_now=False):
        """Return (rdata, pslverr, first access cycle, completion cycle)."""
        async with self.lock:
            if not setup_now and get_sim_time("ps") != self.free_at:
                await RisingEdge(self.clk)
            self.dut.psel.value = 1
            self.dut.penable.value = 0
            self.dut.pwrite.value = int(write)
            self.dut.paddr.value = addr
            self.dut.pwdata.value = wdata & MASK32 if write else 0
            await RisingEdge(self.clk)
            self.dut.penable.value = 1
            first = cycle_now()
            waited = 0
            while True:
                await ReadOnly()
                if int(self.dut.pready.value):
                    done = cycle_now()
                    err = int(self.dut.pslverr.value)
                    rdata = int(self.dut.prdata.value) if not write else 0
                    break
                waited += 1
                assert waited < self.max_wait, "APB access to 0x%x never completed" % addr
                await RisingEdge(self.clk)
            await RisingEdge(self.clk)
            self.idle()
            self.free_at = get_sim_time("ps")
            return rdata, err, first, done


# Environment
class RgEnv:
    LAG = 48

    def __init__(self, dut, delay=None, watchdog_cycles=300000):
        self.dut = dut
        self.log = dut._log
        self.delay = delay if delay is not None else int(os.environ.get("RG_DELAY", "14"))
        self.model = RgModel(delay=self.delay)
        self.watchdog_cycles = watchdog_cycles
        self.errors = []
        self.rx_hist = {}
        self.tx_hist = {}
        self.rej_seen = []
        self.irq_hist = {}
        self.overrides = {}
        self.checked_upto = None
        self.record_next = 0
        self.rej_next = 0
        self.reset_start = None
        self.reset_end = None
        self.shadow_from = None
        self.shadow_until = None
        self.sent = []
        self.registered = 0
        self.tx_frame = None
        self.tx_frames = []
        self.key_ways = {}
        self.strict_apb = True
        self.check_from = None
        self.reset_windows = []
        self.awaiting_override = []
        self.by_start = {}
        self.allowed_reasons = None
        self.either_default = False
        self.alternates = {}
        self.either_verdicts = {}
        self.words_checked = 0
        self.records_checked = 0
        self.fcs_checked = 0

    # Clock, reset and background tasks
    async def start(self):
        dut = self.dut
        dut.kill.value = 0
        dut.rst_n.value = 1
        self.apb = RgApb(dut)
        self.driver = XgmiiDriver(dut.clk, dut.xgmii_rxd, dut.xgmii_rxc)
        xgmii.clock_origin_ps = get_sim_time("ps")
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        cocotb.start_soon(self._sample())
        cocotb.start_soon(self._register())
        await self.reset()

    async def _watchdog(self):
        await Timer(self.watchdog_cycles * CLK_PERIOD_PS, unit="ps")
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def until(self, cycle):
        while cycle_now() < cycle:
            await RisingEdge(self.dut.clk)

    async def reset(self, hold=4, wait_init=True):
        """Pulse rst_n; the first cycle after the internal reset is self.reset_end."""
        start = cycle_now()
        self.flush(start - 1)

        # Frames still arriving are cut by the reset
        model = self.model
        model.queue = [frame for frame in model.queue if frame.term_cycle < start]
        self.awaiting_override = [frame for frame in self.awaiting_override
                                  if frame.term_cycle < start]
        self.dut.rst_n.value = 0
        self.reset_start = start
        self.reset_windows.append([start, None])
        if self.check_from is None:
            self.check_from = start + 1
        self.shadow_from = start
        self.shadow_until = None
        await self.cycles(hold)
        await ReadOnly()
        if int(self.dut.xgmii_txd.value) != 0x07070707 or int(self.dut.xgmii_txc.value) != 0xF:
            self.error("transmit not idle in reset")
        if int(self.dut.rej_valid.value) or int(self.dut.irq.value):
            self.error("rej_valid or irq high in reset")
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.reset_end = cycle_now() + 2
        self.reset_windows[-1][1] = self.reset_end
        self.shadow_until = self.reset_end + self.delay
        self.model.reset(self.reset_end)
        self.record_next = 0
        self.overrides = {}
        self.awaiting_override = []
        self.key_ways = {}
        if wait_init:
            await self.wait_init()

    async def wait_init(self):
        await self.until(self.model.init_done_cycle + 4)
        value = await self.reg_read(M.REG_STATUS)
        assert value & M.STATUS_INIT_DONE, "INIT_DONE not set after the sweep"

    def error(self, text):
        self.errors.append("cycle %d: %s" % (cycle_now(), text))
        self.log.error(text)

    # Sampling of every port each cycle
    async def _sample(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = cycle_now()
            try:
                self.rx_hist[now] = (int(dut.xgmii_rxd.value), int(dut.xgmii_rxc.value))
                self.tx_hist[now] = (int(dut.xgmii_txd.value), int(dut.xgmii_txc.value))
                self.irq_hist[now] = int(dut.irq.value)
                if int(dut.rej_valid.value) and self.check_from is not None \
                        and now >= self.check_from:
                    self.rej_seen.append(self._rej_fields(now))
            except ValueError:
                self.error("unknown value on an output")
            if self.checked_upto is None:
                self.checked_upto = now - 1
            self.flush(now - self.LAG)

    def _rej_fields(self, now):
        dut = self.dut
        return {
            "cycle": now, "reason": int(dut.rej_reason.value), "class": int(dut.rej_class.value),
            "msg_index": int(dut.rej_msg_index.value), "msg_valid": int(dut.rej_msg_valid.value),
            "session": int(dut.rej_session.value),
            "session_valid": int(dut.rej_session_valid.value),
            "instr": int(dut.rej_instr.value), "instr_valid": int(dut.rej_instr_valid.value),
            "tcp": int(dut.rej_tcp.value), "seq": int(dut.rej_seq.value),
            "ts": int(dut.rej_ts.value),
        }

    # Frames
    def send(self, data, preamble=M.PREAMBLE, abort_at=None, abort_char=xgmii.ERROR,
             gap_words=2, start_at=None, register=True, either=None):
        """Queue a frame (every byte after the SFD, FCS included) on the receive pins. With
        either set to a reason code, the frame may pass or be rejected with that reason."""
        rx = RxFrame(data, gap_words=gap_words, abort_at=abort_at, abort_char=abort_char,
                     preamble=preamble, start_at=start_at)
        rx.register = register
        rx.either = either
        rx.result = None
        self.driver.send(rx)
        self.sent.append(rx)
        return rx

    async def _register(self):
        """Hand each frame to the model as its /S/ goes out, since a frame with a bad
        preamble gets its verdict long before its last word."""
        while True:
            if self.registered < len(self.sent):
                rx = self.sent[self.registered]
                await rx.started.wait()
                self.registered += 1
                # A frame that starts in reset leaves as idle or without its /S/
                cut = any(rx.start_cycle >= begin and (end is None or rx.start_cycle < end)
                          for begin, end in self.reset_windows)
                if rx.register and not cut:
                    rx.result = self.model.rx_frame(
                        rx.data, rx.start_cycle, preamble=rx.preamble, abort_at=rx.abort_at)
                    rx.result.allowed_reasons = self.allowed_reasons
                    rx.result.either = rx.either
                    self.awaiting_override.append(rx.result)
                    self.by_start[int(rx.start_cycle)] = rx.result
                continue
            await RisingEdge(self.dut.clk)

    async def wait_done(self, rx, margin=40):
        await rx.done.wait()
        await self.until(rx.term_cycle + margin)
        self.model.settle(cycle_now() - 2)
        return rx.result

    async def quiet(self, cycles=None):
        """Wait for the receive queue to drain and every verdict to be checked."""
        await self.driver.wait_idle()
        await self.cycles(cycles or (self.LAG + 40))

    # Monitor and scoreboard, LAG cycles behind the pins
    def flush(self, upto):
        if self.checked_upto is None:
            return
        self.model.settle(max(upto - 1, cycle_now() - 2))
        while self.awaiting_override and self.awaiting_override[0].decided:
            frame = self.awaiting_override.pop(0)
            if frame.either and frame.length >= 4:
                # Either outcome is allowed, so both FCS values are
                fcs = (zlib.crc32(frame.data[:-4]) ^ MASK32).to_bytes(4, "little")
                base = 4 * frame.start_cycle + 8 + frame.length - 4
                for i in range(4):
                    self.alternates[base + i + 4 * self.delay] = fcs[i]
                self.either_verdicts[frame.verdict_cycle] = frame.either
            elif frame.poisoned:
                fcs = frame.expected_fcs()
                if fcs is not None:
                    base = 4 * frame.start_cycle + 8 + frame.length - 4
                    for i in range(4):
                        self.overrides[base + i + 4 * self.delay] = fcs[i]
        while self.checked_upto < upto:
            u = self.checked_upto + 1
            self.checked_upto = u
            self._check_word(u)
            self._check_irq(u)
        self._check_records(upto)

    def _expected_word(self, u):
        if self.check_from is None or u < self.check_from:
            return None
        if self.shadow_from is not None and u >= self.shadow_from and \
                (self.shadow_until is None or u < self.shadow_until):
            return IDLE_WORD
        return self.rx_hist.get(u - self.delay)

    def _check_word(self, u):
        tx = self.tx_hist.get(u)
        expected = self._expected_word(u)
        if tx is None or expected is None:
            return
        self.words_checked += 1
        data, ctrl = expected
        for lane in range(4):
            pos = 4 * u + lane
            if pos in self.overrides and not (ctrl >> lane) & 1:
                data = (data & ~(0xFF << (8 * lane))) | (self.overrides.pop(pos) << (8 * lane))
            alternate = self.alternates.pop(pos, None)
            if alternate is not None and (tx[0] >> (8 * lane)) & 0xFF == alternate:
                data = (data & ~(0xFF << (8 * lane))) | (alternate << (8 * lane))
        if (data, ctrl) != tx:
            self.error("txd/txc in cycle %d are %08x/%x, expected %08x/%x" % (
                u, tx[0], tx[1], data, ctrl))
        self._decode_tx(u, tx)

    def _decode_tx(self, u, word):
        data, ctrl = word
        for lane in range(4):
            byte = (data >> (8 * lane)) & 0xFF
            is_ctrl = (ctrl >> lane) & 1
            if is_ctrl and byte == xgmii.START and lane == 0:
                self.tx_frame = {"start": u, "raw": bytearray()}
            elif self.tx_frame is not None and is_ctrl:
                if byte == xgmii.TERM:
                    self._tx_frame_done(self.tx_frame)
                self.tx_frame = None
            elif self.tx_frame is not None:
                self.tx_frame["raw"].append(byte)

    def _tx_frame_done(self, tx):
        raw = bytes(tx["raw"])
        if len(raw) < 11:
            return
        data = raw[7:]
        good = (zlib.crc32(data[:-4]) & MASK32) == int.from_bytes(data[-4:], "little")
        start = tx["start"] - self.delay
        frame = self.by_start.get(start)
        if frame is not None and not frame.decided:
            frame = None
        tx["good"] = good
        self.fcs_checked += frame is not None
        tx["frame"] = frame
        self.tx_frames.append(tx)
        if frame is None:
            return
        if frame.either:
            frame.left_good = good
            return
        if good != frame.good_fcs_out:
            self.error("frame %d from cycle %d left with a %s FCS, model says %s (%s, reason %d)"
                       % (frame.number, start, "good" if good else "bad",
                          "good" if frame.good_fcs_out else "bad", frame.outcome, frame.reason))

    def _check_irq(self, u):
        if u not in self.irq_hist or self.reset_end is None or u < self.reset_end + 2:
            return
        want = int(self.model.irq(u))
        if self.irq_hist[u] != want:
            self.error("irq is %d in cycle %d, model %d" % (self.irq_hist[u], u, want))

    def _check_records(self, upto):
        """Match rej_valid pulses with the model's reject records, cycle for cycle."""
        seen = [r for r in self.rej_seen if r["cycle"] <= upto]
        self.rej_seen = [r for r in self.rej_seen if r["cycle"] > upto]
        expected = [r for r in self.model.records[self.record_next:] if r["cycle"] <= upto]
        self.record_next += len(expected)
        by_cycle = {r["cycle"]: r for r in seen}
        for cycle in sorted(self.either_verdicts):
            if cycle > upto:
                break
            reason = self.either_verdicts.pop(cycle)
            got = by_cycle.pop(cycle, None)
            if got is not None and got["reason"] != reason:
                self.error("rej_valid in cycle %d with reason %d where only %d may be"
                           % (cycle, got["reason"], reason))
            expected = [rec for rec in expected if rec["cycle"] != cycle]
        for rec in expected:
            got = by_cycle.pop(rec["cycle"], None)
            self.records_checked += 1
            frame = self.model.frames[rec["frame"]]
            if got is None:
                self.error("no rej_valid in cycle %d for frame %d (reason %s)" % (
                    rec["cycle"], rec["frame"], M.REASONS[rec["reason"]]))
                continue
            self._compare_record(got, rec, frame, "rej port")
        for cycle, got in sorted(by_cycle.items()):
            self.error("unexpected rej_valid in cycle %d (reason %d)" % (cycle, got["reason"]))

    def _compare_record(self, got, rec, frame, where):
        loose = set(frame.loose)
        if frame.allowed_reasons:
            if got["reason"] not in frame.allowed_reasons:
                self.error("%s: frame %d reason %d, allowed %s" % (
                    where, frame.number, got["reason"], sorted(frame.allowed_reasons)))
            elif got["reason"] != rec["reason"] and where == "rej port":
                self.model.recount_reason(frame, got["reason"])
            loose |= {"reason", "class", "msg_index", "msg_valid", "instr", "instr_valid"}
        fields = ["reason", "class", "msg_index", "msg_valid", "session", "session_valid",
                  "instr", "instr_valid", "tcp", "seq", "ts"]
        for name in fields:
            if name in loose or (name.startswith("session") and "session" in loose) \
                    or (name in ("tcp", "seq") and "session" in loose):
                continue
            if got[name] != rec[name]:
                self.error("%s: frame %d (%s) field %s is %d, model %d" % (
                    where, frame.number, M.REASONS.get(rec["reason"], "?"), name,
                    got[name], rec[name]))

    # Registers, mirrored in the model
    async def reg_write(self, addr, value, expect_err=None, setup_now=False):
        _, err, first, done = await self.apb.transfer(addr, True, value, setup_now)
        if self.strict_apb and done != first:
            self.error("write to 0x%03x took %d wait states" % (addr, done - first))
        want = self.model.reg_write(addr, value, done)
        if expect_err is not None:
            assert want == expect_err, "model pslverr %d for 0x%03x, test expects %d" % (
                want, addr, expect_err)
        if err != want:
            self.error("write 0x%03x = 0x%x: pslverr %d, expected %d" % (addr, value, err, want))
        self.last_access = done
        return err

    async def reg_read(self, addr, mask=MASK32, setup_now=False):
        value, err, first, done = await self.apb.transfer(addr, False, 0, setup_now)
        if self.strict_apb and done != first + 1:
            self.error("read of 0x%03x took %d wait states" % (addr, done - first))
        want, want_err = self.model.reg_read(addr, first)
        if err != want_err:
            self.error("read 0x%03x: pslverr %d, expected %d" % (addr, err, want_err))
        index = ((addr & 0xFFFC) - M.REG_CNT_BASE) // 4
        if not want_err and 0 <= index < len(M.COUNTERS):
            if value != want:
                self.error("%s reads %d in cycle %d, model %d" % (
                    M.COUNTERS[index], value, first, want))
            self.last_access = done
            return value
        mask &= self.model.decided_bits(addr, first)
        if want is not None and (value & mask) != (want & mask):
            self.error("read 0x%03x = 0x%08x, model 0x%08x under mask 0x%08x"
                       % (addr, value, want, mask))
        self.last_access = done
        return value

    async def send_wait(self, data, margin=40, **kwargs):
        """Send one frame and return the model's result once its verdict is past."""
        rx = self.send(data, **kwargs)
        return await self.wait_done(rx, margin)

    async def send_all(self, frames, gap_words=2):
        """Send frames back to back and return their results once all are decided."""
        sent = [self.send(data, gap_words=gap_words) for data in frames]
        for rx in sent:
            await rx.done.wait()
        await self.cycles(40)
        self.model.settle(cycle_now() - 2)
        return [rx.result for rx in sent]

    async def set_kill_pin(self, level):
        """Drive kill from this cycle on."""
        self.dut.kill.value = int(level)
        self.model.kill_pin(level, cycle_now())

    async def counter(self, name):
        return await self.reg_read(M.REG_CNT_BASE + 4 * M.COUNTER_INDEX[name])

    async def check_counters(self, names=M.COUNTERS):
        self.model.settle(cycle_now() - 2)
        for name in names:
            await self.counter(name)

    # Tables
    async def _stage(self, entry):
        for word in range(16):
            value = (entry >> (32 * word)) & MASK32
            if self.model.staging_known[word] and self.model.staging[word] == value:
                continue
            await self.reg_write(M.REG_TBL_DATA0 + 4 * word, value)

    async def command(self, table, index, write, expect_err=0, wait=True):
        """Issue one TBL_CMD and wait for BUSY to clear. Return the TBL_CMD access cycle."""
        await self.reg_write(M.REG_TBL_INDEX, index)
        await self.reg_write(M.REG_TBL_CMD, table | (M.TBL_CMD_WRITE if write else 0))
        access = self.last_access
        assert self.model.tbl_err == expect_err, "model ERR %d, test expects %d" % (
            self.model.tbl_err, expect_err)
        if wait:
            await self.wait_table(access, quick=expect_err != 0)
        return access

    async def wait_table(self, access=None, quick=False, limit=20000):
        for _ in range(limit):
            value, err, first, done = await self.apb.transfer(M.REG_TBL_STATUS, False)
            if err:
                self.error("TBL_STATUS read gave pslverr")
            if not value & 1:
                self.model.table_done(first)
                want = self.model.tbl_err
                if (value >> 1) & 7 != want:
                    self.error("TBL_STATUS.ERR %d, expected %d" % ((value >> 1) & 7, want))
                return done
            if (value >> 1) & 7:
                self.error("TBL_STATUS.ERR %d while BUSY in cycle %d" % ((value >> 1) & 7, first))
            if quick:
                self.error("refused table command still busy in cycle %d" % first)
        raise AssertionError("table command never finished")

    async def table_write(self, table, index, entry, expect_err=0, wait=True):
        await self._stage(entry)
        return await self.command(table, index, True, expect_err, wait)

    async def table_read(self, table, index, expect_err=0):
        await self.command(table, index, False, expect_err)
        words = []
        for word in range(16):
            words.append(await self.reg_read(M.REG_TBL_DATA0 + 4 * word))
        return sum(w << (32 * i) for i, w in enumerate(words))

    async def exposure(self, index):
        """Read an exposure record and compare it with the model's committed record."""
        entry = await self.table_read(EXPOSURE, index)
        return M.Exposure.decode(entry)

    async def add_key(self, value, index, space=KEY_SPACE):
        key = (space << 64) | value
        bucket = amb_net.bucket(0, self.model.regs["seed"][0], key) & 0x3FF
        way = self.key_ways.get(bucket, 0)
        assert way < 4, "test keys fill bucket %d" % bucket
        self.key_ways[bucket] = way + 1
        await self.table_write(KEY0, bucket * 4 + way, M.key_entry(value, space, index))

    async def setup(self, sessions=None, limits=None, instruments=INSTRUMENTS,
                    default_pass=False):
        """Program the standard sessions, descriptors, keys and limits."""
        sessions = standard_sessions() if sessions is None else sessions
        for index, session in sessions.items():
            await self.table_write(SESSION, index, session.entry())
            for d, desc in enumerate(standard_descriptors()):
                await self.table_write(DESC, index * 16 + d, desc.entry())
        for value, index in instruments:
            await self.add_key(value, index)
            limit = (limits or {}).get(index, open_limit())
            await self.table_write(LIMIT, index, limit.entry())
        if default_pass:
            await self.reg_write(M.REG_DEFAULT_ACTION, 1)

    # End of test
    async def finish(self, counters=True, log=True, exposures=True):
        await self.quiet()
        self.flush(cycle_now() - self.LAG)
        if counters:
            await self.check_counters()
        if exposures:
            for index in sorted(self.model.exposure)[:48]:
                await self.exposure(index)
            for session in range(32):
                if self.model.tcp[session][1]:
                    await self.table_read(TCP_SEQ, session)
        if log:
            await self.reg_read(M.REG_LOG_STATUS)
            for addr in (M.REG_LOG_HEAD0, M.REG_LOG_HEAD1, M.REG_LOG_SEQ, M.REG_LOG_TS_LO,
                         M.REG_LOG_TS_HI):
                await self.reg_read(addr)
        await self.cycles(self.LAG + 4)
        self.flush(cycle_now() - self.LAG)
        undecided = [f.number for f in self.model.frames if not f.decided
                     and f in self.model.queue]
        if undecided:
            self.error("frames never decided by the model: %s" % undecided)
        self.log.info("checked %d words, %d frame FCS, %d reject records, %d frames in the model"
                      % (self.words_checked, self.fcs_checked, self.records_checked,
                         len(self.model.frames)))
        if not self.words_checked:
            self.error("no transmit word was checked")
        assert not self.errors, "\n".join(self.errors[:30])


async def start_env(dut, delay=None, watchdog_cycles=300000):
    env = RgEnv(dut, delay=delay, watchdog_cycles=watchdog_cycles)
    await env.start()
    return env
