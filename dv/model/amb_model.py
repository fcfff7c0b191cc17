"""Transaction-level reference model of Amber-T2T.

The model predicts registers, counters, table contents, instrument state and the orders
that a sequence of received frames produces. It is not cycle-accurate: a frame is
processed whole in rx_frame, a table command ends at once, and time only passes in
advance_cycles. Predictions stay exact when the test keeps to these rules:

- Call the model in the order the block sees events. Call rx_frame for a frame before
  any register or table access that the block performs after that frame's verdict, and
  wait for the verdict in the block (at least 32 cycles after /T/) before reading state.
- Rate limit: either leave RATE_REFILL at 0, or call advance_cycles with the cycles
  between fires (the model refills one token every RATE_REFILL cycles from the last
  write of RATE_REFILL or RATE_BURST). Fires of one frame are taken with no time between
  them. The safe use is a refill that is either far longer or far shorter than the
  test's spacing of fires.
- Order queue: the model takes the queue as unlimited and, by default, drains it at the
  end of every rx_frame, so every queued order gets its fate at once. A test that makes
  the queue fill passes queue_free (free slots left for this frame's fires) or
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
  the MAC forwarded (for an oversized frame, the first MAX_FRAME bytes), and the last
  four of them are taken as the FCS when checking for truncation. In a packet cut
  short, a message is framed once its length field has arrived, matched once its type
  field has arrived, and its key is sent once the instrument field has arrived.

Entries are Python ints laid out as in the interface specification (bit b of the entry
is bit b of the int). amb_layout has pack and unpack helpers for every table.
"""

from dataclasses import dataclass, field
from typing import List, Optional

from . import amb_layout as L
from . import amb_net as N

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1


class ModelUndefined(Exception):
    """A frame used a table entry that was never written (its contents are undefined)."""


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
        raise NotImplementedError

    def reset(self, init_done=True):
        """rst_n: registers and counters to reset values, tables as after initialization."""
        raise NotImplementedError

    def finish_init(self):
        """INIT_DONE rises; a table command held since reset runs now."""
        raise NotImplementedError

    # APB
    def reg_write(self, addr, value) -> bool:
        """APB write; returns pslverr."""
        raise NotImplementedError

    def reg_read(self, addr) -> tuple:
        """APB read; returns (value, pslverr). value is None where the block's value is
        undefined (staging words after reading an entry that was never written)."""
        raise NotImplementedError

    # Tables
    def table_write(self, table, index, entry, bank=0) -> int:
        """Write one entry as a TBL_CMD write would; returns TBL_STATUS.ERR."""
        raise NotImplementedError

    def table_read(self, table, index, bank=0) -> tuple:
        """Read one entry; returns (err, entry), entry None when undefined or on error."""
        raise NotImplementedError

    # Receive
    def rx_frame(self, frame: bytes, aborted=False, preamble_ok=True, init_done=True,
                 drain=True, queue_free=None, queue_full=()) -> FrameOutcome:
        """Process one frame, destination MAC through FCS, as it arrived after the SFD.

        For an aborted frame, pass the bytes that arrived before the abort.
        """
        raise NotImplementedError

    def drain(self, count=None):
        """Give the oldest count queued orders (all when None) their fate."""
        raise NotImplementedError

    # Control
    def bank_swap(self) -> bool:
        """Write BANK_SWAP; returns pslverr."""
        raise NotImplementedError

    def kill(self, active=True):
        """Set or clear CTRL.KILL, keeping CNT_CLEAR at 0."""
        raise NotImplementedError

    def set_kill_pin(self, level):
        """Level of the synchronized kill input from now on."""
        raise NotImplementedError

    def advance_cycles(self, n):
        """Let n clock cycles pass (cycle counter and token refill)."""
        raise NotImplementedError

    def host_tx_done(self) -> bytes:
        """The block has sent the oldest host frame; returns its expected bytes."""
        raise NotImplementedError

    # Queries
    def hash_bucket(self, table: int, key72: int) -> int:
        raise NotImplementedError

    def counter(self, name: str) -> int:
        raise NotImplementedError

    def state(self, index: int) -> dict:
        """Committed state of an instrument, as unpacked from a STATE entry."""
        raise NotImplementedError

    def expected_order_bytes(self, tmpl, bank, price, qty, oid) -> bytes:
        """Patched template padded to 60 bytes, without FCS."""
        raise NotImplementedError
