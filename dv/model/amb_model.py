"""Transaction-level reference model of Amber-T2T.

The model predicts registers, counters, table contents, instrument state and the orders
that a sequence of received frames produces. It is not cycle-accurate: a frame is
processed whole in rx_frame, a table command ends at once, and time only passes in
advance_cycles. Predictions stay exact when the test keeps to these rules:

- Call the model in the order the block sees events. Call rx_frame for a frame before
  any register or table access that the block performs after that frame's verdict, and
  wait for the verdict in the block (at least 32 cycles after /T/) before reading state.
  A frame takes MAX_FRAME and the bank at its /S/, so a write of either whose access
  cycle is the /S/ cycle or later goes to the model after the frame's rx_frame.
- Rate limit: either leave RATE_REFILL at 0, or call advance_cycles with the cycles
  between fires (the model refills one token every RATE_REFILL cycles from the last
  write of RATE_REFILL or RATE_BURST). Fires of one frame are taken with no time between
  them. The safe use is a refill that is either far longer or far shorter than the
  test's spacing of fires.
- Order queue: by default the model drains the queue at the end of every rx_frame, so
  every queued order gets its fate at once. It predicts queue-full drops only where the
  specification alone decides them: the orders of a wait-for-check frame cannot leave
  before its verdict, which follows every fire of the frame, so with the queue empty at
  the frame's start its ninth and later queued fires are dropped. With orders of earlier
  frames still queued (drain=False) the free room depends on timing, so such a frame
  raises QueueTimingUndefined once its fires could overflow. Send-and-poison orders can
  leave while the frame streams, so their drops depend on timing too. Where timing
  decides, a test passes queue_free (free slots left for this frame's fires) or
  queue_full (indexes of this frame's fires that must be dropped as full) to rx_frame.
- Kill: kill(active) and set_kill_pin() act between frames. To kill orders that are still
  queued, call rx_frame with drain=False, then drain(n) for the orders that the block has
  already started (their /S/ was sent), then raise kill, which discards the rest.
- Send-and-poison orders whose frame fails have fate 'poisoned': the block either sends
  them with an inverted FCS or drops them before they start, depending on timing. An
  order that reaches 1,518 bytes with its verdict pending is poisoned whatever the
  verdict; the model does not predict that case, so keep inbound frames short enough.
- Bank swaps: SWAP_PENDING in the model is set while an order of the old bank is still
  queued (drain=False). The block may show it set for a few more cycles, so poll
  STATUS.SWAP_PENDING in the block before the next swap or old-bank write.
- Host frames: a SEND write queues the expected frame in host_frames. Call
  host_tx_done() when the block has sent it, which clears HOST_TX_BUSY and counts it.
- Initialization: the model starts with initialization done. Call reset(init_done=False)
  and finish_init() to model the time before INIT_DONE; table commands issued before
  finish_init run in it.
- CYCLE, LAST_RX_TS and LAST_TX_TS are timing values. The model returns its own cycle
  count and whatever the test stores in last_rx_ts and last_tx_ts.
- Truncated, aborted and oversized frames: the parser and extractor see every byte that
  the MAC forwarded, which ends before the word that shows the abort or the passing of
  MAX_FRAME, and the last four of them are taken as the FCS. A header byte at or past
  that FCS is absent, so a frame that ends before the byte that decides a header check
  counts in no header counter. In a packet cut
  short, a message is framed once its length field has arrived, matched once its type
  field has arrived, and its key is sent once the instrument field has arrived. Once
  its last role field has arrived it is processed whole, so it updates the speculative
  state and may fire, with the order then poisoned or dropped.

Entries are Python ints laid out as in the interface specification (bit b of the entry
is bit b of the int). amb_layout has pack and unpack helpers for every table.
"""

from dataclasses import dataclass, field
from typing import List, Optional

from . import amb_layout as L
from . import amb_extract
from . import amb_net as N

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1
QUEUE_DEPTH = 8


class ModelUndefined(Exception):
    """A frame used a table entry that was never written (its contents are undefined)."""


class QueueTimingUndefined(Exception):
    """Order queue drops of a frame depend on cycle timing, so the test must declare them."""


@dataclass
class Message:
    """One message of a packet, in payload order.

    outcome is one of:
    'hit' (key found, state updated, evaluated when the descriptor says so),
    'no_instr' (key not found), 'no_key' (no instrument field, record of kind NOKEY),
    'unknown_type', 'malformed_size', 'malformed_field' (a field past the message end),
    'cut' (the packet ended inside the message).
    """

    offset: int
    size: Optional[int]
    type_code: Optional[int]
    desc: Optional[int]
    outcome: str
    key: Optional[int] = None
    instr: Optional[int] = None
    record: Optional[dict] = None
    key_sent: bool = False
    fired: Optional[str] = None


@dataclass
class Fire:
    msg: int
    instr: int
    side: str
    tmpl: int
    bank: int
    price: int
    qty: int
    policy: int


@dataclass
class Order:
    """One fire after commit control.

    outcome is 'queued', 'killed', 'rate_limited' or 'queue_full'. For queued orders oid
    and data (patched template padded to 60 bytes, no FCS) are set, and fate is 'sent',
    'poisoned', 'check_failed' or 'killed' (killed while queued), or None while queued.
    """

    fire: Fire
    outcome: str
    oid: Optional[int] = None
    data: Optional[bytes] = None
    fate: Optional[str] = None
    verdict_pass: Optional[bool] = None


@dataclass
class FrameOutcome:
    verdict_pass: bool
    drop_reason: Optional[str]
    packet_accepted: bool
    feed: Optional[int]
    bank: int = 0
    mac_result: Optional[str] = None
    header_result: Optional[str] = None
    truncated: bool = False
    seq: Optional[int] = None
    seq_result: Optional[str] = None
    messages: List[Message] = field(default_factory=list)
    fires: List[Fire] = field(default_factory=list)
    orders: List[Order] = field(default_factory=list)


class AmbModel:
    """Reference model of the whole block at its ports, one transaction at a time."""

    def __init__(self, feed_aw=6, instr_aw=12, tmpl_aw=8):
        self.feed_aw = feed_aw
        self.instr_aw = instr_aw
        self.tmpl_aw = tmpl_aw
        self.n_feeds = 1 << feed_aw
        self.n_instr = 1 << instr_aw
        self.n_tmpl = 1 << tmpl_aw
        self.n_buckets = self.n_instr // 4
        self.table_size = {
            L.TBL_FEED: self.n_feeds,
            L.TBL_TYPES: self.n_feeds,
            L.TBL_DESC: self.n_feeds * 32,
            L.TBL_KEY0: self.n_instr,
            L.TBL_KEY1: self.n_instr,
            L.TBL_STATE: self.n_instr,
            L.TBL_RULE: self.n_instr,
            L.TBL_TMPL: self.n_tmpl * 32,
            L.TBL_TMPL_META: self.n_tmpl,
            L.TBL_SEQ: self.n_feeds,
            L.TBL_HOST_TX: 512,
        }
        key_layout = tuple(
            (n, lsb, instr_aw if n == "index" else w, s) for n, lsb, w, s in L.KEY_LAYOUT
        )
        rule_layout = tuple(
            (n, lsb, tmpl_aw if n.endswith("_tmpl") else w, s) for n, lsb, w, s in L.RULE_LAYOUT
        )
        self.key_layout = key_layout
        self.rule_layout = rule_layout
        self.table_mask = {
            L.TBL_FEED: L.layout_mask(L.FEED_LAYOUT),
            L.TBL_TYPES: (1 << 512) - 1,
            L.TBL_DESC: L.layout_mask(L.DESC_LAYOUT),
            L.TBL_KEY0: L.layout_mask(key_layout),
            L.TBL_KEY1: L.layout_mask(key_layout),
            L.TBL_STATE: L.layout_mask(L.STATE_LAYOUT),
            L.TBL_RULE: L.layout_mask(rule_layout),
            L.TBL_TMPL: MASK32,
            L.TBL_TMPL_META: L.layout_mask(L.META_LAYOUT),
            L.TBL_SEQ: L.layout_mask(L.SEQ_LAYOUT),
            L.TBL_HOST_TX: MASK32,
        }
        # RAMs that reset does not touch
        self.types = {}
        self.desc = {}
        self.tmpl = ({}, {})
        self.meta = ({}, {})
        self.host_tx = {}
        self.last_rx_ts = 0
        self.last_tx_ts = 0
        self.reset()

    # ------------------------------------------------------------------
    # Reset and initialization

    def reset(self, init_done=True):
        """rst_n: registers and counters to reset values, tables as after initialization."""
        self.counters = [0] * len(L.COUNTER_NAMES)
        self.ctrl_kill = False
        self.kill_pin = False
        self.kill_pin_level = False
        self.max_frame = 1522
        self.rate_refill = 0
        self.rate_burst = 16
        self.tokens = 16
        self.refill_phase = 0
        self.next_oid = 0
        self.oid_lo_held = 0
        self.latched_hi = {L.REG_ORDER_ID_HI: 0, L.REG_CYCLE_HI: 0,
                           L.REG_LAST_RX_TS_HI: 0, L.REG_LAST_TX_TS_HI: 0}
        self.seed = [0, 0]
        self.htx_len = 0
        self.host_tx_busy = False
        self.host_frames = []
        self.cycle = 0
        self.last_rx_ts = 0
        self.last_tx_ts = 0
        self.tbl_cmd = 0
        self.tbl_index = 0
        self.tbl_err = 0
        self.tbl_busy = False
        self.pending_cmd = None
        self.staging = [0] * 16
        self.active_bank = 0
        self.swap_from = None
        self.queue = []

        # Flops and initialized RAMs
        self.feeds = [0] * self.n_feeds
        self.feed_ctx = [L.unpack(L.FEED_LAYOUT, 0) for _ in range(self.n_feeds)]
        self.seq_state = [None] * self.n_feeds
        self.keys = ({}, {})
        self.committed = {}
        self.rules = ({}, {})
        self.rule_cache = ({}, {})
        self.desc_cache = {}
        self.meta_cache = ({}, {})
        self.init_done = init_done

    def finish_init(self):
        """INIT_DONE rises; a table command held since reset runs now."""
        self.init_done = True
        if self.pending_cmd is not None:
            cmd, index, words = self.pending_cmd
            self.pending_cmd = None
            self.tbl_busy = False
            self._run_command(cmd, index, words)

    # ------------------------------------------------------------------
    # Counters and kill

    def _count(self, name, n=1):
        i = L.COUNTER_INDEX[name]
        self.counters[i] = (self.counters[i] + n) & MASK32

    def counter(self, name: str) -> int:
        return self.counters[L.COUNTER_INDEX[name]]

    def counters_dict(self):
        return dict(zip(L.COUNTER_NAMES, self.counters))

    @property
    def kill_active(self):
        return self.ctrl_kill or self.kill_pin

    def _apply_kill(self):
        if self.kill_active:
            for order in self.queue:
                order.fate = "killed"
                self._count("ORD_KILLED")
            self.queue = []

    def kill(self, active=True):
        """Set or clear CTRL.KILL, keeping CNT_CLEAR at 0."""
        self.ctrl_kill = bool(active)
        self._apply_kill()

    def set_kill_pin(self, level):
        """Level of the synchronized kill input from now on."""
        self.kill_pin_level = bool(level)
        if level:
            self.kill_pin = True
        self._apply_kill()

    # ------------------------------------------------------------------
    # Time

    def advance_cycles(self, n):
        """Let n clock cycles pass (cycle counter and token refill)."""
        self.cycle = (self.cycle + n) & MASK64
        if self.rate_refill:
            total = self.refill_phase + n
            self.tokens = min(self.rate_burst, self.tokens + total // self.rate_refill)
            self.refill_phase = total % self.rate_refill

    def _restart_bucket(self):
        self.tokens = self.rate_burst
        self.refill_phase = 0

    # ------------------------------------------------------------------
    # APB

    def _status(self):
        return (
            (L.STATUS_INIT_DONE if self.init_done else 0)
            | (L.STATUS_ACTIVE_BANK if self.active_bank else 0)
            | (L.STATUS_SWAP_PENDING if self.swap_pending else 0)
            | (L.STATUS_KILL_ACTIVE if self.kill_active else 0)
            | (L.STATUS_KILL_PIN if self.kill_pin else 0)
            | (L.STATUS_HOST_TX_BUSY if self.host_tx_busy else 0)
        )

    def _mapped(self, addr):
        return (
            addr <= L.REG_TBL_STATUS
            or L.REG_TBL_DATA0 <= addr < L.REG_TBL_DATA0 + 64
            or L.REG_CNT_BASE <= addr < L.REG_CNT_BASE + 4 * len(L.COUNTER_NAMES)
        )

    def reg_read(self, addr) -> tuple:
        """APB read; returns (value, pslverr). value is None where the block's value is
        undefined (staging words after reading an entry that was never written)."""
        addr &= 0xFFFC
        if not self._mapped(addr):
            return 0, True
        if L.REG_TBL_DATA0 <= addr < L.REG_TBL_DATA0 + 64:
            return self.staging[(addr - L.REG_TBL_DATA0) // 4], False
        if addr >= L.REG_CNT_BASE:
            return self.counters[(addr - L.REG_CNT_BASE) // 4], False
        wide = {
            L.REG_ORDER_ID_LO: (self.next_oid, L.REG_ORDER_ID_HI),
            L.REG_CYCLE_LO: (self.cycle, L.REG_CYCLE_HI),
            L.REG_LAST_RX_TS_LO: (self.last_rx_ts, L.REG_LAST_RX_TS_HI),
            L.REG_LAST_TX_TS_LO: (self.last_tx_ts, L.REG_LAST_TX_TS_HI),
        }
        if addr in wide:
            value, hi = wide[addr]
            self.latched_hi[hi] = (value >> 32) & MASK32
            return value & MASK32, False
        if addr in self.latched_hi:
            return self.latched_hi[addr], False
        simple = {
            L.REG_ID: L.ID_VALUE,
            L.REG_VERSION: L.VERSION_VALUE,
            L.REG_CTRL: int(self.ctrl_kill),
            L.REG_STATUS: self._status(),
            L.REG_BANK_SWAP: 0,
            L.REG_KILL_CLEAR: 0,
            L.REG_MAX_FRAME: self.max_frame,
            L.REG_RATE_REFILL: self.rate_refill,
            L.REG_RATE_BURST: self.rate_burst,
            L.REG_HASH_SEED0: self.seed[0],
            L.REG_HASH_SEED1: self.seed[1],
            L.REG_HOST_TX_CTRL: self.htx_len,
            L.REG_TBL_CMD: self.tbl_cmd,
            L.REG_TBL_INDEX: self.tbl_index,
            L.REG_TBL_STATUS: int(self.tbl_busy) | (self.tbl_err << 1),
        }
        return simple[addr], False

    def reg_write(self, addr, value) -> bool:
        """APB write; returns pslverr."""
        addr &= 0xFFFC
        value &= MASK32
        if not self._mapped(addr):
            return True
        if L.REG_TBL_DATA0 <= addr < L.REG_TBL_DATA0 + 64:
            if self.tbl_busy:
                return True
            self.staging[(addr - L.REG_TBL_DATA0) // 4] = value
            return False
        read_only = (L.REG_ID, L.REG_VERSION, L.REG_STATUS, L.REG_CYCLE_LO, L.REG_CYCLE_HI,
                     L.REG_LAST_RX_TS_LO, L.REG_LAST_RX_TS_HI, L.REG_LAST_TX_TS_LO,
                     L.REG_LAST_TX_TS_HI, L.REG_TBL_STATUS)
        if addr >= L.REG_CNT_BASE or addr in read_only:
            return True
        if addr == L.REG_CTRL:
            self.ctrl_kill = bool(value & L.CTRL_KILL)
            if value & L.CTRL_CNT_CLEAR:
                self.counters = [0] * len(L.COUNTER_NAMES)
            self._apply_kill()
        elif addr == L.REG_BANK_SWAP:
            return self.bank_swap()
        elif addr == L.REG_KILL_CLEAR:
            if value & 1:
                self.kill_pin = self.kill_pin_level
        elif addr == L.REG_MAX_FRAME:
            self.max_frame = value & 0x3FFF
        elif addr == L.REG_RATE_REFILL:
            self.rate_refill = value & 0xFFFF
            self._restart_bucket()
        elif addr == L.REG_RATE_BURST:
            self.rate_burst = value & 0xFFFF
            self._restart_bucket()
        elif addr == L.REG_ORDER_ID_LO:
            self.oid_lo_held = value
        elif addr == L.REG_ORDER_ID_HI:
            self.next_oid = (value << 32) | self.oid_lo_held
        elif addr == L.REG_HASH_SEED0:
            self.seed[0] = value
        elif addr == L.REG_HASH_SEED1:
            self.seed[1] = value
        elif addr == L.REG_HOST_TX_CTRL:
            length = value & 0xFFF
            if value & L.HTX_CTRL_SEND:
                if self.host_tx_busy or self.tbl_busy or length == 0 or length > 2048:
                    return True
                self.htx_len = length
                self._host_send(length)
            else:
                self.htx_len = length
        elif addr == L.REG_TBL_CMD:
            if self.tbl_busy:
                return True
            self.tbl_cmd = value & (0xF | L.TBL_CMD_WRITE | L.TBL_CMD_BANK)
            if not self.init_done:
                self.tbl_busy = True
                self.tbl_err = L.ERR_NONE
                self.pending_cmd = (self.tbl_cmd, self.tbl_index, list(self.staging))
            else:
                self._run_command(self.tbl_cmd, self.tbl_index, self.staging)
        elif addr == L.REG_TBL_INDEX:
            if self.tbl_busy:
                return True
            self.tbl_index = value & 0x1FFF
        return False

    def _run_command(self, cmd, index, words):
        table = cmd & 0xF
        bank = 1 if cmd & L.TBL_CMD_BANK else 0
        if cmd & L.TBL_CMD_WRITE:
            entry = 0
            for i, w in enumerate(words):
                entry |= (w or 0) << (32 * i)
            self.tbl_err = self.table_write(table, index, entry, bank)
        else:
            err, entry = self.table_read(table, index, bank)
            self.tbl_err = err
            if err == L.ERR_NONE:
                if entry is None:
                    self.staging = [None] * 16
                else:
                    self.staging = L.entry_to_words(entry)

    # ------------------------------------------------------------------
    # Host transmit

    def _host_send(self, length):
        data = bytearray()
        for w in range((length + 3) // 4):
            word = self.host_tx.get(w)
            if word is None:
                raise ModelUndefined(f"HOST_TX word {w} was never written")
            data += word.to_bytes(4, "little")
        data = bytes(data[:length])
        if len(data) < 60:
            data += bytes(60 - len(data))
        self.host_frames.append(data)
        self.host_tx_busy = True

    def host_tx_done(self) -> bytes:
        """The block has sent the oldest host frame; returns its expected bytes."""
        data = self.host_frames.pop(0)
        self.host_tx_busy = bool(self.host_frames)
        self._count("TX_HOST_FRAMES")
        return data

    # ------------------------------------------------------------------
    # Banks

    @property
    def swap_pending(self):
        if self.swap_from is None:
            return False
        if any(o.fire.bank == self.swap_from for o in self.queue):
            return True
        self.swap_from = None
        return False

    def bank_swap(self) -> bool:
        """Write BANK_SWAP; returns pslverr."""
        if self.tbl_busy or self.swap_pending:
            return True
        self.swap_from = self.active_bank
        self.active_bank ^= 1
        return False

    # ------------------------------------------------------------------
    # Tables

    def _check(self, table, index, bank, write):
        if table not in self.table_size:
            return L.ERR_TABLE
        if not 0 <= index < self.table_size[table]:
            return L.ERR_INDEX
        if write:
            if table == L.TBL_SEQ:
                return L.ERR_REFUSED
            if table in L.BANKED_TABLES and (bank == self.active_bank or self.swap_pending):
                return L.ERR_REFUSED
            if table == L.TBL_HOST_TX and self.host_tx_busy:
                return L.ERR_REFUSED
        return L.ERR_NONE

    def table_write(self, table, index, entry, bank=0) -> int:
        """Write one entry as a TBL_CMD write would; returns TBL_STATUS.ERR."""
        err = self._check(table, index, bank, True)
        if err:
            return err
        entry &= self.table_mask[table]
        if table == L.TBL_FEED:
            self.feeds[index] = entry
            self.feed_ctx[index] = L.unpack(L.FEED_LAYOUT, entry)
            self.seq_state[index] = None
        elif table == L.TBL_TYPES:
            self.types[index] = L.unpack_types(entry)
        elif table == L.TBL_DESC:
            self.desc[index] = entry
            self.desc_cache.pop(index, None)
        elif table in (L.TBL_KEY0, L.TBL_KEY1):
            self.keys[table - L.TBL_KEY0][index] = entry
        elif table == L.TBL_STATE:
            self.committed[index] = L.unpack(L.STATE_LAYOUT, entry)
        elif table == L.TBL_RULE:
            self.rules[bank][index] = entry
            self.rule_cache[bank].pop(index, None)
        elif table == L.TBL_TMPL:
            self.tmpl[bank][index] = entry
        elif table == L.TBL_TMPL_META:
            self.meta[bank][index] = entry
            self.meta_cache[bank].pop(index, None)
        elif table == L.TBL_HOST_TX:
            self.host_tx[index] = entry
        return L.ERR_NONE

    def table_read(self, table, index, bank=0) -> tuple:
        """Read one entry; returns (err, entry), entry None when undefined or on error."""
        err = self._check(table, index, bank, False)
        if err:
            return err, None
        if table == L.TBL_FEED:
            entry = self.feeds[index]
        elif table == L.TBL_TYPES:
            codes = self.types.get(index)
            entry = None if codes is None else L.pack_types(codes)
        elif table == L.TBL_DESC:
            entry = self.desc.get(index)
        elif table in (L.TBL_KEY0, L.TBL_KEY1):
            entry = self.keys[table - L.TBL_KEY0].get(index, 0)
        elif table == L.TBL_STATE:
            entry = L.pack(L.STATE_LAYOUT, **self.state(index))
        elif table == L.TBL_RULE:
            entry = self.rules[bank].get(index, 0)
        elif table == L.TBL_TMPL:
            entry = self.tmpl[bank].get(index)
        elif table == L.TBL_TMPL_META:
            entry = self.meta[bank].get(index)
        elif table == L.TBL_SEQ:
            seq = self.seq_state[index]
            entry = 0 if seq is None else (seq | (1 << 64))
        else:
            entry = self.host_tx.get(index)
        return L.ERR_NONE, entry

    def _desc(self, feed, d):
        index = feed * 32 + d
        cached = self.desc_cache.get(index)
        if cached is None:
            entry = self.desc.get(index)
            if entry is None:
                raise ModelUndefined(f"DESC entry {index} was never written")
            cached = L.unpack_desc(entry)
            self.desc_cache[index] = cached
        return cached

    def _rule(self, bank, index):
        cached = self.rule_cache[bank].get(index)
        if cached is None:
            cached = L.unpack(self.rule_layout, self.rules[bank].get(index, 0))
            self.rule_cache[bank][index] = cached
        return cached

    def _meta(self, bank, tmpl):
        cached = self.meta_cache[bank].get(tmpl)
        if cached is None:
            entry = self.meta[bank].get(tmpl)
            if entry is None:
                raise ModelUndefined(f"TMPL_META {tmpl} of bank {bank} was never written")
            cached = L.unpack_meta(entry)
            self.meta_cache[bank][tmpl] = cached
        return cached

    # ------------------------------------------------------------------
    # Keys and state

    def hash_bucket(self, table: int, key72: int) -> int:
        return N.bucket(table, self.seed[table], key72) & (self.n_buckets - 1)

    def lookup(self, key72):
        """Instrument index of a 72-bit key, or None when no valid slot holds it."""
        value = key72 & MASK64
        space = (key72 >> 64) & 0xFF
        for t in (0, 1):
            base = self.hash_bucket(t, key72) * 4
            slots = self.keys[t]
            for way in range(4):
                entry = slots.get(base + way, 0)
                if (entry >> 127) & 1 and (entry & MASK64) == value and ((entry >> 64) & 0xFF) == space:
                    return (entry >> 96) & (self.n_instr - 1)
        return None

    def state(self, index: int) -> dict:
        """Committed state of an instrument, as unpacked from a STATE entry."""
        st = self.committed.get(index)
        if st is None:
            return L.unpack(L.STATE_LAYOUT, 0)
        return dict(st)

    # ------------------------------------------------------------------
    # Orders

    def expected_order_bytes(self, tmpl, bank, price, qty, oid) -> bytes:
        """Patched template padded to 60 bytes, without FCS."""
        meta = self._meta(bank, tmpl)
        length = min(max(meta["len"], 1), 128)
        data = bytearray()
        for w in range((length + 3) // 4):
            word = self.tmpl[bank].get(tmpl * 32 + w)
            if word is None:
                raise ModelUndefined(f"TMPL word {tmpl * 32 + w} of bank {bank} was never written")
            data += word.to_bytes(4, "little")
        del data[length:]

        def place(offset, chunk, record):
            for i, b in enumerate(chunk):
                if offset + i < length:
                    data[offset + i] = b
                    record.append((offset + i, b))

        udp_patches = []
        for name, value in (("price", price), ("qty", qty), ("oid", oid)):
            patch = meta[name]
            if patch["en"]:
                chunk = (value & MASK64).to_bytes(8, "little")[:patch["width"]]
                if not patch["le"]:
                    chunk = chunk[::-1]
                place(patch["offset"], chunk, udp_patches)
        ip_patches = []
        if meta["ipid_en"]:
            place(meta["ipid_offset"], (oid & 0xFFFF).to_bytes(2, "big"), ip_patches)
        for en, off, patches, udp in (("ipcsum_en", "ipcsum_offset", ip_patches, False),
                                      ("udpcsum_en", "udpcsum_offset", udp_patches, True)):
            if meta[en]:
                o = meta[off]
                stored = int.from_bytes(data[o:o + 2], "big")
                new = N.incremental_checksum(stored, N.patch_sum(patches))
                if udp and new == 0:
                    new = 0xFFFF
                place(o, new.to_bytes(2, "big"), [])
        if len(data) < 60:
            data += bytes(60 - len(data))
        return bytes(data)

    def _queue_room(self, policy, queue_free, queue_full):
        """Free queue slots for this frame's fires, or None when they are not limited."""
        if queue_free is not None or queue_full:
            return queue_free
        if policy != L.POLICY_WAIT:
            return None
        return QUEUE_DEPTH - len(self.queue)

    def _commit_fire(self, fire, verdict_pass, index_in_frame, queue_free, queue_full,
                     queued_here, undecided=False):
        self._count("FIRES")
        if self.kill_active:
            self._count("ORD_KILLED")
            return Order(fire, "killed")
        if self.rate_refill and self.tokens == 0:
            self._count("ORD_RATE_LIMITED")
            return Order(fire, "rate_limited")
        if undecided and queued_here >= queue_free:
            raise QueueTimingUndefined(
                "fire %d of a wait-for-check frame meets %d orders of earlier frames in the "
                "queue" % (index_in_frame, len(self.queue) - queued_here))
        if index_in_frame in queue_full or (queue_free is not None and queued_here >= queue_free):
            self._count("ORD_QUEUE_FULL")
            return Order(fire, "queue_full")
        if self.rate_refill:
            self.tokens -= 1
        oid = self.next_oid
        self.next_oid = (self.next_oid + 1) & MASK64
        self._count("ORD_QUEUED")
        data = self.expected_order_bytes(fire.tmpl, fire.bank, fire.price, fire.qty, oid)
        order = Order(fire, "queued", oid=oid, data=data, verdict_pass=verdict_pass)
        self.queue.append(order)
        return order

    def drain(self, count=None):
        """Give the oldest count queued orders (all when None) their fate."""
        n = len(self.queue) if count is None else min(count, len(self.queue))
        done, self.queue = self.queue[:n], self.queue[n:]
        for order in done:
            if order.verdict_pass:
                order.fate = "sent"
                self._count("ORD_SENT")
            elif order.fire.policy == L.POLICY_POISON:
                order.fate = "poisoned"
                self._count("ORD_POISONED")
            else:
                order.fate = "check_failed"
                self._count("ORD_CHECK_FAILED")
        return done

    # ------------------------------------------------------------------
    # Receive

    def _parse_headers(self, seen):
        """Header checks in order; returns (result, feed, payload start, payload length).

        result is None when the frame ends inside its headers, 'ok' for a matched
        packet, and otherwise the counter name of the first failing check. The last
        four bytes of seen are the FCS, so a header byte among them is absent.
        """
        n = len(seen) - 4
        if n < 14:
            return None, None, 0, 0
        etype = int.from_bytes(seen[12:14], "big")
        ip = 14
        if etype == N.ETH_VLAN:
            if n < 18:
                return None, None, 0, 0
            etype = int.from_bytes(seen[16:18], "big")
            ip = 18
        if etype != N.ETH_IPV4:
            return "RX_NOT_UDP", None, 0, 0
        # The protocol byte decides the IPv4 field checks, and the UDP length the rest
        if n < ip + 10:
            return None, None, 0, 0
        version = seen[ip] >> 4
        ihl = seen[ip] & 0xF
        hdr_bytes = 4 * ihl
        if seen[ip + 9] != N.IP_PROTO_UDP:
            return "RX_NOT_UDP", None, 0, 0
        total = int.from_bytes(seen[ip + 2:ip + 4], "big")
        flags_frag = int.from_bytes(seen[ip + 6:ip + 8], "big")
        if version != 4 or ihl < 5 or flags_frag & 0x3FFF or total < hdr_bytes + 8:
            return "RX_IP_ERR", None, 0, 0
        udp = ip + hdr_bytes
        if n < udp + 6:
            return None, None, 0, 0
        udp_len = int.from_bytes(seen[udp + 4:udp + 6], "big")
        if udp_len < 8 or udp_len > total - hdr_bytes:
            return "RX_IP_ERR", None, 0, 0
        if N.oc_sum(seen[ip:udp]) != 0xFFFF:
            return "RX_IP_CSUM_ERR", None, 0, 0
        dst_ip = int.from_bytes(seen[ip + 16:ip + 20], "big")
        dst_port = int.from_bytes(seen[udp + 2:udp + 4], "big")
        for f, ctx in enumerate(self.feed_ctx):
            if ctx["valid"] and ctx["group"] == dst_ip and ctx["port"] == dst_port:
                return "ok", f, udp + 8, udp_len - 8
        return "RX_NO_FEED", None, 0, 0

    def rx_frame(self, frame: bytes, aborted=False, preamble_ok=True, init_done=True,
                 drain=True, queue_free=None, queue_full=()) -> FrameOutcome:
        """Process one frame, destination MAC through FCS, as it arrived after the SFD.

        For an aborted frame, pass the bytes that arrived before the abort. The MAC does
        not forward the word that shows an abort or the passing of MAX_FRAME, so the
        model drops those bytes. queue_free and queue_full declare order queue drops
        (see the module description).
        """
        frame = bytes(frame)
        bank = self.active_bank
        out = FrameOutcome(verdict_pass=False, drop_reason=None, packet_accepted=False,
                           feed=None, bank=bank)
        if not (init_done and self.init_done):
            self._count("RX_INIT_DROP")
            out.drop_reason = "RX_INIT_DROP"
            return out
        if not preamble_ok:
            self._count("RX_PREAMBLE_ERR")
            out.drop_reason = "RX_PREAMBLE_ERR"
            return out

        # MAC
        self._count("RX_FRAMES")
        size = len(frame)
        if size > self.max_frame:
            mac = "RX_OVERSIZE"
        elif aborted:
            mac = "RX_ABORT"
        elif size < 64:
            mac = "RX_RUNT"
        elif not N.fcs_ok(frame):
            mac = "RX_FCS_ERR"
        else:
            mac = "RX_OK"
        self._count(mac)
        out.mac_result = mac
        seen = frame
        if size > self.max_frame:
            seen = frame[:self.max_frame & ~3]
        if aborted:
            seen = seen[:len(seen) & ~3]
        verdict = mac == "RX_OK"
        if not verdict:
            out.drop_reason = mac

        # Headers
        result, feed, start, plen = self._parse_headers(seen)
        out.header_result = result
        if result != "ok":
            if result is not None:
                self._count(result)
                if out.drop_reason is None:
                    out.drop_reason = result
            out.verdict_pass = verdict
            return out
        self._count("RX_PACKETS")
        out.packet_accepted = True
        out.feed = feed
        ctx = self.feed_ctx[feed]
        if start + plen > len(seen) - 4:
            out.truncated = True
            self._count("RX_TRUNCATED")
            verdict = False
            if out.drop_reason is None:
                out.drop_reason = "RX_TRUNCATED"
        out.verdict_pass = verdict
        payload = seen[start:start + plen]

        # Messages
        codes = self.types.get(feed)
        extracted, events = amb_extract.extract_packet(
            payload, plen, ctx, codes, lambda d: self._desc(feed, d))
        self._count("MSG_COUNT", events["msg"])
        self._count("MSG_MALFORMED", events["malformed"])
        self._count("MSG_UNKNOWN_TYPE", events["unknown_type"])

        speculative = {}
        multiplier = ctx["multiplier"]
        key_space = ctx["key_space"]
        for ext in extracted:
            msg = Message(ext.offset, ext.size, ext.type_code, ext.desc, ext.outcome,
                          key_sent=ext.key_sent)
            out.messages.append(msg)
            if ext.key_sent:
                msg.key = (key_space << 64) | ext.key
                msg.instr = self.lookup(msg.key)
                if msg.instr is None:
                    self._count("MSG_NO_INSTR")
            if ext.outcome != "record":
                continue
            if ext.kind == L.REC_NOKEY:
                msg.outcome = "no_key"
                msg.record = dict(ext.record)
                continue
            if msg.instr is None:
                msg.outcome = "no_instr"
                msg.record = dict(ext.record)
                continue
            msg.outcome = "hit"
            rec = dict(ext.record)
            for name in ("bid_px", "ask_px", "trade_px"):
                if rec[name] is not None:
                    rec[name + "_scaled"] = amb_extract.scale_price(rec[name], multiplier)
            msg.record = rec
            st = speculative.get(msg.instr)
            if st is None:
                st = self.state(msg.instr)
                speculative[msg.instr] = st
            for side in ("bid", "ask", "trade"):
                if rec[side + "_px"] is not None:
                    st[side + "_px"] = rec[side + "_px_scaled"]
                    st[side + "_valid"] = 1
            for side in ("bid", "ask", "trade"):
                if rec[side + "_qty"] is not None:
                    st[side + "_qty"] = rec[side + "_qty"]
            if ext.evaluate:
                fire = self._evaluate(len(out.messages) - 1, msg.instr, st, bank, ctx["policy"])
                if fire is not None:
                    msg.fired = fire.side
                    out.fires.append(fire)

        # Commit control
        declared = queue_free is not None or bool(queue_full)
        queue_free = self._queue_room(ctx["policy"], queue_free, queue_full)
        undecided = not declared and queue_free is not None and bool(self.queue)
        queued_here = 0
        for i, fire in enumerate(out.fires):
            order = self._commit_fire(fire, verdict, i, queue_free, set(queue_full), queued_here,
                                      undecided)
            if order.outcome == "queued":
                queued_here += 1
            out.orders.append(order)

        # Verdict
        if ctx["seq_en"]:
            width = ctx["seq_width_m1"] + 1
            offset = ctx["seq_offset"]
            if plen >= offset + width and len(payload) >= offset + width:
                seq = int.from_bytes(payload[offset:offset + width],
                                     "little" if ctx["seq_le"] else "big")
                out.seq = seq
                if verdict:
                    out.seq_result = self._sequence(feed, seq, width)
        if verdict:
            self.committed.update(speculative)
        if drain:
            self.drain()
        return out

    def _sequence(self, feed, seq, width):
        bits = 8 * width
        mask = (1 << bits) - 1
        expected = self.seq_state[feed]
        ahead = None if expected is None else (seq - expected) & mask
        if expected is None or ahead == 0:
            result = "first" if expected is None else "in_order"
            self.seq_state[feed] = (seq + 1) & mask
        elif ahead < 1 << (bits - 1):
            result = "gap"
            self._count("SEQ_GAP")
            self.seq_state[feed] = (seq + 1) & mask
        else:
            result = "repeat"
            self._count("SEQ_REPEAT")
        return result

    def _evaluate(self, msg_index, instr, st, bank, policy):
        rule = self._rule(bank, instr)
        bid_ok = st["bid_valid"]
        ask_ok = st["ask_valid"]
        spread_ok = not rule["spread_en"] or (
            bid_ok and ask_ok and st["ask_px"] - st["bid_px"] - rule["max_spread"] <= 0)
        if (rule["buy_en"] and ask_ok and st["ask_px"] <= rule["buy_limit"]
                and st["ask_qty"] >= rule["min_qty"] and spread_ok):
            return Fire(msg_index, instr, "buy", rule["buy_tmpl"], bank, st["ask_px"],
                        min(rule["order_qty"], st["ask_qty"]), policy)
        if (rule["sell_en"] and bid_ok and st["bid_px"] >= rule["sell_limit"]
                and st["bid_qty"] >= rule["min_qty"] and spread_ok):
            return Fire(msg_index, instr, "sell", rule["sell_tmpl"], bank, st["bid_px"],
                        min(rule["order_qty"], st["bid_qty"]), policy)
        return None

    # ------------------------------------------------------------------
    # Helpers for tests

    @staticmethod
    def order_frame_matches(observed, expected):
        """True when a sent order (without FCS) is the expected bytes followed only by
        verdict padding (zero bytes)."""
        observed = bytes(observed)
        return observed[:len(expected)] == expected and not any(observed[len(expected):])
