"""Transaction-level reference model of the Amber risk gate."""

import zlib
from dataclasses import dataclass, field
from typing import List, Optional

from model import amb_net

MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
U64_MAX = MASK64
S64_MIN = -(1 << 63)
S64_MAX = (1 << 63) - 1
S48_MIN = -(1 << 47)
S48_MAX = (1 << 47) - 1
QTY_MAX = MASK32

PREAMBLE = bytes([0x55] * 6 + [0xD5])
INIT_CYCLES = 4096
LOG_DEPTH = 32

# Reason codes
REASONS = {
    1: "PREAMBLE", 2: "INIT", 3: "MAX_FRAME", 4: "RUNT", 5: "HEADER", 6: "IP_CSUM",
    7: "TRUNCATED", 8: "DEFAULT", 9: "SYN_PAYLOAD", 10: "SEQUENCE", 11: "FRAMING",
    12: "CAP", 13: "BLOCK", 14: "UNKNOWN_TYPE", 15: "KILL", 16: "DESC", 17: "NO_INSTR",
    18: "RESTRICTED", 19: "SIDE", 20: "QTY", 21: "COLLAR", 22: "NOTIONAL", 23: "OPEN",
    24: "POSITION", 25: "RATE", 26: "LATE",
}
R = {name: code for code, name in REASONS.items()}

# Message classes
NEW, REPLACE, CANCEL, PASS, BLOCK = 0, 1, 2, 3, 4
CLASS_NAMES = {NEW: "NEW", REPLACE: "REPLACE", CANCEL: "CANCEL", PASS: "PASS", BLOCK: "BLOCK"}

# Counters in index order
COUNTERS = (
    "RX_FRAMES", "RX_OK", "RX_PREAMBLE_ERR", "RX_ABORT", "RX_RUNT", "RX_OVERSIZE",
    "RX_FCS_ERR", "RX_INIT_DROP", "FRAMES_PASSED", "FRAMES_REJECTED",
    "FRAMES_DEFAULT_PASS", "FRAMES_ARP", "TCP_RETRANS", "TX_POISONED", "LATE_VERDICT",
    "RELEASE_UNDERFLOW", "LOG_OVERFLOW", "MSG_NEW", "MSG_REPLACE", "MSG_CANCEL",
    "MSG_PASS", "MSG_BLOCK", "MSG_UNKNOWN", "MSG_CHECK_PASS", "MSG_CHECK_FAIL",
) + tuple("REJ_" + REASONS[code] for code in range(1, 27))
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTERS)}
MSG_COUNTERS = ("MSG_NEW", "MSG_REPLACE", "MSG_CANCEL", "MSG_PASS", "MSG_BLOCK",
                "MSG_UNKNOWN", "MSG_CHECK_PASS", "MSG_CHECK_FAIL")

# Registers
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_KILL_CLEAR = 0x010
REG_MAX_FRAME = 0x014
REG_DEFAULT_ACTION = 0x018
REG_IRQ_MASK = 0x01C
REG_HASH_SEED0 = 0x020
REG_HASH_SEED1 = 0x024
REG_CYCLE_LO = 0x028
REG_CYCLE_HI = 0x02C
REG_DELAY = 0x030
REG_TBL_CMD = 0x040
REG_TBL_INDEX = 0x044
REG_TBL_STATUS = 0x048
REG_LOG_STATUS = 0x050
REG_LOG_POP = 0x054
REG_LOG_HEAD0 = 0x058
REG_LOG_HEAD1 = 0x05C
REG_LOG_SEQ = 0x060
REG_LOG_TS_LO = 0x064
REG_LOG_TS_HI = 0x068
REG_TBL_DATA0 = 0x080
REG_CNT_BASE = 0x100

ID_VALUE = 0x414D5247
VERSION_VALUE = 0x00000009
MAX_FRAME_RESET = 1522
MAX_FRAME_LIMIT = 2048

CTRL_KILL = 1 << 0
CTRL_CNT_CLEAR = 1 << 1
STATUS_INIT_DONE = 1 << 0
STATUS_KILL_ACTIVE = 1 << 1
STATUS_KILL_PIN = 1 << 2
STATUS_IRQ = 1 << 3
TBL_CMD_WRITE = 1 << 8

# Tables
SESSION, DESC, LIMIT, KEY0, KEY1, EXPOSURE, RELEASE, FILL, TCP_SEQ = range(9)
TABLE_SIZES = {SESSION: 32, DESC: 512, LIMIT: 4096, KEY0: 4096, KEY1: 4096,
               EXPOSURE: 4096, RELEASE: 4096, FILL: 4096, TCP_SEQ: 32}
WRITE_ONLY = {RELEASE, FILL}
ERR_NONE, ERR_TABLE, ERR_INDEX, ERR_REFUSED, ERR_ENTRY = range(5)

# Bits that a table entry keeps, everything else reads as zero
SESSION_MASK = ((1 << 64) - 1) | (0xF << 64) | (0xFF << 72) | (0xFFFF << 80) \
    | (0x1FF << 96) | (0x1F << 112) | (0x1F << 120) | (0x3FF << 128) \
    | (0xFFFF << 144) | (0xFFFF << 160) | (0xFFFF << 176) | (0xFFFF << 192)
DESC_MASK = 0x3FFFFF | sum(0x7FFF << (32 + 16 * f) for f in range(4))
LIMIT_MASK = 0x3 | (MASK32 << 32) | (((1 << 288) - 1) << 64) | (((1 << 192) - 1) << 320)
KEY_MASK = MASK64 | (0xFF << 64) | (0xFFF << 96) | (1 << 127)
EXPOSURE_MASK = MASK48 | (MASK48 << 64) | (MASK48 << 128)
CMD_MASK = 1 | (MASK32 << 32)
TCP_SEQ_MASK = MASK32 | (1 << 32)
ENTRY_MASKS = {SESSION: SESSION_MASK, DESC: DESC_MASK, LIMIT: LIMIT_MASK, KEY0: KEY_MASK,
               KEY1: KEY_MASK, EXPOSURE: EXPOSURE_MASK, RELEASE: CMD_MASK, FILL: CMD_MASK,
               TCP_SEQ: TCP_SEQ_MASK}


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, low, high):
    return max(low, min(high, value))


# Entry decoding
@dataclass
class Session:
    dst_addr: int = 0
    dst_port: int = 0
    src_port: int = 0
    enable: bool = False
    tcp: bool = False
    any_src_port: bool = False
    unknown_pass: bool = False
    key_space: int = 0
    multiplier: int = 0
    first_offset: int = 0
    len_offset: int = 0
    len_w2: bool = False
    len_le: bool = False
    type_offset: int = 0
    type_w2: bool = False
    type_le: bool = False
    len_adjust: int = 0
    buy_code: int = 0
    sell_code: int = 0
    rate_refill: int = 0
    rate_burst: int = 0

    def entry(self):
        return (self.dst_addr | self.dst_port << 32 | self.src_port << 48
                | int(self.enable) << 64 | int(self.tcp) << 65 | int(self.any_src_port) << 66
                | int(self.unknown_pass) << 67 | self.key_space << 72 | self.multiplier << 80
                | self.first_offset << 96 | self.len_offset << 112 | int(self.len_w2) << 115
                | int(self.len_le) << 116 | self.type_offset << 120 | int(self.type_w2) << 123
                | int(self.type_le) << 124 | (self.len_adjust & 0x3FF) << 128
                | self.buy_code << 144 | self.sell_code << 160 | self.rate_refill << 176
                | self.rate_burst << 192)

    @classmethod
    def decode(cls, entry):
        return cls(
            dst_addr=bits(entry, 0, 32), dst_port=bits(entry, 32, 16),
            src_port=bits(entry, 48, 16), enable=bool(bits(entry, 64, 1)),
            tcp=bool(bits(entry, 65, 1)), any_src_port=bool(bits(entry, 66, 1)),
            unknown_pass=bool(bits(entry, 67, 1)), key_space=bits(entry, 72, 8),
            multiplier=bits(entry, 80, 16), first_offset=bits(entry, 96, 9),
            len_offset=bits(entry, 112, 3), len_w2=bool(bits(entry, 115, 1)),
            len_le=bool(bits(entry, 116, 1)), type_offset=bits(entry, 120, 3),
            type_w2=bool(bits(entry, 123, 1)), type_le=bool(bits(entry, 124, 1)),
            len_adjust=signed(bits(entry, 128, 10), 10), buy_code=bits(entry, 144, 16),
            sell_code=bits(entry, 160, 16), rate_refill=bits(entry, 176, 16),
            rate_burst=bits(entry, 192, 16))


@dataclass
class RoleField:
    offset: int = 0
    width: int = 1
    le: bool = False
    signed: bool = False
    enable: bool = False


@dataclass
class Descriptor:
    type_code: int = 0
    valid: bool = False
    cls: int = 0
    side_mode: int = 0
    fields: List[RoleField] = field(default_factory=list)

    def entry(self):
        value = self.type_code | int(self.valid) << 16 | self.cls << 17 | self.side_mode << 20
        for f, role in enumerate(self.fields):
            raw = (role.offset | (role.width - 1) << 9 | int(role.le) << 12
                   | int(role.signed) << 13 | int(role.enable) << 14)
            value |= raw << (32 + 16 * f)
        return value

    @classmethod
    def decode(cls, entry):
        fields = []
        for f in range(4):
            raw = bits(entry, 32 + 16 * f, 16)
            fields.append(RoleField(offset=bits(raw, 0, 9), width=bits(raw, 9, 3) + 1,
                                    le=bool(bits(raw, 12, 1)), signed=bool(bits(raw, 13, 1)),
                                    enable=bool(bits(raw, 14, 1))))
        return cls(type_code=bits(entry, 0, 16), valid=bool(bits(entry, 16, 1)),
                   cls=bits(entry, 17, 3), side_mode=bits(entry, 20, 2), fields=fields)


@dataclass
class Limit:
    enable: bool = False
    ref_valid: bool = False
    max_qty: int = 0
    ref_price: int = 0
    buy_band: int = 0
    sell_band: int = 0
    max_notional: int = 0
    max_open_buy: int = 0
    max_open_sell: int = 0
    max_long: int = 0
    max_short: int = 0

    def entry(self):
        return (int(self.enable) | int(self.ref_valid) << 1 | self.max_qty << 32
                | (self.ref_price & MASK64) << 64 | self.buy_band << 128
                | self.sell_band << 192 | self.max_notional << 256
                | self.max_open_buy << 320 | self.max_open_sell << 368
                | self.max_long << 416 | self.max_short << 464)

    @classmethod
    def decode(cls, entry):
        return cls(enable=bool(bits(entry, 0, 1)), ref_valid=bool(bits(entry, 1, 1)),
                   max_qty=bits(entry, 32, 32), ref_price=signed(bits(entry, 64, 64), 64),
                   buy_band=bits(entry, 128, 64), sell_band=bits(entry, 192, 64),
                   max_notional=bits(entry, 256, 64), max_open_buy=bits(entry, 320, 48),
                   max_open_sell=bits(entry, 368, 48), max_long=bits(entry, 416, 48),
                   max_short=bits(entry, 464, 48))


@dataclass
class Exposure:
    open_buy: int = 0
    open_sell: int = 0
    position: int = 0

    def entry(self):
        return (self.open_buy | (self.open_sell << 64)
                | ((self.position & MASK48) << 128))

    @classmethod
    def decode(cls, entry):
        return cls(bits(entry, 0, 48), bits(entry, 64, 48), signed(bits(entry, 128, 48), 48))


# Results
@dataclass
class MsgResult:
    """One framed message: what extraction found and, for a checked one, its checks."""
    index: int
    offset: int
    size: int
    type_value: Optional[int] = None
    desc: Optional[int] = None
    cls: Optional[int] = None
    unknown: bool = False
    checked: bool = False
    cut: bool = False
    fail: Optional[int] = None          # message reason (11 to 14) outside the checks
    per_order: Optional[int] = None
    cumulative: Optional[int] = None
    instr: Optional[int] = None
    side: Optional[int] = None          # 0 buy, 1 sell
    qty: Optional[int] = None
    price: Optional[int] = None
    charge: bool = False
    header_cycle: Optional[int] = None  # H, the later of the length and type fields
    whole: bool = True                  # every byte the record waits for arrived
    last_cycle: Optional[int] = None    # L
    extract_cycle: Optional[int] = None  # E
    read_cycle: Optional[int] = None    # R = E + 2
    check_cycle: Optional[int] = None   # E + 5

    def reason(self, retrans=False):
        if self.fail is not None:
            return self.fail
        if self.per_order is not None:
            return self.per_order
        if not retrans:
            return self.cumulative
        return None


@dataclass
class FrameResult:
    """Everything the gate does with one frame. Filled by rx_frame and settle."""
    number: int
    start_cycle: int
    data: bytes
    length: int
    term_cycle: Optional[int] = None
    mac_cycle: Optional[int] = None
    fcs_cycle: Optional[int] = None
    verdict_cycle: Optional[int] = None
    aborted: bool = False
    mac: str = ""
    kind: str = ""                      # arp, ipv4, other
    checked: bool = False
    session: Optional[int] = None
    tcp: bool = False
    seq: Optional[int] = None
    tcp_flags: int = 0
    tcp_payload: int = 0
    tcp_class: Optional[str] = None     # new, retrans, empty
    messages: List[MsgResult] = field(default_factory=list)
    frame_reasons: List[int] = field(default_factory=list)
    decided: bool = False
    checks_done: bool = False
    late_counted: bool = False
    outcome: str = ""                   # pass, inbound, reject, abort
    reason: int = 0
    late: bool = False
    poisoned: bool = False
    committed: bool = False
    record: Optional[dict] = None
    logged: bool = False
    loose: set = field(default_factory=set)
    allowed_reasons: Optional[set] = None
    either: Optional[int] = None
    left_good: Optional[bool] = None

    @property
    def good_fcs_out(self):
        """The frame leaves with a correct FCS."""
        return self.outcome == "pass" and not self.poisoned

    def expected_fcs(self):
        """The four FCS bytes the frame leaves with, or None when it leaves as it came."""
        if not self.poisoned or self.length < 4:
            return None
        crc = zlib.crc32(self.data[:-4]) ^ MASK32
        return crc.to_bytes(4, "little")


def key_entry(value, space, index, valid=True):
    return (value & MASK64) | (space & 0xFF) << 64 | (index & 0xFFF) << 96 | int(valid) << 127


def command_entry(side, qty):
    """RELEASE or FILL entry: side 0 buy, 1 sell."""
    return (side & 1) | (qty & MASK32) << 32


def byte_cycle(start, offset):
    """Cycle in which frame byte offset (counted after the SFD) is on xgmii_rxd."""
    return start + (8 + offset) // 4


class ModelUndefined(Exception):
    """The specification does not decide this case."""


class RgModel:
    """Frames come in with the cycle of their /S/ word and host accesses with their access
    cycles. rx_frame fills in a frame's timing at once, and settle(cycle) decides every
    frame and host command ordered before that cycle. Values the specification leaves open
    come back as None from reg_read or are listed in FrameResult.loose.
    """

    def __init__(self, delay=14):
        self.delay = delay
        self.frames = []
        self.reset(0)

    # Reset
    def reset(self, cycle):
        """cycle is the first cycle after the internal reset ends (cycle counter 0)."""
        cycle = int(cycle)
        self.reset_cycle = cycle
        self.init_done_cycle = cycle + INIT_CYCLES
        self.regs = {"ctrl_kill": [(cycle, False)], "max_frame": [(cycle, MAX_FRAME_RESET)],
                     "default_pass": False, "irq_mask": [(cycle, False)],
                     "seed": [0, 0], "tbl_cmd": 0, "tbl_index": 0}
        self.staging = [0] * 16
        self.staging_known = [True] * 16
        self.busy = False
        self.tbl_err = 0
        self.cycle_hi_latch = 0
        self.sessions = [[(cycle, Session())] for _ in range(32)]
        self.session_raw = {}
        self.desc = {}
        self.limits = {}
        self.keys = {KEY0: {}, KEY1: {}}
        self.exposure = {}
        self.history = {}
        self.tcp = [(0, False)] * 32
        self.buckets = [[{"fill": cycle, "burst": 0, "refill": 0}] for _ in range(32)]
        self.takes = [[] for _ in range(32)]
        self.events = []
        self.clears = []
        self.log = []
        self.log_events = []
        self.kill_levels = [(cycle - 100, False)]
        self.kill_clears = []
        self.queue = []
        self.host_queue = []
        self.last_verdict = None
        self.records = []
        self.frames_since_reset = []

    def finish_init(self, cycle=None):
        """Kept for testbenches that poll INIT_DONE. The model's own cycle is used."""

    def init_done(self, cycle):
        return cycle >= self.init_done_cycle

    # Time-dependent registers
    @staticmethod
    def _at(timeline, cycle):
        value = timeline[0][1]
        for when, level in timeline:
            if when <= cycle:
                value = level
        return value

    def max_frame(self, cycle):
        return self._at(self.regs["max_frame"], cycle)

    def kill_pin(self, level, cycle):
        cycle = int(cycle)
        self.kill_levels.append((cycle, bool(level)))

    def kill_pin_status(self, cycle):
        """STATUS.KILL_PIN in cycle: set by the synchronized pin, held until cleared."""
        last_clear = max([a for a in self.kill_clears if a < cycle], default=None)
        start = self.reset_cycle if last_clear is None else last_clear
        # The synchronized input in cycle c is the pin of cycle c - 2, and it sets
        # KILL_PIN from cycle c + 1, so the pin matters from start - 2 to cycle - 3.
        low, high = start - 2, cycle - 3
        if high < low:
            return False
        if self._at(self.kill_levels, low):
            return True
        return any(level and low < when <= high for when, level in self.kill_levels)

    def kill_active(self, cycle):
        return self._at(self.regs["ctrl_kill"], cycle - 1) or self.kill_pin_status(cycle)

    # Counters
    def _count(self, name, cycle, frame=None):
        """An event counted at the edge that ends cycle."""
        self.events.append((int(cycle), COUNTER_INDEX[name], frame))

    def counter_at(self, index, cycle, early=True):
        """Counter index as a read with first access cycle `cycle` finds it."""
        cleared = max([a for a in self.clears if a < cycle], default=None)
        if early:
            self._early_checks(cycle)
        count = 0
        for when, which, _ in self.events:
            if which == index and when < cycle and (cleared is None or when > cleared):
                count += 1
        return count & MASK32

    def counter(self, name, cycle=None):
        """Counter value after every event the model knows of, or as read in cycle."""
        if cycle is None:
            cycle = max([when + 1 for when, _, _ in self.events] + self.clears + [0]) + 1
        return self.counter_at(COUNTER_INDEX[name], cycle, early=False)

    def recount_reason(self, frame, reason):
        """The port showed one of a frame's allowed reasons, so count that one."""
        old = COUNTER_INDEX["REJ_" + REASONS[frame.reason]]
        new = COUNTER_INDEX["REJ_" + REASONS[reason]]
        self.events = [(when, new if which == old and tag == frame.number else which, tag)
                       for when, which, tag in self.events]

    # Registers
    @staticmethod
    def _mapped(addr):
        if addr in (REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_KILL_CLEAR, REG_MAX_FRAME,
                    REG_DEFAULT_ACTION, REG_IRQ_MASK, REG_HASH_SEED0, REG_HASH_SEED1,
                    REG_CYCLE_LO, REG_CYCLE_HI, REG_DELAY, REG_TBL_CMD, REG_TBL_INDEX,
                    REG_TBL_STATUS, REG_LOG_STATUS, REG_LOG_POP, REG_LOG_HEAD0,
                    REG_LOG_HEAD1, REG_LOG_SEQ, REG_LOG_TS_LO, REG_LOG_TS_HI):
            return True
        if REG_TBL_DATA0 <= addr < REG_TBL_DATA0 + 64:
            return True
        return REG_CNT_BASE <= addr < REG_CNT_BASE + 4 * len(COUNTERS)

    def log_count(self, cycle, settle=True):
        """LOG_STATUS.COUNT in cycle, from entries and pops before it."""
        if settle:
            self.settle(cycle - 1)
        count = 0
        for when, kind in sorted(self.log_events):
            if when >= cycle:
                break
            count += 1 if kind == "add" else -1
        return count

    def irq(self, cycle):
        return (self.log_count(cycle - 1) != 0) and not self._at(self.regs["irq_mask"], cycle - 1)

    def _log_head(self, cycle):
        self.settle(cycle - 1)
        entries = [rec for when, rec in self.log if when < cycle]
        pops = len([1 for when, kind in self.log_events if kind == "pop" and when < cycle])
        return entries[pops] if len(entries) > pops else None

    def reg_read(self, addr, cycle):
        """(value, pslverr) of a read whose first access cycle is cycle. value None means
        the specification does not fix it."""
        addr &= 0xFFFC
        cycle = int(cycle)
        if not self._mapped(addr):
            return 0, 1
        self.settle(cycle)
        if addr == REG_ID:
            return ID_VALUE, 0
        if addr == REG_VERSION:
            return VERSION_VALUE, 0
        if addr == REG_CTRL:
            return int(self._at(self.regs["ctrl_kill"], cycle - 1)), 0
        if addr == REG_STATUS:
            value = int(self.init_done(cycle))
            value |= STATUS_KILL_ACTIVE if self.kill_active(cycle) else 0
            value |= STATUS_KILL_PIN if self.kill_pin_status(cycle) else 0
            value |= STATUS_IRQ if self.irq(cycle) else 0
            return value, 0
        if addr in (REG_KILL_CLEAR, REG_LOG_POP):
            return 0, 0
        if addr == REG_MAX_FRAME:
            return self.max_frame(cycle), 0
        if addr == REG_DEFAULT_ACTION:
            return int(self.regs["default_pass"]), 0
        if addr == REG_IRQ_MASK:
            return int(self._at(self.regs["irq_mask"], cycle)), 0
        if addr in (REG_HASH_SEED0, REG_HASH_SEED1):
            return self.regs["seed"][(addr - REG_HASH_SEED0) // 4], 0
        if addr == REG_CYCLE_LO:
            count = cycle - self.reset_cycle
            self.cycle_hi_latch = (count >> 32) & MASK32
            return count & MASK32, 0
        if addr == REG_CYCLE_HI:
            return self.cycle_hi_latch, 0
        if addr == REG_DELAY:
            return self.delay, 0
        if addr == REG_TBL_CMD:
            return self.regs["tbl_cmd"], 0
        if addr == REG_TBL_INDEX:
            return self.regs["tbl_index"], 0
        if addr == REG_TBL_STATUS:
            return (None if self.busy else self.tbl_err << 1), 0
        if addr == REG_LOG_STATUS:
            return self.log_count(cycle), 0
        if addr in (REG_LOG_HEAD0, REG_LOG_HEAD1, REG_LOG_SEQ, REG_LOG_TS_LO, REG_LOG_TS_HI):
            head = self._log_head(cycle)
            if head is None:
                return 0, 0
            return self.log_words(head)[(addr - REG_LOG_HEAD0) // 4], 0
        if REG_TBL_DATA0 <= addr < REG_TBL_DATA0 + 64:
            word = (addr - REG_TBL_DATA0) // 4
            return (self.staging[word] if self.staging_known[word] else None), 0
        return self.counter_at((addr - REG_CNT_BASE) // 4, cycle), 0

    def decided_bits(self, addr, cycle):
        """Mask of the bits of a register read that the specification fixes."""
        addr &= 0xFFFC
        if addr not in (REG_LOG_HEAD0, REG_LOG_SEQ):
            return MASK32
        head = self._log_head(cycle)
        if head is None:
            return MASK32
        loose = self.frames[head["frame"]].loose
        mask = MASK32
        if addr == REG_LOG_HEAD0:
            if "session" in loose:
                mask &= ~((0x1F << 17) | (1 << 24) | (1 << 27))
            if head.get("loose_class"):
                mask &= ~(0x7 << 5)
        elif "session" in loose:
            mask = 0
        return mask

    @staticmethod
    def log_words(rec):
        """LOG_HEAD0, LOG_HEAD1, LOG_SEQ, LOG_TS_LO and LOG_TS_HI of one record."""
        head0 = (rec["reason"] | (rec["class"] << 5) | (rec["msg_index"] << 8)
                 | (rec["session"] << 17) | (rec["session_valid"] << 24)
                 | (rec["msg_valid"] << 25) | (rec["instr_valid"] << 26) | (rec["tcp"] << 27))
        return [head0, rec["instr"], rec["seq"], rec["ts"] & MASK32, (rec["ts"] >> 32) & MASK32]

    def reg_write(self, addr, value, cycle):
        """Apply a write whose access cycle is cycle and return its pslverr."""
        addr &= 0xFFFC
        cycle = int(cycle)
        value &= MASK32
        if not self._mapped(addr):
            return 1
        if addr in (REG_ID, REG_VERSION, REG_STATUS, REG_CYCLE_LO, REG_CYCLE_HI, REG_DELAY,
                    REG_TBL_STATUS, REG_LOG_STATUS, REG_LOG_HEAD0, REG_LOG_HEAD1,
                    REG_LOG_SEQ, REG_LOG_TS_LO, REG_LOG_TS_HI) or addr >= REG_CNT_BASE:
            return 1
        if addr == REG_CTRL:
            self.regs["ctrl_kill"].append((cycle, bool(value & CTRL_KILL)))
            if value & CTRL_CNT_CLEAR:
                if self.busy and self.regs["tbl_cmd"] & 0xF in (RELEASE, FILL):
                    raise ModelUndefined("CNT_CLEAR while a RELEASE or FILL command is busy")
                self.clears.append(cycle)
            return 0
        if addr == REG_KILL_CLEAR:
            if value & 1:
                self.kill_clears.append(cycle)
            return 0
        if addr == REG_MAX_FRAME:
            self.regs["max_frame"].append((cycle + 1, min(value & 0x3FFF, MAX_FRAME_LIMIT)))
            return 0
        if addr == REG_DEFAULT_ACTION:
            self.settle(cycle)
            self.regs["default_pass"] = bool(value & 1)
            return 0
        if addr == REG_IRQ_MASK:
            self.regs["irq_mask"].append((cycle + 1, bool(value & 1)))
            return 0
        if addr in (REG_HASH_SEED0, REG_HASH_SEED1):
            self.settle(cycle)
            self.regs["seed"][(addr - REG_HASH_SEED0) // 4] = value
            return 0
        if addr == REG_LOG_POP:
            if self.log_count(cycle) == 0:
                return 1
            self.log_events.append((cycle, "pop"))
            return 0
        if self.busy and (addr in (REG_TBL_CMD, REG_TBL_INDEX) or addr >= REG_TBL_DATA0):
            return 1
        if addr == REG_TBL_INDEX:
            self.regs["tbl_index"] = value & 0x1FFF
            return 0
        if REG_TBL_DATA0 <= addr < REG_TBL_DATA0 + 64:
            word = (addr - REG_TBL_DATA0) // 4
            self.staging[word] = value
            self.staging_known[word] = True
            return 0
        if addr == REG_TBL_CMD:
            self.regs["tbl_cmd"] = value & 0x10F
            self._table_command(value & 0xF, bool(value & TBL_CMD_WRITE),
                                self.regs["tbl_index"], cycle)
            return 0
        raise AssertionError("unhandled register 0x%x" % addr)

    # Table commands
    def staging_entry(self):
        return sum(word << (32 * i) for i, word in enumerate(self.staging))

    def _table_command(self, table, write, index, cycle):
        err = ERR_NONE
        if table not in TABLE_SIZES:
            err = ERR_TABLE
        elif index >= TABLE_SIZES[table]:
            err = ERR_INDEX
        elif not write and table in WRITE_ONLY:
            err = ERR_REFUSED
        elif write and table == SESSION and (self.staging_entry() >> 65) & 3 == 3:
            err = ERR_ENTRY
        self.tbl_err = err
        if err:
            self.busy = False
            return
        self.busy = True
        entry = self.staging_entry() & ENTRY_MASKS[table]
        self.host_queue.append((cycle + 1.5, "table", (table, write, index, entry, cycle)))
        # Tables that frames reach only through their own timing rule are written now
        if write and table in (SESSION, DESC, LIMIT, KEY0, KEY1):
            self._write_config(table, index, entry, cycle)
        if not write and table in (SESSION, DESC, LIMIT, KEY0, KEY1):
            self._read_config(table, index, cycle)

    def table_done(self, cycle):
        """The testbench saw BUSY clear. Reads of time-ordered tables land in staging."""
        self.settle(cycle)
        self.busy = False

    def _write_config(self, table, index, entry, cycle):
        if table == SESSION:
            session = Session.decode(entry)
            self.sessions[index].append((cycle, session))
            self.session_raw.setdefault(index, []).append((cycle, entry))
            self.buckets[index].append({"fill": cycle, "burst": session.rate_burst,
                                        "refill": session.rate_refill})
        elif table == DESC:
            self.desc.setdefault(index, []).append((cycle, entry))
        elif table == LIMIT:
            self.limits.setdefault(index, []).append((cycle, entry))
        else:
            self.keys[table].setdefault(index, []).append((cycle, entry))

    def _set_staging(self, entry, known=True):
        for word in range(16):
            self.staging[word] = (entry >> (32 * word)) & MASK32 if entry is not None else 0
            self.staging_known[word] = known

    def _read_config(self, table, index, cycle):
        if table == SESSION:
            entry = self._session_entry(index, cycle)
        elif table == DESC:
            entry = self._timeline_entry(self.desc.get(index), cycle)
            if entry is None:
                self._set_staging(None, known=False)
                return
        elif table == LIMIT:
            entry = self._timeline_entry(self.limits.get(index), cycle) or 0
        else:
            entry = self._timeline_entry(self.keys[table].get(index), cycle)
            if entry is None:
                self._set_staging(None, known=False)
                return
        self._set_staging(entry & ENTRY_MASKS[table])

    def _session_entry(self, index, cycle):
        return self._timeline_entry(self.session_raw.get(index), cycle) or 0

    @staticmethod
    def _timeline_entry(timeline, cycle):
        value = None
        for when, entry in timeline or []:
            if when <= cycle:
                value = entry
        return value

    # Time-ordered host events
    def _apply_host(self, key, kind, payload):
        table, write, index, entry, cycle = payload
        if table in (EXPOSURE, RELEASE, FILL):
            record = self.exposure.get(index, Exposure())
            if table == EXPOSURE and not write:
                self._set_staging(record.entry())
                return
            if table == EXPOSURE:
                record = Exposure.decode(entry)
            else:
                side, qty = entry & 1, bits(entry, 32, 32)
                record = Exposure(record.open_buy, record.open_sell, record.position)
                if side == 0:
                    if qty > record.open_buy:
                        self._count("RELEASE_UNDERFLOW", key)
                    record.open_buy = max(0, record.open_buy - qty)
                else:
                    if qty > record.open_sell:
                        self._count("RELEASE_UNDERFLOW", key)
                    record.open_sell = max(0, record.open_sell - qty)
                if table == FILL:
                    move = qty if side == 0 else -qty
                    record.position = sat(record.position + move, S48_MIN, S48_MAX)
            self._set_exposure(index, record, key)
        elif table == TCP_SEQ:
            if write:
                self.tcp[index] = (bits(entry, 0, 32), bool(bits(entry, 32, 1)))
            else:
                expected, valid = self.tcp[index]
                self._set_staging(expected | (int(valid) << 32))

    def _set_exposure(self, index, record, key):
        self.exposure[index] = record
        self.history.setdefault(index, []).append((key, Exposure(record.open_buy,
                                                                 record.open_sell,
                                                                 record.position)))

    def exposure_at(self, index, cycle):
        """Committed record as a check with read cycle `cycle` finds it in the RAM."""
        record = Exposure()
        for key, rec in self.history.get(index, []):
            if key < cycle:
                record = rec
        return record

    def tcp_host_cycle(self, access):
        """Cycle h in which a TCP_SEQ command written in cycle access is applied."""
        verdicts = {f.verdict_cycle for f in self.queue + self.frames_since_reset
                    if f.verdict_cycle is not None}
        h = access + 1
        while h + 1 in verdicts:
            h += 1
        return h

    def settle(self, cycle):
        """Decide every frame with a verdict at or before cycle, and every host command
        ordered before it, in their one order."""
        cycle = int(cycle)
        while True:
            frame = self.queue[0] if self.queue else None
            host = min(self.host_queue, key=lambda item: item[0]) if self.host_queue else None
            frame_key = frame.verdict_cycle if frame else None
            host_key = None
            if host:
                host_key = host[0]
                if host[1] == "table" and host[2][0] == TCP_SEQ:
                    host_key = self.tcp_host_cycle(host[2][4]) + 0.5
            candidates = [k for k in (frame_key, host_key) if k is not None and k <= cycle]
            if not candidates:
                return
            if frame_key is not None and frame_key == min(candidates):
                self.queue.pop(0)
                self._decide(frame)
            else:
                self.host_queue.remove(host)
                self._apply_host(host_key, host[1], host[2])

    # Frames
    def rx_frame(self, data, start_cycle, preamble=PREAMBLE, abort_at=None):
        """Register one frame: data is every byte after the SFD through the FCS, start_cycle
        the cycle of its /S/ word. abort_at gives the number of bytes before an abort."""
        data = bytes(data)
        start_cycle = int(start_cycle)
        frame = FrameResult(number=len(self.frames), start_cycle=start_cycle, data=data,
                            length=len(data))
        self.frames.append(frame)
        self.frames_since_reset.append(frame)
        s = start_cycle
        init_ok = self.init_done(start_cycle)
        max_frame = self.max_frame(start_cycle)

        # Receive MAC
        if abort_at is not None:
            frame.aborted = True
            frame.length = abort_at
            frame.term_cycle = byte_cycle(s, abort_at)
            frame.mac_cycle = frame.term_cycle + 2
            frame.mac = "ABORT"
        else:
            frame.term_cycle = byte_cycle(s, len(data))
            frame.fcs_cycle = byte_cycle(s, len(data) - 4) if len(data) >= 4 else None
            frame.mac_cycle = frame.term_cycle + 3
        preamble_ok = bytes(preamble) == PREAMBLE
        if not init_ok:
            frame.mac = "INIT"
            frame.mac_cycle = s + 3
        elif not preamble_ok:
            frame.mac = "PREAMBLE"
            bad_early = any(preamble[i] != PREAMBLE[i] for i in range(3))
            frame.mac_cycle = s + 2 if bad_early else s + 3
        elif frame.aborted:
            pass
        elif len(data) > max_frame:
            frame.mac = "OVERSIZE"
            frame.mac_cycle = byte_cycle(s, max_frame) + 2
        elif len(data) < 64:
            frame.mac = "RUNT"
        elif zlib.crc32(data[:-4]) & MASK32 != int.from_bytes(data[-4:], "little"):
            frame.mac = "FCS"
        else:
            frame.mac = "OK"

        # Parsing and extraction
        if frame.mac in ("OK", "FCS", "RUNT", "OVERSIZE", "ABORT"):
            self._parse(frame)
            if frame.mac == "OVERSIZE":
                frame.loose.add("session")

        # Verdict cycle
        last_e = None
        for msg in frame.messages:
            if msg.checked and msg.extract_cycle is not None:
                last_e = msg.extract_cycle
        v = frame.mac_cycle + 3
        if last_e is not None:
            v = max(v, last_e + 9)
        if self.last_verdict is not None:
            v = max(v, self.last_verdict + 1)
        frame.verdict_cycle = v
        self.last_verdict = v
        if abort_at is not None and frame.mac != "INIT":
            frame.mac = "ABORT"
        self._count_early(frame)
        self.queue.append(frame)
        return frame

    def _count_early(self, frame):
        """Events that the frame's bytes alone decide, known from its /S/ on."""
        tag = frame.number

        # Receive MAC
        if frame.mac == "INIT":
            self._count("RX_INIT_DROP", frame.mac_cycle, tag)
        elif frame.mac == "PREAMBLE":
            self._count("RX_PREAMBLE_ERR", frame.mac_cycle, tag)
        else:
            self._count("RX_FRAMES", frame.start_cycle + 3, tag)
            self._count({"OK": "RX_OK", "FCS": "RX_FCS_ERR", "RUNT": "RX_RUNT",
                         "OVERSIZE": "RX_OVERSIZE", "ABORT": "RX_ABORT"}[frame.mac],
                        frame.mac_cycle, tag)

        # Message classes, when the header is framed
        for msg in frame.messages:
            if msg.cls is None or (msg.fail == R["FRAMING"] and not msg.cut):
                continue
            if msg.unknown:
                name = "MSG_UNKNOWN"
            else:
                name = "MSG_" + CLASS_NAMES[min(msg.cls, BLOCK)]
            self._count(name, msg.header_cycle + 4, tag)

        # A late frame is poisoned at the output whatever its verdict turns out to be
        late = (not frame.aborted and frame.fcs_cycle is not None
                and frame.verdict_cycle >= frame.fcs_cycle + self.delay)
        if late:
            self._count_late(frame)

    def _count_late(self, frame):
        frame.late_counted = True
        self._count("LATE_VERDICT", frame.fcs_cycle + self.delay, frame.number)
        if frame.length >= 4:
            self._count("TX_POISONED", frame.fcs_cycle + self.delay, frame.number)

    def _session_at(self, index, cycle):
        return self._at(self.sessions[index], cycle)

    def _parse(self, frame):
        body = frame.data[:-4] if len(frame.data) >= 4 else b""
        if frame.aborted:
            # The four bytes before the abort are taken as its FCS, as before a /T/
            body = frame.data[:max(0, frame.length - 4)]
        if frame.mac == "OVERSIZE":
            body = frame.data[:self.max_frame(frame.start_cycle) & ~3]
        s = frame.start_cycle
        if len(body) < 14:
            frame.kind = "other"
            return
        etype = int.from_bytes(body[12:14], "big")
        l3 = 14
        if etype == 0x8100:
            if len(body) < 18:
                frame.kind = "other"
                return
            etype = int.from_bytes(body[16:18], "big")
            l3 = 18
            if etype == 0x8100:
                frame.kind = "ipv4"
                frame.frame_reasons.append(R["HEADER"])
                return
        if etype == 0x0806:
            frame.kind = "arp"
            return
        if etype != 0x0800:
            frame.kind = "other"
            return
        frame.kind = "ipv4"
        if len(body) < l3 + 20:
            frame.frame_reasons.append(R["TRUNCATED"])
            return
        ip = body[l3:]
        version, ihl = ip[0] >> 4, ip[0] & 0xF
        total = int.from_bytes(ip[2:4], "big")
        flags_frag = int.from_bytes(ip[6:8], "big")
        proto = ip[9]
        header_fault = (version != 4 or ihl < 5 or l3 + 4 * ihl > len(body)
                        or flags_frag & 0x3FFF or total < 4 * ihl)
        l4 = l3 + 4 * ihl
        l4_len = total - 4 * ihl
        if not header_fault and proto in (6, 17) and len(body) >= l4 + (8 if proto == 17 else 20):
            if proto == 17:
                udp_len = int.from_bytes(body[l4 + 4:l4 + 6], "big")
                header_fault = udp_len != l4_len
            else:
                doff = body[l4 + 12] >> 4
                header_fault = doff < 5 or 4 * doff > l4_len
        if header_fault:
            frame.frame_reasons.append(R["HEADER"])
            frame.loose.add("session")
            return
        if amb_net.oc_sum(ip[:4 * ihl]) != 0xFFFF:
            frame.frame_reasons.append(R["IP_CSUM"])
            frame.loose.add("session")
            return
        truncated = len(body) < l3 + total
        if truncated:
            frame.frame_reasons.append(R["TRUNCATED"])
            frame.loose.add("session")
        if proto not in (6, 17):
            return
        if len(body) < l4 + (8 if proto == 17 else 20):
            return
        l4_hdr = 8 if proto == 17 else 4 * (body[l4 + 12] >> 4)
        dst = int.from_bytes(ip[16:20], "big")
        sport = int.from_bytes(body[l4:l4 + 2], "big")
        dport = int.from_bytes(body[l4 + 2:l4 + 4], "big")
        match = None
        for index in range(32):
            session = self._session_at(index, s - 1)
            if (session.enable and session.dst_addr == dst and session.dst_port == dport
                    and session.tcp == (proto == 6)
                    and (session.src_port == sport or session.any_src_port)):
                match = index
                break
        if match is None:
            return
        frame.session = match
        frame.checked = True
        session = self._session_at(match, s - 1)
        frame.session_entry = session
        frame.desc_entries = [self._timeline_entry(self.desc.get(match * 16 + d), s - 1)
                              for d in range(16)]
        payload_start = l4 + l4_hdr
        payload_end = l3 + total
        if proto == 6:
            frame.tcp = True
            frame.seq = int.from_bytes(body[l4 + 4:l4 + 8], "big")
            frame.tcp_flags = body[l4 + 13]
            frame.tcp_payload = l4_len - l4_hdr
            if frame.tcp_flags & 0x02 and frame.tcp_payload > 0:
                frame.frame_reasons.append(R["SYN_PAYLOAD"])
            if frame.tcp_payload == 0:
                frame.tcp_class = "empty"
                return
        self._extract(frame, session, body, payload_start, payload_end)

    def _extract(self, frame, session, body, start, end):
        """Frame the messages of a checked frame and pull out the role fields."""
        s = frame.start_cycle
        available = min(end, len(body))
        plen = end - start
        frame.payload_start = start
        pos = session.first_offset
        index = 0
        checked = 0
        prev_e = None
        if plen < pos:
            frame.messages.append(MsgResult(index=0, offset=pos, size=0, fail=R["FRAMING"]))
            return
        while pos < plen:
            msg = MsgResult(index=index, offset=pos, size=0)
            frame.messages.append(msg)
            header = body[start + pos:start + min(pos + 8, plen, available - start)]

            def read(offset, wide, le):
                width = 2 if wide else 1
                if offset + width > len(header):
                    return None
                return int.from_bytes(header[offset:offset + width], "little" if le else "big")

            length = read(session.len_offset, session.len_w2, session.len_le)
            type_value = read(session.type_offset, session.type_w2, session.type_le)
            if length is None or type_value is None:
                msg.fail = R["FRAMING"]
                msg.loose = True
                return
            size = length + session.len_adjust
            msg.size = size
            msg.type_value = type_value
            header_end = max(session.len_offset + 1 + session.len_w2,
                             session.type_offset + 1 + session.type_w2)
            msg.header_cycle = byte_cycle(s, start + pos + header_end - 1)

            # Descriptor match, which also gives a framing failure its class
            desc = None
            for d in range(16):
                entry = frame.desc_entries[d]
                if entry is None:
                    continue
                decoded = Descriptor.decode(entry)
                if decoded.valid and decoded.type_code == type_value:
                    desc = (d, decoded)
                    break
            if size < 8 or size > 512 or pos + size > plen:
                msg.fail = R["FRAMING"]
                msg.cls = PASS if desc is None else desc[1].cls
                return
            cut = start + pos + size > available
            if desc is None:
                msg.unknown = True
                if session.unknown_pass:
                    msg.cls = PASS
                else:
                    msg.cls = PASS
                    msg.fail = R["UNKNOWN_TYPE"]
            else:
                msg.desc = desc[0]
                msg.cls = desc[1].cls
                cls = min(msg.cls, BLOCK)
                if cls == BLOCK:
                    msg.fail = R["BLOCK"]
                elif cls in (NEW, REPLACE):
                    checked += 1
                    if checked > 8:
                        msg.fail = R["CAP"]
                    else:
                        self._fields(frame, msg, desc[1], session, body, start, available, cut)
                        msg.checked = not cut or msg.whole or msg.instr_arrived
                        e = msg.last_cycle + 4
                        if cut:
                            # A record that left before the frame's end is not held back.
                            # Past MAX_FRAME the end is the word that passes it, whose
                            # bytes are not extracted.
                            end_word = byte_cycle(s, available - 1)
                            if frame.mac == "OVERSIZE":
                                end_word = byte_cycle(s, self.max_frame(s))
                            e = min(msg.last_cycle, end_word) + 4
                        if not msg.checked:
                            e = None
                        elif prev_e is not None:
                            e = max(e, prev_e + 1)
                        if e is not None:
                            prev_e = e
                            msg.extract_cycle = e
                            msg.read_cycle = e + 2
                            msg.check_cycle = e + 5
            if cut:
                msg.cut = True
                if msg.fail is None:
                    msg.fail = R["FRAMING"]
                return
            pos += size
            index += 1

    def _fields(self, frame, msg, desc, session, body, start, available, cut):
        s = frame.start_cycle
        base = start + msg.offset
        roles = desc.fields
        last = None
        values = {}
        for f, role in enumerate(roles):
            if not role.enable or (f == 1 and desc.side_mode != 0):
                continue
            end = role.offset + role.width
            if end > msg.size:
                continue
            cycle = byte_cycle(s, base + end - 1)
            last = cycle if last is None else max(last, cycle)
            if base + end > available:
                msg.whole = False
                continue
            chunk = body[base + role.offset:base + end]
            raw = int.from_bytes(chunk, "little" if role.le else "big")
            if role.signed and raw >> (8 * role.width - 1):
                raw -= 1 << (8 * role.width)
            values[f] = raw
        header_end = max(session.len_offset + 1 + session.len_w2,
                         session.type_offset + 1 + session.type_w2)
        header_cycle = byte_cycle(s, base + header_end - 1)
        msg.last_cycle = header_cycle if last is None else max(last, header_cycle)
        instr = roles[0]
        msg.instr_arrived = (instr.enable and instr.offset + instr.width <= msg.size
                             and base + instr.offset + instr.width <= available)

        # DESC
        desc_fault = not (roles[0].enable and roles[2].enable and roles[3].enable)
        if desc.side_mode == 0 and not roles[1].enable:
            desc_fault = True
        for f, role in enumerate(roles):
            if role.enable and (f != 1 or desc.side_mode == 0) \
                    and role.offset + role.width > msg.size:
                desc_fault = True
        msg.desc_fault = desc_fault

        # Instrument, side, price and quantity
        if 0 in values:
            key = (session.key_space << 64) | (values[0] & MASK64)
            msg.key = key
        else:
            msg.key = None
        if desc.side_mode == 1:
            msg.side = 0
        elif desc.side_mode == 2:
            msg.side = 1
        elif desc.side_mode == 0 and 1 in values:
            raw = values[1] & MASK64
            if raw == session.buy_code:
                msg.side = 0
            elif raw == session.sell_code:
                msg.side = 1
        if 2 in values:
            msg.price = sat(signed(values[2] & MASK64, 64) * session.multiplier, S64_MIN, S64_MAX)
        if 3 in values:
            q = signed(values[3] & MASK64, 64) if roles[3].signed else values[3] & MASK64
            msg.qty_raw = q
            msg.qty = q if 1 <= q <= QTY_MAX else None
        else:
            msg.qty_raw = None

    # Lookups at a cycle
    def lookup(self, key72, cycle):
        value = key72 & MASK64
        space = (key72 >> 64) & 0xFF
        for table, t in ((KEY0, 0), (KEY1, 1)):
            bucket = amb_net.bucket(t, self.regs["seed"][t], key72) & 0x3FF
            for way in range(4):
                entry = self._timeline_entry(self.keys[table].get(bucket * 4 + way), cycle - 1)
                if entry is None:
                    continue
                if (entry >> 127) & 1 and (entry & MASK64) == value \
                        and bits(entry, 64, 8) == space:
                    return bits(entry, 96, 12)
        return None

    def limit_at(self, index, cycle):
        return Limit.decode(self._timeline_entry(self.limits.get(index), cycle - 1) or 0)

    def tokens_at(self, session, cycle):
        """Tokens in the session's bucket at the start of cycle."""
        bucket = self.buckets[session][0]
        for epoch in self.buckets[session]:
            if epoch["fill"] < cycle:
                bucket = epoch
        tokens = bucket["burst"]
        refill = bucket["refill"]
        if refill == 0:
            return None
        # A session write refills the bucket, so only later takes count
        takes = sorted(t for t in self.takes[session] if t[0] > bucket["fill"])
        events = []
        tick = bucket["fill"] + refill
        while tick < cycle:
            events.append((tick, 0, 1))
            tick += refill
        events += [(when, 1, -n) for when, n in takes if when < cycle]
        for _, _, change in sorted(events):
            if change > 0:
                tokens = min(bucket["burst"], tokens + change)
            else:
                tokens = max(0, tokens + change)
        return tokens

    # Verdict
    def _decide(self, frame):
        frame.decided = True
        retrans_possible = False

        earlier = self._earlier(frame)
        if frame.checked:
            session = frame.session_entry
            tcp_state = self.tcp[frame.session]
            if frame.tcp and frame.tcp_class != "empty" and R["SYN_PAYLOAD"] not in frame.frame_reasons:
                expected, valid = tcp_state
                if valid and frame.seq == expected:
                    frame.tcp_class = "new"
                elif valid and ((expected - frame.seq - frame.tcp_payload) % (1 << 32)) < (1 << 31):
                    frame.tcp_class = "retrans"
                else:
                    frame.frame_reasons.append(R["SEQUENCE"])
            retrans_possible = frame.tcp_class == "retrans"
            if not frame.checks_done:
                self._check_messages(frame, session, earlier)

        # Frame reasons first, then the lowest failing message
        reasons = []
        if frame.mac in ("PREAMBLE", "INIT", "OVERSIZE", "RUNT"):
            reasons.append({"PREAMBLE": 1, "INIT": 2, "OVERSIZE": 3, "RUNT": 4}[frame.mac])
        reasons += frame.frame_reasons
        if frame.mac in ("PREAMBLE", "INIT"):
            reasons = reasons[:1]
        if not frame.checked and frame.kind != "arp" and not reasons \
                and not self.regs["default_pass"] and frame.mac != "ABORT":
            reasons.append(R["DEFAULT"])
        failing = None
        if not reasons:
            for msg in frame.messages:
                code = msg.reason(retrans=retrans_possible)
                if code is not None:
                    failing = msg
                    reasons.append(code)
                    break
        reason = min(reasons) if reasons else 0
        if failing is not None:
            reason = failing.reason(retrans=retrans_possible)

        # Outcome
        late = frame.fcs_cycle is not None and frame.verdict_cycle >= frame.fcs_cycle + self.delay
        frame.late = late and not frame.aborted
        if frame.aborted:
            frame.outcome = "abort"
            return
        if reason:
            frame.outcome = "reject"
        elif frame.mac == "FCS":
            frame.outcome = "inbound"
        elif frame.late:
            frame.outcome = "reject"
            reason = R["LATE"]
        else:
            frame.outcome = "pass"
        frame.reason = reason
        frame.poisoned = frame.outcome == "reject" or frame.late
        if frame.length < 4:
            frame.poisoned = False

        # Poisoning is counted as the first FCS byte leaves, a late frame's at its /S/
        v = frame.verdict_cycle
        if frame.late and not frame.late_counted:
            self._count_late(frame)
        elif frame.poisoned and not frame.late:
            self._count("TX_POISONED", frame.fcs_cycle + self.delay, frame.number)

        # Frame counters and commit
        if frame.outcome == "reject":
            self._count("FRAMES_REJECTED", v, frame.number)
            self._count("REJ_" + REASONS[reason], v, frame.number)
            self._reject_record(frame, reason, failing)
        elif frame.outcome == "pass":
            if frame.kind == "arp" and not frame.checked:
                self._count("FRAMES_ARP", v, frame.number)
            elif not frame.checked:
                self._count("FRAMES_DEFAULT_PASS", v, frame.number)
            else:
                self._count("FRAMES_PASSED", v, frame.number)
                if frame.tcp_class == "retrans":
                    self._count("TCP_RETRANS", v, frame.number)
                else:
                    self._commit(frame)

    def _earlier(self, frame):
        """Earlier frames whose charges may still be pending for this frame's checks."""
        first_read = min([m.read_cycle for m in frame.messages if m.checked], default=None)
        if first_read is None:
            return []
        return [f for f in self.frames_since_reset if (f.decided or f.checks_done)
                and f.number < frame.number and f.verdict_cycle >= first_read]

    def _early_checks(self, cycle):
        """Run the checks of undecided frames whose check counts fall before cycle."""
        due = None
        for position, frame in enumerate(self.queue):
            if any(m.checked and m.whole and m.extract_cycle + 8 < cycle
                   for m in frame.messages):
                due = position
        if due is None:
            return
        for frame in self.queue[:due + 1]:
            if frame.checked and not frame.checks_done:
                self._check_messages(frame, frame.session_entry, self._earlier(frame))

    def _check_messages(self, frame, session, earlier):
        pending_same = []
        for msg in frame.messages:
            if not msg.checked:
                continue
            r = msg.read_cycle
            x = msg.check_cycle
            fails = []
            if self.kill_active(x):
                fails.append(R["KILL"])
            if msg.desc_fault:
                fails.append(R["DESC"])
            limit = None
            if msg.key is not None:
                msg.instr = self.lookup(msg.key, r)
            if msg.instr is None:
                fails.append(R["NO_INSTR"])
            else:
                limit = self.limit_at(msg.instr, r)
                if not limit.enable:
                    fails.append(R["RESTRICTED"])
            if msg.side is None:
                fails.append(R["SIDE"])
            q = msg.qty
            if q is None or (limit is not None and q > limit.max_qty):
                fails.append(R["QTY"])
            if limit is not None:
                p = msg.price
                if p is not None and msg.side is not None:
                    if not limit.ref_valid:
                        fails.append(R["COLLAR"])
                    elif msg.side == 0 and p > limit.ref_price + limit.buy_band:
                        fails.append(R["COLLAR"])
                    elif msg.side == 1 and p < limit.ref_price - limit.sell_band:
                        fails.append(R["COLLAR"])
                elif p is not None and not limit.ref_valid:
                    fails.append(R["COLLAR"])
                if p is not None and q is not None:
                    if min(abs(p) * q, U64_MAX) > limit.max_notional:
                        fails.append(R["NOTIONAL"])
            msg.per_order = min(fails) if fails else None

            # Cumulative
            cumulative = []
            # A whole record of a cut message is judged on these too, but charges nothing
            exposure_known = (msg.instr is not None and msg.side is not None and q is not None
                              and not msg.desc_fault)
            if exposure_known:
                record = self.exposure_at(msg.instr, r)
                open_buy, open_sell = record.open_buy, record.open_sell
                # Committed or not, an earlier charge counts here until its verdict
                pending = list(pending_same)
                for other in earlier:
                    if other.verdict_cycle >= r:
                        pending += other.messages
                for m in pending:
                    if m.charge and m.instr == msg.instr:
                        if m.side == 0:
                            open_buy += m.qty
                        else:
                            open_sell += m.qty
                if msg.side == 0:
                    if open_buy + q > limit.max_open_buy:
                        cumulative.append(R["OPEN"])
                    if record.position + open_buy + q > limit.max_long:
                        cumulative.append(R["POSITION"])
                else:
                    if open_sell + q > limit.max_open_sell:
                        cumulative.append(R["OPEN"])
                    if record.position - open_sell - q < -limit.max_short:
                        cumulative.append(R["POSITION"])
                msg.charge = not msg.cut
            if session.rate_refill:
                tokens = self.tokens_at(frame.session, x)
                pending = len([m for m in pending_same if m.checked])
                for other in earlier:
                    if other.session == frame.session and other.verdict_cycle >= x:
                        pending += len([m for m in other.messages if m.checked])
                if tokens <= pending:
                    cumulative.append(R["RATE"])
            msg.cumulative = min(cumulative) if cumulative else None
            if msg.whole:
                self._count("MSG_CHECK_FAIL" if msg.per_order or msg.cumulative
                            else "MSG_CHECK_PASS", msg.extract_cycle + 8, frame.number)
            pending_same.append(msg)
        frame.checks_done = True

    def _commit(self, frame):
        frame.committed = True
        v = frame.verdict_cycle
        for msg in frame.messages:
            if msg.charge:
                record = self.exposure.get(msg.instr, Exposure())
                record = Exposure(record.open_buy, record.open_sell, record.position)
                if msg.side == 0:
                    record.open_buy = min(MASK48, record.open_buy + msg.qty)
                else:
                    record.open_sell = min(MASK48, record.open_sell + msg.qty)
                self._set_exposure(msg.instr, record, v)
        taken = len([m for m in frame.messages if m.checked])
        if taken and frame.session_entry.rate_refill:
            self.takes[frame.session].append((v, taken))
        if frame.tcp:
            expected, valid = self.tcp[frame.session]
            if frame.tcp_class == "empty":
                if frame.tcp_flags & 0x04:
                    self.tcp[frame.session] = (expected, False)
                elif frame.tcp_flags & 0x02:
                    self.tcp[frame.session] = ((frame.seq + 1) & MASK32, True)
            elif frame.tcp_class == "new":
                end = frame.seq + frame.tcp_payload + (1 if frame.tcp_flags & 0x01 else 0)
                self.tcp[frame.session] = (end & MASK32, True)

    def _reject_record(self, frame, reason, failing):
        msg_reason = 11 <= reason <= 25
        rec = {
            "cycle": frame.verdict_cycle, "frame": frame.number, "reason": reason,
            "class": 0, "msg_index": 0, "msg_valid": 0, "session": 0, "session_valid": 0,
            "instr": 0, "instr_valid": 0, "tcp": 0, "seq": 0,
            "ts": frame.start_cycle - self.reset_cycle,
        }
        if msg_reason and failing is not None:
            rec["msg_valid"] = 1
            rec["msg_index"] = failing.index
            rec["class"] = failing.cls if failing.cls is not None else 0
            if failing.cls is None:
                frame.loose.add("class")
                rec["loose_class"] = True
            if failing.instr is not None and failing.checked:
                rec["instr_valid"] = 1
                rec["instr"] = failing.instr
        if frame.session is not None:
            rec["session_valid"] = 1
            rec["session"] = frame.session
            if frame.tcp:
                rec["tcp"] = 1
                rec["seq"] = frame.seq
        frame.record = rec
        self.records.append(rec)
        v = frame.verdict_cycle
        if self.log_count(v, settle=False) >= LOG_DEPTH:
            self._count("LOG_OVERFLOW", v, frame.number)
        else:
            frame.logged = True
            self.log.append((v, rec))
            self.log_events.append((v, "add"))

    # Convenience views
    def committed_exposure(self, index):
        return self.exposure.get(index, Exposure())

    def tcp_state(self, session):
        return self.tcp[session]
