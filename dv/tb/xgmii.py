"""32-bit XGMII receive driver and transmit monitor with cycle-exact timing."""

import collections
import zlib

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

IDLE = 0x07
START = 0xFB
TERM = 0xFD
ERROR = 0xFE
PREAMBLE = bytes([0x55] * 6 + [0xD5])

CLK_PERIOD_PS = 3200
clock_origin_ps = 0


def cycle_now():
    """Index of the clock cycle now on the pins, the same for every coroutine."""
    return (get_sim_time("ps") - clock_origin_ps) // CLK_PERIOD_PS


class RxFrame:
    """One frame queued for the receive pins and the cycles it occupied."""

    def __init__(self, data, gap_words=1, abort_at=None, abort_char=ERROR, preamble=PREAMBLE,
                 no_term=False, start_at=None):
        self.data = bytes(data)
        self.start_at = start_at
        self.gap_words = gap_words
        self.abort_at = abort_at
        self.abort_char = abort_char
        self.preamble = preamble
        self.no_term = no_term
        self.start_cycle = None
        self.term_cycle = None
        self.started = Event()
        self.done = Event()

    def lanes(self):
        """(byte, ctrl) per lane from /S/ through the last idle of the gap."""
        out = [(START, 1)] + [(b, 0) for b in self.preamble]
        data = self.data if self.abort_at is None else self.data[:self.abort_at]
        out += [(b, 0) for b in data]
        if self.abort_at is not None and self.abort_char == START:
            # The aborting /S/ is the next frame's own, so this frame stops on a word boundary
            # and the next one follows with no gap.
            assert len(out) % 4 == 0, "an /S/ abort needs a word-aligned cut"
            return out
        if self.abort_at is not None:
            out.append((self.abort_char, 1))
        elif not self.no_term:
            out.append((TERM, 1))
        while len(out) % 4:
            out.append((IDLE, 1))
        out += [(IDLE, 1)] * (4 * self.gap_words)
        return out

    def byte_cycle(self, offset):
        """Cycle in which frame byte offset (after the SFD) was on the pins."""
        return self.start_cycle + (8 + offset) // 4


class XgmiiDriver:
    """Drives whole words on xgmii_rxd/rxc from a queue, idles otherwise."""

    def __init__(self, clk, rxd, rxc):
        self.clk = clk
        self.rxd = rxd
        self.rxc = rxc
        self.queue = collections.deque()
        self.idle = Event()
        self.raw_words = collections.deque()
        self.rxd.value = 0x07070707
        self.rxc.value = 0xF
        self._task = cocotb.start_soon(self._run())

    def send(self, frame):
        self.queue.append(frame)
        self.idle.clear()
        return frame

    def send_words(self, words):
        """Queue raw (data, ctrl) words, for preamble errors and stray characters."""
        self.raw_words.extend(words)
        self.idle.clear()

    def busy(self):
        return bool(self.queue) or bool(self.raw_words) or not self.idle.is_set()

    async def wait_idle(self):
        while self.queue or self.raw_words:
            await RisingEdge(self.clk)
        await self.idle.wait()

    async def _run(self):
        self.idle.set()
        while True:
            await RisingEdge(self.clk)
            if self.raw_words:
                data, ctrl = self.raw_words.popleft()
                self.rxd.value = data
                self.rxc.value = ctrl
                continue
            if not self.queue:
                self.rxd.value = 0x07070707
                self.rxc.value = 0xF
                self.idle.set()
                continue
            self.idle.clear()
            if self.queue[0].start_at is not None and cycle_now() < self.queue[0].start_at:
                self.rxd.value = 0x07070707
                self.rxc.value = 0xF
                continue
            frame = self.queue.popleft()
            lanes = frame.lanes()
            n_data = 8 + len(frame.data if frame.abort_at is None else frame.data[:frame.abort_at])
            for w in range(len(lanes) // 4):
                if w:
                    await RisingEdge(self.clk)
                word = lanes[4 * w:4 * w + 4]
                self.rxd.value = sum(b << (8 * i) for i, (b, _) in enumerate(word))
                self.rxc.value = sum(c << i for i, (_, c) in enumerate(word))
                if w == 0:
                    frame.start_cycle = cycle_now()
                    frame.started.set()
                if 4 * w <= n_data < 4 * w + 4:
                    frame.term_cycle = cycle_now()
            if frame.term_cycle is None:
                frame.term_cycle = cycle_now()
            frame.done.set()


class TxFrame:
    def __init__(self, start_cycle):
        self.start_cycle = start_cycle
        self.raw = bytearray()
        self.end_cycle = None
        self.errors = []

    @property
    def data(self):
        """Bytes after the SFD without the FCS."""
        return bytes(self.raw[7:-4])

    @property
    def fcs(self):
        return int.from_bytes(self.raw[-4:], "little")

    def fcs_state(self):
        crc = zlib.crc32(self.data)
        if self.fcs == crc:
            return "good"
        if self.fcs == crc ^ 0xFFFFFFFF:
            return "inverted"
        return "wrong"


class XgmiiMonitor:
    """Decodes frames from xgmii_txd/txc and checks the coding rules and the gap."""

    def __init__(self, clk, txd, txc, min_gap=12):
        self.clk = clk
        self.txd = txd
        self.txc = txc
        self.min_gap = min_gap
        self.frames = []
        self.callbacks = []
        self.errors = []
        self.current = None
        self.gap = None
        self.enabled = True
        self.frame_started = Event()
        self._task = cocotb.start_soon(self._run())

    def _error(self, text):
        self.errors.append("cycle %d: %s" % (cycle_now(), text))

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            if not self.enabled:
                self.current = None
                self.gap = None
                continue
            try:
                data = int(self.txd.value)
                ctrl = int(self.txc.value)
            except ValueError:
                self._error("txd or txc not known")
                continue
            for lane in range(4):
                byte = (data >> (8 * lane)) & 0xFF
                is_ctrl = (ctrl >> lane) & 1
                self._lane(lane, byte, is_ctrl)

    def _lane(self, lane, byte, is_ctrl):
        if self.current is None:
            if is_ctrl and byte == START:
                if lane != 0:
                    self._error("/S/ in lane %d" % lane)
                if self.gap is not None and self.gap < self.min_gap:
                    self._error("gap of %d bytes before /S/" % self.gap)
                self.current = TxFrame(cycle_now())
                self.frame_started.set()
                return
            if not (is_ctrl and byte == IDLE):
                self._error("unexpected 0x%02x ctrl %d between frames" % (byte, is_ctrl))
            if self.gap is not None:
                self.gap += 1
            return
        if is_ctrl:
            frame = self.current
            self.current = None
            frame.end_cycle = cycle_now()
            if byte != TERM:
                frame.errors.append("frame ended by 0x%02x" % byte)
            if bytes(frame.raw[:7]) != PREAMBLE:
                frame.errors.append("bad preamble %s" % frame.raw[:7].hex())
            if len(frame.raw) < 7 + 64:
                frame.errors.append("frame of %d bytes" % (len(frame.raw) - 7))
            self.gap = 1
            self.frames.append(frame)
            for callback in self.callbacks:
                callback(frame)
            return
        self.current.raw.append(byte)
