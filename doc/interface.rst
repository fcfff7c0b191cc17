Amber-T2T interface specification
=================================

Amber-T2T receives UDP multicast market data on a 32-bit XGMII receive interface, keeps
top-of-book state for up to 4,096 instruments and evaluates each update against that
instrument's rule. When a rule fires, a pre-built order template is patched with price,
quantity and order ID and sent on the 32-bit XGMII transmit interface, normally while the
triggering frame is still arriving. The host sets up every table and register through APB.

This document is what a verifier needs to predict everything seen at the ports. It is
written against the shipped sizes (64 feeds, 4,096 instruments, 256 templates per bank).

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
   * - ``xgmii_rxd``
     - in
     - 32
     - receive data, lane 0 in bits 7:0 is the earliest byte
   * - ``xgmii_rxc``
     - in
     - 4
     - receive control, bit n for lane n
   * - ``xgmii_txd``
     - out
     - 32
     - transmit data
   * - ``xgmii_txc``
     - out
     - 4
     - transmit control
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

XGMII
~~~~~

Both XGMII directions use the usual 32-bit coding: a lane with its control bit set carries
a control character (idle ``0x07``, start ``0xFB``, terminate ``0xFD``, error ``0xFE``). A
frame starts with /S/ in lane 0, followed by six ``0x55`` bytes and the ``0xD5`` SFD, so the
destination MAC address always starts in lane 0 of the next word. The frame ends with /T/
in any lane after the last FCS byte.

The receiver accepts /S/ only in lane 0. A /S/ in another lane starts no frame. Between
frames it is ignored, and inside a frame it aborts that frame like any other control
character. The receiver needs no more than one /T/ column and one idle column (five
bytes) between frames. The transmitter always puts /S/ in lane 0 and leaves at least 12
bytes, counting the /T/, between the last FCS byte and the next /S/.

APB
~~~

The block decodes every APB transfer in its setup cycle and registers the response at the
edge that ends it, so ``prdata``, ``pready`` and ``pslverr`` come straight from flops. Reads
and writes both complete in their first access cycle, with no wait states:

.. list-table::
   :header-rows: 1

   * - Transfer
     - Wait states
     - ``prdata`` and ``pslverr``
   * - Read
     - 0
     - valid in the access cycle, with ``pready``
   * - Write
     - 0
     - ``pslverr`` valid in the access cycle, with ``pready``
   * - Read or write set up while the internal reset is asserted
     - 1 after reset ends
     - valid in the second cycle after reset ends

A read returns the value that the register had in the setup cycle, and the reads that
latch a high half (see the register notes) latch it at the end of the setup cycle too. For
example, a read of ``CYCLE_LO`` returns the cycle count of its setup cycle, which is one
less than the count in its access cycle. A write takes effect at the edge that ends its
access cycle, as the registers below describe.

``pslverr`` is high with ``pready`` for an access to an unmapped address, a write to a
read-only register, and the refused writes listed with each register. Whether a write is
refused is decided from the state in its setup cycle. Only an earlier write can raise a
cause of refusal, so a write that is accepted in its setup cycle always takes effect. A
write set up while ``TBL_STATUS.BUSY`` is still set is refused, even when ``BUSY`` clears
at the edge that starts its access cycle. Outside the access cycle of a read
``prdata`` is zero, and outside an access cycle ``pslverr`` is low.

Kill
~~~~

``kill`` passes through a two-flop synchronizer. A high level latches the kill state,
which stays set until the host clears it (see ``KILL_CLEAR``). A level held from cycle k
sets ``KILL_PIN`` and makes kill active from cycle k + 3, and no order starts after cycle
k + 3. Because ``kill`` is sampled only at rising edges of ``clk``, it must stay high for at
least two ``clk`` periods, or it may be missed.

Reset and initialization
------------------------

``rst_n`` resets the whole block asynchronously. Its release is synchronized, so the
internal reset ends at the second rising edge of ``clk`` after ``rst_n`` rises. While the
internal reset is asserted:

- ``pready`` is low, so an APB access waits, then completes with one wait state after
  reset (see APB),
- ``xgmii_txd`` is ``0x07070707`` and ``xgmii_txc`` is ``0xF`` (idle),
- ``xgmii_rxd`` is ignored.

Reset clears every register to its reset value and every counter to zero. RAM contents
are not reset. Once reset ends, the block clears the valid and enable bits of its key
tables, instrument state and rules in parallel, one row per cycle. This takes 4,096
cycles at the shipped sizes. Until it is done, ``STATUS.INIT_DONE`` reads 0, a table
command stays busy and runs once initialization ends, and every received frame is
dropped and counted in ``RX_INIT_DROP``. A frame whose /S/ arrived before ``INIT_DONE``
rose is dropped whole, and reception starts at the next /S/. Such a frame counts in no
other counter, not even ``RX_FRAMES``.

After initialization every instrument state row reads as zero with no valid bits, every
key slot is empty and every rule in both banks has its buy, sell and spread enables clear.
Feed entries are invalid and every ``TYPE_VALID`` bit is clear. Template and descriptor
contents are undefined until written.

Register reads and writes work in the first cycle after the internal reset ends.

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
     - 0x414D4254
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - bits 15:0 ``MINOR`` and bits 31:16 ``MAJOR``, the release (0x00010000 is 1.0)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``KILL``, bit 1 ``CNT_CLEAR`` (write 1 to clear every counter, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - see text
     - bit 0 ``INIT_DONE``, bit 1 ``ACTIVE_BANK``, bit 2 ``SWAP_PENDING``, bit 3
       ``KILL_ACTIVE``, bit 4 ``KILL_PIN``, bit 5 ``HOST_TX_BUSY``
   * - 0x010
     - ``BANK_SWAP``
     - WO
     - 
     - any write requests a rule and template bank swap
   * - 0x014
     - ``KILL_CLEAR``
     - WO
     - 
     - writing 1 to bit 0 clears the latched kill pin state
   * - 0x018
     - ``MAX_FRAME``
     - RW
     - 1522
     - bits 13:0, the longest accepted receive frame in bytes, FCS included. A write
       takes effect for frames whose /S/ arrives after the write
   * - 0x01C
     - ``RATE_REFILL``
     - RW
     - 0
     - bits 15:0, cycles per token, 0 turns the rate limit off
   * - 0x020
     - ``RATE_BURST``
     - RW
     - 16
     - bits 15:0, bucket size in tokens
   * - 0x024
     - ``ORDER_ID_LO``
     - RW
     - 0
     - low half of the next order ID
   * - 0x028
     - ``ORDER_ID_HI``
     - RW
     - 0
     - high half of the next order ID
   * - 0x02C
     - ``HASH_SEED0``
     - RW
     - 0
     - seed of key table 0's hash
   * - 0x030
     - ``HASH_SEED1``
     - RW
     - 0
     - seed of key table 1's hash
   * - 0x034
     - ``HOST_TX_CTRL``
     - RW
     - 0
     - bits 11:0 ``LEN`` in bytes without FCS, bit 31 ``SEND`` (write 1 to send, reads 0)
   * - 0x038, 0x03C
     - ``CYCLE_LO``, ``CYCLE_HI``
     - RO
     - 0
     - free-running 64-bit cycle counter
   * - 0x040, 0x044
     - ``LAST_RX_TS_LO``, ``_HI``
     - RO
     - 0
     - receive /S/ timestamp of the last order sent
   * - 0x048, 0x04C
     - ``LAST_TX_TS_LO``, ``_HI``
     - RO
     - 0
     - transmit /S/ timestamp of the last order sent
   * - 0x050
     - ``TBL_CMD``
     - RW
     - 0
     - bits 3:0 ``TABLE``, bit 8 ``WRITE``, bit 9 ``BANK``; a write starts a command
   * - 0x054
     - ``TBL_INDEX``
     - RW
     - 0
     - bits 12:0, the entry index
   * - 0x058
     - ``TBL_STATUS``
     - RO
     - 0
     - bit 0 ``BUSY``, bits 2:1 ``ERR``
   * - 0x080 to 0x0BC
     - ``TBL_DATA0`` to ``TBL_DATA15``
     - RW
     - 0
     - staging words of a table entry
   * - 0x100 to 0x170
     - counters
     - RO
     - 0
     - see Counters

Every other address in 0x000 to 0xFFFF is unmapped and gets ``pslverr``.

Notes on individual registers:

- ``STATUS.KILL_ACTIVE`` is ``CTRL.KILL`` or ``STATUS.KILL_PIN``. ``KILL_PIN`` is set in
  every cycle that the synchronized ``kill`` input is high, so clearing it while the pin
  is still high has no lasting effect.
- Reading ``ORDER_ID_LO`` returns the low half of the next order ID and latches the high
  half, which the next read of ``ORDER_ID_HI`` returns. A write to ``ORDER_ID_LO`` is
  held, and a write to ``ORDER_ID_HI`` loads the next order ID with the written high half
  and the held low half. The same low-first rule holds for ``CYCLE``, ``LAST_RX_TS`` and
  ``LAST_TX_TS``.
- A write to ``RATE_REFILL`` or ``RATE_BURST`` fills the token bucket to ``RATE_BURST``
  and restarts the refill count. Reset also leaves the bucket full.
- ``BANK_SWAP`` is refused with ``pslverr`` while ``TBL_STATUS.BUSY`` or
  ``STATUS.SWAP_PENDING`` is set.
- A write of ``HOST_TX_CTRL`` with ``SEND`` set is refused with ``pslverr`` while
  ``STATUS.HOST_TX_BUSY`` or ``TBL_STATUS.BUSY`` is set, or when ``LEN`` is 0 or above
  2,048. The busy table command case keeps a ``HOST_TX`` write that waits for its RAM
  port out of the frame. A refused write leaves ``LEN`` unchanged.
- While ``TBL_STATUS.BUSY`` is set, writes to ``TBL_CMD``, ``TBL_INDEX`` and every
  ``TBL_DATA`` word are refused with ``pslverr`` and leave the register unchanged.
- Reads of write-only registers return zero without error.

Timestamps
~~~~~~~~~~

The cycle counter counts every ``clk`` cycle from the end of reset, and it reads 0 in the
first cycle after the internal reset ends. A receive timestamp is
the counter value in the cycle that the frame's /S/ is on ``xgmii_rxd``. A transmit
timestamp is the counter value in the cycle that the order's /S/ is on ``xgmii_txd``.
When an order's /S/ goes out, ``LAST_RX_TS`` and ``LAST_TX_TS`` are loaded with its
triggering frame's receive timestamp and its own transmit timestamp.

Counters
--------

Counters are 32 bits and wrap. ``CTRL.CNT_CLEAR`` clears all of them in one cycle, and an
event in that same cycle is not counted. The counter at index n is at address
0x100 + 4n.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``RX_FRAMES``
     - frames with a good preamble that were received, whatever their verdict
   * - 1
     - ``RX_OK``
     - received frames that passed every MAC check
   * - 2
     - ``RX_PREAMBLE_ERR``
     - /S/ followed by a bad preamble or SFD
   * - 3
     - ``RX_ABORT``
     - frames ended by /E/, another control character, /S/ or idle before /T/
   * - 4
     - ``RX_RUNT``
     - frames under 64 bytes, FCS included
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
     - ``RX_NOT_UDP``
     - frames that are not IPv4 (after an optional VLAN tag) or not UDP
   * - 9
     - ``RX_IP_ERR``
     - IPv4 version, IHL, fragment or length errors
   * - 10
     - ``RX_IP_CSUM_ERR``
     - IPv4 header checksum errors
   * - 11
     - ``RX_NO_FEED``
     - UDP packets that match no valid feed entry
   * - 12
     - ``RX_TRUNCATED``
     - matched packets whose frame ends inside the UDP payload
   * - 13
     - ``RX_PACKETS``
     - packets that matched a feed entry
   * - 14
     - ``SEQ_GAP``
     - passing packets whose sequence number is above the expected one
   * - 15
     - ``SEQ_REPEAT``
     - passing packets whose sequence number is below the expected one
   * - 16
     - ``MSG_COUNT``
     - messages framed with a good size
   * - 17
     - ``MSG_MALFORMED``
     - bad message sizes and fields past a message's end
   * - 18
     - ``MSG_UNKNOWN_TYPE``
     - messages whose type matches no valid descriptor
   * - 19
     - ``MSG_NO_INSTR``
     - messages whose instrument key is not in the key tables
   * - 20
     - ``FIRES``
     - rule fires
   * - 21
     - ``ORD_QUEUED``
     - fires that entered the order queue
   * - 22
     - ``ORD_SENT``
     - orders sent with a correct FCS
   * - 23
     - ``ORD_POISONED``
     - send-and-poison orders sent with an inverted FCS or dropped before starting
   * - 24
     - ``ORD_KILLED``
     - fires dropped and queued orders discarded by the kill switch
   * - 25
     - ``ORD_RATE_LIMITED``
     - fires dropped for lack of a token
   * - 26
     - ``ORD_QUEUE_FULL``
     - fires dropped because the order queue was full
   * - 27
     - ``ORD_CHECK_FAILED``
     - wait-for-check orders dropped because their frame failed
   * - 28
     - ``TX_HOST_FRAMES``
     - host frames sent

A received frame counts in exactly one of ``RX_ABORT``, ``RX_OVERSIZE``, ``RX_RUNT``,
``RX_FCS_ERR`` and ``RX_OK``, the first that applies in that order, so an aborted frame
that is also short counts only as ``RX_ABORT``. A frame aborted after its length passed
``MAX_FRAME`` counts in ``RX_OVERSIZE``. The
header and message counters count what the parser and extractor find while the frame
streams, whatever its later verdict. Every fire ends in exactly one of ``ORD_SENT``,
``ORD_POISONED``, ``ORD_KILLED``, ``ORD_RATE_LIMITED``, ``ORD_QUEUE_FULL`` and
``ORD_CHECK_FAILED``, so once the queue is empty those six add up to ``FIRES``.

Receive processing
------------------

MAC checks
~~~~~~~~~~

Frame bytes are counted from the first byte after the SFD through the last FCS byte. A
frame that starts with a bad preamble or SFD is ignored and counted in
``RX_PREAMBLE_ERR``. Otherwise it is received and fails when it is aborted, when it has
fewer than 64 bytes, when it has more than ``MAX_FRAME`` bytes, or when its FCS is wrong.
An abort is /E/ or any control character other than /T/ inside the frame, or /S/ or idle
before /T/. A /S/ that aborts a frame starts the next one. An oversized frame fails as
soon as its length passes ``MAX_FRAME``, and the rest of it is ignored.

Each received frame has one verdict, pass or fail. Instrument updates of a failed frame
are discarded and its orders are poisoned or dropped as described under Commit policies.

Headers
~~~~~~~

The parser accepts Ethernet II with at most one 802.1Q tag (TPID 0x8100), then IPv4
(EtherType 0x0800), then UDP (protocol 17). Checks are made in header order and the first
failure decides the counter:

1. EtherType not IPv4 after the optional tag, or protocol not 17: ``RX_NOT_UDP``.
2. Version not 4, IHL under 5, MF set or fragment offset not zero, total length under
   ``4 * IHL + 8``, or UDP length under 8 or over total length minus ``4 * IHL``:
   ``RX_IP_ERR``.
3. Header checksum wrong over the ``4 * IHL`` header bytes: ``RX_IP_CSUM_ERR``.
4. No valid feed entry with this destination address and destination port:
   ``RX_NO_FEED``. When several match, the lowest index is used.

IPv4 options are skipped. The destination MAC address and the UDP checksum are not
checked. A packet that fails one of these checks is ignored. Otherwise it counts in
``RX_PACKETS`` and its UDP payload, bounded by the UDP length, is processed. A frame that
ends before the end of its UDP payload fails and counts in ``RX_TRUNCATED``. Here the
frame's end is the byte before its four FCS bytes. For an aborted or oversized frame,
the last four bytes that the MAC forwarded are taken as the FCS. The MAC forwards no
byte of the word that shows the abort or passes ``MAX_FRAME``. A frame that ends before
the protocol byte counts in no header counter, except ``RX_NOT_UDP`` for an EtherType
that lies before the frame's end and is not IPv4. One that ends before the UDP length
counts only ``RX_NOT_UDP`` and the IPv4 field errors of ``RX_IP_ERR``. An EtherType,
protocol or UDP length byte past the frame's end is absent, not a value that fails a
check.

The feed entry, the rule and template bank, and the receive timestamp are taken once per
frame. The bank is the active bank in the cycle that the frame's /S/ is on ``xgmii_rxd``.

Sequence numbers
~~~~~~~~~~~~~~~~

With ``SEQ_EN`` set, the sequence number is the unsigned field of ``SEQ_WIDTH`` bytes
(1 to 8) at payload offset ``SEQ_OFFSET``, big-endian unless ``SEQ_LE`` is set. A packet
whose payload is too short to hold it is not checked. The feed's sequence state is
updated only by a passing frame, when its verdict is known:

- with no expected value yet, the state becomes ``seq + 1`` and nothing is counted,
- ``seq`` equal to the expected value: the state becomes ``seq + 1``,
- ``seq`` above the expected value: ``SEQ_GAP`` counts and the state becomes ``seq + 1``,
- ``seq`` below the expected value: ``SEQ_REPEAT`` counts and the state is unchanged.

Arithmetic is modulo 2^N, where N is 8 times ``SEQ_WIDTH``, so the state after the
field's largest value is 0. A ``seq`` is above the expected value E when
(``seq`` - E) mod 2^N is from 1 to 2^(N-1) - 1, and below it otherwise, as in the
serial-number arithmetic of RFC 1982. For example, with a 1-byte field 0 follows 255, and
with E = 10 the numbers 11 to 137 are above E while 138 to 255 and 0 to 9 are below it.
Writing the feed's entry clears its sequence state.

Messages
~~~~~~~~

The payload starts with a packet header of ``HDR_LEN`` bytes, followed by messages packed
back to back. Each message starts with its length and type fields, each 1 or 2 bytes at a
message offset from 0 to 7, that must end within the first 8 bytes. A 2-byte field is
big-endian unless its ``LE`` bit is set. The message size is the length value plus the
signed ``LEN_ADJUST``. The size is bad when it is under 8, over 512, or when the message
would run past the end of the UDP payload. Any bytes after the last message that do not
form a complete message, including a payload shorter than ``HDR_LEN``, also count as a bad
size. A bad size counts one ``MSG_MALFORMED`` and the rest of the packet is skipped.
Every message with a good size counts in ``MSG_COUNT``. When the frame ends inside the
payload, the extractor still handles every payload byte that arrived, FCS bytes
included. A message is then framed and counted when its length field arrived, its type
is matched when its type field arrived, and its key is looked up when its instrument
field arrived, even if the descriptor is read after the end. A message whose fields of
roles 1 to 10 all arrived, a repeated role's lower-numbered fields included, is processed
whole and may fire, even when the frame ends before the message does. A message cut short
before that is skipped and does not count in ``MSG_MALFORMED``. Trailing bytes that can
never form a message (fewer than 8) still count one ``MSG_MALFORMED`` once their first
byte has arrived, even when the frame ends inside them. Longer trailing bytes count
nothing unless their length field arrived, and a payload shorter than ``HDR_LEN`` counts
as soon as the packet is accepted.

The type value (zero-extended to 16 bits) is compared with the 32 codes in the feed's
``TYPES`` entry whose ``TYPE_VALID`` bit is set, and the lowest matching descriptor is
used. With no match the message counts in ``MSG_UNKNOWN_TYPE`` and is skipped. A
descriptor with a field whose last byte lies past the message's end, for a role other
than none, counts one ``MSG_MALFORMED`` and the message is skipped.

Fields
~~~~~~

A descriptor has eight fields. Each has a byte offset from the message start (0 to 511), a
width of 1 to 8 bytes, a byte order (big-endian unless ``LE``), a sign option and a role.
The raw value is the field's bytes in its byte order, zero-extended to 64 bits, or
sign-extended from its top bit when ``SIGNED`` is set.

.. list-table::
   :header-rows: 1

   * - Code
     - Role
     - Use
   * - 0
     - none
     - ignored
   * - 1
     - instrument
     - the 64-bit raw value is the instrument key
   * - 2, 3
     - bid price, bid quantity
     - best bid
   * - 4, 5
     - ask price, ask quantity
     - best ask
   * - 6, 7
     - trade price, trade quantity
     - last trade
   * - 8, 9
     - side price, side quantity
     - bid or ask, as the side field says
   * - 10
     - side
     - compared with ``BID_CODE`` and ``ASK_CODE``
   * - 11 to 15
     - reserved
     - treated as none

When two fields have the same role, the higher-numbered field is used. The side value is
the raw value compared with the zero-extended 16-bit codes. It selects bid when it equals
``BID_CODE``, otherwise ask when it equals ``ASK_CODE``, and otherwise neither, in which
case the side price and quantity are ignored. A message whose descriptor has no side field
has the side neither. A side price or quantity replaces the
direct bid or ask field of the same kind.

Prices are raw signed 64-bit values multiplied by the feed's unsigned 16-bit
``MULTIPLIER`` and saturated to the signed 64-bit range. The result is in the common
scale, which is the order gateway's price unit. Each feed's multiplier converts its own
price unit into that scale. For example, a feed that quotes in cents for a gateway that
counts in hundredths of a cent uses a multiplier of 100.

Quantities are held as 32-bit unsigned values. A raw value below zero (only possible with
``SIGNED``) becomes 0, and one above 2^32 - 1 becomes 2^32 - 1.

A message without an instrument field updates nothing and fires nothing. A message whose
key is not found counts in ``MSG_NO_INSTR`` and is skipped.

Instrument keys
---------------

A key is 72 bits: ``k[63:0]`` is the instrument value and ``k[71:64]`` is the feed's
``KEY_SPACE``. There are two key tables of 1,024 buckets with 4 slots each. A key is
found when a valid slot in bucket ``h0(k)`` of table 0 or bucket ``h1(k)`` of table 1
holds the same value and key space. If several slots hold it, table 0 comes before table
1 and lower ways before higher ones. The slot's ``INDEX`` selects the instrument's state
row and rule.

Hash functions
~~~~~~~~~~~~~~

For table t with seed ``S`` (``HASH_SEED0`` or ``HASH_SEED1``), each key bit i
(0 to 71) has a 10-bit row ``R_t(i) = P_t(i) XOR Q(i)``:

- ``P_t(0)`` is 0x2B7 for table 0 and 0x1C9 for table 1, and
  ``P_t(i+1) = {P_t(i)[8:0], P_t(i)[9] XOR P_t(i)[6]}``.
- ``Q(i)`` bit j is ``S[(i + 3j) mod 32]``.

The bucket ``h_t(k)`` is the XOR of ``R_t(i)`` over every i where ``k[i]`` is 1, and 0
for a key of all zeros. In Python::

    def row(t, seed, i):
        p = 0x2B7 if t == 0 else 0x1C9
        for _ in range(i):
            p = ((p << 1) & 0x3FF) | (((p >> 9) ^ (p >> 6)) & 1)
        q = 0
        for j in range(10):
            q |= ((seed >> ((i + 3 * j) % 32)) & 1) << j
        return p ^ q

    def bucket(t, seed, key72):
        h = 0
        for i in range(72):
            if (key72 >> i) & 1:
                h ^= row(t, seed, i)
        return h

Placing keys
~~~~~~~~~~~~

The host places keys with cuckoo hashing at up to 50% load. To insert key K, it uses a
free slot in bucket ``h0(K)`` or ``h1(K)``. When both are full, it moves a resident key
to a free slot in that key's other bucket, recursively if needed, and then writes K. Each
move writes the key's new slot first and clears the old slot second, so a lookup between
the two writes finds the key in both and gets the same index. Changing a seed moves every
bucket, so seeds are set before keys are placed.

Instrument state
----------------

Each instrument has bid price and quantity, ask price and quantity, trade price and
quantity, and a valid bit for each of bid, ask and trade. A message that passes the key
lookup updates its instrument's state in this order:

1. Each present price replaces the stored price and sets that side's valid bit.
2. Each present quantity replaces the stored quantity.

Fields that are absent leave the state unchanged. A message sees the updates of every
earlier message of its own frame, including earlier messages on the same instrument in
the same packet. When the frame fails, every update it made is discarded, and the state
is as it was before the frame. When it passes, its updates stand.

Rules
-----

Each instrument has one rule in each of two banks. The rule used by a message is in the
bank of its frame. A message is evaluated when its descriptor's ``EVALUATE`` bit is set
and its key was found, after its own update has been applied. With ``bid`` and ``ask``
the instrument's state after that update:

- ``spread_ok`` is true when ``SPREAD_EN`` is clear, or when both valid bits are set and
  ``ask_px - bid_px - MAX_SPREAD <= 0``, computed exactly without overflow.
- A buy qualifies when ``BUY_EN`` is set, ask is valid, ``ask_px <= BUY_LIMIT``,
  ``ask_qty >= MIN_QTY`` and ``spread_ok``.
- A sell qualifies when ``SELL_EN`` is set, bid is valid, ``bid_px >= SELL_LIMIT``,
  ``bid_qty >= MIN_QTY`` and ``spread_ok``.

Prices and limits are signed 64-bit and quantities unsigned 32-bit. If both qualify, the
buy fires. A buy uses ``BUY_TMPL``, the price ``ask_px`` and the quantity
``min(ORDER_QTY, ask_qty)``. A sell uses ``SELL_TMPL``, ``bid_px`` and
``min(ORDER_QTY, bid_qty)``. A rule fires on every qualifying message, not only on a
change, and a message fires at most once.

Orders
------

Commit control
~~~~~~~~~~~~~~

Fires are handled in order. A fire is dropped and counted in ``ORD_KILLED`` when
``STATUS.KILL_ACTIVE`` is set, otherwise in ``ORD_RATE_LIMITED`` when the rate limit is on
and the bucket holds no token, otherwise in ``ORD_QUEUE_FULL`` when the 8-order queue is
full. Otherwise it takes a token and the next order ID, which then increments, and it
enters the queue (``ORD_QUEUED``). An order ID that is taken is never reused, even when
its order is dropped later. An order leaves the queue when the order builder takes it, so
the queue can hold 8 orders while a ninth is being sent.

Every fire of a frame reaches commit control before that frame's verdict does. For
example, a wait-for-check frame with twelve firing messages that finds the queue empty
and the transmitter idle queues eight orders, counts four in ``ORD_QUEUE_FULL``, and then
sends all eight on a pass or drops them on a fail.

The token bucket holds up to ``RATE_BURST`` tokens and gains one every ``RATE_REFILL``
cycles. A refill and a take in the same cycle both apply, so a full bucket stays full.
A fire is checked against the tokens and queued orders held at the start of its cycle,
so a token that arrives or an order that leaves in that cycle comes too late for it.
While the rate limit is off, fires take no tokens.

When kill becomes active, every queued order that has not started is discarded and
counted in ``ORD_KILLED``, even when its frame has already failed. An order whose /S/
has been sent always finishes. Queued orders are discarded one per cycle, so a queue of 8
is empty 8 cycles after kill becomes active.

Commit policies
~~~~~~~~~~~~~~~

Each feed has a policy that its orders follow.

Under send-and-poison (``POLICY`` 0) an order may start before its frame's verdict is
known. When its template has been sent and the verdict is still pending, zero bytes are
sent until it arrives. The FCS starts at most 15 cycles after the word that ends the
triggering frame (its /T/, the word that aborts it, or the word that passes ``MAX_FRAME``)
is on ``xgmii_rxd``. The frame then ends with its correct FCS if the verdict is pass,
or with the FCS with every bit inverted if it is fail (``ORD_POISONED``). An order that
reaches 1,518 bytes, FCS included, with its verdict still pending ends there with an
inverted FCS and counts as poisoned whatever the verdict turns out to be. A queued order
whose frame fails before the order starts is dropped and counted as poisoned.

Under wait-for-check (``POLICY`` 1) an order waits in the queue until its frame's verdict.
It is sent on a pass, with no padding beyond the 60-byte minimum, and dropped on a fail
(``ORD_CHECK_FAILED``). Orders leave the queue in order, so a waiting order holds back the
orders behind it.

Order frames
~~~~~~~~~~~~

An order is built from the template of its fire's index in its frame's bank. The template
holds the frame from the destination MAC address up to the byte before the FCS, ``LEN``
bytes long (1 to 128). The host stores it with zeros in every patched byte, and with its
IPv4 and UDP checksums computed over those zeros.

The order builder changes these bytes, each only when its enable bit is set:

- ``PRICE``: the low ``WIDTH`` bytes of the order price, in the patch's byte order.
- ``QTY``: the low ``WIDTH`` bytes of the order quantity, zero-extended to 64 bits.
- ``OID``: the low ``WIDTH`` bytes of the order ID.
- ``IPID``: the low 16 bits of the order ID, big-endian, at ``IPID_OFFSET``.
- ``IPCSUM``: the IPv4 header checksum, updated for the IPID bytes.
- ``UDPCSUM``: the UDP checksum, updated for the price, quantity and order ID bytes.

Checksums are updated incrementally as in RFC 1624. With ``C`` the stored checksum and
``P`` the ones'-complement sum of the patched bytes, where a byte at an even frame offset
is the high byte of its 16-bit word and one at an odd offset is the low byte, the new
checksum is ``~(~C + P)`` in ones'-complement arithmetic. A UDP checksum that comes out as
0x0000 is sent as 0xFFFF. The host must keep the price, quantity and order ID patches
inside the UDP payload and the IPID inside the IPv4 header, and no patch may overlap a
checksum or another patch.

A frame shorter than 60 bytes is padded with zero bytes to 60 before its FCS. An order
that may start goes ahead of a waiting host frame, but a frame that has started always
finishes. A wait-for-check order still waiting for its verdict does not hold back a host
frame, and neither does the kill switch, which acts on orders only.

Host frames
~~~~~~~~~~~

The host writes a frame of up to 2,048 bytes into the ``HOST_TX`` table and sends it by
writing ``HOST_TX_CTRL`` with ``LEN`` and ``SEND``. The frame is sent with the usual
preamble, padded to 60 bytes and followed by its FCS. ``STATUS.HOST_TX_BUSY`` is set
from the write until the frame's last byte has been sent. Writes to the ``HOST_TX``
table are refused while it is set.

Banks and swaps
~~~~~~~~~~~~~~~

Rules and templates (with their metadata) are double-banked together. ``STATUS.
ACTIVE_BANK`` is the bank that new frames use. The host writes only the inactive bank.
A write to ``BANK_SWAP`` flips ``ACTIVE_BANK`` for every frame whose /S/ arrives in a later
cycle than the write's access cycle, and sets ``SWAP_PENDING``. ``SWAP_PENDING`` clears once
every frame that uses the old bank has had its verdict and every order from the old bank
has been sent or dropped. Until then, writes to the old bank are refused. A frame uses one
bank for all of its decisions and orders, so no decision ever sees half of a rule.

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
been written or read. ``ERR`` then gives the outcome:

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
     - refused: a write to the active bank, to the old bank while a swap is pending, to a
       read-only table, or to ``HOST_TX`` while a host frame is being sent

When more than one error applies, the lowest ``ERR`` code other than 0 is reported.
``ERR`` reads 0 from the ``TBL_CMD`` write until the command ends. A
read replaces all sixteen staging words, with zeros above the entry. A refused or
failed command changes nothing and ends within two cycles. A command waits
while initialization runs and while the datapath holds the table's RAM, which is at most
the rest of the current frame and its gap. A written entry is used by the datapath from
the first use that starts after ``BUSY`` clears. ``BANK`` selects the bank of the
``RULE``, ``TMPL`` and ``TMPL_META`` tables and is ignored for the rest.

.. list-table::
   :header-rows: 1

   * - ``TABLE``
     - Name
     - Entries
     - Index
   * - 0
     - ``FEED``
     - 64
     - feed
   * - 1
     - ``TYPES``
     - 64
     - feed
   * - 2
     - ``DESC``
     - 2,048
     - feed * 32 + descriptor
   * - 3, 4
     - ``KEY0``, ``KEY1``
     - 4,096
     - bucket * 4 + way
   * - 5
     - ``STATE``
     - 4,096
     - instrument index
   * - 6
     - ``RULE``
     - 4,096 per bank
     - instrument index
   * - 7
     - ``TMPL``
     - 8,192 per bank
     - template * 32 + word
   * - 8
     - ``TMPL_META``
     - 256 per bank
     - template
   * - 9
     - ``SEQ``
     - 64, read-only
     - feed
   * - 10
     - ``HOST_TX``
     - 512
     - word

Entry layouts
~~~~~~~~~~~~~

Bits not listed are ignored on write and read as zero. Multi-byte values are held with
their least significant bit at the lowest bit position.

``FEED``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``GROUP``
     - IPv4 destination address, 0xE0000001 for 224.0.0.1
   * - 47:32
     - ``PORT``
     - UDP destination port
   * - 48
     - ``VALID``
     - entry takes part in matching
   * - 49
     - ``POLICY``
     - 0 send-and-poison, 1 wait-for-check
   * - 63:56
     - ``KEY_SPACE``
     - upper 8 bits of every key from this feed
   * - 79:64
     - ``MULTIPLIER``
     - unsigned price multiplier
   * - 88:80
     - ``HDR_LEN``
     - packet header length in bytes
   * - 104:96
     - ``SEQ_OFFSET``
     - sequence number offset in the payload
   * - 107:105
     - ``SEQ_WIDTH``
     - sequence number width minus 1
   * - 108
     - ``SEQ_LE``
     - sequence number is little-endian
   * - 109
     - ``SEQ_EN``
     - sequence checking on
   * - 130:128
     - ``LEN_OFFSET``
     - length field offset in the message
   * - 131
     - ``LEN_W2``
     - length field is 2 bytes
   * - 132
     - ``LEN_LE``
     - length field is little-endian
   * - 138:136
     - ``TYPE_OFFSET``
     - type field offset in the message
   * - 139
     - ``TYPE_W2``
     - type field is 2 bytes
   * - 140
     - ``TYPE_LE``
     - type field is little-endian
   * - 153:144
     - ``LEN_ADJUST``
     - signed size adjustment
   * - 191:160
     - ``TYPE_VALID``
     - bit d enables descriptor d

A feed entry written during a frame is used from the next frame.

``TYPES``: bits ``16d+15:16d`` hold the type code of descriptor d, for d from 0 to 31.
The codes are read once per frame when the feed matches, so a ``TYPES`` entry written
during a frame is used from the next frame. A ``DESC`` entry is used from the next message
whose descriptor is read after the write.

``DESC``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``EVALUATE``
     - messages of this type are evaluated against rules
   * - 47:32
     - ``BID_CODE``
     - side value that means bid
   * - 63:48
     - ``ASK_CODE``
     - side value that means ask
   * - 64 + 32f + 8:0
     - ``OFFSET``
     - field f's byte offset in the message
   * - 64 + 32f + 11:9
     - ``WIDTH``
     - field f's width minus 1
   * - 64 + 32f + 12
     - ``LE``
     - field f is little-endian
   * - 64 + 32f + 13
     - ``SIGNED``
     - field f is signed
   * - 64 + 32f + 19:16
     - ``ROLE``
     - field f's role

``KEY0``, ``KEY1``: bits 63:0 ``VALUE``, 71:64 ``SPACE``, 107:96 ``INDEX`` and 127
``VALID``.

``STATE``: bits 63:0 ``BID_PX``, 95:64 ``BID_QTY``, 159:96 ``ASK_PX``, 191:160
``ASK_QTY``, 255:192 ``TRADE_PX``, 287:256 ``TRADE_QTY``, 288 ``BID_VALID``, 289
``ASK_VALID`` and 290 ``TRADE_VALID``. A read returns the committed state. A write
replaces the state, and the new value stands whatever the verdict of a frame in flight.

``RULE``: bit 0 ``BUY_EN``, 1 ``SELL_EN``, 2 ``SPREAD_EN``, 95:32 ``BUY_LIMIT``,
159:96 ``SELL_LIMIT``, 223:160 ``MAX_SPREAD``, 255:224 ``MIN_QTY``, 287:256
``ORDER_QTY``, 295:288 ``BUY_TMPL`` and 303:296 ``SELL_TMPL``.

``TMPL``: bits 31:0 hold template bytes ``4w`` to ``4w + 3`` with byte ``4w`` in bits 7:0.

``TMPL_META``: bits 7:0 ``LEN``, 15:8 ``IPID_OFFSET``, 16 ``IPID_EN``, 39:32
``IPCSUM_OFFSET``, 40 ``IPCSUM_EN``, 55:48 ``UDPCSUM_OFFSET``, 56 ``UDPCSUM_EN``, then
three patch descriptors for ``PRICE`` at bit 64, ``QTY`` at bit 96 and ``OID`` at bit
128. Each patch descriptor has its byte ``OFFSET`` in bits 7:0, ``WIDTH`` minus 1 in bits
10:8, ``LE`` in bit 11 and ``EN`` in bit 12. Checksum offsets give the first byte of the
16-bit field, which is sent big-endian. An enabled checksum must be at an even offset of
at least 12, as every IPv4 and UDP checksum is. A ``LEN`` of 0 is sent as 1 byte and a
``LEN`` above 128 as 128 bytes.

``SEQ``: bits 63:0 ``EXPECTED`` and bit 64 ``VALID``, the feed's sequence state.

``HOST_TX``: bits 31:0 hold frame bytes ``4w`` to ``4w + 3`` as for ``TMPL``.

Ordering and races
------------------

Where two requests meet on one resource, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Host state write or read and a message on the same instrument
     - ordered where the host request enters the state pipeline; each sees the other as
       that order says, and a read never returns a failed frame's update
   * - Bank swap and a frame in flight
     - the frame keeps its bank and the swap stays pending until it retires
   * - Bank swap and a frame whose /S/ is on ``xgmii_rxd`` in the swap write's access cycle
     - the frame uses the old bank
   * - Kill and an order whose /S/ is being launched
     - an order that has sent /S/ finishes, and every other queued order is discarded
   * - Verdict and the end of an order's template
     - the verdict decides the FCS, with padding only while it is still pending
   * - Counter clear and an event in the same cycle
     - the clear wins and the event is not counted
   * - Token refill and take in the same cycle
     - both apply
   * - Table staging or command write set up while a command is busy
     - refused with ``pslverr``, nothing changes
   * - ``BANK_SWAP`` set up while a command is busy or a swap is pending
     - refused with ``pslverr``
   * - Host frame ``SEND`` while a table command is busy
     - refused with ``pslverr``, so a waiting ``HOST_TX`` write never lands under the frame
   * - Table write and a datapath read of the same entry
     - the datapath sees the old or the new entry whole, never a mix
   * - Feed entry write and a frame in flight
     - the frame keeps the entry it matched
   * - Key move and a lookup of that key
     - the key is found in one slot or both, with the same index

A frame's verdict reaches instrument state no later than 32 cycles after its /T/ is on
``xgmii_rxd``, so a host state read issued after that returns the state with that frame
applied or discarded.

Latency
-------

The target is at most 14 cycles from the cycle that carries the deciding field's last byte
on ``xgmii_rxd`` to the cycle that carries the order's /S/ on ``xgmii_txd``, when the
instrument field's last byte is at least 8 bytes earlier than the deciding field's, the
feed is send-and-poison, the rate limit holds a token, the order queue is empty and the
transmitter is idle. The deciding field is the message's role field that ends last.

Throughput
----------

Receive has no backpressure. Back-to-back minimum-size frames with the minimum gap, and
maximum-size frames of back-to-back 8-byte messages, are processed with no loss. The
order queue is the only place where work can be dropped for capacity, and those drops
count in ``ORD_QUEUE_FULL``.
