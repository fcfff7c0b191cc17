Amber-T2T microarchitecture
===========================

Amber-T2T is one clock domain at 312.5 MHz. Receive words flow from the MAC through the
parser, the field extractor, the scaler, instrument lookup and state, and the rule engine
to commit control with no backpressure anywhere, one word or one event per cycle. Commit
control queues orders, and the order builder and transmit MAC send them. The registers
and table access reach every unit's RAMs through one host port per unit, where the
datapath always has priority.

.. code-block:: text

    xgmii_rxd/rxc                                                   xgmii_txd/txc
     ---> rx_mac --> hdr_parser --> field_extract --+--> price_scale --+          ^
            |                                        |                  v          |
            |                                        +--> instr_lookup -> instr_state
            |                                                            |          |
            |  verdict, in order behind each frame's data                rule_engine |
            +------------------------------------------------------> commit_ctrl    |
                                                                        v          |
                                                 order_builder ---> tx_mac --------+
    APB ---> regs --- table_access --- host port of every unit

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``amb_rx_mac``
     - XGMII decode, preamble and SFD check, byte enables, CRC-32, abort, runt and
       over-length flags, one verdict per frame
   * - ``amb_hdr_parser``
     - Ethernet, optional VLAN tag, IPv4 with header checksum, UDP, feed match against 64
       entries in flops, sequence numbers, payload forwarding
   * - ``amb_field_extract``
     - message framing, type match, descriptor read, field capture, keys and message
       records
   * - ``amb_price_scale``
     - price times the feed multiplier, saturating, in two stages
   * - ``amb_instr_lookup``
     - the two hashes, both key tables read in one cycle, 8-way compare
   * - ``amb_instr_state``
     - state read-modify-write with forwarding, speculative copies, verdicts
   * - ``amb_rule_engine``
     - rule read, three compares, fire select
   * - ``amb_commit_ctrl``
     - kill, token bucket, order queue, order IDs, commit policies
   * - ``amb_order_builder``
     - template read, patching, incremental checksums
   * - ``amb_tx_mac``
     - arbitration, preamble, padding, CRC-32 and FCS, poisoning, gap, XGMII encode
   * - ``amb_table_access``
     - staging registers, one table command at a time to the owning unit's host port
   * - ``amb_regs``
     - APB slave and read multiplexer, control and status, counters, timestamps, bank swap
   * - ``amb_ram_sp``, ``amb_sync``, ``amb_reset_sync``
     - wrappers for single-port RAM, synchronizer and reset synchronizer

Pipeline and latency budget
---------------------------

Cycle 0 is the cycle in which the deciding field's last byte is on ``xgmii_rxd``. In the
common case the type byte is in an earlier word and both fields are captured live, with
the instrument field two cycles ahead.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Value path (deciding field)
     - Lookup path (instrument field)
   * - 0
     - rxd registered
     -
   * - 1
     - MAC decode
     - captured, hash, key RAM address
   * - 2
     - parser stage, type match when the length and type fields end in this word
     - key compare, state and rule RAM address
   * - 3
     - field captured
     - state row and rule registered
   * - 4
     - scale stage 1
     -
   * - 5
     - scale stage 2
     -
   * - 6
     - merge, forwarding
     -
   * - 7
     - rule compares
     -
   * - 8
     - fire select
     -
   * - 9
     - commit
     -
   * - 10
     - TX launch
     -
   * - 11
     - /S/ in the txd register
     -

In the worst case the type byte is in the deciding field's last word and the instrument
field ends before it. Both fields then come from the message history at cycle 4, the row
is registered at 7, the merge is at 8 and /S/ leaves at 13, one cycle inside the target
of 14. At the slow corner a 32-bit add takes 1.1 ns, a 16x16 multiply 1.5 ns and a RAM
clock-to-output about 0.22 ns, so each stage holds one RAM access plus a compare or a
hash, one three-operand 66-bit compare, or one partial-product multiply. A stage added
later must come out of the one spare cycle.

Unit interfaces
---------------

Every interface is a valid-qualified stream with no ready, except the order handshake
between commit control, the order builder and the transmit MAC. Unless a group says
otherwise, outputs are registered. Port names are those of ``rtl/amb_t2t.v``.

Verdicts
~~~~~~~~

Every frame that starts with /S/ after reset gets exactly one verdict
(``*_verdict_valid``, ``*_verdict_pass``, ``*_verdict_bank``). It travels through the
parser, extractor, scaler, state and rule engine to commit control, behind every word,
key, record and fire of its frame and ahead of anything of the next frame. A verdict never
shares a cycle with a data word of the same stream. Frames that the MAC ignores (bad
preamble, initialization not done) get a fail verdict with no data, so every /S/ that
``rxm_frame_start`` counts is retired by exactly one ``cc_frame_retire``. Those two pulses
carry the frame's bank and drive the per-bank count of frames in flight in ``amb_regs``.

Receive MAC to parser (``rxm_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rxm_valid`` marks a frame data word. ``rxm_data`` is the frame word in XGMII lane order,
``rxm_be`` its contiguous byte enables from lane 0, and ``rxm_offset`` the frame byte
offset of lane 0 (a multiple of 4, 0 for the destination MAC). FCS bytes are forwarded as
data, since they are known only at /T/. ``rxm_sof`` marks the first data word and carries
``rxm_bank`` and ``rxm_ts``, the active bank and the cycle counter in the cycle that /S/
was on the pins. The verdict follows the last data word. ``rxm_frame_start`` and
``rxm_frame_bank`` pulse once per /S/ accepted in lane 0, in the cycle after it was on the
pins.

The MAC registers the pins and decides everything in the cycle after, so a data word
leaves two cycles after it was on ``xgmii_rxd``. A frame that reaches /T/ gets its verdict
three cycles after the /T/ word was on the pins. A bad preamble, an abort or an
over-length gives its fail verdict two cycles after the word that shows it, and the data
of that word is not forwarded. The one exception is a bad byte in the lanes of a /S/ that
also aborts the frame before it. The aborted frame's verdict takes that cycle, so the new
frame fails a cycle later, with its preamble word. A frame whose /S/ arrived before
``init_done`` is dropped as an init drop whatever its preamble, and gets its fail verdict
with no data when its preamble word has passed.

Over-length is judged against ``rg_max_frame`` as it was in the cycle that the frame's /S/
was on the pins. The register unit changes ``rg_max_frame`` in the cycle after a write's
access cycle, so a frame whose /S/ is in the access cycle keeps the old limit and the next
frame gets the new one.

Parser to extractor (``hp_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hp_match`` pulses once per accepted packet, after the header checksum has passed and the
feed has matched, and no later than the cycle before the first payload word. It loads
the frame context ``hp_ctx_*``: the feed index, bank, policy, timestamp, multiplier, key
space, header length, length and type field layout, size adjustment, ``TYPE_VALID`` mask,
and ``hp_ctx_plen``, the UDP payload length in bytes. The context is valid in the
``hp_match`` cycle and holds until the next ``hp_match``.

``hp_valid`` marks a word with UDP payload. ``hp_data`` is the frame word unshifted, and
``hp_be`` marks its payload bytes (contiguous). Payload always starts in lane 2, because
the Ethernet, VLAN, IPv4 and UDP headers are all an even number of 16-bit words long,
but the extractor does not rely on it. ``hp_sop`` marks the first payload word and
``hp_eop`` the last. When the frame ends before the payload does, the parser ends the
stream with ``hp_eop`` and ``hp_cut`` on a word that may have no byte enables, and then
passes a fail verdict. Payload words leave the parser the cycle after the MAC word that
carries them, so payload bytes arrive in consecutive cycles from ``hp_sop`` on. Only the
empty word that ends a cut stream may follow a gap.

Every ``hp_match`` is followed by exactly one ``hp_sop`` and one ``hp_eop``. A packet with
a UDP length of 8 gets one word with both and no byte enables, and a cut stream that had
not started gets a cut word with both. Verdicts leave the parser two cycles after the MAC
verdict, which leaves room for the cut word in between. ``hp_match`` comes from the word
with the UDP destination port and length, so it is always in the cycle just before the
first payload word. The word with the IPv4 protocol decides ``RX_NOT_UDP`` and the IPv4
field errors of ``RX_IP_ERR`` (an EtherType that is not IPv4 is decided at once), and the
port word decides the rest. A frame that ends before its deciding word counts in no header
counter. The parser serves its host port only while it is not walking a header and no
sequence update is in flight, so a feed entry never changes between the group compare and
the port compare of one packet.

Extractor to lookup (``fx_key_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fx_key_valid`` pulses in the capture cycle of a message's instrument field, with the
64-bit value, the key space and the frame's bank. The valid and the value come straight
from the capture multiplexer and are not registered, because lookup hashes them in the
same cycle to address its key RAMs. The key space and bank are copied from the frame
context into the message's capture context along with its descriptor. They leave from
flops and always belong to the message's own frame. ``fx_key_msg`` is the message number,
a 4-bit count of keyed and unkeyed records per extractor.

Extractor to scaler (``fx_rec_*``) and scaler to state (``ps_rec_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fx_rec_valid`` pulses once per message that got past its type match and field checks,
in the cycle after its deciding field is captured. ``fx_rec_kind`` is ``AMB_REC_NORMAL``
for a message with a key, ``AMB_REC_NOKEY`` for a message with no instrument field and
``AMB_REC_ABANDON`` for a message cut short after its key went out. Every key is followed
by exactly one ``NORMAL`` or ``ABANDON`` record with the same message number. Prices are
the raw signed 64-bit values, quantities are already saturated to 32 bits, side fields
are already resolved into bid or ask, and ``fx_rec_present`` has one bit per value. The
record carries the frame context that later units need: feed, multiplier, bank, policy
and timestamp.

The extractor matches a message's type in the cycle that the later of its length and
type fields is on ``hp_data``. When that is also the word in which the message's start
became known (the first payload word, or the word that sized the message before), the match
is one cycle later. The descriptor is read in the next cycle. A role field that
ends in a later word is captured in the cycle after its last byte is on ``hp_data``, and
one that ends in or before the matching word is captured from history two cycles after the
match. A message with no role fields gets its ``NOKEY`` record three cycles after the
match. Verdicts leave three cycles after they arrive, which is always behind the frame's
last record. A ``fx_ev_malformed`` pulse is one cycle late when two malformed messages are
found in the same cycle.

In a cut packet the extractor uses every byte that arrived. A message counts in
``MSG_COUNT`` once its length field has arrived, and its key goes out once its instrument
field has arrived. If any role field is missing, the message ends with an ``ABANDON``
record when its key went out and with nothing otherwise. An ``ABANDON`` record carries no
values, and its ``fx_rec_present`` is all zero, so no later unit can apply part of an
abandoned message. Trailing bytes count as a bad size only when their first byte arrived.

The scaler delays records and verdicts by exactly two cycles, replacing each price with
its scaled value.

Lookup to state and rules (``lk_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lk_valid`` pulses in the compare cycle, one cycle after ``fx_key_valid``, with
``lk_hit``, ``lk_index`` and ``lk_bank``. These come from the compare logic without a
register, and instrument state and the rule engine use them directly as their RAM read
addresses in that cycle. A datapath read at ``lk_index`` therefore always wins its RAM port.
Lookup counts a miss in ``lk_ev_no_instr``.

State to rule engine (``st_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``st_valid`` pulses once per ``NORMAL`` or ``ABANDON`` record, in its merge order, after
the merge. ``st_hit`` says the lookup found the key, and ``st_eval`` says the message is
to be evaluated (``NORMAL``, hit and ``EVALUATE``). The bid and ask values are the
instrument's state after the merge. The rule engine pushes the rule it reads on every
``lk_valid`` with ``lk_hit`` and pops one on every ``st_valid`` with ``st_hit``, so the
two stay paired by order. Records of kind ``NOKEY`` end in instrument state.

Rule engine to commit (``re_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``re_fire_valid`` pulses once per fire, with the side, template index, bank, price,
quantity, policy and receive timestamp. The compares are registered at cycle 7 and the
fire select at cycle 8, and verdicts take the same two stages, so a fire never shares a
cycle with a verdict. The rule FIFO holds 8 rules, more than the lookups that can wait
for their records at the highest message rate.

Commit to order builder and transmit MAC (``cc_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cc_ord_valid`` offers the head order, and it is handed over in every cycle in which
``tx_ord_ready`` from the transmit MAC is also high. ``cc_inflight_known`` and
``cc_inflight_pass`` give the verdict of the frame of the order in transmission, from its
handover until ``tx_ord_done``. ``cc_bank_busy`` has a bit per bank that is set while an
order of that bank is queued or in transmission.

The queue head is held in flops, so a fire accepted with the queue empty is offered with
``cc_ord_valid`` in the next cycle. ``cc_ord_valid`` stays low while kill is active and
while an order is in transmission. A fire that meets ``rg_oid_load`` takes the loaded ID,
and ``rg_rate_load`` comes with the new ``RATE_REFILL`` and ``RATE_BURST`` values already
in place.

Order builder to transmit MAC (``ob_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The MAC raises ``tx_ord_ready`` while it is idle with the gap met. The flag is a flop,
set from the MAC's next state. Commit control, the builder and the MAC each form the
handover from ``cc_ord_valid`` and ``tx_ord_ready`` themselves. In that one cycle commit
control pops the order, the builder reads its template and the MAC starts the frame. An
order wins over a host frame that waits in the same cycle. The builder needs no ready of
its own, because the MAC stays busy until it has taken the builder's last word. The MAC
puts /S/ in its output register at once, and two cycles after the handover it takes the
builder's stream of ``ob_valid`` words, one per cycle with no stalls, up to ``ob_last``.
``ob_be`` marks the bytes of the last word. The MAC adds padding to 60 bytes, the verdict
padding and the FCS.

``ob_ts`` holds the order's receive timestamp from the cycle after the handover until the
next handover. It goes straight to ``amb_regs``, which loads ``LAST_RX_TS`` from it when
``tx_ts_valid`` marks the cycle that the order's /S/ is on ``xgmii_txd``.

The builder reads the metadata and template word 0 in the handover cycle and registers
each patched word, so word 0 is patched straight from the RAM outputs. The sums of the
patched bytes take three more cycles and are ready from template word 3, which is well
ahead of the checksums of any IPv4 frame (bytes 24 and 40 without a VLAN tag).

Registers (``rg_*``)
~~~~~~~~~~~~~~~~~~~~

``amb_regs`` decodes an APB transfer in its setup cycle. Its read multiplexer covers every
register, the table registers included, which it reads from table access's ``ta_table``,
``ta_we``, ``ta_bank``, ``ta_index``, ``ta_busy``, ``ta_err`` and ``ta_wdata`` (the staging
words). The multiplexer output, ``pslverr`` and one write strobe per writable register are
registered at the end of the setup cycle, and the strobes apply the held write data at the
end of the access cycle. So the read path runs from ``paddr`` and the register flops to the
``prdata`` flops inside ``amb_regs``, and neither ``amb_regs`` nor ``amb_table_access`` has
a combinational path from an input port to an output port. ``pready`` is a flop that is low
in reset and in the cycle after it, which gives a transfer set up in reset the one cycle it
needs to be decoded. A table register write reaches table access in its access cycle as the
one-cycle ``rg_tbl_wr`` with ``rg_tbl_addr`` and ``rg_tbl_wdata``, only when ``BUSY`` was
clear in the setup cycle.

``rg_rate_load``, ``rg_oid_load`` and ``rg_htx_send`` pulse for one cycle, in the cycle
after the access cycle of the APB write, and ``rg_rate_refill``, ``rg_rate_burst``,
``rg_oid_value`` and ``rg_htx_len`` already hold the written values in that cycle.
``rg_active_bank`` flips at the edge that ends the ``BANK_SWAP`` access cycle. ``rg_kill``
rises in the cycle after ``kill_sync`` is first high. ``STATUS.HOST_TX_BUSY`` is
``tx_htx_busy`` or a pending ``rg_htx_send``, so the transmit MAC must raise
``tx_htx_busy`` in the cycle after the pulse.

Host ports
~~~~~~~~~~

``amb_table_access`` drives one command at a time with ``ta_we``, ``ta_table``, ``ta_bank``,
``ta_index`` and ``ta_wdata`` (512 bits) and raises the owning unit's ``ta_*_req``. The
request holds until the unit's one-cycle ``*_ta_ack``, which carries read data on
``*_ta_rdata``. Each unit serves its host port only in cycles that its datapath leaves
free. Table ownership is: parser ``FEED`` and ``SEQ``, extractor ``TYPES`` and ``DESC``,
lookup ``KEY0`` and ``KEY1``, state ``STATE``, rule engine ``RULE``, order builder
``TMPL`` and ``TMPL_META``, and transmit MAC ``HOST_TX``.

Unit boundaries
---------------

Each unit is laid out alone against port budgets, so a path that enters a unit and leaves
it without passing a flop is shared between three budgets and is hard to close. Every
output therefore comes from a flop, a RAM or logic fed only by the unit's own flops and
RAMs, except for the one path in the table below. The extractor's key value and lookup's
compare results are outputs of the last kind. The APB response leaves ``amb_regs`` from
flops, since the registers decode a transfer in its setup cycle.

``make elab`` checks this. For each unit it reads the design, flattens the unit and
follows the input cone of every output back to the input ports, stopping at flops and
memories. It fails when a path is found that the table does not list, when a listed path
is no longer in the design, and on a table row it cannot read.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Inputs
     - Reason
   * - ``amb_commit_ctrl``
     - ``cc_ord_valid``
     - ``rg_kill``
     - An order that has not started when kill becomes active is discarded, so kill must
       hold back the handover in its first cycle. ``rg_kill`` is the OR of two flops in
       ``amb_regs``.

RAMs
----

Every RAM is an ``amb_ram_sp`` with one port and no write mask, so every write is a
whole row. Arrays over 4,096 bits map to ASAP7 fakeram macros in synthesis, and smaller
ones stay as flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - RAM
     - Rows x bits
   * - extractor
     - type codes, one row per feed
     - 64 x 512
   * - extractor
     - descriptors
     - 2,048 x 177
   * - lookup
     - key slots, one RAM per table and way
     - 8 of 1,024 x 85
   * - state
     - instrument state, two copies per row
     - 4,096 x 582
   * - rule engine
     - rules, one RAM per bank
     - 2 of 4,096 x 275
   * - order builder
     - templates and metadata, per bank
     - 2 of 8,192 x 32, 2 of 256 x 74
   * - transmit MAC
     - host transmit buffer
     - 512 x 32

Feed entries and sequence state are flops in the parser.

Type matching
-------------

The agreed architecture (Amber-T2T architecture, "Messages and fields") mapped 8 bits of
the type field through a per-feed type map. That map could not tell apart some sets of
two-byte type codes (for example 0x0000 and the sixteen codes with a single bit set),
so the design replaces it. The
extractor reads the feed's row of 32 type codes when the feed matches and holds it for the
frame. The message's type value is compared with all 32 codes in parallel in the cycle
that the type map read would have taken, and the lowest valid match is the descriptor
index. The descriptor read follows in the next cycle as before.

Instrument state
----------------

A state row holds two copies of the instrument's values. Two flop vectors of 4,096 bits,
``committed`` and ``dirty``, say which copy is committed and whether the other holds an
update of the frame now arriving. A message merges into the speculative copy if its
instrument is dirty and into a copy of the committed values otherwise, writes the whole
row back with the result in the non-committed copy, and sets ``dirty``. A pass verdict
flips ``committed`` for every dirty instrument and a fail verdict leaves it, and both
clear ``dirty``. Both happen in the merge stage, in order behind the frame's last merge.

The copy is selected at the merge with the current ``committed`` and ``dirty`` bits,
never with a selection made when the row was read or forwarded. A row that sits in a
forwarding source after a fail verdict therefore yields its committed copy, and a host
read never sees a failed frame's update.

Rows are fetched when the lookup hits and can wait a long time for their record, up to a
512-byte message. Every fetched row that waits is compared with every merge write and
every host write, and is replaced on a match. The merge itself takes its row from the
youngest source: the previous merge, then the waiting row. A row read from the RAM is
also checked against the write buffer as it arrives, because a write still in the buffer
is younger than the RAM. Reads have priority at the RAM port, and writes wait in a short
write buffer that drains into free cycles.

Host reads and writes of state enter the pipeline as pseudo-messages, so they are ordered
against messages where they enter. A host write sets both copies and leaves ``dirty`` as
it is.

Every ``lk_valid`` reads the RAM, hit or miss, so ``lk_hit`` stays off the port control.
A miss still queues an entry so that rows and records pair by order. The row joins the
waiting rows in the cycle after ``lk_valid``, and a record that arrives after that
merges in its own arrival cycle, with ``st_*`` registered one cycle later. A record that
comes earlier waits in a queue of records and verdicts, and a verdict waits behind it.
``NOKEY`` records are dropped on arrival. The waiting rows, the record queue and the
write buffer hold four entries each. The ``st_*`` values of a miss are undefined.

A host read is issued in a cycle with no lookup and an empty write buffer. It is served
from the row as it arrives, checked against the write buffer and the last merge like a
message row, and returns the copy that ``committed`` selects in that cycle. It therefore
sees every merge before its read cycle and none after, and its ack follows two cycles
after the read. A host write takes a merge-stage cycle that no record or verdict uses,
while the write buffer holds at most one row, and is acked in the next cycle.

Sequence state
--------------

The parser holds each packet's sequence number until its frame's verdict and updates the
feed's sequence state only on a pass. A failed frame then leaves no trace in the sequence
state, so a packet lost to a bad FCS shows up as a gap at the next good packet.

Flow control and queues
-----------------------

Receive has no backpressure, so every queue between units is sized from the rate bounds
and carries an overflow assertion. A message is at least 8 bytes, so at most one starts
in any word and they average at most one every two cycles. Each message needs one key
read, one rule read, one state read and one state write, so the state RAM is exactly full
for back-to-back 8-byte messages and has free cycles in every frame gap. The order queue
of 8 is the only place where work is dropped for capacity.

Table commands
--------------

``amb_table_access`` holds the 512-bit staging vector, the index and the command. A
command checks the table, index and bank at once and ends with an error in two cycles when
one is wrong. Otherwise it raises the owning unit's request and waits for its ack. APB
writes to the staging words, index and command that are set up while ``BUSY`` is set are
refused by the registers, and table access also ignores any write that reaches it while
busy, so a command that waits for a RAM port always writes the entry that was staged when
it was issued. A host frame ``SEND`` is refused too while ``BUSY`` is set, because a
``HOST_TX`` write that still waits for the buffer's port would otherwise land in the frame
being sent.

Changes from the agreed architecture
------------------------------------

The design follows the agreed architecture (Amber-T2T architecture) except where a second
review of it found a fault. Each change is described in its section above.

.. list-table::
   :header-rows: 1

   * - Change
     - Why
   * - The per-feed type map is replaced by a compare with the feed's 32 full type codes
       (Type matching)
     - some sets of two-byte codes shared a map entry, so their messages were lost
   * - Every row that waits for its record takes every later merge write and host write
       of its instrument (Instrument state)
     - a row read long before its merge missed an update that had already left the
       forwarding sources
   * - The copy is selected at the merge with the current ``committed`` and ``dirty`` bits
       (Instrument state)
     - a forwarded row's own copy selector returned a failed frame's update to a host read
   * - The sequence state is updated only by a passing frame (Sequence state)
     - a packet lost to a bad FCS was otherwise never reported as a gap
   * - Staging, index and command writes are refused while a table command is busy, and so
       is a host frame ``SEND`` (Table commands)
     - a command waiting for its RAM port wrote a mix of two entries, or a ``HOST_TX`` write
       landed under the frame being sent
