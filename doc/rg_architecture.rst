Amber risk gate architecture
============================

The gate is two paths that meet at the delay line. The first is the delay line itself, a
shift register of XGMII words that every word passes through in exactly ``DELAY``
cycles. The second is the check path, which decodes the same words, finds the order
messages in each frame and checks them, and hands the delay line one verdict per frame
before that frame's FCS reaches the output stage. Nothing on the check path can stall
receive, so every unit on it is a fixed-latency pipeline, and every join between units
is a join of two fixed-latency streams in order.

The port behaviour is in the Amber risk gate interface specification. This document fixes
the units, their ports, the cycle budget and the RAMs, so that the units can be built in
parallel.

Units
-----

.. code-block:: text

    xgmii_rxd/rxc --+--> amb_rx_mac --> amb_rg_parser --> amb_rg_extract --+--> amb_instr_lookup --+
                    |                                        |   |          |                      v
                    |                                        |   |          +------------------> amb_rg_state
                    |                                        |   +--> amb_price_scale --+          |
                    |                                        |                          v          v
                    |                                        |                        amb_rg_check
                    |                             frame records                         |
                    |                                        v                          |
                    |                                  amb_rg_verdict <----------------+
                    |                                   |     |     \--> commit to amb_rg_state,
                    v                                   |     |          tokens to amb_rg_check
              amb_rg_delay <------- frame action -------+     +--> rej_*, reject log
                    |
                    +--> xgmii_txd/txc           APB --> amb_rg_regs --> host port of every table

.. list-table::
   :header-rows: 1

   * - Module
     - Prefix
     - Job
   * - ``amb_rx_mac`` (reused)
     - ``rxm_``
     - XGMII decode, CRC-32, inbound verdict, one verdict per lane-0 /S/
   * - ``amb_rg_delay``
     - ``rd_``
     - the delay line, raw frame tracking, own CRC, FCS replacement, idle in reset
   * - ``amb_rg_parser``
     - ``rp_``
     - Ethernet, 802.1Q, IPv4, UDP and TCP headers, session table and match, payload
       stream, one fact record per frame
   * - ``amb_rg_extract``
     - ``rx_``
     - message framing, descriptor RAM and type match, role field capture, keys, message
       records and frame records
   * - ``amb_instr_lookup`` (reused)
     - ``lk_``
     - instrument key to index, key tables 0 and 1
   * - ``amb_price_scale`` (reused)
     - ``ps_``
     - price times the session multiplier into the common scale
   * - ``amb_rg_state``
     - ``rs_``
     - limit RAM, exposure RAM, pending-charge table, commit pipeline, host exposure
       commands
   * - ``amb_rg_check``
     - ``rc_``
     - notional multiply, per-order and cumulative checks, token buckets, kill
   * - ``amb_rg_verdict``
     - ``rv_``
     - frame verdicts in order, TCP sequence state, commit and discard, reject port,
       frame actions to the delay line
   * - ``amb_rg_regs``
     - ``rr_``
     - APB slave, registers, counters, reject log, table command sequencing, interrupt

Signals between units carry the prefix of the unit that drives them. The top
(``rtl/amb_rg.v``) holds only the reset and kill synchronizers and the unit instances.

Reused units
~~~~~~~~~~~~

The reused units are instantiated unchanged. The gate has no banks, so every bank input
is tied to 0.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tied off or left open
   * - ``amb_rx_mac``
     - ``rg_active_bank`` is 0. ``rxm_bank``, ``rxm_ts``, ``rxm_verdict_bank`` and
       ``rxm_frame_bank`` are unread. ``init_done`` is ``rr_init_done``, so frames are
       dropped until every sweep is done.
   * - ``amb_instr_lookup``
     - ``INSTR_AW`` is 12 and ``fx_key_bank`` is 0. ``lk_bank`` and ``lk_ev_no_instr`` are
       unread, because misses are counted by reason in the gate. The gate's ``KEY0`` and
       ``KEY1`` table IDs are 3 and 4, the values the lookup decodes.
   * - ``amb_price_scale``
     - ``FEED_AW`` is 5 and carries the session. Only the bid lane is used: the order price
       goes in on ``fx_rec_bid_px`` and comes out on ``ps_rec_bid_px`` two cycles later.
       Every other record input and the verdict inputs are 0, and their outputs are
       unread.

Cycle budget
------------

Cycle 0 (L) is the cycle in which the last byte a message's record waits for is on
``xgmii_rxd``. That is the last byte of its last role field, or of its length and type
fields when the header ends later, because a record never leaves before its header has
been matched. The worst cases are an instrument field that ends last, which sets the
lookup path, and a price field that ends last, which sets the notional path. Both reach the
verdict in the same cycle, because the record leaves extraction with the last field
whichever it is, and every later stage has a fixed latency. A header that ends last is
no worse, since its record and key leave in the same cycle as for a role field.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Instrument path
     - Price path
     - Exposure and limits
   * - 1
     - MAC pin register
     - 
     - 
   * - 2
     - ``rxm_data``
     - 
     - 
   * - 3
     - ``rp_pl_data``
     - 
     - 
   * - 4 (E)
     - ``rx_key`` and ``rx_rec`` registered, hash and slot RAM read
     - ``rx_rec`` into the scaler
     - 
   * - 5
     - ``lk_index`` from the slot compare
     - scaler partial products
     - state join of ``lk_`` and ``rx_rec``, registered
   * - 6 (R)
     - 
     - ``ps_rec_bid_px``, magnitude registered in check
     - limit and exposure RAM reads, pending-table match, own charge inserted
   * - 7
     - 
     - eight 16x16 partial products of ``|p| * q``
     - RAM data registered, pending sums reduced
   * - 8
     - 
     - partial products reduced to two
     - pending sums added
   * - 9
     - 
     - final add and saturation to 64 bits
     - ``rs_`` record with committed plus pending totals; check sums, kill and tokens
       sampled
   * - 10
     - 
     - compare with ``MAX_NOTIONAL``
     - collar, open and position compares
   * - 11
     - 
     - 
     - first failing reasons, ``rc_res`` registered
   * - 12
     - 
     - 
     - ``rc_res`` visible, frame verdict formed
   * - 13 (V)
     - 
     - 
     - ``rv_dl_action`` visible at the delay line, output mux
   * - 14
     - 
     - 
     - the first FCS byte leaves (``DELAY`` 14)

With E the cycle ``rx_rec_valid`` is high, the state join is E + 1, the RAM reads are
issued in R = E + 2, ``rs_valid`` is high in E + 5, ``rc_res_valid`` in E + 8 and the
frame's action reaches the delay line in E + 9. Each stage with a 64-bit compare or add
holds one carry chain of at most 66 bits, and the pending sum of up to 24 entries is split
over cycles 7 and 8. At the slow corner a 66-bit compare is about 1.6 ns, which leaves the
RAM clock-to-output of 0.22 ns and the muxes in front of each register inside 3.2 ns.

Extraction normally emits a record in E = L + 4. When two messages have their last bytes
by that count in one word, the second record leaves in the next cycle. Only one record can slip,
because messages are at least 8 bytes long, and the slipped message cannot be the last
of its frame, since at least 5 of its own bytes follow.

Delay line
----------

``amb_rg_delay`` keeps ``DELAY`` stages of words and control. A frame is opened by each
lane-0 /S/ at the input and entered into a frame queue of 16 entries, which holds frames
from their /S/ until their action has arrived and their last word has left. The unit also
finds /T/ at the input and marks the four bytes before it as the FCS, so the output stage
knows where the FCS lies before it gets there. A running CRC-32 over the bytes from the
first byte after the SFD position is kept on the words as they leave.

The verdict unit sends exactly one action per lane-0 /S/, in order, and the delay line
gives it to the oldest frame without one. When the first FCS byte of a frame reaches the
output mux and the frame has no action, the delay line poisons it, pulses ``rd_late`` and
counts it (``rd_ev_late``). An action that arrives after its frame has left is dropped. An
aborted frame leaves unchanged whatever its action says.

The reset value of every stage is an idle word, so the transmit interface sends idle
while in reset and for ``DELAY`` cycles after.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Unit
     - Rows x bits
     - Ports and users
   * - limit RAM
     - state
     - 4,096 x 482
     - one read per checked message in R, host ``LIMIT`` reads and writes in other cycles
   * - exposure RAM
     - state
     - 4,096 x 144
     - one read per checked message in R, commit and host command reads and writes in
       other cycles
   * - key slot RAMs (8)
     - lookup
     - 1,024 x 85
     - as in Amber-T2T
   * - descriptor RAM
     - extract
     - 32 x 1,312
     - one row of 16 descriptors per session, read once per checked frame at the session
       match, host ``DESC`` reads and read-modify-writes between frames

Every RAM is an ``amb_ram_sp`` (single port, no write mask, read data one cycle later).
The limit row packs ``ENABLE``, ``REF_VALID``, ``MAX_QTY``, the four 64-bit values and the
four 48-bit maximums without gaps, in that order (``amb_rg_defs.vh`` gives the positions).
The exposure row holds open buy, open sell and position, 48 bits each. The descriptor row
is described under Descriptor table below.

The sweeps run in parallel after reset: the limit and exposure RAMs for 4,096 cycles, the
key RAMs for 1,024 (the lookup's own) and the descriptor RAM for 32. ``rr_init_done``
is the AND of the three ``_init_done`` outputs.

Sessions and the TCP sequence state are flops. The session table lives in the parser,
which needs every entry in the match cycle, and the check unit keeps its own copy of the
32 ``RATE_REFILL`` and ``RATE_BURST`` pairs for the buckets.

Descriptor table
----------------

The descriptors are held in one RAM in ``amb_rg_extract`` with one row per session. A row
holds the session's 16 descriptors side by side, descriptor d in bits 82d to 82d + 81.
Each is the ``DESC`` entry without its unused bits: type code, valid, class, side mode and
the four role fields of 15 bits each. The row is 1,312 bits wide, which the RAM wrapper
builds from six 64 x 256 macros at 32 sessions and at the layout size of 8 alike, with the
top 224 bits of the last macro unused.

At the session match (``rp_sess_valid``) the unit reads the frame's row, and the row stays
on the RAM output until the next read. The type match compares the 16 type codes on that
output with each message's type value, and the field selection takes the winning
descriptor from the same output. No other read is issued while a frame is open, so a frame
uses one set of descriptors throughout.

Host commands are served only between frames, in a cycle with no match. A ``DESC`` read
reads the row, and the ack in the next cycle carries the addressed descriptor from the RAM
output. The RAM has no write mask, so a ``DESC`` write is a read-modify-write of the row.
We read the row in the first cycle, and in the second we write it back from the RAM output
with the addressed descriptor replaced by the new entry. The ack follows one cycle after
the write.

The unit gets no warning of a match, so a match can arrive in the write cycle. It then
takes the port and the write is dropped, which leaves the old row in the RAM and on its
output for that frame. The command stays pending and runs again once the frame has ended.
It cannot be dropped a second time, because a frame's match comes at least 14 cycles after
its /S/, well after the previous frame has ended. A frame matched after the write uses the
new row. Against back-to-back 2,048-byte frames, ``test_rg_busy`` measures 509 cycles for
the slowest ``DESC`` write (raised two cycles before a match, so it is dropped once) and
506 for the slowest read, both inside the 544-cycle bound of the specification.

The initialization sweep writes a zero row per cycle, so all 16 valid bits of a session
are cleared at once.

Pending charges and the commit pipeline
---------------------------------------

The pending table in ``amb_rg_state`` has 24 entries: 8 charges per frame for the three
frames that can be between check and commit. An entry holds the frame tag, instrument
index, side and quantity. In cycle R a check compares its index with every valid entry and
registers a match vector for each side, and in the same cycle its own charge is written
into a free entry, so the next check sees it. The sums of the matched quantities are
reduced in R + 1 and added in R + 2, and in R + 3 they are added to the committed values
that the RAM returned.

``rv_commit_valid`` names the oldest frame with entries. A discard clears every entry of
that frame at the end of the cycle it arrives in, so discard timing never depends on the
RAM port. A commit is queued, together with host exposure commands, in one queue in the
order they arrive, a commit first when both arrive in one cycle. The queue is drained by a
read-modify-write pipeline that uses the exposure RAM port only in cycles without a check
read. Each charge leaves the pending table in the cycle its exposure write is issued, and
a read in the next cycle returns the new row, so a charge is counted from the table or
from the RAM and never both. The pipeline forwards its last write to a read of the same
row that follows it.

A check read of a row between a commit's read and its write sees the old committed value
and the charge still in the table, which is the intended count. At line rate a frame of
eight checked messages leaves at least 25 free port cycles before the next frame's first
read, and the commit of eight charges needs 16.

Interfaces between units
------------------------

Every stream below is a valid pulse with its fields, with no ready, and is asserted
(``rx_rec_valid`` and ``rc_res_valid`` at most once per cycle). Streams of one kind are in
message order. ``MSG`` numbers run from 0 to 15 over every key and record in order, across
frames, and a join checks that its two sides carry the same number with a concurrent
assertion. Frame tags (``_frame``, 2 bits) count frame records modulo 4.

Receive MAC to parser
~~~~~~~~~~~~~~~~~~~~~

As in Amber-T2T. The parser uses ``rxm_valid``, ``rxm_data``, ``rxm_be``, ``rxm_sof``,
``rxm_offset``, ``rxm_verdict_valid``, ``rxm_verdict_pass`` and the event pulses
``rxm_ev_preamble_err``, ``rxm_ev_init_drop``, ``rxm_ev_abort``, ``rxm_ev_runt``,
``rxm_ev_oversize`` and ``rxm_ev_fcs_err``, which are high in the same cycle as
``rxm_verdict_valid`` and say why a frame failed. ``rxm_frame_start`` goes to the verdict
unit, which takes the /S/ timestamp from it.

The parser also takes ``xgmii_rxc`` from the pins and finds the control character that
ends each frame there. The MAC passes the FCS on as data and shows a frame's end two
cycles after the pins, so without the pins a frame cut short would send its FCS bytes as
payload and end only at the MAC's verdict. The four bytes before an abort are taken as
its FCS in the same way.

Parser to extract
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning and timing
   * - ``rp_pl_valid``
     - 1
     - an L4 payload word of a checked frame, the cycle after it was on ``rxm_data``
   * - ``rp_pl_data``
     - 32
     - the word, unshifted, lane 0 in bits 7:0
   * - ``rp_pl_be``
     - 4
     - payload lanes of the word, contiguous, padding and FCS excluded
   * - ``rp_pl_offset``
     - 11
     - payload offset of the lowest lane set in ``rp_pl_be``
   * - ``rp_pl_last``
     - 1
     - the last payload word of the frame, by L4 length or by the frame's end
   * - ``rp_pl_trunc``
     - 1
     - with ``rp_pl_last``, the frame ended before the L4 payload did
   * - ``rp_sess_valid``
     - 1
     - pulse when a checked frame's session is known, at the latest with its first payload
       word (the cycle after the destination port word was on ``rxm_data``)
   * - ``rp_sess_index``
     - 5
     - matched session, held until the next ``rp_sess_valid``
   * - ``rp_sess_entry``
     - 208
     - the matched session entry in the ``SESSION`` layout, held with the index
   * - ``rp_sess_pl_len``
     - 11
     - the frame's L4 payload length (the value ``rp_fact_pl_len`` will carry), saturated
       at 2,047, held with the index, so that a message running past the payload fails at
       its header
   * - ``rp_fact_valid``
     - 1
     - one pulse per ``rxm_verdict_valid``, one cycle later, so one per lane-0 /S/
   * - ``rp_fact_inbound``
     - 3
     - the MAC's verdict kind (``AMB_RG_INB_``)
   * - ``rp_fact_reason``
     - 5
     - the first header reason (``HEADER``, ``IP_CSUM`` or ``TRUNCATED``), else 0
   * - ``rp_fact_checked``
     - 1
     - the frame matched a session and has no header reason
   * - ``rp_fact_arp``
     - 1
     - the frame is ARP
   * - ``rp_fact_session``
     - 5
     - matched session, valid with ``rp_fact_checked``
   * - ``rp_fact_tcp``, ``rp_fact_syn``, ``rp_fact_rst``, ``rp_fact_fin``
     - 1 each
     - TCP segment of a session and its flags
   * - ``rp_fact_seq``
     - 32
     - TCP sequence number
   * - ``rp_fact_pl_len``
     - 11
     - L4 payload length

A frame without ``rp_sess_valid`` sends no payload words. For a TCP session the payload
is sent whether or not the segment turns out to be new, because the sequence check is made
at the verdict.

Extract to lookup
~~~~~~~~~~~~~~~~~

``rx_key_valid`` (1), ``rx_key_msg`` (4), ``rx_key_value`` (64) and ``rx_key_space`` (8)
drive the lookup's ``fx_key_`` inputs from a register. One key goes out for every NEW or
REPLACE message within the cap, in the cycle after its instrument field's last byte was
on ``rp_pl_data``, or one cycle later when the previous message's key leaves in that cycle.
When the message's header (the later of its length and type fields) ends after the
instrument field, the header's last byte counts instead. A message without an instrument
field, or whose instrument field runs past its end, sends a key of zero with its record. A
message that runs past the L4 payload sends no key, and neither does one that the frame's
end cuts short before its key left. The lookup answers on ``lk_valid``, ``lk_msg``, ``lk_hit`` and
``lk_index`` one cycle later, with ``lk_index`` straight from the slot compare.

Extract to price scaler, state and check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One record per key, in the cycle after the message's last role field byte was on
``rp_pl_data`` (E), never before its own key. The role fields counted are the enabled ones
that lie inside the message, the side field only under ``SIDE_MODE`` 0, and the header's
last byte counts when it comes later, so a message without such fields leaves in the cycle
after its header. A message cut short after its key left sends a record with
``rx_rec_abandon`` set in the cycle after ``rp_pl_last``, or after ``rp_fact_valid`` when
the frame sent no ``rp_pl_last``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_rec_valid``
     - 1
     - one checked message
   * - ``rx_rec_msg``
     - 4
     - message number, the same as its key's
   * - ``rx_rec_frame``
     - 2
     - frame tag, the tag its frame record will carry
   * - ``rx_rec_abandon``
     - 1
     - the frame ended inside the message, no charge and no check
   * - ``rx_rec_msg_index``
     - 9
     - index of the message in its frame
   * - ``rx_rec_class``
     - 3
     - NEW or REPLACE
   * - ``rx_rec_session``
     - 5
     - session
   * - ``rx_rec_desc_ok``
     - 1
     - the descriptor has every required field inside the message (else ``DESC``)
   * - ``rx_rec_side_ok``, ``rx_rec_buy``
     - 1, 1
     - the side is valid, and it is buy
   * - ``rx_rec_qty``
     - 32
     - quantity, 0 when out of range
   * - ``rx_rec_qty_ok``
     - 1
     - the raw quantity is in 1 to 2^32 - 1
   * - ``rx_rec_price``
     - 64
     - raw signed price
   * - ``rx_rec_mult``
     - 16
     - the session's multiplier

The scaler takes ``rx_rec_valid``, ``rx_rec_msg``, ``rx_rec_price``, ``rx_rec_mult`` and
``rx_rec_session`` and returns ``ps_rec_valid``, ``ps_rec_msg`` and ``ps_rec_bid_px`` (the
check unit's ``ps_rec_price``) in E + 2.

Extract to verdict
~~~~~~~~~~~~~~~~~~

One frame record per ``rp_fact_valid``, one cycle later. Every record of the frame comes
before it or in the same cycle (an abandoned or slipped last record).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_fr_valid``
     - 1
     - one frame, in order
   * - ``rx_fr_frame``
     - 2
     - frame tag
   * - ``rx_fr_inbound``
     - 3
     - the MAC's verdict kind
   * - ``rx_fr_reason``
     - 5
     - the first of the parser's reason and extraction's message reasons (``FRAMING``,
       ``CAP``, ``BLOCK``, ``UNKNOWN_TYPE``), else 0
   * - ``rx_fr_msg_index``, ``rx_fr_msg_valid``, ``rx_fr_class``
     - 9, 1, 3
     - the message of a message reason
   * - ``rx_fr_checked``
     - 4
     - number of records the frame sent (0 to 8)
   * - ``rx_fr_checked_frame``
     - 1
     - the frame matched a session (``rp_fact_checked``)
   * - ``rx_fr_arp``
     - 1
     - ARP
   * - ``rx_fr_session``
     - 5
     - session
   * - ``rx_fr_tcp``, ``rx_fr_syn``, ``rx_fr_rst``, ``rx_fr_fin``
     - 1 each
     - TCP segment and flags
   * - ``rx_fr_seq``
     - 32
     - sequence number
   * - ``rx_fr_pl_len``
     - 11
     - payload length

Lookup and extract to state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The state unit takes ``lk_valid``, ``lk_msg``, ``lk_hit`` and ``lk_index`` into a two-entry
queue (or straight through when the record is already there) and joins each result with
the record of the same ``MSG`` in E + 1. It uses ``rx_rec_valid``, ``rx_rec_msg``,
``rx_rec_frame``, ``rx_rec_abandon``, ``rx_rec_desc_ok``, ``rx_rec_side_ok``,
``rx_rec_buy`` and ``rx_rec_qty``. A record makes a charge when it is not abandoned and
has ``rx_rec_desc_ok``, ``lk_hit``, ``rx_rec_side_ok`` and ``rx_rec_qty`` above 0. A record
with a ``DESC`` failure still looks up a key (zero for a missing instrument field), which
can be in the key tables, so ``rx_rec_desc_ok`` must gate the charge.

State to check
~~~~~~~~~~~~~~

One record per message record, registered, in E + 5.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rs_valid``, ``rs_msg``
     - 1, 4
     - the message
   * - ``rs_hit``, ``rs_index``
     - 1, 12
     - the lookup result
   * - ``rs_lim_enable``, ``rs_lim_ref_valid``
     - 1, 1
     - limit flags
   * - ``rs_lim_max_qty``
     - 32
     - ``MAX_QTY``
   * - ``rs_lim_ref_price``, ``rs_lim_buy_band``, ``rs_lim_sell_band``
     - 64 each
     - collar
   * - ``rs_lim_max_notional``
     - 64
     - ``MAX_NOTIONAL``
   * - ``rs_lim_max_open_buy``, ``rs_lim_max_open_sell``, ``rs_lim_max_long``,
       ``rs_lim_max_short``
     - 48 each
     - cumulative limits
   * - ``rs_open_buy``, ``rs_open_sell``
     - 50 each
     - committed open quantity plus pending charges, unsigned
   * - ``rs_position``
     - 48
     - committed position, signed

Fields other than ``rs_valid``, ``rs_msg`` and ``rs_hit`` are zero when ``rs_hit`` is low.

Check to verdict
~~~~~~~~~~~~~~~~

One result per message record, registered, in E + 8.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rc_res_valid``, ``rc_res_msg``, ``rc_res_frame``
     - 1, 4, 2
     - the message and its frame tag
   * - ``rc_res_msg_index``, ``rc_res_class``
     - 9, 3
     - for the log
   * - ``rc_res_hit``, ``rc_res_index``
     - 1, 12
     - instrument
   * - ``rc_res_order_reason``
     - 5
     - first failing per-order check (codes 15 to 22), else 0
   * - ``rc_res_cumul_reason``
     - 5
     - first failing cumulative check (codes 23 to 25), else 0

An abandoned record gives a result with both reasons 0 and still takes a pending token,
so ``rv_tok_count`` is simply the frame's record count. Its frame always carries a
``FRAMING`` reason from extraction.

The check unit keeps the session of every record that holds a pending token in a
32-entry queue, oldest first. Verdicts come in frame order and each releases a whole
frame, so a release of ``rv_tok_count`` tokens (and the take on commit) goes to the
session at the head of the queue. We do not use ``rv_tok_session`` for this, because a
frame with a header reason (``TRUNCATED`` after an abort, for example) carries session 0
in its frame record but can still have sent records.

Verdict to delay line, state and check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All registered, in the verdict cycle V.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rv_dl_valid``, ``rv_dl_action``
     - 1, 2
     - one action per frame record, in order: pass, poison or abort
   * - ``rd_late``
     - 1
     - from the delay line, not registered: the oldest frame without an action is poisoned
       as late in this cycle, because its first FCS byte is at the output mux and no
       action has arrived (an action on ``rv_dl_valid`` in this cycle counts as arrived).
       A frame poisoned while an older frame still waits for its action gets its pulse
       once that older action has arrived, so there is one pulse per late frame.
       It applies to the next verdict the verdict unit forms, in this cycle or later
   * - ``rv_commit_valid``, ``rv_commit_pass``, ``rv_commit_frame``
     - 1, 1, 2
     - for a frame that sent records: commit (pass) or discard of its charges
   * - ``rv_tok_valid``, ``rv_tok_commit``
     - 1, 1
     - for a frame that sent records: release its pending tokens, and take as many on
       commit
   * - ``rv_tok_session``, ``rv_tok_count``
     - 5, 4
     - the frame record's session (0 without ``rx_fr_checked_frame``) and the frame's
       number of records

The verdict unit forms a frame's verdict in the first cycle in which its frame record and
all of its results are there and the previous frame is done, and registers it. It owns E
and its valid bit for the 32 sessions, the queue of /S/ timestamps (16 entries, pushed on
``rxm_frame_start`` with the counter value of the cycle before), and the late flag set by
``rd_late``. A late frame is discarded and reported with ``LATE`` when nothing else
rejects it.

Reject port and log
~~~~~~~~~~~~~~~~~~~

The verdict unit drives the ``rej_`` ports of the top directly from registers, and
``amb_rg_regs`` takes the same signals into the reject log in the cycle ``rej_valid`` is
high. The widths are those of the top's ports.

Host table port
~~~~~~~~~~~~~~~

``amb_rg_regs`` holds a command in ``rr_tbl_we`` (1), ``rr_tbl_table`` (4),
``rr_tbl_index`` (13) and ``rr_tbl_wdata`` (512), and raises the request of the owning unit
from the cycle after the ``TBL_CMD`` write until that unit acknowledges. A unit answers
with a one-cycle ack, and read data valid in the ack cycle. The lookup's ``ta_`` ports take
the same signals.

.. list-table::
   :header-rows: 1

   * - Request
     - Ack, read data
     - Tables
   * - ``rr_lk_req``
     - ``lk_ta_ack``, ``lk_ta_rdata``
     - ``KEY0``, ``KEY1``
   * - ``rr_rp_req``
     - ``rp_tbl_ack``, ``rp_tbl_rdata``
     - ``SESSION`` read and write
   * - ``rr_rc_req``
     - ``rc_tbl_ack``
     - ``SESSION`` write (rate fields and bucket fill)
   * - ``rr_rx_req``
     - ``rx_tbl_ack``, ``rx_tbl_rdata``
     - ``DESC``
   * - ``rr_rs_req``
     - ``rs_tbl_ack``, ``rs_tbl_rdata``
     - ``LIMIT``, ``EXPOSURE``, ``RELEASE``, ``FILL``
   * - ``rr_rv_req``
     - ``rv_tbl_ack``, ``rv_tbl_rdata``
     - ``TCP_SEQ``

A ``SESSION`` write raises ``rr_rp_req`` and ``rr_rc_req`` together and ends when both have
acknowledged. The registers unit decides ``ERR`` 1 to 4 itself and raises no request for a
command that fails. The state unit acknowledges an exposure command when its RAM write
has been issued, or for a read when the data is there.

Configuration
~~~~~~~~~~~~~

``amb_rg_regs`` drives ``rr_max_frame`` (14), ``rr_default_pass``, ``rr_hash_seed0`` and
``rr_hash_seed1`` (32 each), ``rr_kill_active``, ``rr_now`` (64, the cycle counter) and
``rr_init_done``, all from registers. It takes ``kill_sync`` from the synchronizer and the
sweep outputs ``lk_init_done``, ``rx_init_done`` and ``rs_init_done``.

Counter events
~~~~~~~~~~~~~~

Each event is a one-cycle pulse, registered in its unit, except the extraction counts,
which are 2-bit increments because two messages can be framed in one word.

.. list-table::
   :header-rows: 1

   * - Event
     - Counters
   * - ``rxm_ev_frame``, ``rxm_ev_ok``, ``rxm_ev_preamble_err``, ``rxm_ev_abort``,
       ``rxm_ev_runt``, ``rxm_ev_oversize``, ``rxm_ev_fcs_err``, ``rxm_ev_init_drop``
     - ``RX_`` counters 0 to 7
   * - ``rv_ev_passed``, ``rv_ev_default_pass``, ``rv_ev_arp``, ``rv_ev_retrans``
     - ``FRAMES_PASSED``, ``FRAMES_DEFAULT_PASS``, ``FRAMES_ARP``, ``TCP_RETRANS``
   * - ``rej_valid`` with ``rej_reason``
     - ``FRAMES_REJECTED`` and the ``REJ_`` counter of the reason
   * - ``rd_ev_poisoned``, ``rd_ev_late``
     - ``TX_POISONED``, ``LATE_VERDICT``
   * - ``rs_ev_release_underflow``
     - ``RELEASE_UNDERFLOW``
   * - ``rx_ev_msg_new``, ``rx_ev_msg_replace``, ``rx_ev_msg_cancel``, ``rx_ev_msg_pass``,
       ``rx_ev_msg_block``, ``rx_ev_msg_unknown``
     - ``MSG_`` counters 17 to 22
   * - ``rc_ev_check_pass``, ``rc_ev_check_fail``
     - ``MSG_CHECK_PASS``, ``MSG_CHECK_FAIL``

``LOG_OVERFLOW`` is counted inside ``amb_rg_regs``.

Unit boundaries
---------------

Every output of a gate unit comes from a flop, a RAM or logic fed only by the unit's own
flops and RAMs, except the paths in the table below. A path that crosses a unit without
a flop is timed over the units on both sides of it, so we keep these few and shallow, and
each one is driven by a flop in the unit it comes from. The reused units are checked with
Amber-T2T's and are not repeated here.

``make elab`` checks this table in the same way as Amber-T2T's. For each of the seven gate
units it reads the gate, flattens the unit and follows the input cone of every output back
to the input ports, stopping at flops and memories. It fails when a path is found that the
table does not list, when a listed path is no longer in the design, and on a table row it
cannot read.

.. list-table::
   :header-rows: 1

   * - Unit
     - Output
     - Inputs
     - Reason
   * - ``amb_rg_delay``
     - ``rd_late``
     - ``rv_dl_valid``
     - The late pulse must mark the oldest frame still owed an action after this cycle's
       action is taken, and the verdict unit forms a verdict with it in the same cycle, so
       a frame poisoned as late is never committed. ``rv_dl_valid`` is a flop in
       ``amb_rg_verdict``, and the path is a 5-bit pointer add, two compares and a slot
       select.
   * - ``amb_rg_regs``
     - ``pready``
     - ``pwrite``, ``rst_n``
     - A write completes in its first access cycle, and ``pready`` is low while the
       internal reset is asserted. ``pwrite`` is a block input and ``rst_n`` comes from
       the flop of the reset synchronizer in ``amb_rg``.
   * - ``amb_rg_regs``
     - ``pslverr``
     - ``paddr``, ``penable``, ``psel``, ``pwrite``, ``rst_n``
     - A write's error is decided in its access cycle, from the address decode and from
       the table and log state of that cycle, because a table register write is refused
       only while a command is busy and a ``LOG_POP`` only while the log is empty. The
       APB inputs are block inputs.

Assertions
----------

Each unit carries a bound checker in ``dv/sva/`` named after it. The joins carry the
checks that matter most: every key is followed by exactly one record with the same
``MSG``, every ``rs_`` and ``rc_res`` record matches its ``rx_rec``, every frame record is
followed by exactly one action, the pending table never overflows and is empty of a frame
after its commit or discard, the frame queue and the timestamp queue never overflow, and no
frame is poisoned as late with ``DELAY`` at 14 or more.
