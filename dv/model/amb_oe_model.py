"""Transaction-level model of the Amber order-entry engine."""

import bisect
import collections
import os
import re
import struct
from pathlib import Path

from .amb_net import fcs_ok, oc_sum

MASK32 = 0xFFFFFFFF
INCLUDE = Path(__file__).resolve().parents[2] / "rtl" / "include"


def _read_params(name, folder=INCLUDE):
    """Return the localparams of an include file as a name to integer map."""
    params = {}
    pattern = re.compile(r"localparam\s+(?:integer\s+)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for match in pattern.finditer((folder / name).read_text()):
        params[match.group(1)] = _param_value(match.group(2).strip(), params)
    return params


def _param_value(text, params):
    """A sized or plain number, or a sum or product of numbers and earlier names."""
    based = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F_]+)", text)
    if based:
        return int(based.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[based.group(1)])
    if re.fullmatch(r"[\d_]+", text):
        return int(text.replace("_", ""))
    expression = re.sub(r"[A-Za-z]\w*", lambda name: str(params[name.group(0)]), text)
    if not re.fullmatch(r"[\d_\s()+*-]+", expression):
        raise ValueError("localparam value %r is not understood" % text)
    return int(eval(expression.replace("_", ""), {"__builtins__": {}}))


# The gate-level checks point AMB_OE_SIZES at the copy of the sizes file that their netlist
# was synthesized from
DEFS = _read_params("amb_oe_defs.vh", Path(os.environ.get("AMB_OE_SIZES", INCLUDE)))
REGMAP = _read_params("amb_oe_regmap.vh")


def _prefixed(source, prefix):
    return {key[len(prefix):]: value for key, value in source.items() if key.startswith(prefix)}


REG = _prefixed(REGMAP, "AMB_OE_REG_")
CNT_INDEX = _prefixed(REGMAP, "AMB_OE_CNT_")
COUNTERS = [name for name, _ in sorted(CNT_INDEX.items(), key=lambda item: item[1])]
assert len(COUNTERS) == REGMAP["AMB_OE_COUNTERS"]

# Connection states
STATE = _prefixed(DEFS, "AMB_OE_ST_")
CLOSED, SYN_SENT, ESTABLISHED = STATE["CLOSED"], STATE["SYN_SENT"], STATE["ESTABLISHED"]
FIN_WAIT_1, FIN_WAIT_2, CLOSING = STATE["FIN_WAIT_1"], STATE["FIN_WAIT_2"], STATE["CLOSING"]
TIME_WAIT, CLOSE_WAIT, LAST_ACK = STATE["TIME_WAIT"], STATE["CLOSE_WAIT"], STATE["LAST_ACK"]
STATE_NAMES = {value: name for name, value in STATE.items()}
SYNCHRONIZED = (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2, CLOSING, TIME_WAIT, CLOSE_WAIT, LAST_ACK)
RECEIVING = (ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2)
ADMITTING = (ESTABLISHED, CLOSE_WAIT)
SENDING = (ESTABLISHED, CLOSE_WAIT, FIN_WAIT_1, LAST_ACK)

# Report reasons
RSN = _prefixed(DEFS, "AMB_OE_RSN_")
REASON_NAMES = {value: name for name, value in RSN.items()}
ACKED, CANCELLED, RESOLVE_TIMEOUT = RSN["ACKED"], RSN["CANCELLED"], RSN["RESOLVE_TIMEOUT"]
GATE_REJECTED, BEHIND_REJECT, ABORTED = (RSN["GATE_REJECTED"], RSN["BEHIND_REJECT"],
                                         RSN["ABORTED"])
DROP_STATE, DROP_LENGTH, DROP_BUFFER = RSN["DROP_STATE"], RSN["DROP_LENGTH"], RSN["DROP_BUFFER"]
DROP_DESC, DROP_SPEC_BUSY = RSN["DROP_DESC"], RSN["DROP_SPEC_BUSY"]
REMOVALS = (CANCELLED, RESOLVE_TIMEOUT, GATE_REJECTED, BEHIND_REJECT)
DROPS = (DROP_STATE, DROP_LENGTH, DROP_BUFFER, DROP_DESC, DROP_SPEC_BUSY)

# Commands
CMD = _prefixed(DEFS, "AMB_OE_CMD_")
CMD_WRITE, CMD_READ, CMD_OPEN = CMD["WRITE"], CMD["READ"], CMD["OPEN"]
CMD_CLOSE, CMD_ABORT = CMD["CLOSE"], CMD["ABORT"]

CONNS = DEFS["AMB_OE_CONNS"]
SLACK = DEFS["AMB_OE_MSG_SLACK"]
MSS_MAX = DEFS["AMB_OE_MSS_MAX"]
DEFAULT_PEER_MSS = 536
DELIVER_QUEUE_ROWS = 4
INIT_CYCLES = 1100
CMD_CYCLES = 4
HREP_DEPTH = DEFS["AMB_OE_HREP_DEPTH"]
GATE_QUEUE = DEFS["AMB_OE_GATE_QUEUE"]
RAW_RX_BYTES = 2048
HEADER_CYCLES = 16
TIMER_SCAN = 40
# Cycles from the model's edge of an event to the connection unit applying it: a received
# segment after its /T/, a rewind from amb_oe_accept, and a frame event around its /S/
SEGMENT_LAG = 16
REWIND_LAG = 18
FRAME_LEAD = 4
FRAME_LAG = 2
# The connection unit applies a segment some cycles after the model, and a probe owed on an
# idle transmitter needs a few cycles to reach /S/
PERSIST_LAG = 24
PROBE_IDLE = 12
# A frame is chosen and its header formed some cycles before its /S/, by a connection unit
# that applies a segment some cycles after the model, so the sender pointers it carries may
# be this old
CHOICE_LAG = 32
# Pointer histories reach back this far, enough for the longest probe look-back
HISTORY_CYCLES = 20000
# A probe may wait in class 3 for the bound and a few of the longest frames after its expiry
PROBE_WAIT = 4 * 400
IRQ_STATE = 1 << REGMAP["AMB_OE_IRQ_STATE"]
IRQ_ABORT = 1 << REGMAP["AMB_OE_IRQ_ABORT"]
IRQ_RAW_RX = 1 << REGMAP["AMB_OE_IRQ_RAW_RX"]
IRQ_HOST_REPORT = 1 << REGMAP["AMB_OE_IRQ_HOST_REPORT"]
STAGE_WORDS = REGMAP["AMB_OE_STAGE_WORDS"]
LIVE_WORDS = REGMAP["AMB_OE_LIVE_WORDS"]

# Store sizes and the equal split at reset
STORES = {
    "TXB": (DEFS["AMB_OE_TXB_ROWS"], DEFS["AMB_OE_TXB_LOG2_RESET"]),
    "MDESC": (DEFS["AMB_OE_MDESC"], DEFS["AMB_OE_MDESC_LOG2_RESET"]),
    "RXB": (DEFS["AMB_OE_RXB_ROWS"], DEFS["AMB_OE_RXB_LOG2_RESET"]),
    "RSEG": (DEFS["AMB_OE_RSEG"], DEFS["AMB_OE_RSEG_LOG2_RESET"]),
}
REGION_WORDS = {"TXB": 6, "MDESC": 7, "RXB": 8, "RSEG": 9}
REGION_BASE_BITS = {"TXB": 13, "MDESC": 10, "RXB": 13, "RSEG": 9}

# Configuration registers: mask, reset, lowest and highest accepted value
CONFIG = {
    "CTRL": (0x1, 0, None, None),
    "IRQ_MASK": (0xF, 0, None, None),
    "MAX_FRAME": (0x7FF, REGMAP["AMB_OE_MAX_FRAME_RESET"], 64, DEFS["AMB_OE_MAX_FRAME_LIMIT"]),
    "MSS": (0x7FF, REGMAP["AMB_OE_MSS_RESET"], 64, MSS_MAX),
    "TICK_PERIOD": (0xFFFF, REGMAP["AMB_OE_TICK_PERIOD_RESET"], 1, None),
    "RTO_INIT": (0xFFFF, REGMAP["AMB_OE_RTO_INIT_RESET"], 1, None),
    "RTO_MAX": (0xFFFF, REGMAP["AMB_OE_RTO_MAX_RESET"], None, None),
    "RETRY_LIMIT": (0xF, REGMAP["AMB_OE_RETRY_LIMIT_RESET"], 1, None),
    "PERSIST_TIME": (0xFFFF, REGMAP["AMB_OE_PERSIST_TIME_RESET"], 1, None),
    "TIME_WAIT": (0xFFFF, REGMAP["AMB_OE_TIME_WAIT_RESET"], 1, None),
    "GATE_WINDOW": (0xFF, REGMAP["AMB_OE_GATE_WINDOW_RESET"], None, None),
    "WAIT_BOUND": (0xFFF, REGMAP["AMB_OE_WAIT_BOUND_RESET"], None, None),
    "LOCAL_MAC_LO": (MASK32, 0, None, None),
    "LOCAL_MAC_HI": (0xFFFF, 0, None, None),
    "LOCAL_IP": (MASK32, 0, None, None),
    "CONN_SEL": (0xF, 0, None, None),
}
READ_ONLY = ("ID", "VERSION", "STATUS", "HMSG_STATUS", "HREP_POP", "HREP_STATUS",
             "RAW_TX_STATUS", "RAW_RX_DATA", "RAW_RX_INFO")
WRITE_ONLY = ("CNT_CLEAR", "CONN_CMD", "HMSG_DATA", "HMSG_SEND", "RAW_TX_DATA", "RAW_TX_SEND",
              "RAW_RX_DROP")


# Sequence arithmetic modulo 2^32
def seq_add(a, n):
    return (a + n) & MASK32


def seq_diff(a, b):
    """a - b as a signed distance."""
    d = (a - b) & MASK32
    return d - (1 << 32) if d >= 1 << 31 else d


def seq_lt(a, b):
    return 0 < ((b - a) & MASK32) < 1 << 31


def seq_le(a, b):
    return a == b or seq_lt(a, b)


def seq_min(a, b):
    return a if seq_le(a, b) else b


def rows_of(length):
    return (length + 7) // 8


def words_of(length):
    return (length + 3) // 4


class ModelError(AssertionError):
    """The engine did something the specification does not allow."""


class Message:
    """One message from its first beat to its report."""

    def __init__(self, number, conn, tag, length, payload, spec, group, sum_valid, sum_value,
                 host, edge):
        self.number = number
        self.conn = conn
        self.tag = tag
        self.length = length
        self.payload = bytes(payload)
        self.spec = spec
        self.group = group
        self.sum_valid = sum_valid
        self.sum_value = sum_value
        self.host = host
        self.edge = edge
        self.seq = None
        self.admitted = False
        self.reason = None
        self.end_edge = None
        self.resolved = not spec
        self.resolve_edge = None if spec else edge
        self.frames = []
        self.good_frames = 0
        self.late_edge = None
        self.early_end = False
        self.resend_due = False
        self.reported_edge = None
        self.presented_edge = None

    @property
    def rows(self):
        return rows_of(self.length)

    @property
    def end_seq(self):
        return seq_add(self.seq, self.length)

    @property
    def live(self):
        return self.admitted and self.reason is None

    @property
    def removed(self):
        return self.reason in REMOVALS

    def payload_ok(self):
        """The supplied sum agrees with the payload."""
        computed = oc_sum(self.payload)
        supplied = self.sum_value & 0xFFFF
        zero = (0x0000, 0xFFFF)
        return computed == supplied or (computed in zero and supplied in zero)

    def __repr__(self):
        return "msg%d(conn %d tag 0x%x len %d seq %s %s)" % (
            self.number, self.conn, self.tag, self.length,
            "-" if self.seq is None else "0x%x" % self.seq,
            "live" if self.reason is None else REASON_NAMES.get(self.reason, self.reason))


class Segment:
    """Received data committed in the receive buffer, delivered as one burst."""

    def __init__(self, seq, data, eos, edge):
        self.seq = seq
        self.data = bytes(data)
        self.eos = eos
        self.edge = edge
        self.started_edge = None
        self.delivered_edge = None

    @property
    def rows(self):
        return 0 if self.eos else rows_of(len(self.data))

    @property
    def end(self):
        """The first sequence number after the segment, the FIN counted at seq - 1."""
        return self.seq if self.eos else seq_add(self.seq, len(self.data))


class Stretch:
    """Edges over which the persist timer must run. base is its start, or its last probe."""

    def __init__(self, start, base):
        self.start = start
        self.end = None
        self.base = base
        self.flagged = False


class Conn:
    def __init__(self, index):
        self.index = index
        self.entry = [0] * 10
        self.entry[6] = (index << STORES["TXB"][1]) | (STORES["TXB"][1] << 16)
        self.entry[7] = (index << STORES["MDESC"][1]) | (STORES["MDESC"][1] << 16)
        self.entry[8] = (index << STORES["RXB"][1]) | (STORES["RXB"][1] << 16)
        self.entry[9] = (index << STORES["RSEG"][1]) | (STORES["RSEG"][1] << 16)
        self.state = CLOSED
        self.clear_live()

    def clear_live(self):
        self.snd_una = self.snd_ptr = self.snd_nxt = self.snd_max = 0
        self.snd_wnd = self.wl1 = self.wl2 = 0
        self.rcv_nxt = self.irs = 0
        self.peer_mss = DEFAULT_PEER_MSS
        self.rto = 0
        self.retries = 0
        self.dup_count = 0
        self.group = None
        self.held = collections.deque()
        self.messages = []
        self.syn_frames = 0
        self.fin_wanted = False
        self.fin_seq = None
        self.fin_frames = 0
        self.rst_due = False
        self.rst_seq = None
        self.rx_pending = collections.deque()
        self.rx_segments = []
        self.rx_stream = bytearray()
        self.rx_eos = False
        self.delivered = bytearray()
        self.rcv_history = []
        self.rows_history = []
        self.edge_history = []
        self.state_edge = 0
        self.open_edge = 0
        self.abort_edge = None
        self.timer = None
        self.timer_stop = None
        self.rto_high = 0
        self.go_backs = []
        self.controls = []
        self.ack_owed = None
        self.update_owed = None
        self.owed_log = []
        self.last_sent = None
        self.last_commit = None
        self.persist_log = []
        self.ptr_history = []
        self.nxt_history = []
        self.una_edge = 0
        self.airborne_dups = 0
        self.maybe_fast = None

    # Entry fields
    @property
    def peer_ip(self):
        return self.entry[0]

    @property
    def peer_port(self):
        return self.entry[1] & 0xFFFF

    @property
    def local_port(self):
        return self.entry[1] >> 16

    @property
    def peer_mac(self):
        return (self.entry[2] | ((self.entry[3] & 0xFFFF) << 32)).to_bytes(6, "little")

    @property
    def tci(self):
        return self.entry[3] >> 16

    @property
    def vlan(self):
        return bool(self.entry[4] & 1)

    @property
    def session(self):
        return (self.entry[4] >> 8) & 0x1F

    @property
    def iss(self):
        return self.entry[5]

    def region(self, name):
        word = self.entry[REGION_WORDS[name]]
        base = word & ((1 << REGION_BASE_BITS[name]) - 1)
        return base, 1 << ((word >> 16) & 0xF)

    @property
    def send_limit(self):
        return min(MSS_MAX, self.peer_mss)

    @property
    def rows_used(self):
        return sum(m.rows for m in self.held)

    @property
    def rx_rows_used(self):
        return sum(s.rows for s in self.rx_pending)

    def rcv_wnd(self):
        rows = self.region("RXB")[1]
        if len(self.rx_pending) >= self.region("RSEG")[1]:
            return 0
        return min(65535, 8 * (rows - self.rx_rows_used))

    @property
    def update_threshold(self):
        """T of the window update rule: the send limit or half the region's bytes."""
        return min(self.send_limit, 4 * self.region("RXB")[1])

    def message_at(self, seq):
        """The live message holding sequence number seq."""
        for m in self.messages:
            if m.live and seq_le(m.seq, seq) and seq_lt(seq, m.end_seq):
                return m
        return None


class RawFrame:
    def __init__(self, data, kind=None):
        self.data = bytes(data)
        self.kind = kind
        self.read = 0


def parse_frame(data):
    """Split a frame (FCS removed) into Ethernet, IPv4 and TCP fields, or None fields."""
    out = {"vlan": None, "ip": None, "tcp": None, "payload": b"", "ethertype": None}
    if len(data) < 14:
        return out
    out["dst"], out["src"] = data[0:6], data[6:12]
    offset = 12
    ethertype = struct.unpack_from("!H", data, offset)[0]
    if ethertype == 0x8100 and len(data) >= 18:
        out["vlan"] = struct.unpack_from("!H", data, 14)[0]
        ethertype = struct.unpack_from("!H", data, 16)[0]
        offset = 16
    out["ethertype"] = ethertype
    out["l3"] = offset + 2
    return out


class Timer:
    """A running retransmission timer, loaded at some edge from low to high with a count of
    ticks from ticks to ticks_high."""

    def __init__(self, low, high, ticks, ticks_high):
        self.low = low
        self.high = high
        self.ticks = ticks
        self.ticks_high = ticks_high


class GoBack:
    """A timeout or fast retransmit that set SND.PTR back at some edge from low to high and
    whose resend the model has not yet seen. sure is False for a timeout that may not have
    happened, which is counted in possible["RTO"] until its resend shows it."""

    def __init__(self, low, high, sure=True):
        self.low = low
        self.high = high
        self.sure = sure


class GateEntry:
    def __init__(self, session, seq, good, first_good, message, edge):
        self.conn = message.conn
        self.closed = False
        self.closed_edge = None
        self.session = session
        self.seq = seq
        self.good = good
        self.first_good = first_good
        self.message = message
        self.edge = edge


class OeModel:
    """The engine as a set of connections, message queues and counters, driven by the
    events seen at its ports. Every method takes the edge of its event, and events of
    one edge are applied in the order of Events that meet."""

    def __init__(self):
        self.numbers = 0
        self.reset(0)

    # Reset and registers
    def reset(self, edge):
        self.reset_edge = edge
        self.init_bound = edge + INIT_CYCLES
        self.init_done_edge = self.init_bound
        self.regs = {name: spec[1] for name, spec in CONFIG.items()}
        self.stage = [0] * 10
        self.conns = [Conn(c) for c in range(CONNS)]
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.possible = dict.fromkeys(COUNTERS, 0)
        self.read_doubt = {}
        self.irq_status = 0
        self.cmd_busy_until = None
        self.drop_queue = collections.deque()
        self.drop_reported = []
        self.host_reports = collections.deque()
        self.host_outstanding = []
        self.hmsg_words = []
        self.raw_tx_words = []
        self.raw_tx_pending = collections.deque()
        self.raw_rx = collections.deque()
        self.gate_queue = collections.deque()
        self.last_match = None
        self.messages = []
        self.errors = []
        self.last_tx_end = None
        self.tx_log = collections.deque(maxlen=64)

    def ready(self, edge):
        return edge >= self.init_done_edge

    def reg_write(self, edge, addr, value):
        """Apply an APB write at its access edge and return pslverr."""
        addr &= 0xFFFC
        value &= MASK32
        name = self.reg_name(addr)
        if name is None or name in READ_ONLY or re.fullmatch(r"(LIVE|CNT)\d+", name):
            return 1
        if name in CONFIG:
            mask, _, low, high = CONFIG[name]
            field = value & mask
            if (low is not None and field < low) or (high is not None and field > high):
                return 1
            self.regs[name] = field
            return 0
        if name == "IRQ_STATUS":
            self.irq_status &= ~(value & (IRQ_STATE | IRQ_ABORT))
            return 0
        if name.startswith("CONN_STAGE"):
            self.stage[(addr - REG["CONN_STAGE"]) // 4] = value
            return 0
        if name == "CNT_CLEAR":
            self._timers_to(edge)
            self.counters = dict.fromkeys(COUNTERS, 0)
            self.possible = dict.fromkeys(COUNTERS, 0)
            # A timeout counted before the clear still explains its resend
            for c in self.conns:
                for go in c.go_backs:
                    go.sure = True
            return 0
        if name == "CONN_CMD":
            return self.command(edge, value & 0xF, (value >> 8) & 7)
        if name == "HMSG_DATA":
            if len(self.hmsg_words) < DEFS["AMB_OE_HMSG_WORDS"]:
                self.hmsg_words.append(value)
            return 0
        if name == "HMSG_SEND":
            return self.host_send(edge, value & 0x7FF, (value >> 12) & 0xF, value >> 16)
        if name == "RAW_TX_DATA":
            if len(self.raw_tx_words) < DEFS["AMB_OE_RAW_WORDS"]:
                self.raw_tx_words.append(value)
            return 0
        if name == "RAW_TX_SEND":
            return self.raw_send(value & 0x7FF)
        if name == "RAW_RX_DROP":
            if self.raw_rx:
                self.raw_rx.popleft()
            return 0
        return 1

    def reg_name(self, addr):
        for name, base in REG.items():
            if base == addr and name != "CNT_BASE" and name != "CONN_STAGE" and name != "LIVE":
                return name
        offset = addr - REG["CONN_STAGE"]
        if 0 <= offset < 4 * STAGE_WORDS:
            return "CONN_STAGE%d" % (offset // 4)
        offset = addr - REG["LIVE"]
        if 0 <= offset < 4 * LIVE_WORDS:
            return "LIVE%d" % (offset // 4)
        offset = addr - REG["CNT_BASE"]
        if 0 <= offset < 4 * len(COUNTERS):
            return "CNT%d" % (offset // 4)
        return None

    def reg_read(self, edge, addr):
        """Return (value, pslverr, mask of the bits the model is sure of) for a read."""
        addr &= 0xFFFC
        name = self.reg_name(addr)
        if name is None or name in WRITE_ONLY:
            return 0, 1, MASK32
        if name == "ID":
            return REGMAP["AMB_OE_ID_VALUE"], 0, MASK32
        if name == "VERSION":
            return REGMAP["AMB_OE_VERSION_VALUE"], 0, MASK32
        if name in CONFIG:
            return self.regs[name], 0, MASK32
        if name == "STATUS":
            busy = self.cmd_busy_until is not None and edge <= self.cmd_busy_until
            mask = 0x1 if busy else 0x3
            if edge < self.init_bound:
                mask &= ~1
            done = edge >= self.init_bound or edge >= self.init_done_edge
            return int(done) | (int(busy) << 1), 0, mask
        if name == "IRQ_STATUS":
            return self.irq_value(), 0, MASK32
        if name.startswith("CONN_STAGE"):
            return self.stage[int(name[10:])], 0, MASK32
        if name.startswith("LIVE"):
            return self.live_word(edge, int(name[4:]))
        if name.startswith("CNT"):
            counter = COUNTERS[int(name[3:])]
            self._timers_to(edge)
            # A timer in the middle of its expiry window may have expired
            self.read_doubt = {"RTO": sum(1 for c in self.conns if c.timer is not None
                                          and self._expiry(c.timer)[0] <= edge)}
            if self.possible[counter] + self.read_doubt.get(counter, 0):
                return self.counters[counter] & MASK32, 0, 0
            return self.counters[counter] & MASK32, 0, MASK32
        if name == "HMSG_STATUS":
            return len(self.hmsg_words), 0, 0x3FF
        if name == "HREP_POP":
            return self.host_pop(edge), 0, MASK32
        if name == "HREP_STATUS":
            outstanding = sum(1 for m in self.host_outstanding if m.reason is None)
            return len(self.host_reports) | (outstanding << 8), 0, MASK32
        if name == "RAW_TX_STATUS":
            return len(self.raw_tx_words) | (int(bool(self.raw_tx_pending)) << 16), 0, 0x3FF
        if name == "RAW_RX_INFO":
            if not self.raw_rx:
                return 0, 0, MASK32
            head = self.raw_rx[0]
            return (len(head.data) | (head.kind << 16) | (1 << 31)), 0, MASK32
        if name == "RAW_RX_DATA":
            if not self.raw_rx:
                return 0, 0, MASK32
            head = self.raw_rx[0]
            word = head.data[head.read:head.read + 4]
            head.read += 4
            if head.read >= len(head.data):
                self.raw_rx.popleft()
            return int.from_bytes(word.ljust(4, b"\0"), "little"), 0, MASK32
        return 0, 1, MASK32

    def irq_value(self):
        value = self.irq_status & (IRQ_STATE | IRQ_ABORT)
        if self.raw_rx:
            value |= IRQ_RAW_RX
        if self.host_reports:
            value |= IRQ_HOST_REPORT
        return value

    def irq_level(self):
        return int(bool(self.irq_value() & self.regs["IRQ_MASK"]))

    def live_word(self, edge, word):
        c = self.conns[self.regs["CONN_SEL"]]
        values = [c.state, c.snd_una, c.snd_ptr, c.snd_nxt, c.snd_max, c.snd_wnd, c.rcv_nxt,
                  c.rcv_wnd(), c.irs, c.peer_mss, c.rto, c.retries]
        # Our pointer and maximum are estimates from the frames seen, the window moves with
        # delivery, and the timeout with expiries the model learns late
        sure = {0, 1, 3, 5, 6, 8, 9}
        return values[word] & MASK32, 0, MASK32 if word in sure else 0

    def count(self, name, n=1):
        self.counters[name] = (self.counters[name] + n) & MASK32

    def set_state(self, c, state, edge):
        if c.state != state:
            c.state = state
            c.state_edge = edge
            self.irq_status |= IRQ_STATE
        if state == CLOSED:
            c.ack_owed = c.update_owed = None

    # Commands
    def command(self, edge, conn, cmd):
        if self.cmd_busy_until is not None and edge <= self.cmd_busy_until:
            return 1
        c = self.conns[conn]
        self._timers_to(edge)
        refused = self._command(edge, c, cmd)
        if not refused:
            self.cmd_busy_until = edge + CMD_CYCLES
        self._persist_update(edge)
        return int(refused)

    def cmd_done(self, edge):
        """STATUS showed CMD_BUSY clear at edge."""
        if self.cmd_busy_until is not None and edge <= self.cmd_busy_until:
            self.cmd_busy_until = edge - 1

    def _command(self, edge, c, cmd):
        if cmd == CMD_WRITE:
            if c.state != CLOSED or c.held or c.rx_pending:
                return True
            for name, (size, _) in STORES.items():
                word = self.stage[REGION_WORDS[name]]
                base = word & ((1 << REGION_BASE_BITS[name]) - 1)
                rsize = 1 << ((word >> 16) & 0xF)
                if base % rsize or base + rsize > size:
                    return True
            c.entry = list(self.stage)
            return False
        if cmd == CMD_READ:
            self.stage = list(c.entry)
            return False
        if cmd == CMD_OPEN:
            if c.state != CLOSED:
                return True
            # Reports and received data of an earlier life are still owed
            kept = (c.entry, c.held, c.messages, c.rx_pending, c.delivered, c.rows_history)
            c.clear_live()
            c.entry, c.held, c.messages, c.rx_pending, c.delivered, c.rows_history = kept
            c.rx_segments = []
            c.snd_una = c.snd_max = c.iss
            c.snd_nxt = c.snd_ptr = seq_add(c.iss, 1)
            c.rto = c.rto_high = self.regs["RTO_INIT"]
            c.open_edge = edge
            c.edge_history = [(edge, c.snd_una)]
            self.set_state(c, SYN_SENT, edge)
            return False
        if cmd == CMD_CLOSE:
            if c.state == ESTABLISHED:
                self.set_state(c, FIN_WAIT_1, edge)
            elif c.state == CLOSE_WAIT:
                self.set_state(c, LAST_ACK, edge)
            else:
                return True
            c.fin_wanted = True
            return False
        if cmd == CMD_ABORT:
            if c.state == CLOSED:
                return True
            self.abort(c, edge, send_rst=True)
            return False
        return True

    def abort(self, c, edge, send_rst):
        self._timer_stop(c, edge, SEGMENT_LAG)
        for m in c.messages:
            if m.live:
                self._end(m, ABORTED, edge)
        c.group = None
        c.abort_edge = edge
        c.ack_owed = c.update_owed = None
        if send_rst:
            c.rst_due = True
            c.rst_seq = c.snd_max
        self.count("ABORTS")
        self.irq_status |= IRQ_ABORT
        self.set_state(c, CLOSED, edge)

    # Admission
    def first_beat(self, edge, conn, length, tag, payload=b"", spec=False, group=0,
                   sum_valid=False, sum_value=0, host=False):
        """Admit or drop a message at the edge its first beat is taken."""
        self.numbers += 1
        m = Message(self.numbers, conn, tag, length, payload, spec, group, sum_valid,
                    sum_value, host, edge)
        self.messages.append(m)
        c = self.conns[conn]
        if c.state not in ADMITTING:
            reason = DROP_STATE
        elif length == 0 or length > c.send_limit:
            reason = DROP_LENGTH
        elif c.group is not None and not (spec and group == c.group):
            reason = DROP_SPEC_BUSY
        elif len(c.held) >= c.region("MDESC")[1]:
            reason = DROP_DESC
        elif c.region("TXB")[1] - c.rows_used < rows_of(length):
            reason = DROP_BUFFER
        else:
            reason = None
        if reason is not None:
            m.reason = reason
            m.end_edge = edge
            self.count(REASON_NAMES[reason])
            if host:
                self.host_reports.append(m)
            else:
                self.drop_queue.append(m)
            return m
        m.admitted = True
        m.seq = c.snd_nxt
        c.snd_nxt = seq_add(c.snd_nxt, length)
        c.held.append(m)
        c.messages.append(m)
        if spec:
            c.group = group
        if host:
            self.host_outstanding.append(m)
        self._persist_update(edge)
        return m

    def payload_done(self, m, payload, late_edge=None, early_end=False):
        """The payload as the engine holds it once the last word is in."""
        m.payload = bytes(payload)[:m.length].ljust(m.length, b"\0")
        m.late_edge = late_edge
        m.early_end = early_end

    # Resolves, timeouts and rewinds
    def resolve(self, edge, group, commit):
        self._timers_to(edge)
        covered = []
        for c in self.conns:
            if c.group != group:
                continue
            group_msgs = [m for m in c.messages if m.live and m.spec and m.group == group
                          and not m.resolved]
            c.group = None
            if commit:
                for m in group_msgs:
                    m.resolved = True
                    m.resolve_edge = edge
            else:
                self._remove(c, group_msgs, CANCELLED, edge)
                self.count("CANCELLED", len(group_msgs))
            covered += group_msgs
        self._persist_update(edge)
        return covered

    @staticmethod
    def timed_out(c, edge, group):
        """Messages of group on c that a resolve timeout at edge covers: those admitted by
        then and not resolved by then, also when a later resolve has been applied."""
        return [m for m in c.messages if m.admitted and m.spec and m.group == group
                and m.edge <= edge
                and ((m.reason is None and (not m.resolved or m.resolve_edge > edge))
                     or (m.reason == CANCELLED and m.end_edge > edge))]

    def resolve_timeout(self, edge, group):
        """A frame of group reached MAX_FRAME at edge. The model applies it once the frame
        has ended, so a resolve of the group after edge and admissions after edge may
        already be applied. The resolve came too late and changes nothing, and the later
        admissions are not covered and take their sequence numbers after the rewind."""
        covered = []
        for c in self.conns:
            msgs = self.timed_out(c, edge, group)
            if not msgs:
                continue
            cancelled = [m for m in msgs if m.reason == CANCELLED]
            for m in cancelled:
                m.reason = RESOLVE_TIMEOUT
                m.end_edge = edge
            self.count("CANCELLED", -len(cancelled))
            later = [m for m in c.messages if m.live and m.edge > edge]
            first = msgs[0].seq
            for m in msgs:
                m.resolved = False
            self._remove(c, [m for m in msgs if m.reason is None], RESOLVE_TIMEOUT, edge)
            c.snd_nxt = first
            for m in later:
                m.seq = c.snd_nxt
                c.snd_nxt = seq_add(c.snd_nxt, m.length)
            c.snd_ptr = seq_min(c.snd_ptr, first)
            c.snd_max = seq_min(c.snd_max, first)
            self._timer_moved(c, edge, REWIND_LAG, restart=False)
            reopened = [m for m in later if m.spec and m.group == group and not m.resolved]
            if reopened:
                c.group = group
            elif c.group == group:
                c.group = None
            self.count("RESOLVE_TIMEOUT", len(msgs))
            covered += msgs
        self._persist_update(edge)
        return covered

    def _end(self, m, reason, edge):
        if m.reason is None:
            m.reason = reason
            m.end_edge = edge
            if m.host:
                self.host_reports.append(m)

    def _remove(self, c, msgs, reason, edge, first_reason=None):
        if not msgs:
            return
        first = msgs[0].seq
        for i, m in enumerate(msgs):
            self._end(m, first_reason if i == 0 and first_reason is not None else reason, edge)
        c.snd_nxt = first
        c.snd_ptr = seq_min(c.snd_ptr, first)
        c.snd_max = seq_min(c.snd_max, first)
        self._timer_moved(c, edge, REWIND_LAG, restart=False)

    def gate_reject(self, edge, session, seq, tcp=True):
        """Return 'rewind', 'ignored' or None for a reject beat taken at edge, and leave
        the queue entry it matched in last_match."""
        self.last_match = None
        if not self.ready(edge) or not tcp or not self.regs["CTRL"] & 1:
            return None
        self._timers_to(edge)
        window = self.regs["GATE_WINDOW"]
        while self.gate_queue and self.gate_queue[0].edge + window <= edge:
            self.gate_queue.popleft()
        match = next((e for e in self.gate_queue if e.session == session and e.seq == seq
                      and not e.closed), None)
        self.last_match = match
        if match is not None:
            match.closed = True
            match.closed_edge = edge
            # The rejected frame never reached the peer, so neither did its acknowledgement
            self.owe_ack(self.conns[match.conn], edge)
        if match is None or not match.first_good or not match.message.live:
            self.count("GATE_IGNORED")
            return "ignored"
        m = match.message
        c = self.conns[m.conn]
        behind = [x for x in c.messages if x.live and x.number >= m.number]
        c.group = None
        self._remove(c, behind, BEHIND_REJECT, edge, first_reason=GATE_REJECTED)
        self.count("GATE_REJECT")
        self._persist_update(edge)
        return "rewind"

    # Host messages and raw frames
    def host_send(self, edge, length, conn, tag):
        outstanding = sum(1 for m in self.host_outstanding if m.reason is None)
        if len(self.hmsg_words) < words_of(length) or \
                outstanding + len(self.host_reports) + 1 >= HREP_DEPTH:
            return 1
        data = b"".join(w.to_bytes(4, "little") for w in self.hmsg_words)[:length]
        self.hmsg_words = []
        self.first_beat(edge, conn, length, tag, payload=data, host=True)
        self.host_outstanding = [x for x in self.host_outstanding if x.reason is None]
        return 0

    def host_pop(self, edge):
        if not self.host_reports:
            return 0
        m = self.host_reports.popleft()
        m.reported_edge = edge
        c = self.conns[m.conn]
        if m in c.held:
            c.held.remove(m)
        return (m.tag | (m.conn << 16) | (m.reason << 20) | (1 << 31)) & MASK32

    def raw_send(self, length):
        if self.raw_tx_pending or len(self.raw_tx_words) < words_of(length) \
                or not 14 <= length <= 1518:
            return 1
        count = words_of(length)
        data = b"".join(w.to_bytes(4, "little") for w in self.raw_tx_words[:count])[:length]
        self.raw_tx_words = self.raw_tx_words[count:]
        self.raw_tx_pending.append(data)
        return 0

    # Reports
    def take_report(self, edge, presented, conn, tag, reason):
        """A report taken on the port. Return the message it must be, and free its room."""
        if reason in DROPS:
            if not self.drop_queue:
                raise ModelError("drop report conn %d tag 0x%x %s with no drop pending" % (
                    conn, tag, REASON_NAMES.get(reason, reason)))
            m = self.drop_queue.popleft()
        else:
            c = self.conns[conn]
            source = [x for x in c.held if not x.host]
            if not source:
                raise ModelError("report conn %d tag 0x%x %s with no message held" % (
                    conn, tag, REASON_NAMES.get(reason, reason)))
            m = source[0]
            c.held.remove(m)
        m.reported_edge = edge
        m.presented_edge = presented
        return m

    def check_report(self, m, conn, tag, reason):
        """Compare a taken report with its message once the model has seen its end."""
        problems = []
        what = "report (conn %d tag 0x%x %s)" % (conn, tag, REASON_NAMES.get(reason, reason))
        if (m.conn, m.tag) != (conn, tag):
            problems.append("%s out of order, expected %r" % (what, m))
        if m.reason is None:
            problems.append("%s for %r, which has not ended" % (what, m))
        elif m.reason != reason:
            problems.append("%s for %r, model reason %s" % (
                what, m, REASON_NAMES.get(m.reason, m.reason)))
        elif m.end_edge is not None and m.presented_edge is not None \
                and m.presented_edge < m.end_edge:
            problems.append("%s presented at edge %d before its end at %d" % (
                what, m.presented_edge, m.end_edge))
        if m.reason is not None and m.reason not in DROPS:
            # Drops before the admission, and drops before the ending event, report first
            for d in self.messages:
                if d.reason in DROPS and not d.host and d.edge < m.end_edge - 2 \
                        and (d.presented_edge is None or d.presented_edge > m.presented_edge):
                    problems.append("%s came before the drop report of %r" % (what, d))
                    break
        return problems

    def unreported(self):
        """Messages that ended but whose report was never taken."""
        return [m for m in self.messages if m.reported_edge is None
                and (m.admitted or m.reason in DROPS)]

    # Transmit frames seen on the wire
    def find_conn(self, ip_dst, dport, sport):
        """The connection a transmitted frame belongs to, an open one first."""
        found = [c for c in self.conns
                 if (c.peer_ip, c.peer_port, c.local_port) == (ip_dst, dport, sport)]
        active = [c for c in found if c.state != CLOSED or c.rst_due]
        return (active or found or [None])[0]

    def expected_stream(self, conn):
        """The byte stream the peer must have, from ISS + 1: every message not removed."""
        c = self.conns[conn]
        out = bytearray()
        since = c.open_edge
        for m in sorted((m for m in c.messages if m.admitted and not m.removed
                         and m.edge >= since),
                        key=lambda m: seq_diff(m.seq, c.iss)):
            out += m.payload
        return bytes(out)

    def stream_message(self, conn, seq, payload):
        """The message a good segment must be: whole, not removed, with its payload."""
        c = self.conns[conn]
        since = c.open_edge
        for m in reversed(c.messages):
            if m.admitted and m.seq == seq and not m.removed and m.payload == payload \
                    and m.edge >= since:
                return m
        return None

    def tx_frame(self, start, fcs_edge, end, body, good):
        """Check a frame seen on the transmit port and apply it. body is every byte from the
        destination address up to the FCS. Return a list of problems."""
        self._timers_to(end + 1)
        first = self.reset_edge if self.last_tx_end is None else self.last_tx_end + 1
        problems = self._persist_gap(first, start - 1)
        self.last_tx_end = end
        problems += self._tx_frame(start, fcs_edge, end, body, good)
        self.tx_log.append((start, end))
        self._persist_update(end + 1)
        return problems

    def busy_since(self, start):
        """First edge of the run of frames that kept the transmit port busy up to edge
        start, or start when it was idle just before."""
        begin = start
        for first, last in reversed(self.tx_log):
            if last + PROBE_IDLE < begin:
                break
            begin = min(begin, first)
        return begin

    def _tx_frame(self, start, fcs_edge, end, body, good):
        problems = []
        eth = parse_frame(body)
        frame_len = len(body) + 4
        if len(body) < 60:
            problems.append("frame of %d bytes before the FCS" % len(body))
        c = None
        if eth["ethertype"] == 0x0800 and len(body) >= eth["l3"] + 40 \
                and body[eth["l3"] + 9] == 6:
            l3 = eth["l3"]
            ip_dst = struct.unpack_from("!I", body, l3 + 16)[0]
            sport, dport = struct.unpack_from("!HH", body, l3 + 20)
            c = self.find_conn(ip_dst, dport, sport)
        if c is None:
            return problems + self.tx_raw_frame(body, good)
        l3 = eth["l3"]
        ip = body[l3:]
        total = struct.unpack_from("!H", ip, 2)[0]
        tcp = ip[20:total]
        seq, ack = struct.unpack_from("!II", tcp, 4)
        offset, flag_byte, window, checksum, urgent = struct.unpack_from("!BBHHH", tcp, 12)
        payload = bytes(tcp[4 * (offset >> 4):])
        where = "conn %d frame at edge %d" % (c.index, start)

        # Ethernet and IPv4
        local_mac = (self.regs["LOCAL_MAC_LO"] | (self.regs["LOCAL_MAC_HI"] << 32))
        if eth["dst"] != c.peer_mac or eth["src"] != local_mac.to_bytes(6, "little"):
            problems.append("%s: addresses %s %s" % (where, eth["dst"].hex(), eth["src"].hex()))
        if (eth["vlan"] is not None) != c.vlan or (c.vlan and eth["vlan"] != c.tci):
            problems.append("%s: VLAN tag %s, entry %s" % (where, eth["vlan"], c.vlan))
        header = struct.unpack_from("!BBHHHBBHII", ip, 0)
        want = (0x45, 0, total, 0, 0x4000, 64, 6, header[7], self.regs["LOCAL_IP"], c.peer_ip)
        if header != want or oc_sum(ip[:20]) != 0xFFFF:
            problems.append("%s: IPv4 header %s" % (where, ip[:20].hex()))
        if any(body[l3 + total:]):
            problems.append("%s: padding not zero" % where)
        if frame_len > self.regs["MAX_FRAME"]:
            problems.append("%s: %d bytes, over MAX_FRAME" % (where, frame_len))

        # TCP header
        syn = flag_byte == 0x02
        pseudo = struct.pack("!IIBBH", self.regs["LOCAL_IP"], c.peer_ip, 0, 6, len(tcp))
        if urgent or (offset >> 4) != (6 if syn else 5):
            problems.append("%s: data offset %d, urgent %d" % (where, offset >> 4, urgent))
        if good and oc_sum(pseudo + tcp) != 0xFFFF:
            problems.append("%s: TCP checksum" % where)
        if syn:
            if ack != 0 or tcp[20:24] != struct.pack("!BBH", 2, 4, self.regs["MSS"]):
                problems.append("%s: SYN ack 0x%x option %s" % (where, ack, tcp[20:24].hex()))
        elif c.rcv_history:
            if ack not in self.rcv_nxt_values(c, start):
                problems.append("%s: ack 0x%x, RCV.NXT 0x%x" % (where, ack, c.rcv_nxt))
            low, high = self.rcv_wnd_bounds(c, start, ack)
            if not low <= window <= high:
                problems.append("%s: window %d outside %d to %d" % (where, window, low, high))
            if good:
                self.settle(c, start, ack, window)

        # Segment kinds
        if payload or flag_byte == 0x18:
            if flag_byte != 0x18:
                problems.append("%s: data flags 0x%02x" % (where, flag_byte))
            spec_held = any(m.spec and m.seq == seq for m in c.messages)
            if frame_len != max(64, l3 + total + 4) and not spec_held:
                problems.append("%s: %d bytes for a %d byte packet" % (where, frame_len, total))
            # A frame that reaches MAX_FRAME times its group out at the edge before its FCS
            # starts, and the model learns of it only now
            timeout_edge = fcs_edge - 1
            held = [m for m in c.messages if m.spec and m.seq == seq
                    and m in self.timed_out(c, timeout_edge, m.group)]
            if held and frame_len == self.regs["MAX_FRAME"] and not good:
                self.resolve_timeout(timeout_edge, held[-1].group)
            right = self.right_edge(c, start)
            end_seq = seq_add(seq, len(payload))
            if right is not None and seq_lt(right, end_seq):
                problems.append("%s: data to 0x%x past the window edge 0x%x" % (
                    where, end_seq, right))
            problems += self.tx_data_frame(c, seq, payload, good, start, fcs_edge, end)
            return problems
        if frame_len != max(64, l3 + total + 4):
            problems.append("%s: control frame of %d bytes" % (where, frame_len))
        kind = {0x02: "SYN", 0x11: "FIN", 0x14: "RST", 0x10: "ACK"}.get(flag_byte)
        if kind is None:
            problems.append("%s: flags 0x%02x" % (where, flag_byte))
            kind = "ACK"
        if not good and c.abort_edge is None:
            problems.append("%s: %s left poisoned" % (where, kind))
        # A segment carries SND.PTR or SND.NXT as they stood when its header was formed,
        # which may be before a rewind that the model has already applied
        nxt = self.highest(self.values_between(c.nxt_history, start - CHOICE_LAG,
                                               start + HEADER_CYCLES) + [c.snd_nxt])
        if kind == "ACK" and not (seq_le(seq_add(c.snd_una, MASK32), seq)
                                  and seq_le(seq, seq_add(nxt, 1))):
            problems.append("%s: ACK seq 0x%x outside SND.UNA 0x%x to SND.NXT 0x%x" % (
                where, seq, c.snd_una, nxt))
        if not good:
            self.count("TX_POISONED")
        return problems + self.tx_control_frame(c, kind, seq, start)

    # Pointer histories
    @staticmethod
    def _record(history, edge, value):
        """Note that a pointer took value at edge, and forget what is too old to matter."""
        if history and history[-1][0] <= edge and history[-1][1] == value:
            return
        bisect.insort(history, (edge, value), key=lambda entry: entry[0])
        while len(history) > 1 and history[1][0] < edge - HISTORY_CYCLES:
            history.pop(0)

    @staticmethod
    def held_between(history, first, last):
        """(edge, value) of every value a pointer held at some edge from first to last,
        with the edge at which it took that value."""
        found = []
        for edge, value in history:
            if edge <= first:
                found = [(edge, value)]
            elif edge <= last:
                found.append((edge, value))
        return found

    def values_between(self, history, first, last):
        return [value for _, value in self.held_between(history, first, last)]

    @staticmethod
    def highest(values):
        best = values[0]
        for value in values[1:]:
            if seq_lt(best, value):
                best = value
        return best

    def tx_raw_frame(self, body, good):
        self.count("TX_FRAMES")
        self.count("TX_RAW")
        if not self.raw_tx_pending:
            return ["frame %s matches no connection and no raw frame" % body[:54].hex()]
        data = self.raw_tx_pending.popleft()
        want = data.ljust(60, b"\0")
        problems = []
        if body != want:
            problems.append("raw frame %s, expected %s" % (body.hex(), want.hex()))
        if not good:
            problems.append("raw frame left poisoned")
        return problems

    def tx_data_frame(self, c, seq, payload, good, start, fcs_edge, end):
        """Check a data frame and apply it. Return a list of problems."""
        problems = []
        cands = [m for m in c.messages if m.seq == seq and m.edge <= start + 2]
        if not cands:
            return ["data frame seq 0x%x len %d on conn %d matches no message" % (
                seq, len(payload), c.index)]
        live = [m for m in cands if m.live or m.reason == ACKED or m.reason == ABORTED]
        removed = [m for m in cands if m.removed and start <= m.end_edge + 3]
        m = None
        if good:
            m = next((x for x in reversed(live) if x.payload == payload), None)
            if m is None:
                m = next((x for x in reversed(removed) if x.payload == payload), None)
        if m is None:
            # A poisoned frame may belong to a removed message whose sequence numbers a
            # new one has already taken, so its length decides
            sized = [x for x in live + removed if x.length == len(payload)]
            m = (sized or live or removed or cands)[-1]
        if len(payload) != m.length:
            problems.append("data frame of %r has %d bytes" % (m, len(payload)))
        first = not m.frames
        if first:
            behind = [x for x in c.held if x.live and x.number < m.number
                      and (not x.frames or x.resend_due)]
            if behind:
                problems.append("%r sent before %r, which is ahead of it in the stream" % (
                    m, behind[0]))
        m.frames.append((start, fcs_edge, good))

        # With the gate on, a frame waits behind every open queue entry of its connection at
        # or after its own sequence number
        if self.regs["CTRL"] & 1:
            window = self.regs["GATE_WINDOW"]
            blocking = [e for e in self.gate_queue if e.conn == c.index and not e.closed
                        and e.edge + 2 < start < e.edge + window - 2 and seq_le(seq, e.seq)]
            if blocking:
                problems.append("%r started at edge %d behind the open gate entry of 0x%x "
                                "from edge %d" % (m, start, blocking[0].seq, blocking[0].edge))

        # What the FCS must be
        want = "good"
        cut_through = first and m.sum_valid and not m.host
        if m.removed or m.reason == ABORTED:
            n = m.end_edge
            if start > n + 3:
                problems.append("%r started at edge %d, after its removal at %d" % (
                    m, start, n))
            want = "poisoned" if fcs_edge >= n + 3 else "either"
        elif m.spec and (m.resolve_edge is None or m.resolve_edge > fcs_edge):
            problems.append("%r sent its FCS at edge %d unresolved" % (m, fcs_edge))
        elif cut_through and m.late_edge is not None and start < m.late_edge:
            want = "poisoned"
            if not good:
                self.count("UNDERRUN")
                m.resend_due = True
        elif cut_through and not m.payload_ok():
            want = "poisoned"
            if not good:
                self.count("SUM_MISMATCH")
                m.resend_due = True
        elif m.reason == ACKED:
            freed = m.end_edge if m.host else m.reported_edge
            if freed is not None and freed <= end:
                want = "either"
        if want == "good" and not good:
            problems.append("%r left poisoned at edge %d" % (m, fcs_edge))
        if want == "poisoned" and good:
            problems.append("%r left with a good FCS at edge %d" % (m, fcs_edge))
        if good and m.payload != payload:
            problems.append("%r sent a payload that differs" % m)

        # Counters and the send pointer
        self.count("TX_FRAMES")
        self.count("TX_DATA" if first else "TX_RESEND")
        if not good:
            self.count("TX_POISONED")
        # A resend that does not continue from SND.PTR shows a go-back
        live_at_start = m.live or (m.reason == ACKED and m.end_edge > start)
        rewound = not first and live_at_start and not m.resend_due \
            and not self._continues(c, m, start)
        self._go_back_seen(c, start, rewound)
        if good:
            m.resend_due = False
            m.good_frames += 1
        if m.live and (good or want != "poisoned"):
            c.snd_ptr = m.end_seq
            if seq_lt(c.snd_max, m.end_seq):
                c.snd_max = m.end_seq
            if c.timer is None and seq_lt(c.snd_una, c.snd_max):
                self._timer_armed(c, start)
        elif rewound and seq_lt(c.snd_una, c.snd_ptr):
            # The model learns of a go-back only now, so an acknowledgement of m that came
            # during the frame did not move SND.PTR, which the go-back had put behind it
            c.snd_ptr = m.end_seq if seq_lt(c.snd_una, m.end_seq) else c.snd_una
            if c.una_edge > start and c.snd_ptr == c.snd_una:
                self._record(c.ptr_history, c.una_edge, c.snd_una)
        # The engine moved SND.PTR when it chose the frame
        if m.end_edge is None or m.end_edge > start:
            self._record(c.ptr_history, start, m.end_seq)

        # Gate frame queue
        if self.regs["CTRL"] & 1:
            self.gate_queue.append(GateEntry(c.session, seq, good,
                                             good and m.good_frames == 1, m, end))
            while len(self.gate_queue) > GATE_QUEUE:
                self.gate_queue.popleft()
        return problems

    def _continues(self, c, m, start):
        """Whether a resend of m continues from SND.PTR as it stood when the frame was
        chosen, that is, m held SND.PTR then. The frame was chosen after the one before it
        on the port started. A partial acknowledgement can leave SND.PTR inside m, and m
        then goes again whole."""
        chosen = start - CHOICE_LAG
        if self.tx_log:
            chosen = max(chosen, self.tx_log[-1][0])
        return m.seq == c.snd_ptr or any(
            seq_le(m.seq, value) and seq_lt(value, m.end_seq)
            for value in self.values_between(c.ptr_history, chosen, start))

    # Retransmission timer and go-backs
    def _expiry(self, timer):
        """Earliest and latest edge of a timer's expiry."""
        period = self.regs["TICK_PERIOD"]
        return (timer.low + timer.ticks * period,
                timer.high + (timer.ticks_high + 1) * period + TIMER_SCAN)

    def _timers_to(self, edge):
        """Take every timeout that has certainly happened before edge."""
        for c in self.conns:
            while c.timer is not None:
                low, high = self._expiry(c.timer)
                if high >= edge:
                    break
                self._expired(c, low, high)

    def _expired(self, c, low, high):
        """A retransmission timeout at some edge from low to high. Return whether it counted
        and set SND.PTR back."""
        c.timer = None
        if c.retries >= self.regs["RETRY_LIMIT"]:
            self.abort(c, low, send_rst=True)
            return False
        self.count("RTO")
        c.retries += 1
        c.rto = min(2 * c.rto, self.regs["RTO_MAX"])
        c.rto_high = min(2 * c.rto_high, self.regs["RTO_MAX"])
        c.go_backs.append(GoBack(low, high))
        c.timer = Timer(low, high, c.rto, c.rto_high)
        return True

    def _timer_armed(self, c, start):
        """A frame that started at edge start moved SND.MAX past SND.UNA with no timer
        running. An acknowledgement that the model saw stop the timer while the frame was
        on its way restarted it in the engine instead. A rewind does not, because it
        leaves that frame's message in flight."""
        low, high = start - FRAME_LEAD, start + FRAME_LAG
        if c.timer_stop is not None and c.timer_stop[1] > low:
            low, high = max(low, c.timer_stop[0]), max(high, c.timer_stop[1])
        c.timer = Timer(low, high, c.rto, c.rto_high)

    def _timer_moved(self, c, edge, lag, restart=True):
        """SND.UNA or SND.MAX moved at edge, and the connection unit applies it within lag
        cycles. An acknowledgement that moves SND.UNA restarts the timer, and the timer
        stops when nothing is left in flight."""
        running = c.state != CLOSED and seq_lt(c.snd_una, c.snd_max)
        if running and not restart:
            return
        self._timer_stop(c, edge, lag, doubled=not restart)
        if restart:
            c.timer_stop = (edge, edge + lag)
        if running:
            c.timer = Timer(edge, edge + lag, c.rto, c.rto_high)

    def _timer_stop(self, c, edge, lag, doubled=True):
        """The timer stops within lag cycles of edge. doubled says that a timeout just
        before would leave the timeout doubled, which an acknowledgement resets."""
        if c.timer is not None:
            low, high = self._expiry(c.timer)
            if low <= edge + lag:
                # It may have expired first, and only a resend can tell
                self.possible["RTO"] += 1
                c.go_backs.append(GoBack(low, min(high, edge + lag), sure=False))
                if doubled:
                    c.rto_high = min(2 * c.rto_high, self.regs["RTO_MAX"])
        c.timer = None
        c.timer_stop = None

    def _go_back_seen(self, c, start, rewound):
        """A data frame, SYN or FIN of c started at edge start. A rewound one is the resend
        of a go-back, and any one chosen after a go-back settles it."""
        after = [go for go in c.go_backs if start <= go.high + FRAME_LEAD + FRAME_LAG]
        if not rewound:
            c.go_backs = after
            return
        # A go-back that may have come after the frame was chosen needs a resend of its own,
        # unless none came before
        before = [go for go in c.go_backs if go not in after]
        if not before:
            before = [go for go in after if go.low <= start][:1]
        c.go_backs = [go for go in c.go_backs if go not in before]
        if any(go.sure for go in before):
            return
        if c.timer is not None and self._expiry(c.timer)[0] <= start:
            low, high = self._expiry(c.timer)
            if self._expired(c, low, min(high, start)):
                c.go_backs.pop()
        elif before:
            # A timeout that may have happened before an acknowledgement did
            self.possible["RTO"] = max(0, self.possible["RTO"] - 1)
            self.count("RTO")
            c.retries += 1
        elif c.maybe_fast is not None and c.maybe_fast <= start:
            # Duplicates that met a frame on the wire may have made it either
            self.possible["RTO"] += 1
            self.possible["FAST_RETRANSMIT"] += 1
            c.maybe_fast = None
        else:
            self.timeout_seen(c, start)

    def timeout_seen(self, c, edge):
        """A go-back shown by a resend at edge that no timeout or fast retransmit the model
        knows of explains, so a timeout the model did not see coming."""
        self.count("RTO")
        c.retries += 1
        c.rto = min(2 * c.rto, self.regs["RTO_MAX"])
        c.rto_high = min(2 * c.rto_high, self.regs["RTO_MAX"])
        if c.timer is not None:
            c.timer = Timer(edge - CHOICE_LAG, edge, c.rto, c.rto_high)

    def tx_control_frame(self, c, kind, seq, start):
        problems = []
        c.controls.append((kind, seq, start))
        self.count("TX_FRAMES")
        self.count("TX_CONTROL")
        if kind == "SYN":
            if seq != c.iss:
                problems.append("SYN seq 0x%x, ISS 0x%x" % (seq, c.iss))
            c.syn_frames += 1
            self._go_back_seen(c, start, c.syn_frames > 1)
            if c.state == SYN_SENT:
                c.snd_max = seq_add(c.iss, 1)
                if c.timer is None:
                    self._timer_armed(c, start)
        elif kind == "FIN":
            if not c.fin_wanted:
                problems.append("FIN on conn %d without CLOSE" % c.index)
            if c.fin_seq is None:
                c.fin_seq = c.snd_nxt
            if seq != c.fin_seq:
                problems.append("FIN seq 0x%x, end of the admitted data 0x%x" % (
                    seq, c.fin_seq))
            c.fin_frames += 1
            # A FIN that follows resent data continues from SND.PTR
            self._go_back_seen(c, start, c.fin_frames > 1 and c.snd_ptr != c.fin_seq)
            c.snd_max = seq_add(c.fin_seq, 1)
            c.snd_ptr = c.snd_max
            if c.timer is None and seq_lt(c.snd_una, c.snd_max):
                self._timer_armed(c, start)
        elif kind == "RST":
            if c.rst_seq is not None and seq != c.rst_seq:
                problems.append("RST seq 0x%x, SND.MAX 0x%x" % (seq, c.rst_seq))
            if not c.rst_due:
                problems.append("RST on conn %d not owed" % c.index)
            c.rst_due = False
        elif seq != c.snd_ptr and seq_add(seq, 1) in self.values_between(
                c.nxt_history, start - CHOICE_LAG, start + HEADER_CYCLES) + [c.snd_nxt]:
            # The timer may have expired before the frames that kept the port busy up to
            # the probe, and the window may have opened since
            m = c.message_at(c.snd_ptr)
            expiry = self.busy_since(start) - PROBE_IDLE
            right = self.lowest_right_edge(c, expiry - self.persist_cycles() - PERSIST_LAG,
                                           start - 2)
            if m is not None and m.edge <= start - self.persist_cycles() \
                    and right is not None and seq_le(m.end_seq, right):
                problems.append("zero-window probe on conn %d at edge %d while %r fits the "
                                "window up to 0x%x" % (c.index, start, m, right))
            elif not self._persist_ran(c, start, expiry):
                problems.append("zero-window probe on conn %d at edge %d, but the persist "
                                "timer had not run for PERSIST_TIME up to edge %d" % (
                                    c.index, start, expiry))
        if kind == "ACK" and seq != c.snd_ptr and any(
                seq_add(seq, 1) == x.end_seq for x in c.messages
                if x.admitted and x.edge <= start):
            # Every probe rearms the timer, so the next one is due a persist time later
            for s in c.persist_log:
                if s.start <= start and (s.end is None or start <= s.end):
                    s.base = max(s.base, start)
        return problems

    def persist_cycles(self):
        return self.regs["PERSIST_TIME"] * self.regs["TICK_PERIOD"]

    def probe_lookback(self):
        """How long before a probe its expiry may have been."""
        return self.regs["WAIT_BOUND"] + PROBE_WAIT + TIMER_SCAN

    # Persist timer
    def persist_due(self, c):
        """Nothing in flight, SND.PTR before SND.NXT in a state that sends data, and the
        message at SND.PTR ends after SND.UNA + SND.WND."""
        if c.state not in SENDING or c.snd_una != c.snd_max \
                or not seq_lt(c.snd_ptr, c.snd_nxt):
            return False
        m = next((x for x in c.held if x.live and seq_le(x.seq, c.snd_ptr)
                  and seq_lt(c.snd_ptr, x.end_seq)), None)
        return m is not None and seq_lt(seq_add(c.snd_una, c.snd_wnd), m.end_seq)

    def _persist_update(self, edge):
        keep = edge - self.probe_lookback() - self.persist_cycles() - PERSIST_LAG
        for c in self.conns:
            due = self.persist_due(c)
            last = c.persist_log[-1] if c.persist_log else None
            if due and (last is None or last.end is not None):
                c.persist_log.append(Stretch(edge, edge))
            elif not due and last is not None and last.end is None:
                last.end = edge
            while c.persist_log and c.persist_log[0].end is not None \
                    and c.persist_log[0].end < keep:
                c.persist_log.pop(0)
            self._record(c.ptr_history, edge, c.snd_ptr)
            self._record(c.nxt_history, edge, c.snd_nxt)

    def _persist_ran(self, c, start, expiry):
        """The persist timer can have expired between edge expiry and the probe's /S/ at
        edge start: its condition held for PERSIST_TIME, less the model's lag, and still
        held then. A probe owed on an idle port leaves within PROBE_IDLE cycles, so it
        cannot have expired before the frames that kept the port busy up to the probe."""
        need = self.persist_cycles() - PERSIST_LAG
        for s in c.persist_log:
            end = start if s.end is None else min(s.end, start)
            if s.start <= start + 2 and end + PERSIST_LAG >= expiry and end - s.start >= need:
                return True
        return False

    def _persist_gap(self, first, last):
        """The transmit port was idle from edge first to edge last. A probe owed on a
        connection whose persist timer has expired by then is missing."""
        problems = []
        bound = (self.regs["PERSIST_TIME"] + 1) * self.regs["TICK_PERIOD"] + TIMER_SCAN \
            + PERSIST_LAG
        for c in self.conns:
            for s in c.persist_log:
                if s.flagged:
                    continue
                idle = max(first, s.base + bound)
                stop = last if s.end is None else min(last, s.end)
                if idle + PROBE_IDLE <= stop:
                    s.flagged = True
                    problems.append("conn %d: no zero-window probe since edge %d, with the "
                                    "persist timer running and the transmitter idle from "
                                    "edge %d to %d" % (c.index, s.base, idle, stop))
        return problems

    def persist_problems(self, edge):
        """Missing probes, with the transmit port idle from its last frame up to edge."""
        first = self.reset_edge if self.last_tx_end is None else self.last_tx_end + 1
        return self._persist_gap(first, edge)

    def lowest_right_edge(self, c, first, last):
        """The lowest SND.UNA + SND.WND in force at any edge from first to last."""
        before = [v for e, v in c.edge_history if e <= first]
        values = before[-1:] + [v for e, v in c.edge_history if first < e <= last]
        if not values:
            return None
        low = values[0]
        for v in values[1:]:
            if seq_lt(v, low):
                low = v
        return low

    # Receive
    def counter_range(self, name):
        """Lowest and highest value a counter may read."""
        low = self.counters[name]
        return low, (low + self.possible[name] + self.read_doubt.get(name, 0)) & MASK32

    def rx_frame(self, edge, data, mac_ok=True, airborne=()):
        """Apply a received frame at the edge of its last word. Return what happened.
        airborne names the connections that may have a data frame on the wire that the
        model has not seen yet, so its SND.MAX may be behind the engine's."""
        result = self._rx_frame(edge, data, mac_ok, airborne)
        self._persist_update(edge)
        return result

    def _rx_frame(self, edge, data, mac_ok, airborne):
        if not self.ready(edge) or not mac_ok or len(data) < 64 or not fcs_ok(data):
            self.count("RX_MAC_FAIL")
            return "mac"
        self.count("RX_FRAMES")
        body = bytes(data[:-4])
        eth = parse_frame(body)
        if eth["ethertype"] != 0x0800:
            return self._raw(body, 0)
        l3 = eth["l3"]
        ip = body[l3:]
        if len(ip) < 20 or ip[0] >> 4 != 4 or ip[0] & 0xF < 5 or \
                oc_sum(ip[:4 * (ip[0] & 0xF)]) not in (0xFFFF, 0x0000) or \
                len(ip) < 4 * (ip[0] & 0xF):
            self.count("RX_IP_CSUM")
            return "ip"
        flags_frag = struct.unpack_from("!H", ip, 6)[0]
        if flags_frag & 0x3FFF:
            self.count("RX_FRAGMENT")
            return "fragment"
        if ip[9] != 6:
            return self._raw(body, 0)
        ihl = 4 * (ip[0] & 0xF)
        total = struct.unpack_from("!H", ip, 2)[0]
        if total > len(ip) or total < ihl + 20:
            self.count("RX_MALFORMED")
            return "malformed"
        tcp = ip[ihl:total]
        offset = 4 * (tcp[12] >> 4)
        if offset < 20 or offset > len(tcp):
            self.count("RX_MALFORMED")
            return "malformed"
        src_ip, dst_ip = struct.unpack_from("!II", ip, 12)
        pseudo = struct.pack("!IIBBH", src_ip, dst_ip, 0, 6, len(tcp))
        if oc_sum(pseudo + tcp) != 0xFFFF:
            self.count("RX_TCP_CSUM")
            return "tcp"
        sport, dport, seq, ack, _, flag_byte, window = struct.unpack_from("!HHIIBBH", tcp, 0)
        c = next((x for x in self.conns if x.state != CLOSED and x.peer_ip == src_ip
                  and x.peer_port == sport and x.local_port == dport), None)
        if c is None:
            return self._raw(body, 1)
        mss = None
        options = tcp[20:offset]
        i = 0
        while i < len(options):
            kind = options[i]
            if kind == 0:
                break
            if kind == 1:
                i += 1
                continue
            if i + 1 >= len(options):
                break
            size = options[i + 1]
            if kind == 2 and size == 4 and i + 4 <= len(options):
                mss = struct.unpack_from("!H", options, i + 2)[0]
            i += max(size, 2)
        flags = {name for bit, name in enumerate("FSRPAU") if flag_byte >> bit & 1}
        return self.segment(edge, c, seq, ack, flags, window, tcp[offset:], mss,
                            airborne=c.index in airborne)

    def _raw(self, body, kind):
        used = sum(4 * words_of(len(f.data)) for f in self.raw_rx)
        if used + 4 * words_of(len(body)) > RAW_RX_BYTES:
            self.count("RX_RAW_DROP")
            return "raw drop"
        self.raw_rx.append(RawFrame(body, kind))
        self.count("RX_RAW")
        return "raw"

    def segment(self, edge, c, seq, ack, flags, window, payload, mss=None, airborne=False):
        """Apply a segment that passed every check to its connection."""
        self._timers_to(edge)
        if c.state == SYN_SENT:
            if {"S", "A"} <= flags and "R" not in flags and ack == seq_add(c.iss, 1):
                c.irs = seq
                c.rcv_nxt = seq_add(seq, 1)
                c.snd_una = ack
                c.snd_ptr = seq_add(c.iss, 1) if seq_lt(c.snd_ptr, ack) else c.snd_ptr
                c.snd_wnd, c.wl1, c.wl2 = window, seq, ack
                self._timer_moved(c, edge, SEGMENT_LAG)
                c.peer_mss = mss if mss is not None else DEFAULT_PEER_MSS
                c.rcv_history.append((edge, c.rcv_nxt))
                c.edge_history.append((edge, seq_add(c.snd_una, c.snd_wnd)))
                self.set_state(c, ESTABLISHED, edge)
                self.owe_ack(c, edge)
                return "synack"
            if "R" in flags:
                self.count("RX_RST_DROP")
            elif "S" in flags:
                self.count("RX_SYN_DROP")
            return "dropped"
        if c.state not in SYNCHRONIZED:
            return "dropped"

        # RST
        if "R" in flags:
            if seq == c.rcv_nxt:
                self.abort(c, edge, send_rst=False)
                return "rst"
            self.count("RX_RST_DROP")
            return "dropped"

        # SYN
        if "S" in flags:
            self.count("RX_SYN_DROP")
            return "dropped"

        # ACK
        if "A" in flags:
            if seq_lt(c.snd_max, ack):
                self.count("RX_ACK_UNSENT")
                self.owe_ack(c, edge)
                return "ack unsent"
            if seq_lt(c.snd_una, ack):
                c.snd_una = ack
                c.una_edge = edge
                c.rto = c.rto_high = self.regs["RTO_INIT"]
                c.retries = 0
                self._timer_moved(c, edge, SEGMENT_LAG)
                c.dup_count = 0
                c.airborne_dups = 0
                if not airborne:
                    c.maybe_fast = None
                for m in c.messages:
                    if m.live and seq_le(m.end_seq, ack):
                        self._end(m, ACKED, edge)
                if seq_lt(c.snd_ptr, ack):
                    c.snd_ptr = ack
                self._fin_acked(c, edge)
            elif ack == c.snd_una:
                plain = not payload and "F" not in flags and window == c.snd_wnd
                if plain and seq_lt(c.snd_una, c.snd_max):
                    self.count("DUP_ACKS")
                    c.dup_count += 1
                    if c.dup_count == 3:
                        self.count("FAST_RETRANSMIT")
                        c.go_backs.append(GoBack(edge, edge + SEGMENT_LAG))
                elif plain and airborne:
                    # The engine counts it if the frame on the wire already moved its SND.MAX
                    self.possible["DUP_ACKS"] += 1
                    c.airborne_dups += 1
                    if c.dup_count + c.airborne_dups == 3:
                        c.maybe_fast = edge
                else:
                    c.dup_count = 0
                    c.airborne_dups = 0
            if seq_le(c.snd_una, ack) and (seq_lt(c.wl1, seq) or
                                           (c.wl1 == seq and seq_le(c.wl2, ack))):
                c.snd_wnd, c.wl1, c.wl2 = window, seq, ack
            c.edge_history.append((edge, seq_add(c.snd_una, c.snd_wnd)))

        # Data
        trimmed_end = False
        result = "ack"
        if payload and c.state in RECEIVING:
            end = seq_add(seq, len(payload))
            if seq_lt(c.rcv_nxt, seq):
                self.count("RX_OUT_OF_ORDER")
                self.owe_ack(c, edge)
                return "out of order"
            if seq_le(end, c.rcv_nxt):
                self.count("RX_DUPLICATE")
                self.owe_ack(c, edge)
                result = "duplicate"
            else:
                data = payload[seq_diff(c.rcv_nxt, seq):]
                wnd = c.rcv_wnd()
                if len(data) > wnd:
                    data = data[:wnd]
                    trimmed_end = True
                if data:
                    segment = Segment(c.rcv_nxt, data, False, edge)
                    c.rx_pending.append(segment)
                    c.rx_segments.append(segment)
                    c.last_commit = edge
                    c.rx_stream += data
                    c.rcv_nxt = seq_add(c.rcv_nxt, len(data))
                    c.rcv_history.append((edge, c.rcv_nxt))
                    c.rows_history.append((edge, rows_of(len(data)), 1))
                    self.count("RX_SEGMENTS")
                    self.owe_ack(c, edge)
                    result = "data"

        # FIN
        if "F" in flags and not trimmed_end and seq_add(seq, len(payload)) == c.rcv_nxt \
                and c.state in RECEIVING:
            c.rcv_nxt = seq_add(c.rcv_nxt, 1)
            c.rcv_history.append((edge, c.rcv_nxt))
            marker = Segment(c.rcv_nxt, b"", True, edge)
            c.rx_pending.append(marker)
            c.rx_segments.append(marker)
            c.rows_history.append((edge, 0, 1))
            if c.state == ESTABLISHED:
                self.set_state(c, CLOSE_WAIT, edge)
            elif c.state == FIN_WAIT_1:
                self.set_state(c, CLOSING, edge)
            elif c.state == FIN_WAIT_2:
                self.set_state(c, TIME_WAIT, edge)
            self.owe_ack(c, edge)
            result = "fin"
        return result

    # Acknowledgements and window updates owed
    def owe_ack(self, c, edge):
        """Owe an acknowledgement of RCV.NXT as it stands now. The first edge is kept for
        the wait, the last for the frames that may settle it."""
        if c.state not in SYNCHRONIZED:
            return
        if c.ack_owed is None:
            c.ack_owed = [edge, edge, c.rcv_nxt]
        else:
            c.ack_owed[1:] = [edge, c.rcv_nxt]

    def owe_update(self, c, edge):
        seen = c.last_sent
        if seen is not None and seen[1] >= c.update_threshold \
                and (c.last_commit is None or seen[0] + HEADER_CYCLES >= c.last_commit):
            return
        if c.update_owed is None:
            c.update_owed = [edge, edge]
        else:
            c.update_owed[1] = edge

    def settle(self, c, start, ack, window):
        """A good segment settles what was owed before its header was formed. A poisoned
        one never reaches the peer and settles nothing."""
        formed = start + HEADER_CYCLES
        c.last_sent = (start, window)
        if c.ack_owed is not None and formed >= c.ack_owed[1] and seq_le(c.ack_owed[2], ack):
            c.owed_log.append(("ack", c.ack_owed[0], start))
            c.ack_owed = None
        # The engine frees rows before the consumer takes them, so its update can leave
        # before the delivery that the model counts the crossing at
        if c.update_owed is not None and (formed >= c.update_owed[1]
                                          or window >= c.update_threshold):
            c.owed_log.append(("update", c.update_owed[0], start))
            c.update_owed = None

    def owed_problems(self):
        """What a quiet engine still owes its peers."""
        problems = []
        for c in self.conns:
            if c.state not in SYNCHRONIZED:
                continue
            if c.ack_owed is not None:
                problems.append("conn %d: acknowledgement of 0x%x owed since edge %d never "
                                "sent" % (c.index, c.ack_owed[2], c.ack_owed[0]))
            if c.update_owed is not None:
                problems.append("conn %d: window update owed since edge %d never sent, "
                                "RCV.WND %d" % (c.index, c.update_owed[0], c.rcv_wnd()))
        return problems

    def _fin_acked(self, c, edge):
        if c.fin_seq is None or not seq_lt(c.fin_seq, c.snd_una):
            return
        if c.state == FIN_WAIT_1:
            self.set_state(c, FIN_WAIT_2, edge)
        elif c.state == CLOSING:
            self.set_state(c, TIME_WAIT, edge)
        elif c.state == LAST_ACK:
            self.set_state(c, CLOSED, edge)

    def time_wait_done(self, edge, conn):
        c = self.conns[conn]
        if c.state == TIME_WAIT:
            self.set_state(c, CLOSED, edge)

    def time_wait_bounds(self, conn):
        """Earliest and latest edge of the TIME_WAIT expiry."""
        c = self.conns[conn]
        ticks, period = self.regs["TIME_WAIT"], self.regs["TICK_PERIOD"]
        return (c.state_edge + ticks * period,
                c.state_edge + (ticks + 1) * period + TIMER_SCAN + 8)

    # Delivery
    def burst_started(self, edge, conn):
        """The first beat of a burst was taken."""
        c = self.conns[conn]
        if c.rx_pending and c.rx_pending[0].started_edge is None:
            c.rx_pending[0].started_edge = edge

    def deliver(self, edge, conn, data, eos):
        """A burst taken on the consumer port. Return a list of problems."""
        c = self.conns[conn]
        if not c.rx_pending:
            return ["burst of %d bytes on conn %d with nothing committed" % (len(data), conn)]
        before = c.rcv_wnd()
        segment = c.rx_pending.popleft()
        segment.delivered_edge = edge
        threshold = c.update_threshold
        if before < threshold <= c.rcv_wnd() and c.state in RECEIVING:
            self.owe_update(c, edge)
        if eos:
            c.rx_eos = True
        else:
            c.delivered += data
        c.rows_history.append((edge, -segment.rows, -1))
        if segment.eos != eos:
            return ["conn %d burst eos %d, model segment eos %d" % (conn, eos, segment.eos)]
        if segment.data != bytes(data):
            return ["conn %d burst %s, model segment %s" % (conn, bytes(data).hex(),
                                                           segment.data.hex())]
        return []

    def rcv_wnd_bounds(self, c, start, ack=None, span=256):
        """The receive windows a frame formed near edge start may carry. The low bound
        counts rows delivered in the last span cycles as still in use, and the high bound
        every segment that the acknowledgement number covers and that cannot yet have
        been read into the delivery queue."""
        rows = c.region("RXB")[1]
        formed = start + HEADER_CYCLES
        high = min(65535, 8 * rows)
        if ack is not None:
            held = [s for s in c.rx_segments if s.edge <= formed
                    and (s.delivered_edge is None or s.delivered_edge > formed)]
            # Rows are freed once read into the delivery queue, so the burst on the port
            # and the segments that fit the queue behind it may already be free
            room = DELIVER_QUEUE_ROWS
            if held and held[0].started_edge is not None and held[0].started_edge <= formed:
                held = held[1:]
            while held and held[0].rows <= room:
                room -= held[0].rows
                held = held[1:]
            held = [s for s in held if seq_le(s.end, ack)]
            high = min(high, 8 * (rows - sum(s.rows for s in held)))
            if len(held) >= c.region("RSEG")[1]:
                high = 0
        used = sum(rows_delta for e, rows_delta, _ in c.rows_history if e <= formed)
        freed = -sum(rows_delta for e, rows_delta, _ in c.rows_history
                     if start - span < e <= formed and rows_delta < 0)
        segments = sum(count for e, _, count in c.rows_history if e <= formed)
        recent = -sum(count for e, _, count in c.rows_history
                      if start - span < e <= formed and count < 0)
        low = 8 * (rows - used - freed)
        if segments + recent >= c.region("RSEG")[1] - 1:
            low = 0
        return max(0, min(65535, low)), high

    def rcv_nxt_values(self, c, start, span=64):
        """RCV.NXT as it stood at some edge from a little before the frame to the cycle its
        acknowledgement field went out."""
        values = {v for e, v in c.rcv_history if start - span <= e <= start + HEADER_CYCLES}
        before = [v for e, v in c.rcv_history if e < start - span]
        if before:
            values.add(before[-1])
        if not c.rcv_history:
            values.add(0)
        return values

    def right_edge(self, c, start):
        """The highest SND.UNA + SND.WND the peer had advertised by edge start."""
        edges = [v for e, v in c.edge_history if e <= start]
        if not edges:
            return None
        best = edges[0]
        for v in edges[1:]:
            if seq_lt(best, v):
                best = v
        return best

