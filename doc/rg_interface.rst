Amber risk gate interface specification
=======================================

The Amber risk gate sits inline on the order path of one 10GBASE-R port. Every frame from
an order source enters on a 32-bit XGMII receive interface and leaves on a 32-bit XGMII
transmit interface exactly ``DELAY`` cycles later. While the frame passes, the gate parses
the order messages it carries and checks each one against the limits of its instrument
and the open exposure that earlier orders built up. A frame that fails a check leaves with
a corrupted frame check sequence, so the next MAC drops it. The host sets up every table
and register through APB.

This document is what a verifier needs to predict everything seen at the ports. It is
written against the shipped sizes (32 sessions, 16 descriptors per session, 4,096
instruments, a 32-entry reject log).

Ports
-----

Every port is synchronous to ``clk`` except ``rst_n`` and ``kill``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 312.5 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - 32, 4
     - receive data and control from the order source, lane 0 in bits 7:0 is the earliest
       byte
   * - ``xgmii_txd``, ``xgmii_txc``
     - out
     - 32, 4
     - transmit data and control toward the order gateway
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control
   * - ``paddr``
     - in
     - 16
     - APB byte address, bits 1:0 are ignored
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error, valid with ``pready``
   * - ``kill``
     - in
     - 1
     - asynchronous kill request, active high
   * - ``irq``
     - out
     - 1
     - reject log interrupt, active high
   * - ``rej_valid``
     - out
     - 1
     - high for one cycle per rejected frame
   * - ``rej_reason``
     - out
     - 5
     - reason code
   * - ``rej_class``
     - out
     - 3
     - class of the failing message
   * - ``rej_msg_index``, ``rej_msg_valid``
     - out
     - 9, 1
     - index of the failing message in its frame, and whether the reason belongs to a
       message
   * - ``rej_session``, ``rej_session_valid``
     - out
     - 5, 1
     - matched session
   * - ``rej_instr``, ``rej_instr_valid``
     - out
     - 12, 1
     - instrument index of the failing message, valid when its key was found
   * - ``rej_tcp``, ``rej_seq``
     - out
     - 1, 32
     - the frame is a TCP segment of a session, and its sequence number
   * - ``rej_ts``
     - out
     - 64
     - receive timestamp of the frame's /S/

The block has one parameter, ``DELAY``, the constant delay in cycles. Its default is 14
and its legal range is 2 to 16. One cycle is too short, because the first FCS byte is
always in a word before the /T/ word, so it would leave before the frame's end is seen.

XGMII
~~~~~

Both directions use the usual 32-bit coding (idle ``0x07``, start ``0xFB``, terminate
``0xFD``, error ``0xFE``). A frame starts with /S/ in lane 0, followed by six ``0x55``
bytes and the ``0xD5`` SFD, and ends with /T/ after its last FCS byte. The receive MAC
accepts /S/ only in lane 0, as in Amber-T2T. The gate never changes a control character,
never adds or removes a byte and never shortens a gap.

APB
~~~

A write completes in its first access cycle. A read takes exactly one wait state:
``pready`` is low in the first access cycle and high in the second, with ``prdata``
registered from the register's value in the first access cycle. ``pslverr`` is high with
``pready`` for an access to an unmapped address, a write to a read-only register, and the
refused writes listed with each register. Reads of write-only registers return zero
without error.

Kill
~~~~

``kill`` passes through a two-flop synchronizer and sets ``STATUS.KILL_PIN`` in every
cycle that the synchronized input is high. A level held from cycle k sets ``KILL_PIN``
from cycle k + 3. Because ``kill`` is sampled only at rising edges of ``clk``, it must stay
high for at least two ``clk`` periods, or it may be missed. ``STATUS.KILL_ACTIVE`` is
``CTRL.KILL`` or ``KILL_PIN``. A
``CTRL.KILL`` write in access cycle a takes effect from cycle a + 1.

Reset and initialization
------------------------

There is one clock and one reset. ``rst_n`` resets the whole block asynchronously, and its
release is synchronized, so the internal reset ends at the second rising edge of ``clk``
after ``rst_n`` rises. While the internal reset is asserted:

- ``pready`` is low, so an APB access waits and then completes normally,
- ``xgmii_txd`` is ``0x07070707`` and ``xgmii_txc`` is ``0xF``,
- ``xgmii_rxd`` is ignored, and every word that arrived during reset leaves as idle,
- ``irq`` and ``rej_valid`` are low.

Reset clears every register to its reset value, every counter to zero, every session
entry (so every session is disabled), every TCP sequence state and token bucket, and the
reject log. RAM contents are not reset. Once reset ends, the block clears the valid bits
of the descriptors and key slots and the whole of every limit and exposure row, one row
per cycle in parallel. This takes 4,096 cycles. Until it is done ``STATUS.INIT_DONE``
reads 0 and a table command stays busy and runs once initialization ends.

The delay line runs from the first cycle after reset. Words arrive and leave as in normal
operation, but the receive MAC drops every frame whose /S/ arrives before ``INIT_DONE``
rises, so each of them that reaches /T/ leaves poisoned (reason ``INIT``) and charges
nothing. A frame that was in progress when reset ended has no /S/ in the delay line and
leaves unchanged.

After initialization every instrument is restricted (``ENABLE`` clear), every exposure is
zero, every key slot and descriptor is invalid, and every session is disabled. Register
reads and writes work in the first cycle after the internal reset ends.

The constant delay
------------------

Every word on ``xgmii_rxd`` and ``xgmii_rxc`` in cycle t is on ``xgmii_txd`` and
``xgmii_txc`` in cycle t + ``DELAY``, for every frame and every gap. A frame leaves byte
for byte as it arrived unless it is poisoned. A poisoned frame has the four bytes before
its /T/ (its FCS) replaced by the CRC-32 of every byte from the first byte after the SFD
up to the first of those four, with every bit inverted. That value is never the correct
FCS, whatever the inbound FCS was. A poisoned frame with fewer than four bytes after the
SFD leaves unchanged, since no MAC takes a frame that short.

The frame's verdict must reach the delay line before the first FCS byte leaves. For a
legal layout the verdict is made in cycle L + 13 at the latest. L is the cycle in which
the last byte of the frame's last checked message is on ``xgmii_rxd``, counting the bytes
of the role fields it uses and of its length and type fields, whichever ends later. A
role field that runs past the message's end (a ``DESC`` failure) does not count. A
message record waits for the message header, so a header that ends after every role field
sets L. For example, with the type field at message offset 6, the length field at offset 7
(one byte each) and the role fields ending at offset 5, L is the cycle of message byte 7.

When the byte that sets L is the last payload byte of a frame, the first FCS byte arrives
in the same cycle L or in L + 1 and leaves at L + ``DELAY`` at the earliest, so ``DELAY``
must be at least 14. A minimum frame needs no more, because its M + 3 and the previous
frame's verdict (see Verdict cycle) both come before L + 13. The default is 14.

A smaller ``DELAY`` is legal, but every frame whose verdict comes too late is poisoned
(reason ``LATE``), counted in ``LATE_VERDICT`` and charges nothing. A verdict is too late
when V(F) >= F1 + ``DELAY``, where F1 is the cycle in which the frame's first FCS byte is
on ``xgmii_rxd``.

A frame whose end cuts a checked message short is always rejected (``TRUNCATED``, ``RUNT``
or ``FRAMING`` as given under Verdicts), and its verdict can come after its first FCS byte
has left, even with ``DELAY`` at 14. This happens when the cut message's record waits a
cycle behind another record that ends in the same word (see Verdict cycle). Such a frame
still leaves poisoned and reports its own reason, never ``LATE``. It counts in
``LATE_VERDICT`` exactly when the delay line saw it late, that is when V(F) >= F1 +
``DELAY`` as above.

Frames are tracked on the raw words: every /S/ in lane 0 opens a frame and /T/ closes it.
A frame that ends in /E/, another control character, /S/ or idle before /T/ is aborted
and leaves exactly as it arrived, abort included. It charges nothing, gets no log entry
and no ``rej_valid``, and of the frame counters it counts only in ``RX_FRAMES`` and
``RX_ABORT``. A frame aborted after it passed ``MAX_FRAME`` also leaves as it arrived, but
it counts in ``RX_OVERSIZE`` and is rejected with ``MAX_FRAME`` in its verdict cycle
(``rej_valid``, a log entry, ``FRAMES_REJECTED`` and ``REJ_MAX_FRAME``).

Verdicts
--------

Every frame that reaches /T/ gets exactly one of three outcomes:

- pass: the frame leaves unchanged and commits its charges,
- inbound failure: the frame's own FCS is wrong, so it leaves unchanged (and stays bad)
  and discards its charges,
- reject: the frame leaves poisoned, discards its charges, takes a reject log entry and
  drives ``rej_valid`` for one cycle.

A frame is rejected when any reason of the reason table applies. It is an inbound failure
when no reason applies but the receive MAC found a wrong FCS. It passes otherwise.

Reason codes
~~~~~~~~~~~~

A frame has one reported reason. Frame reasons (codes 1 to 10) come first, lowest code
first. Otherwise the reported reason belongs to the failing message with the lowest
index, and within a message the lowest code is reported. ``LATE`` is reported only for a
frame that would otherwise pass.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - The frame is rejected when
   * - 1
     - ``PREAMBLE``
     - the receive MAC did not take it (a bad preamble or SFD byte)
   * - 2
     - ``INIT``
     - the receive MAC dropped it because initialization had not finished
   * - 3
     - ``MAX_FRAME``
     - it is longer than ``MAX_FRAME`` bytes, FCS included
   * - 4
     - ``RUNT``
     - it is shorter than 64 bytes, FCS included
   * - 5
     - ``HEADER``
     - a second VLAN tag, an IPv4 header fault, a fragment, or an L4 length fault (see
       Parsing)
   * - 6
     - ``IP_CSUM``
     - its IPv4 header checksum is wrong
   * - 7
     - ``TRUNCATED``
     - the frame ends before the end of the IPv4 packet
   * - 8
     - ``DEFAULT``
     - it is not checked and ``DEFAULT_ACTION.PASS`` is clear
   * - 9
     - ``SYN_PAYLOAD``
     - it is a TCP segment of a session with SYN set and a payload
   * - 10
     - ``SEQUENCE``
     - it is a TCP segment of a session with payload that is neither new nor a
       retransmission
   * - 11
     - ``FRAMING``
     - the message at this index has a bad size, runs past the payload, or the payload
       ends inside it or before the first message offset
   * - 12
     - ``CAP``
     - the message at this index is the ninth NEW or REPLACE message of the frame
   * - 13
     - ``BLOCK``
     - the message is of class BLOCK
   * - 14
     - ``UNKNOWN_TYPE``
     - the message's type matches no valid descriptor and the session's ``UNKNOWN_PASS``
       is clear
   * - 15
     - ``KILL``
     - a NEW or REPLACE message is checked while the kill switch is active
   * - 16
     - ``DESC``
     - a NEW or REPLACE message's descriptor lacks an instrument, price or quantity field
       (or a side field when the side comes from the message), or one of its enabled role
       fields runs past the message's end
   * - 17
     - ``NO_INSTR``
     - the instrument key is not in the key tables
   * - 18
     - ``RESTRICTED``
     - the instrument's limit record has ``ENABLE`` clear
   * - 19
     - ``SIDE``
     - the side field matches neither side code
   * - 20
     - ``QTY``
     - the quantity is zero, negative, above 2^32 - 1 or above ``MAX_QTY``
   * - 21
     - ``COLLAR``
     - the price is outside the collar
   * - 22
     - ``NOTIONAL``
     - the notional is above ``MAX_NOTIONAL``
   * - 23
     - ``OPEN``
     - the open quantity on the order's side would pass its maximum
   * - 24
     - ``POSITION``
     - the worst-case position would pass the maximum long or short
   * - 25
     - ``RATE``
     - the session's token bucket has no unspent token
   * - 26
     - ``LATE``
     - the verdict reached the delay line after the first FCS byte

An inbound MAC failure other than a wrong FCS (codes 1 to 4) also rejects the frame, so a
runt or an over-length frame with a good FCS never reaches the gateway. Codes 17 to 22
are the per-order checks and 23 to 25 the cumulative checks.

Verdict cycle
~~~~~~~~~~~~~

Frames get their verdicts in arrival order. Write M for the cycle in which the receive
MAC's verdict is known:

- T + 3 for a frame whose /T/ is on ``xgmii_rxd`` in cycle T,
- A + 2 for a frame aborted or passing ``MAX_FRAME`` by the word in cycle A,
- S + 2 for a bad byte in the /S/ word in cycle S, and S + 3 for a bad preamble word or a
  frame dropped during initialization.

The verdict cycle of frame F is ``V(F) = max(M + 3, E + 9, V(F - 1) + 1)``, where E is the
cycle in which the frame's last checked message leaves message extraction, normally
L + 4 (L as in The constant delay, header bytes included). When two messages have their
last bytes in the same word by that count, the second leaves one cycle later (E = L + 5).
A message that the frame's end cuts short after its instrument field arrived leaves in the
fourth cycle after the word holding the frame's last byte before its FCS was on
``xgmii_rxd``, or at L + 4 when its header and role fields had all arrived before that
word. A cut message whose descriptor has no usable instrument field (disabled, or past the
message's end) leaves at L + 4 and counts in ``MSG_CHECK_FAIL`` when its length, type and
used role fields all lie before the frame's end, and otherwise never leaves. The FCS
bytes never count as message bytes, and the four bytes before the
control character that aborts a frame are taken as its FCS. A message that the frame's
end cuts short before its key left never leaves extraction, and a frame none of whose
checked messages leaves has no E, so its verdict comes in ``max(M + 3, V(F - 1) + 1)``.

``rej_valid`` is high in cycle V(F) for a rejected frame. Verdicts of pass and inbound
failure are not visible at a port, but their cycle follows the same rule, because it
decides when charges leave (see Exposure and pending charges).

Parsing
-------

The parser accepts Ethernet II with at most one 802.1Q tag (TPID 0x8100). ARP
(EtherType 0x0806) always passes, whatever ``DEFAULT_ACTION`` says. For IPv4
(EtherType 0x0800) these faults are rejected with ``HEADER`` whatever the session match
and ``DEFAULT_ACTION`` say:

- a second tag (EtherType 0x8100 after the first tag),
- version not 4, IHL under 5, or options that run past the frame,
- MF set or fragment offset not zero,
- total length under ``4 * IHL``,
- for UDP, a UDP length that is not the total length minus ``4 * IHL``,
- for TCP, a data offset under 5 or ``4 * data offset`` above the total length minus
  ``4 * IHL``.

A wrong header checksum over the ``4 * IHL`` header bytes is rejected with ``IP_CSUM``,
and a frame whose bytes before the FCS end before the IPv4 total length with
``TRUNCATED``. Bytes between the end of the IPv4 packet and the FCS are padding and are
ignored. The destination MAC address and the UDP and TCP checksums are not checked.

Frames of up to 2,048 bytes are supported, which is why ``MAX_FRAME`` stops there. The
payload offsets and lengths that the gate keeps are 11 bits wide, and the L4 payload of a
2,048-byte frame is at most 2,002 bytes, so every offset of a supported frame fits. An
IPv4 total length that claims a longer payload than the frame holds is a ``TRUNCATED``
frame whatever its value, and never wraps into a short payload that passes.

A frame is checked when it is IPv4 without a ``HEADER`` fault or a wrong header checksum,
is UDP (protocol 17) or TCP (protocol 6), and matches an enabled session. A ``TRUNCATED``
frame is checked as far as it arrived. Every other frame is not checked and
passes or is rejected with ``DEFAULT`` according to ``DEFAULT_ACTION.PASS``, which resets
to 0 (reject).

Sessions
~~~~~~~~

A frame matches session s when ``ENABLE`` is set, the IPv4 destination equals
``DST_ADDR``, the L4 destination port equals ``DST_PORT``, the protocol is TCP exactly
when ``TCP`` is set, and the L4 source port equals ``SRC_PORT`` or ``ANY_SRC_PORT`` is set.
When several sessions match, the lowest index is used. ``ANY_SRC_PORT`` is allowed for
UDP sessions only. A session write with ``TCP`` and ``ANY_SRC_PORT`` both set is refused
with ``ERR`` 4 and changes nothing, because the sequence state of a TCP session belongs to
exactly one connection.

The session entry and the session's 16 descriptors are taken once per frame, at the
match, so a frame uses one session entry and one set of descriptors throughout.

Messages
~~~~~~~~

The L4 payload of a checked frame holds messages packed back to back from payload offset
``FIRST_OFFSET`` to the end of the payload. Each message starts with a length field and a
type field, each 1 or 2 bytes at a message offset from 0 to 7 that must end within the
first 8 bytes, big-endian unless their ``LE`` bit is set. The message size is the length
value plus the signed ``LEN_ADJUST``.

The frame is rejected with ``FRAMING`` at the index of the first message that has a size
under 8 or over 512, that runs past the end of the payload, or that the frame's end cuts
short. A payload shorter than ``FIRST_OFFSET`` is a ``FRAMING`` failure at message 0, and
so are any bytes after the last message that do not form a complete message, at the index
they would have had. A payload of exactly ``FIRST_OFFSET`` bytes holds no message and
passes, and so does a TCP segment without payload. Messages after a ``FRAMING`` failure
are not framed, checked or counted.

Message indices count every message of the frame from 0, whatever its class.

Descriptors
~~~~~~~~~~~

The type value, zero-extended to 16 bits, is compared with the ``TYPE_CODE`` of every
valid descriptor of the session, and the lowest matching descriptor is used. A message
whose type matches none is treated as class PASS when the session's ``UNKNOWN_PASS`` is
set, and otherwise rejects the frame with ``UNKNOWN_TYPE``.

.. list-table::
   :header-rows: 1

   * - Code
     - Class
     - Checks
     - Takes a check slot, a pending charge and a token
     - On commit
   * - 0
     - NEW
     - every per-order and cumulative check
     - yes
     - adds its quantity to the open quantity on its side
   * - 1
     - REPLACE
     - as NEW, with its new price and quantity
     - yes
     - as NEW (the host releases the replaced order's leaves)
   * - 2
     - CANCEL
     - none, passes even while killed
     - no
     - nothing
   * - 3
     - PASS
     - none
     - no
     - nothing
   * - 4
     - BLOCK
     - always rejects the frame (``BLOCK``)
     - no
     - nothing

Class codes 5 to 7 are treated as BLOCK. A descriptor has four role fields: instrument,
side, price and quantity. Each has an enable, a byte offset from the message start (0 to
511), a width of 1 to 8 bytes, a byte order (big-endian unless ``LE``) and a sign option.
The raw value is the field's bytes in its byte order, zero-extended to 64 bits, or
sign-extended from its top bit when ``SIGNED`` is set. Role fields are used only for NEW
and REPLACE messages.

- Instrument: the raw value is the 64-bit key value, looked up with the session's
  ``KEY_SPACE`` as in Amber-T2T (see Instrument keys).
- Side: with ``SIDE_MODE`` 0 the raw side value is compared with the zero-extended 16-bit
  ``BUY_CODE`` first and ``SELL_CODE`` second, and a value that matches neither fails
  ``SIDE``. ``SIDE_MODE`` 1 is always buy and 2 always sell, and the side field is then
  ignored. ``SIDE_MODE`` 3 always fails ``SIDE``.
- Price: the raw value is a signed 64-bit price, multiplied by the session's unsigned
  16-bit ``MULTIPLIER`` and saturated to the signed 64-bit range, exactly as Amber-T2T
  scales feed prices. The result is in the common scale.
- Quantity: the raw value must lie in 1 to 2^32 - 1 (a negative signed value fails), and
  then is the message's 32-bit quantity.

Message cap
~~~~~~~~~~~

The first eight NEW and REPLACE messages of a frame are checked. The ninth rejects the
frame with ``CAP`` at its index, and it and every later message are not checked.
CANCEL and PASS messages are not limited in number and are handled at line rate.

Checks
------

Each NEW or REPLACE message within the cap is checked. The per-order checks are, in
order: ``KILL``, ``DESC``, ``NO_INSTR``, ``RESTRICTED``, ``SIDE``, ``QTY``, ``COLLAR`` and
``NOTIONAL``. The cumulative checks are, in order: ``OPEN``, ``POSITION`` and ``RATE``.
Every check of a message is made whatever the result of the others, and the first failing
per-order check and the first failing cumulative check are kept. The message fails when
either is set, and the per-order one is reported when both are. Below, ``q`` is the
message's quantity and ``p`` its scaled price, and every sum and comparison is exact, with
no wrap or saturation.

- ``KILL``: ``STATUS.KILL_ACTIVE`` is set in cycle E + 5 (L + 9 in the usual case).
- ``COLLAR``: ``REF_VALID`` is clear, or a buy has ``p > REF_PRICE + BUY_BAND``, or a sell
  has ``p < REF_PRICE - SELL_BAND``. ``REF_PRICE`` is signed and the bands unsigned.
- ``NOTIONAL``: ``|p| * q``, saturated to 2^64 - 1, is above the unsigned
  ``MAX_NOTIONAL``.
- ``OPEN``: for a buy, ``open_buy + q > MAX_OPEN_BUY``, and for a sell,
  ``open_sell + q > MAX_OPEN_SELL``.
- ``POSITION``: for a buy, ``position + open_buy + q > MAX_LONG``, and for a sell,
  ``position - open_sell - q < -MAX_SHORT``.
- ``RATE``: the session's rate limit is on and its bucket holds no token beyond those
  already counted as pending.

Here ``open_buy``, ``open_sell`` and ``position`` are the instrument's committed exposure
plus the pending charges, as defined next. A check whose instrument was not found skips
the checks that need its records, which cannot change the outcome since ``NO_INSTR``
already fails it.

Exposure and pending charges
----------------------------

Each instrument has an exposure record: open buy and open sell quantities (48-bit
unsigned, saturating at 2^48 - 1) and a net position (48-bit signed, saturating at
-2^47 and 2^47 - 1). Charges change only the open quantities, and fills change the
position.

A checked message that the frame's end did not cut short, whose descriptor has every
required field inside the message (no ``DESC`` failure), whose key was found, whose
side is valid and whose quantity is in range makes a charge of ``q`` on its side of its instrument, whatever the results of its
checks. The charge is made in its read cycle R = E + 2 and counts for every later check.
It leaves when its frame's verdict is made:

- a committed charge is added to the exposure record, and from then on it is counted
  through the record, so it counts for every later check exactly once,
- a discarded charge stops counting at the end of the frame's verdict cycle V, so it
  counts for a check with R at or before V and not for one with R after V.

Put as one rule: a check with read cycle R counts the charge of an earlier message m of
frame F when F commits, or when ``V(F) >= R``. Checks of the same frame count every
earlier charge of that frame. Counting a charge that is later discarded can only reject,
never pass.

For example, instrument X has ``MAX_OPEN_BUY`` 150 and nothing open. Frame 1 carries a NEW
buy of 100 on X and frame 2 another, at the minimum gap. Frame 2's check counts frame 1's
charge whether or not frame 1's commit has reached the exposure record, so it fails
``OPEN``. If frame 1 is rejected instead and ``V(1)`` is before frame 2's read cycle,
frame 2 passes.

Commit and discard
~~~~~~~~~~~~~~~~~~

A frame commits when it passes and is not a TCP retransmission. Every other frame with a
verdict discards. A committed NEW or REPLACE charge adds ``q`` to the open quantity on its
side. The token bucket is charged at the same verdict (see Token buckets).

Token buckets
~~~~~~~~~~~~~

Each session has a token bucket of up to ``RATE_BURST`` tokens that gains one token every
``RATE_REFILL`` cycles. A ``RATE_REFILL`` of 0 turns the session's rate limit off, and
then its messages take no tokens and never fail ``RATE``. A session write fills the
bucket to ``RATE_BURST`` and restarts its refill count from the access cycle a of its
``TBL_CMD`` write, so the next tokens arrive in cycles a + k * ``RATE_REFILL``. Reset
empties every bucket.

Each checked message, also one cut short by the frame's end, adds one pending token to
its session in cycle E + 5 and fails
``RATE`` when the bucket held no more tokens than pending ones at the start of that
cycle. At its frame's verdict the frame's pending tokens are released, and on commit the
same number of tokens is taken from the bucket, never below zero. A refill and a take in
the same cycle both apply, the refill first and capped at ``RATE_BURST``.

TCP sequence rules
------------------

For each TCP session the gate keeps E, the next expected sequence number, and its valid
bit. They are not part of the session entry, so a session write leaves them alone. Reset
clears every valid bit. A segment has sequence number S and payload length L (the L4
payload, whatever ``FIRST_OFFSET`` says). At its verdict, with E as left by every earlier
frame and host sequence command:

.. list-table::
   :header-rows: 1

   * - Segment
     - Outcome
   * - SYN set and L above 0
     - rejected (``SYN_PAYLOAD``)
   * - L is 0
     - passes unless another frame reason applies, and charges nothing; a passing SYN
       sets E to S + 1 and makes it valid, a passing RST clears the valid bit (RST wins
       over SYN)
   * - E valid and S = E
     - new: every check applies, and on commit E becomes S + L, plus 1 with FIN
   * - E valid, S not E, and (E - S - L) mod 2^32 below 2^31
     - retransmission: per-order checks only, the cumulative results are ignored,
       nothing is charged or taken, and E is unchanged
   * - anything else
     - rejected (``SEQUENCE``)

A rejected segment leaves E unchanged, so its retransmission is checked again. The gate
does not compare a retransmission's bytes with the original's. A passing retransmission
counts in ``FRAMES_PASSED`` and ``TCP_RETRANS``.

The host sets or clears E through the ``TCP_SEQ`` table. The command is applied in cycle
h, the first cycle at or after a + 1 (a being the access cycle of its ``TBL_CMD`` write) in
which no frame verdict is formed, that is no frame has V = h + 1. It is ordered after
every frame with V at or before h and before every later frame.

Host exposure commands
----------------------

The host reaches exposure through three tables, one command per ``TBL_CMD`` write:

- ``EXPOSURE`` read returns the committed record (pending charges are not included), and
  write replaces the whole record.
- ``RELEASE`` (side, quantity) lowers the open quantity on that side by the quantity,
  floored at zero. A release that would go below zero leaves zero and counts in
  ``RELEASE_UNDERFLOW``.
- ``FILL`` (side, quantity) releases as ``RELEASE`` does and moves the position by the
  quantity, up for a buy and down for a sell, saturating.

Commands and frame commits on one instrument are applied in one order, so no update is
lost. A command whose ``TBL_CMD`` access cycle is a is ordered after the commits of every
frame with V at or before a + 1 and before those of every frame with V at or after a + 2.

Reject log
----------

Each rejected frame writes one entry into a 32-entry log in cycle V. When the log is
full the entry is dropped and counted in ``LOG_OVERFLOW``. ``LOG_STATUS.COUNT`` gives the
number of entries and the ``LOG_HEAD``, ``LOG_SEQ`` and ``LOG_TS`` registers show the
oldest one, or zero when the log is empty. A write to ``LOG_POP`` removes the oldest
entry. A new entry written at V is counted in ``COUNT`` from cycle V + 1.

An entry holds the same facts as the reject port in cycle V:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``REASON``
     - the reported reason code
   * - ``MSG_VALID``, ``MSG_INDEX``, ``CLASS``
     - set for a message reason (codes 11 to 26 except ``LATE``), with the message's index
       and class (its descriptor's class, or PASS for an unknown type and for a
       ``FRAMING`` failure whose length or type field lies outside the payload)
   * - ``SESSION_VALID``, ``SESSION``
     - set when the frame matched a session, and clear when the frame has a ``HEADER``,
       ``IP_CSUM`` or ``TRUNCATED`` fault, whatever reason it reports (a runt that is also
       truncated reports ``RUNT``)
   * - ``INSTR_VALID``, ``INSTR``
     - set when the failing message's key was found, with its instrument index
   * - ``TCP``, ``SEQ``
     - set for a TCP segment of a session, with its sequence number, and clear for the
       same faults
   * - ``TS``
     - the receive timestamp of the frame's /S/

Fields that are not valid read as zero. ``irq`` is a register output that is high while
``COUNT`` is not zero and ``IRQ_MASK.LOG`` is clear, one cycle after they say so, so it
rises in cycle V + 2 for an entry written into an empty log. ``STATUS.IRQ`` shows the same
level.

Reject port
~~~~~~~~~~~

``rej_valid`` and its fields are registered outputs, high in cycle V of every rejected
frame, including those the log drops. Fields that are not valid are zero. The port has no
backpressure.

Timestamps
~~~~~~~~~~

The cycle counter counts every ``clk`` cycle from the end of reset, and it reads 0 in the
first cycle after the internal reset ends. A frame's receive
timestamp is the counter value in the cycle its /S/ is on ``xgmii_rxd``. Reading
``CYCLE_LO`` latches the high half, which the next ``CYCLE_HI`` read returns.

Register map
------------

Registers are 32 bits wide at byte addresses. A field not listed reads as zero and
ignores writes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x414D5247
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00000009
     - bits 15:0 ``MINOR`` and bits 31:16 ``MAJOR``, the release (0.9 until the gate's
       first release is declared)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``KILL``, bit 1 ``CNT_CLEAR`` (write 1 to clear every counter, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - see text
     - bit 0 ``INIT_DONE``, bit 1 ``KILL_ACTIVE``, bit 2 ``KILL_PIN``, bit 3 ``IRQ``
   * - 0x010
     - ``KILL_CLEAR``
     - WO
     - 
     - writing 1 to bit 0 clears ``STATUS.KILL_PIN``
   * - 0x014
     - ``MAX_FRAME``
     - RW
     - 1522
     - bits 13:0, the longest accepted frame in bytes, FCS included (a written value above
       2,048 is stored as 2,048)
   * - 0x018
     - ``DEFAULT_ACTION``
     - RW
     - 0
     - bit 0 ``PASS``, 1 passes frames that are not checked
   * - 0x01C
     - ``IRQ_MASK``
     - RW
     - 0
     - bit 0 ``LOG``, 1 masks the reject log interrupt
   * - 0x020
     - ``HASH_SEED0``
     - RW
     - 0
     - seed of key table 0's hash
   * - 0x024
     - ``HASH_SEED1``
     - RW
     - 0
     - seed of key table 1's hash
   * - 0x028, 0x02C
     - ``CYCLE_LO``, ``_HI``
     - RO
     - 0
     - free-running 64-bit cycle counter
   * - 0x030
     - ``DELAY``
     - RO
     - see text
     - bits 4:0, the delay parameter
   * - 0x040
     - ``TBL_CMD``
     - RW
     - 0
     - bits 3:0 ``TABLE`` and bit 8 ``WRITE``; a write starts a command
   * - 0x044
     - ``TBL_INDEX``
     - RW
     - 0
     - bits 12:0, the entry index
   * - 0x048
     - ``TBL_STATUS``
     - RO
     - 0
     - bit 0 ``BUSY`` and bits 3:1 ``ERR``
   * - 0x050
     - ``LOG_STATUS``
     - RO
     - 0
     - bits 5:0 ``COUNT``, the number of log entries
   * - 0x054
     - ``LOG_POP``
     - WO
     - 
     - any write removes the oldest log entry
   * - 0x058
     - ``LOG_HEAD0``
     - RO
     - 0
     - bits 4:0 ``REASON``, bits 7:5 ``CLASS``, bits 16:8 ``MSG_INDEX``, bits 21:17
       ``SESSION``, bit 24 ``SESSION_VALID``, bit 25 ``MSG_VALID``, bit 26
       ``INSTR_VALID`` and bit 27 ``TCP`` of the oldest entry
   * - 0x05C
     - ``LOG_HEAD1``
     - RO
     - 0
     - bits 11:0 ``INSTR`` of the oldest entry
   * - 0x060
     - ``LOG_SEQ``
     - RO
     - 0
     - the TCP sequence number of the oldest entry
   * - 0x064, 0x068
     - ``LOG_TS_LO``, ``_HI``
     - RO
     - 0
     - the receive timestamp of the oldest entry
   * - 0x080 to 0x0BC
     - ``TBL_DATA0`` to ``TBL_DATA15``
     - RW
     - 0
     - staging words of a table entry
   * - 0x100 to 0x1C8
     - counters
     - RO
     - 0
     - see Counters

Every other address in 0x000 to 0xFFFF is unmapped and gets ``pslverr``.

Notes on individual registers:

- ``STATUS.INIT_DONE`` is 0 from reset until initialization ends, and ``KILL_PIN`` resets
  to 0. ``DELAY`` reads the parameter value.
- Clearing ``KILL_PIN`` while the synchronized pin is still high has no lasting effect.
- A ``LOG_POP`` write while the log is empty is refused with ``pslverr``.
- While ``TBL_STATUS.BUSY`` is set, writes to ``TBL_CMD``, ``TBL_INDEX`` and every
  ``TBL_DATA`` word are refused with ``pslverr`` and leave the register unchanged.
- Writing ``MAX_FRAME`` takes effect for frames whose /S/ arrives after the write.

Counters
--------

Counters are 32 bits and wrap. A ``CTRL.CNT_CLEAR`` write in access cycle a clears all of
them at the end of cycle a, so an event in cycle a is not counted and one in a + 1 is. The
counter at index n is at address 0x100 + 4n.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``RX_FRAMES``
     - frames with a good preamble that the receive MAC received, whatever their verdict
   * - 1
     - ``RX_OK``
     - received frames that passed every MAC check
   * - 2
     - ``RX_PREAMBLE_ERR``
     - /S/ followed by a bad preamble or SFD
   * - 3
     - ``RX_ABORT``
     - aborted frames
   * - 4
     - ``RX_RUNT``
     - frames under 64 bytes
   * - 5
     - ``RX_OVERSIZE``
     - frames over ``MAX_FRAME``
   * - 6
     - ``RX_FCS_ERR``
     - frames with a wrong FCS
   * - 7
     - ``RX_INIT_DROP``
     - frames dropped because initialization had not finished
   * - 8
     - ``FRAMES_PASSED``
     - checked frames that passed, retransmissions included
   * - 9
     - ``FRAMES_REJECTED``
     - rejected frames
   * - 10
     - ``FRAMES_DEFAULT_PASS``
     - frames that are not checked and passed by ``DEFAULT_ACTION``
   * - 11
     - ``FRAMES_ARP``
     - ARP frames passed
   * - 12
     - ``TCP_RETRANS``
     - passing TCP retransmissions
   * - 13
     - ``TX_POISONED``
     - frames that left poisoned
   * - 14
     - ``LATE_VERDICT``
     - frames poisoned because their verdict came too late
   * - 15
     - ``RELEASE_UNDERFLOW``
     - ``RELEASE`` and ``FILL`` commands floored at zero
   * - 16
     - ``LOG_OVERFLOW``
     - reject log entries dropped because the log was full
   * - 17
     - ``MSG_NEW``
     - NEW messages framed in checked frames
   * - 18
     - ``MSG_REPLACE``
     - REPLACE messages framed in checked frames
   * - 19
     - ``MSG_CANCEL``
     - CANCEL messages framed in checked frames
   * - 20
     - ``MSG_PASS``
     - PASS messages framed in checked frames, unknown types under ``UNKNOWN_PASS``
       excluded
   * - 21
     - ``MSG_BLOCK``
     - BLOCK messages framed in checked frames
   * - 22
     - ``MSG_UNKNOWN``
     - messages whose type matched no valid descriptor
   * - 23
     - ``MSG_CHECK_PASS``
     - checked messages that failed no check
   * - 24
     - ``MSG_CHECK_FAIL``
     - checked messages that failed a check
   * - 25
     - ``REJ_PREAMBLE``
     - frames rejected with reason 1
   * - 26
     - ``REJ_INIT``
     - frames rejected with reason 2
   * - 27
     - ``REJ_MAX_FRAME``
     - frames rejected with reason 3
   * - 28
     - ``REJ_RUNT``
     - frames rejected with reason 4
   * - 29
     - ``REJ_HEADER``
     - frames rejected with reason 5
   * - 30
     - ``REJ_IP_CSUM``
     - frames rejected with reason 6
   * - 31
     - ``REJ_TRUNCATED``
     - frames rejected with reason 7
   * - 32
     - ``REJ_DEFAULT``
     - frames rejected with reason 8
   * - 33
     - ``REJ_SYN_PAYLOAD``
     - frames rejected with reason 9
   * - 34
     - ``REJ_SEQUENCE``
     - frames rejected with reason 10
   * - 35
     - ``REJ_FRAMING``
     - frames rejected with reason 11
   * - 36
     - ``REJ_CAP``
     - frames rejected with reason 12
   * - 37
     - ``REJ_BLOCK``
     - frames rejected with reason 13
   * - 38
     - ``REJ_UNKNOWN_TYPE``
     - frames rejected with reason 14
   * - 39
     - ``REJ_KILL``
     - frames rejected with reason 15
   * - 40
     - ``REJ_DESC``
     - frames rejected with reason 16
   * - 41
     - ``REJ_NO_INSTR``
     - frames rejected with reason 17
   * - 42
     - ``REJ_RESTRICTED``
     - frames rejected with reason 18
   * - 43
     - ``REJ_SIDE``
     - frames rejected with reason 19
   * - 44
     - ``REJ_QTY``
     - frames rejected with reason 20
   * - 45
     - ``REJ_COLLAR``
     - frames rejected with reason 21
   * - 46
     - ``REJ_NOTIONAL``
     - frames rejected with reason 22
   * - 47
     - ``REJ_OPEN``
     - frames rejected with reason 23
   * - 48
     - ``REJ_POSITION``
     - frames rejected with reason 24
   * - 49
     - ``REJ_RATE``
     - frames rejected with reason 25
   * - 50
     - ``REJ_LATE``
     - frames rejected with reason 26

The MAC counters follow Amber-T2T's rules: a received frame counts in exactly one of
``RX_ABORT``, ``RX_OVERSIZE``, ``RX_RUNT``, ``RX_FCS_ERR`` and ``RX_OK``. Every frame that
reaches /T/ and is not an inbound failure counts in exactly one of ``FRAMES_PASSED``,
``FRAMES_REJECTED``, ``FRAMES_DEFAULT_PASS`` and ``FRAMES_ARP``, and each rejected frame in
exactly one ``REJ_`` counter. Message counters count what extraction finds while the frame
streams, whatever the verdict. A message counts in its class counter, or in
``MSG_UNKNOWN``, once its length and type fields have arrived and its size is good, so the
message of a ``FRAMING`` failure and every message after it are not counted. A checked
message counts in exactly one of ``MSG_CHECK_PASS`` and ``MSG_CHECK_FAIL``, judged on every
check whether or not the frame turns out to be a retransmission.

A message that the frame's end cuts short counts in its class counter when its length and
type fields lie before the frame's end. It counts in ``MSG_CHECK_PASS`` or
``MSG_CHECK_FAIL`` only when its record left extraction whole, that is when its length and
type fields and every role field that its record waits for (the bytes that set L in The
constant delay) lie before the frame's end. It is then judged on its checks like any other
message. A record that leaves with the frame's end inside it, because its instrument field
arrived and a later field did not, counts in neither. The frame's end is its last byte
before the FCS. Extraction of a frame longer than ``MAX_FRAME`` stops before the word that
passes ``MAX_FRAME`` (cycle A in Verdict cycle), so there the frame's end is byte
4 x floor(``MAX_FRAME`` / 4) and the message it falls in counts as cut short. A record that
leaves with that end inside it leaves extraction in A + 4.

For example, take a 16-byte NEW message with its length and type fields at message offsets
0 and 1, the instrument at 2 to 5 and the quantity at 12 to 15. If the frame's end falls
after message byte 0, the message counts nowhere. If it falls after byte 1 and before byte
15, the message counts in ``MSG_NEW`` only. With all 16 bytes before the FCS the message
also counts in ``MSG_CHECK_PASS`` or ``MSG_CHECK_FAIL``.

Each counter counts in the cycle below, and a read whose first access cycle comes after
that cycle sees the event. S is the cycle of the frame's /S/, M, V and E are as in Verdict
cycle, F1 is the cycle of the first FCS byte on ``xgmii_rxd`` and H is the cycle in which
the later of a message's length and type fields ends on ``xgmii_rxd``.

.. list-table::
   :header-rows: 1

   * - Counters
     - Cycle
   * - ``RX_FRAMES``
     - S + 3
   * - the other ``RX_`` counters
     - M
   * - ``MSG_NEW`` to ``MSG_UNKNOWN``
     - H + 4
   * - ``MSG_CHECK_PASS``, ``MSG_CHECK_FAIL``
     - E + 8
   * - ``TX_POISONED``, ``LATE_VERDICT``
     - F1 + ``DELAY``, as the first FCS byte leaves
   * - ``RELEASE_UNDERFLOW``
     - a cycle after the ``TBL_CMD`` write and before ``BUSY`` clears
   * - every other counter
     - V

Tables
------

Table access protocol
~~~~~~~~~~~~~~~~~~~~~

A table entry is read or written as a whole through the staging words ``TBL_DATA0`` to
``TBL_DATA15``. Bit b of the entry layouts below is bit ``b mod 32`` of
``TBL_DATA[b / 32]``. To write, the host fills the staging words, sets ``TBL_INDEX`` and
writes ``TBL_CMD`` with ``WRITE`` set. To read, it sets ``TBL_INDEX`` and writes
``TBL_CMD`` with ``WRITE`` clear, and the entry appears in the staging words when the
command ends. ``TBL_STATUS.BUSY`` is set from the ``TBL_CMD`` write until the entry has
been written or read, and ``ERR`` then gives the outcome:

.. list-table::
   :header-rows: 1

   * - ``ERR``
     - Meaning
   * - 0
     - done
   * - 1
     - no such table
   * - 2
     - index out of range for the table
   * - 3
     - refused: a read of a write-only table
   * - 4
     - invalid entry: a ``SESSION`` write with ``TCP`` and ``ANY_SRC_PORT`` both set

When more than one error applies, the lowest code other than 0 is reported. ``ERR`` reads
0 from the ``TBL_CMD`` write until the command ends. A read replaces all sixteen staging
words, with zeros above the entry. A refused or failed command changes nothing and ends
within two cycles. Every entry is written in one RAM write or one flop load.

The datapath has priority at every RAM port, and a command waits for a free cycle of its
table's port. It waits at most the rest of the current frame and its gap, and while
initialization runs. In cycles, once ``INIT_DONE`` is set, ``BUSY`` reads 1 for at most 544
cycles after the ``TBL_CMD`` write. A frame at the 2,048-byte limit of ``MAX_FRAME`` takes
514 words from /S/ to /T/, and the rest of the bound covers the receive pipeline before
the port is released and the cycle of the acknowledgement.

.. list-table::
   :header-rows: 1

   * - ``TABLE``
     - Name
     - Entries
     - Index
   * - 0
     - ``SESSION``
     - 32
     - session
   * - 1
     - ``DESC``
     - 512
     - session * 16 + descriptor
   * - 2
     - ``LIMIT``
     - 4,096
     - instrument index
   * - 3, 4
     - ``KEY0``, ``KEY1``
     - 4,096
     - bucket * 4 + way
   * - 5
     - ``EXPOSURE``
     - 4,096
     - instrument index
   * - 6
     - ``RELEASE``
     - 4,096, write-only
     - instrument index
   * - 7
     - ``FILL``
     - 4,096, write-only
     - instrument index
   * - 8
     - ``TCP_SEQ``
     - 32
     - session

Entry layouts
~~~~~~~~~~~~~

Bits not listed are ignored on write and read as zero. Multi-byte values are held with
their least significant bit at the lowest bit position, and signed values in two's
complement.

``SESSION``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``DST_ADDR``
     - IPv4 destination address, 0x0A000001 for 10.0.0.1
   * - 47:32
     - ``DST_PORT``
     - L4 destination port
   * - 63:48
     - ``SRC_PORT``
     - L4 source port
   * - 64
     - ``ENABLE``
     - the entry takes part in matching
   * - 65
     - ``TCP``
     - 1 for TCP, 0 for UDP
   * - 66
     - ``ANY_SRC_PORT``
     - the source port is not compared (UDP only)
   * - 67
     - ``UNKNOWN_PASS``
     - messages of unknown type pass as class PASS
   * - 79:72
     - ``KEY_SPACE``
     - upper 8 bits of every key from this session
   * - 95:80
     - ``MULTIPLIER``
     - unsigned price multiplier
   * - 104:96
     - ``FIRST_OFFSET``
     - payload offset of the first message
   * - 114:112
     - ``LEN_OFFSET``
     - length field offset in the message
   * - 115
     - ``LEN_W2``
     - length field is 2 bytes
   * - 116
     - ``LEN_LE``
     - length field is little-endian
   * - 122:120
     - ``TYPE_OFFSET``
     - type field offset in the message
   * - 123
     - ``TYPE_W2``
     - type field is 2 bytes
   * - 124
     - ``TYPE_LE``
     - type field is little-endian
   * - 137:128
     - ``LEN_ADJUST``
     - signed size adjustment
   * - 159:144
     - ``BUY_CODE``
     - side value that means buy
   * - 175:160
     - ``SELL_CODE``
     - side value that means sell
   * - 191:176
     - ``RATE_REFILL``
     - cycles per token, 0 turns the session's rate limit off
   * - 207:192
     - ``RATE_BURST``
     - bucket size in tokens

``DESC``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``TYPE_CODE``
     - message type code
   * - 16
     - ``VALID``
     - the descriptor takes part in matching
   * - 19:17
     - ``CLASS``
     - message class
   * - 21:20
     - ``SIDE_MODE``
     - 0 side field, 1 fixed buy, 2 fixed sell
   * - 32 + 16f + 8:0
     - ``OFFSET``
     - role field f's byte offset in the message
   * - 32 + 16f + 11:9
     - ``WIDTH``
     - role field f's width minus 1
   * - 32 + 16f + 12
     - ``LE``
     - role field f is little-endian
   * - 32 + 16f + 13
     - ``SIGNED``
     - role field f is signed
   * - 32 + 16f + 14
     - ``EN``
     - role field f is present

Role field f is 0 for the instrument, 1 for the side, 2 for the price and 3 for the
quantity.

``LIMIT``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - the instrument may be traded, clear means restricted
   * - 1
     - ``REF_VALID``
     - ``REF_PRICE`` holds a reference price
   * - 63:32
     - ``MAX_QTY``
     - largest order quantity
   * - 127:64
     - ``REF_PRICE``
     - signed reference price in the common scale
   * - 191:128
     - ``BUY_BAND``
     - unsigned band above the reference for buys
   * - 255:192
     - ``SELL_BAND``
     - unsigned band below the reference for sells
   * - 319:256
     - ``MAX_NOTIONAL``
     - unsigned largest notional
   * - 367:320
     - ``MAX_OPEN_BUY``
     - largest open buy quantity
   * - 415:368
     - ``MAX_OPEN_SELL``
     - largest open sell quantity
   * - 463:416
     - ``MAX_LONG``
     - unsigned largest long position
   * - 511:464
     - ``MAX_SHORT``
     - unsigned largest short position, as a magnitude

``KEY0``, ``KEY1``: bits 63:0 ``VALUE``, 71:64 ``SPACE``, 107:96 ``INDEX`` and 127
``VALID``.

``EXPOSURE``: bits 47:0 ``OPEN_BUY``, 111:64 ``OPEN_SELL`` and 175:128 ``POSITION``.

``RELEASE``, ``FILL``: bit 0 ``SIDE`` (0 buy, 1 sell) and bits 63:32 ``QTY``.

``TCP_SEQ``: bits 31:0 ``EXPECTED`` and bit 32 ``VALID``. A read returns E and its valid
bit. A write sets both, as a host sequence command.

Instrument keys
---------------

Keys, hash functions and key placement are exactly those of Amber-T2T (Amber-T2T
interface specification, sections Instrument keys, Hash functions and Placing keys). A
key is the 64-bit instrument value with the session's ``KEY_SPACE`` as bits 71:64, and the
slot's ``INDEX`` selects the instrument's limit and exposure records.

Ordering and races
------------------

Where two requests meet on one resource, the outcome is as follows. A in this table is
the access cycle of the host's ``TBL_CMD`` write and B the cycle in which ``BUSY`` clears.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - ``LIMIT`` write and a check on that instrument
     - a check with read cycle R at or before A sees the old record and one with R at or
       after B the new one, in between either, always whole
   * - ``EXPOSURE``, ``RELEASE`` or ``FILL`` command and a charge or commit on that
     - ordered against frame commits by the rule under Host exposure commands, so the
       record after both is exact; a check with R between A and B may see the record before
       or after the command, and every charge still counts exactly once
   * - Two commits or a commit and a check on one instrument
     - as under Exposure and pending charges, in every gap from the minimum up
   * - ``SESSION`` or ``DESC`` write and a frame in flight
     - a frame whose L4 destination port ended on ``xgmii_rxd`` before A - 8 uses the old
       entry, one whose /S/ comes after B the new one, in between either, always whole for
       the frame
   * - ``SESSION`` write and the TCP sequence state of that session
     - E and its valid bit are unchanged
   * - ``TCP_SEQ`` write and a TCP stream on that session
     - ordered by the rule under TCP sequence rules
   * - ``KEY0`` or ``KEY1`` write and a lookup of that key
     - as in Amber-T2T, a key moved first-new-then-old is found in one slot or both with
       the same index
   * - Kill and a frame in flight
     - each checked message is judged on ``KILL_ACTIVE`` in its own cycle E + 5, so a frame
       whose checks straddle the change fails ``KILL`` if any of them saw it; CANCEL and
       PASS messages are never affected
   * - Counter clear and an event in the same cycle
     - the clear wins and the event is not counted
   * - Token refill and take in the same cycle
     - both apply, the refill first and capped at ``RATE_BURST``
   * - ``LOG_POP`` and a new entry in the same cycle
     - both apply when the log is not full. When it is full, the pop removes the oldest
       entry and the new entry is dropped and counted in ``LOG_OVERFLOW``, because the log
       is judged full at the start of the cycle
   * - Table staging or command write while a command is busy
     - refused with ``pslverr``, nothing changes

Targets
-------

- Delay: every word leaves exactly ``DELAY`` cycles after it arrives. With ``DELAY`` 14 no
  frame of any layout in the specified range is late, including a last role field that
  ends in the last payload byte of a minimum-size frame and a price that ends last.
- Throughput: receive has no backpressure. Back-to-back minimum-size frames with the
  minimum gap are handled with no loss, and eight NEW messages of 8 bytes in one frame
  are all checked.
- Poisoning: a frame leaves with a good FCS exactly when its inbound FCS was good and it
  passes every check.
- Exposure: after every frame and every host command the exposure of every instrument
  matches the rules above, with no charge lost or counted twice.
- Hitless update: a check never sees half of a limit record, and a frame uses one session
  entry and one set of descriptors throughout.
