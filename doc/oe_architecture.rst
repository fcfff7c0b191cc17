Amber order-entry engine architecture
=====================================

The engine is a send side and a receive side that meet in the connection unit. On the
send side, messages are admitted into per-connection rings of a shared transmit buffer,
and the scheduler picks one frame at every frame boundary and hands its header fields to
the transmitter, which reads the payload back out of the buffer. On the receive side,
frames are parsed, matched to a connection, written into the receive buffer, committed
at their verdict and delivered to the consumer. The connection unit holds every
connection's TCP state and applies the events of both sides in one fixed order.

The port behaviour is in the Amber order-entry engine interface specification. This
document fixes the units, their ports, the RAMs and the cycle budget, so that the units
can be built in parallel. Sizes and encodings are in ``amb_oe_defs.vh``, the register map
in ``amb_oe_regmap.vh``.

Units
-----

.. code-block:: text

    msg_*, res_* --> amb_oe_accept --rows--> TX buffer    rep_* <-- amb_oe_accept
    gate_rej_* ---------^  |   ^  descriptors, groups, gate queue, report walker
                           |   |
          admissions, SND.NXT, rewinds      descriptor and row reads
                           v   |
    APB --> amb_oe_regs --> amb_oe_conn --state--> amb_oe_sched --frame--> amb_oe_tx --> amb_tx_mac --> xgmii_txd
              ^    ^            ^      ^                 ^                    |
              |    |            |      +-- frame ends ---+--------------------+
              |    |       segment events
              |    |            |
    xgmii_rxd --> amb_rx_mac --> amb_oe_parser --> amb_oe_receive --> RX buffer --> amb_oe_deliver --> cons_*
                                     +--> raw frames --> amb_oe_regs

==================  ========  =====================================================================
Module              Prefix    Job
==================  ========  =====================================================================
``amb_rx_mac``      ``rxm_``  reused: XGMII decode, CRC-32, one verdict per frame
``amb_oe_parser``   ``prs_``  Ethernet, 802.1Q, IPv4, TCP with both checksums and the MSS
                              option, connection match, payload realigned to lane 0, raw frames
``amb_oe_receive``  ``rcv_``  in-order acceptance, RX buffer and segment descriptor RAMs,
                              commit at the verdict, segment events, receive windows
``amb_oe_deliver``  ``dlv_``  consumer port, round robin over connections, freed space
``amb_oe_accept``   ``acc_``  admission, TX buffer and message descriptors, payload sum, groups,
                              rewinds, gate frame queue, report walker, host message copy
``amb_oe_conn``     ``con_``  connection state machine, sequence variables, timers, events
``amb_oe_sched``    ``sch_``  frame choice at every boundary, admission queue, header fields
``amb_oe_tx``       ``otx_``  header build, both checksums, payload rotation, hold, poison
``amb_tx_mac``      ``tx_``   reused where its interface fits, otherwise ``amb_oe_tx`` drives XGMII
``amb_oe_regs``     ``or_``   APB, configuration, connection entries, commands, host message
                              staging, host reports, raw FIFOs, counters, interrupt
==================  ========  =====================================================================

Every unit output comes from a flop, a RAM or logic fed only by the unit's own flops and
RAMs, except where a table row below says otherwise. Per-connection values cross between
units as flattened vectors of flops, connection c in bits ``[c*W +: W]``, and the reader
selects what it needs.

RAMs
----

Every RAM is a single-port ``amb_ram_sp`` with one cycle of read latency and no write mask.
The two buffers alternate write and read cycles on a free-running phase flop, so the one
port serves the writer and the reader at 4 bytes a cycle each. A writer keeps the row it
is filling in flops and writes whole rows, and a reader that asks for that row gets it
from the flops.

==============================  =============  ==================  ===========================================
RAM                             Words x bits   Owner               Users
==============================  =============  ==================  ===========================================
TX buffer                       8,192 x 64     ``amb_oe_accept``   writes from the message port and the
                                                                   host copy, reads for ``amb_oe_tx``
message descriptors             1,024 x ~100   ``amb_oe_accept``   admission, sum write-back, reads for
                                                                   ``amb_oe_sched`` and the walker
RX buffer                       8,192 x 64     ``amb_oe_receive``  writes from the parser, reads for
                                                                   ``amb_oe_deliver``
segment descriptors             512 x 25       ``amb_oe_receive``  commit writes, reads for ``amb_oe_deliver``
message lengths                 1,024 x 32     ``amb_oe_conn``     admission writes, reads for the persist timer
host message staging            512 x 32       ``amb_oe_regs``     APB writes, reads for ``amb_oe_accept``
raw transmit and receive FIFOs  512 x 32 each  ``amb_oe_regs``     APB, ``amb_oe_tx``, ``amb_oe_parser``
==============================  =============  ==================  ===========================================

Per-descriptor state that events change in bulk (live or removed, final reason, resolved,
first good frame sent) is held in flops in ``amb_oe_accept``, so that an event that ends
many messages at once writes them in one cycle and never waits.

Descriptor positions
--------------------

A connection's descriptors form a ring in its region. Every pointer into that ring (the
ring tail, the walker's head and walk pointer, ``PTR.DESC``, ``MAX.DESC``, the rewind's
ring tail, an admission's descriptor, a transmit event's descriptor and the persist
look-up's descriptors) is a position of 11 bits (``AMB_OE_DPOS_W``): the descriptor index in
bits 9:0 and a wrap bit in bit 10. A step from the region's last descriptor to its first
flips the wrap bit, so in a region of one descriptor every step flips it. Two positions
are equal only when both parts are, so a full region, whose tail has the head's index and
the other wrap bit, is never taken for an empty one, and the distance from position p to
position q is a number from 0 to the region's size. The RAMs and the per-descriptor flops
are indexed with bits 9:0. The scheduler's frame command and the transmitter's
descriptors (``sch_frm_desc``, ``sch_desc_idx``, ``otx_wire_desc``, ``otx_end_desc``,
``otx_timeout_desc``) and ``acc_ready_desc`` carry the index alone. A region written while
its connection is idle moves the positions of the connection to the new base with the
wrap bit clear when the ring tail's index lies outside the new region. Otherwise they
keep their values, which are all equal because the ring is empty.

Cut-through budget
------------------

A first beat taken at edge n leaves its /S/ on ``xgmii_txd`` after edge n + 4:

=====  ===========================================================
Edge   Registered
=====  ===========================================================
n      ``amb_oe_accept`` takes the first beat into its input flops
n + 1  admission decided, ``acc_adm_*`` valid
n + 2  ``amb_oe_sched`` has chosen the frame, ``sch_frm_*`` valid
n + 3  ``amb_oe_tx`` first output stage
n + 4  /S/ in the ``xgmii_txd`` flops
=====  ===========================================================

Every header field, the TCP checksum included, is known from the first beat. The TCP
checksum is due in word 14 after /S/, and the payload's first byte in word 15 lane 2,
which leaves the payload deadline of the specification about 6 cycles of margin over the
TX buffer read.

Event order
-----------

Each state field has one writing unit. ``amb_oe_accept`` writes SND.NXT, the descriptors,
the groups and the gate queue. ``amb_oe_conn`` writes every other connection field.
``amb_oe_receive`` writes the receive rings' tails and ``amb_oe_deliver`` their heads. Events of
one connection in one cycle are applied in the order of the specification, Events that
meet: ``amb_oe_accept`` applies admission, resolve, gate reject and abort in that order
within its cycle, and ``amb_oe_conn`` applies a rewind, a gate reject, a segment event, a
transmit event, a frame end, a timer expiry and a host command in that order within its
cycle. An event between the two units is registered once, so ``amb_oe_conn`` sees a rewind
or a gate reject one cycle after ``amb_oe_accept`` applied it, and ``amb_oe_accept`` sees an
abort one cycle after ``amb_oe_conn`` applied it.

The sender pointer
------------------

``amb_oe_conn`` keeps, beside SND.PTR, the descriptor index ``PTR.DESC`` of the message at
SND.PTR, or the index where the next admission will land. Live messages of a connection
sit in its descriptor ring in sequence order, and a removed message keeps its place until
its report is taken, so the scheduler moves ``PTR.DESC`` over removed descriptors (and over
ones already acknowledged after a go-back) with skip events and sends nothing for them. A
run of removed descriptors is passed in one skip, whatever its length: the scheduler finds
the first live descriptor after it with a look-up of the live flops (see Backlog reads
under ``amb_oe_sched``), and the skip carries that position. An acknowledged descriptor is
live, so it is passed one position at a time.

- A data frame of descriptor d moves SND.PTR to the message's end and ``PTR.DESC`` to d + 1,
  but SND.PTR only forward and ``PTR.DESC`` only while it still equals d. SND.MAX follows
  every frame event. A skip moves ``PTR.DESC`` to the next position only while it still
  equals the skipped position. A jump (``sch_ev_jump``) moves it to ``sch_ev_to`` while it lies
  in ring order at or after ``sch_ev_desc`` and before ``sch_ev_to``, because the walker may
  have moved it forward over the removed descriptors since the look-up. In a region of
  fewer than 8 descriptors a jump needs ``PTR.DESC`` still at ``sch_ev_desc``, and a jump
  never applies after a rewind of the same cycle has moved ``PTR.DESC``.
- A rewind moves SND.PTR back to the new SND.NXT, and ``PTR.DESC`` to the ring tail, when
  SND.PTR is at or beyond the new SND.NXT. ``amb_oe_conn`` drops a frame event that meets a
  rewind it applies in the same cycle at or after the new SND.NXT, and that frame leaves
  poisoned.
- A go-back (timeout, fast retransmit) sets ``PTR.DESC`` to the walker's head for the
  connection (``acc_head``) and SND.PTR to SND.UNA, and the scheduler skips forward over
  acknowledged and removed descriptors as above. When the walker frees the descriptor at
  ``PTR.DESC``, ``amb_oe_conn`` moves ``PTR.DESC`` on to the new head (see the
  ``amb_oe_conn`` section). Positions carry a wrap bit, so this never fires for a
  ``PTR.DESC`` at the tail of a full ring.
- A data frame that left poisoned by the engine itself (underrun or sum mismatch) sets
  SND.PTR and ``PTR.DESC`` back to that message when the message is still live and starts
  at or after SND.UNA as it stands after that cycle's segment event. ``otx_end_desc`` is an
  index, and the position is rebuilt against the head: the head's wrap bit, flipped when
  the index lies below the head's index in the region. This holds while the message is
  live, because a live message lies within one lap of the head.

The pipeline model (Protocol models in the interface specification) found each of these
conditions as a counterexample to the plain rules, and also fixed these:

- ``acc_adm_valid`` is raised only for a message that is still live at the end of its
  admission cycle, and ``acc_desc_live`` is registered from the live bit after that
  cycle's events, so a message removed while its admission or read is in flight is never
  picked.
- The scheduler reads a descriptor only when no transmit event of the connection is on
  its way to ``amb_oe_conn``, uses the data only while ``PTR.DESC`` still equals the position
  it read, and skips only a removed or acknowledged descriptor that was inside the ring
  when it was read. A descriptor that the walker frees in the cycle its read returns reads
  as not live and is skipped, and ``amb_oe_conn`` drops that skip because ``PTR.DESC`` has
  already followed the head off it.
- ``amb_oe_tx`` takes an abort from ``amb_oe_conn`` directly, so a frame on the wire is poisoned
  in the cycle of the abort, and a gate queue entry's live bit includes the removals of
  the cycle it is written in.
- ``amb_oe_accept`` sends one rewind a cycle to ``amb_oe_conn``, the lower one when a cancel and
  a gate reject meet.
- The walker decides ``ACKED`` from the registered ``con_snd_una``.

Unit ports
----------

Names below are the output names. Vectors marked [c] are per connection, flattened.

``amb_oe_regs`` outputs (configuration, all flops)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============================================  =======  =======================================================
Signal                                         Width    Meaning
=============================================  =======  =======================================================
``or_init_done``                               1        every unit ready after reset
``or_gate_enable``                             1        ``CTRL.GATE_ENABLE``
``or_max_frame``, ``or_mss``                   11       registers of the same names
``or_tick``                                    1        one-cycle pulse every ``TICK_PERIOD`` cycles
``or_rto_init``, ``or_rto_max``                16       ticks
``or_retry_limit``                             4
``or_persist_time``, ``or_time_wait``          16       ticks
``or_gate_window``                             8        cycles
``or_wait_bound``                              12       cycles
``or_local_mac``, ``or_local_ip``              48, 32   byte 0 of the MAC in bits 7:0, IP as in the register
``or_peer_ip`` [c]                             32
``or_peer_port``, ``or_local_port`` [c]        16
``or_peer_mac`` [c]                            48
``or_vlan_en`` [c], ``or_tci`` [c]             1, 16
``or_session`` [c]                             5        gate session
``or_iss`` [c]                                 32
``or_txb_base`` [c], ``or_txb_log2`` [c]       13, 4    TX buffer region
``or_mdesc_base`` [c], ``or_mdesc_log2`` [c]   10, 4    descriptor region
``or_rxb_base`` [c], ``or_rxb_log2`` [c]       13, 4    RX buffer region
``or_rseg_base`` [c], ``or_rseg_log2`` [c]     9, 4     segment descriptor region
``or_cmd_valid``, ``or_cmd``, ``or_cmd_conn``  1, 3, 4  OPEN, CLOSE or ABORT, already checked against the state
``or_hmsg_valid``, ``or_hmsg_conn``,           1, 4,    a host send, held until ``acc_hmsg_taken``
``or_hmsg_len``, ``or_hmsg_tag``               11, 16
``or_hmsg_rdata``                              32       staging word, one cycle after ``acc_hmsg_rd_en``
``or_raw_pending``, ``or_raw_len``             1, 11    a raw frame waits
``or_raw_rdata``                               32       head word of the raw transmit FIFO
=============================================  =======  =======================================================

``amb_oe_regs`` takes every ``*_ev_*`` pulse of the other units as a counter increment of
one, and the host report bundle ``acc_hrep_*``. It checks a command against
``con_state``, ``acc_conn_idle`` and ``dlv_conn_idle`` before it raises ``or_cmd_valid``.
The check uses the state of the APB setup cycle, and ``or_cmd_valid`` is a one-cycle pulse
two cycles later, so a segment event in between can leave a CLOSE or ABORT that no longer
applies.

The counter pulses are taken under these names, one per counter in the order of the
register map: ``otx_ev_frames``, ``otx_ev_data``, ``otx_ev_resend``, ``otx_ev_control``,
``otx_ev_raw``, ``otx_ev_poisoned``, ``con_ev_rto``, ``con_ev_fast_retransmit``,
``acc_ev_cancelled``, ``acc_ev_resolve_timeout``, ``acc_ev_gate_reject``,
``acc_ev_gate_ignored``, ``acc_ev_underrun``, ``acc_ev_sum_mismatch``, ``prs_ev_ip_csum``,
``prs_ev_tcp_csum``, ``prs_ev_fragment``, ``prs_ev_malformed``, ``rcv_ev_segments``,
``rcv_ev_out_of_order``, ``rcv_ev_duplicate``, ``con_ev_ack_unsent``, ``con_ev_rst_drop``,
``con_ev_syn_drop``, ``acc_ev_drop_state``, ``acc_ev_drop_length``, ``acc_ev_drop_buffer``,
``acc_ev_drop_desc``, ``acc_ev_drop_spec_busy``, ``con_ev_aborts`` and ``con_ev_dup_acks``.
``RX_FRAMES`` counts ``rxm_ev_ok`` of the receive MAC, and ``RX_MAC_FAIL`` every one of its
failure pulses. ``RX_RAW`` and ``RX_RAW_DROP`` are counted inside the unit.

``or_init_done`` rises one cycle after both ``acc_init_done`` and ``rcv_init_done`` are high.
No RAM is swept at start-up, because no word is read before it has been written. The
receive unit raises ``rcv_init_done`` four cycles after reset, once its windows have settled,
and the top ties ``acc_init_done`` high. The peer MSS of the live state
is taken from ``con_peer_mss`` [c] (16 bits).

The raw transmit FIFO keeps its words in two banks by word parity, so ``or_raw_rdata``
can be popped once a cycle while the host writes. ``or_raw_pending`` stays high until the
frame's last word has been popped, and a new ``RAW_TX_SEND`` is refused until then. The
raw receive FIFO writes ``prs_raw_data`` as it arrives and keeps or rolls back the frame at
``prs_raw_end``. A word with ``prs_raw_sof`` starts a new frame at the last kept one, and
``prs_raw_end`` may come with the frame's last word or after it.

``amb_oe_parser`` outputs
~~~~~~~~~~~~~~~~~~~~~~~~~

====================================================  =======  =============================================
Signal                                                Width    Meaning
====================================================  =======  =============================================
``prs_hdr_valid``                                     1        one pulse per matched TCP frame, once its TCP
                                                               header and options are in
``prs_conn``, ``prs_seq``, ``prs_ack``                4,32,32  with ``prs_hdr_valid``
``prs_flags``, ``prs_wnd``                            6, 16
``prs_mss_valid``, ``prs_mss``                        1, 16    MSS option, on a SYN only
``prs_len``                                           11       payload length from the IPv4 total length
``prs_pay_valid``, ``prs_pay_data``, ``prs_pay_be``   1,32,4   payload words realigned to lane 0, padding
                                                               removed, ``be`` contiguous from lane 0
``prs_end_valid``, ``prs_end_pass``                   1, 1     one per ``prs_hdr_valid``, after its payload:
                                                               MAC verdict, IPv4 and TCP checks all passed
``prs_raw_valid``, ``prs_raw_data``, ``prs_raw_sof``  1,32,1   every frame's bytes without the FCS, as they
                                                               arrive, lane 0 first
``prs_raw_end``, ``prs_raw_keep``, ``prs_raw_kind``,  1,1,2,   the frame's end: keep it in the raw FIFO or
``prs_raw_len``                                       11       roll it back
``prs_ev_ip_csum``, ``prs_ev_tcp_csum``,              1 each   counter pulses
``prs_ev_fragment``, ``prs_ev_malformed``
====================================================  =======  =============================================

``amb_oe_receive`` outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

====================================================  ======  ===============================================
Signal                                                Width   Meaning
====================================================  ======  ===============================================
``rcv_ev_valid``, ``rcv_ev_conn``                     1, 4    one event per passed matched segment at its end
``rcv_ev_seq``, ``rcv_ev_ack``, ``rcv_ev_flags``,     32,32,  the segment's header fields
``rcv_ev_wnd``, ``rcv_ev_mss_valid``, ``rcv_ev_mss``  6,16,
                                                      1,16
``rcv_ev_len``                                        11      payload length
``rcv_ev_taken``                                      11      bytes committed, RCV.NXT moves by this
``rcv_ev_data``                                       2       0 no data, 1 in order, 2 out of order,
                                                              3 wholly old
``rcv_ev_fin``                                        1       FIN in order and taken
``rcv_ev_drop``                                       1       segment dropped whole (ACK after SND.MAX, RST
                                                              or SYN on a synchronized connection)
``rcv_wnd`` [c]                                       16      RCV.WND
``rcv_wnd_open``, ``rcv_wnd_open_conn``               1, 4    a window update is owed
``rcv_seg_tail`` [c]                                  10      committed segment ring tails, counted
                                                              modulo 1,024
``rcv_rxb_rdata``, ``rcv_rseg_rdata``                 64, 25  read data for ``amb_oe_deliver``
``rcv_phase``                                         1       1 in a buffer read cycle
``rcv_seg_busy``                                      1       a segment of ``rcv_ev_conn`` is in the unit,
                                                              from its header to its descriptor write
``rcv_init_done``                                     1       the unit is ready, for ``or_init_done``
``rcv_ev_segments``, ``rcv_ev_out_of_order``,         1 each  counter pulses
``rcv_ev_duplicate``
====================================================  ======  ===============================================

A segment descriptor holds the first row, the byte count and a FIN flag (bits 12:0, 23:13
and 24, so the descriptor RAM is 25 bits wide). Ring tails and heads are counters with one
bit more than a region's index, so that a full region is told from an empty one, and an
index is the region's base with the counter's low bits. The receive unit reads
``con_state``, ``con_rcv_nxt`` and ``con_snd_max`` at the segment's header to decide what it
takes, and ``con_send_limit`` for window updates. Its event leaves 3 cycles after
``prs_end_valid``. Frames of one connection are at least 21 cycles apart, and
``amb_oe_conn`` applies a segment event within 3 cycles, so the next header of the
connection always sees the previous segment applied. An assertion checks this.

``rcv_wnd`` is registered from the ring tails and heads of the cycle before. A committed
segment is therefore counted from the cycle after its event, which is the first cycle in
which ``amb_oe_conn`` shows the new RCV.NXT and the owed acknowledgement. Every header the
scheduler forms, and every ``LIVE`` read, sees the two together, and the receive checker
asserts the one-cycle delay. A connection whose ``rcv_wnd`` grows from under the update
threshold to at least it is queued for ``rcv_wnd_open``, lowest connection first. The
threshold is the smaller of ``con_send_limit`` and 4 times the region's rows, so a
128-row region with a send limit of 1,460 owes its update at a window of 512.

A segment whose connection is CLOSED in any cycle after its header commits nothing: its
event has ``rcv_ev_taken`` 0 and ``rcv_ev_fin`` low, and its remaining rows are not written.
The host can rewrite the regions of a CLOSED connection, and a descriptor placed in the old
ones would otherwise be read in the new ones. The delivery unit holds ``dlv_conn_idle`` low
while ``rcv_seg_busy`` is high for the connection, so an entry write is refused until the
segment is published or dropped. Together these keep every descriptor and row read at a
word written since reset, which the receive checker asserts with a written bit per word.

``amb_oe_deliver`` outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

==========================================  ======  ========================================
Signal                                      Width   Meaning
==========================================  ======  ========================================
``cons_*``                                  -       the consumer port
``dlv_rxb_rd_en``, ``dlv_rxb_rd_row``       1, 13   RX buffer read, in a read cycle
``dlv_rseg_rd_en``, ``dlv_rseg_rd_idx``     1, 9    segment descriptor read, in a read cycle
``dlv_seg_head`` [c], ``dlv_row_head`` [c]  10, 14  freed up to here, counters as the tails
``dlv_conn_idle`` [c]                       1       nothing committed and undelivered, and
                                                    no segment in ``amb_oe_receive``
==========================================  ======  ========================================

The delivery unit reads ``rcv_seg_busy`` and ``rcv_ev_conn`` beside the ring tails and read
data, for ``dlv_conn_idle``.

``amb_oe_accept`` outputs
~~~~~~~~~~~~~~~~~~~~~~~~~

========================================================  =========  ===============================================
Signal                                                    Width      Meaning
========================================================  =========  ===============================================
``msg_ready``, ``rep_*``                                  -          ports
``acc_snd_nxt`` [c]                                       32         SND.NXT, moved in the cycle the event applies
``acc_head`` [c]                                          11         position of the oldest descriptor whose report
                                                                     is not yet taken, the tail when there is none
``acc_conn_idle`` [c]                                     1          no descriptor of the connection outstanding
``acc_adm_write``                                         1          every admission, also one removed in its own
                                                                     cycle, with ``acc_adm_conn``, ``desc``,
                                                                     ``seq`` and ``len``, edge n + 1
``acc_adm_valid``, ``acc_adm_conn``, ``acc_adm_desc``,    1,4,11,    an admission, edge n + 1 for a first beat at
``acc_adm_seq``, ``acc_adm_len``, ``acc_adm_sum``,        32,11,16,  edge n, only for a message that no event of
``acc_adm_row``, ``acc_adm_ready``                        13, 1      the same cycle removed. ``sum`` is the supplied
                                                                     sum. ``ready`` is set for a cut-through message
``acc_ready_valid``, ``acc_ready_desc``                   1, 10      a live message without a supplied sum is now
                                                                     whole: every row written, sum known
``acc_rewind_valid``, ``acc_rewind_conn``,                1,4,32,11  SND.NXT moved back, ``seq`` and ``desc`` (the
``acc_rewind_seq``, ``acc_rewind_desc``                              ring tail's position) as they stood at the rewind, see
                                                                     Rewinds
``acc_rewind_wait`` [c]                                   1          a rewind of the connection has been applied
                                                                     and has not yet left on ``acc_rewind_*``
``acc_reject_valid``, ``acc_reject_conn``                 1, 4       a gate reject matched a queue entry, and the
                                                                     entry's connection, whether it rewound or not
``acc_look_valid``, ``acc_look_found``,                   1, 1, 11   the answer to ``con_look_*`` of 3 cycles before:
``acc_look_desc``                                                    the first live descriptor from ``con_look_desc``
                                                                     on and before the ring tail, see Persist look-up
``acc_find_valid``, ``acc_find_found``,                   1, 1, 11   the answer to ``sch_find_*`` of 3 cycles before,
``acc_find_desc``                                                    found the same way from ``sch_find_desc`` in
                                                                     the ring of ``sch_find_conn``, see Backlog reads
``acc_gate_hold`` [c], ``acc_gate_seq`` [c]               1, 32      the gate queue may hold an open entry of the
                                                                     connection, and the highest sequence number
                                                                     among its entries, see Gate hold
``acc_group_open`` [c]                                    1          a group is open on the connection
``acc_desc_valid``, ``acc_desc_live``, ``acc_desc_seq``,  1,1,32,    descriptor read data, exactly 2 cycles after
``acc_desc_len``, ``acc_desc_sum``, ``acc_desc_row``,     11,16,13,  ``sch_desc_rd``. ``live`` as it stands after
``acc_desc_ready``, ``acc_desc_sent``                     1, 1       the events of the cycle before. ``sum`` is the
                                                                     supplied sum until the computed one is known,
                                                                     then the computed one. ``ready``: whole, or
                                                                     cut-through and not late. ``sent``: a frame of
                                                                     it has been on the wire
``acc_txb_rvalid``, ``acc_txb_rdata``                     1, 64      TX buffer row, in request order, 2 or 3 cycles
                                                                     after ``otx_txb_rd`` (at most one a 2 cycles),
                                                                     payload byte 8r + j in bits 8j+7:8j
``acc_wire_hold``, ``acc_wire_poison``                    1, 3       for ``otx_wire_desc`` one cycle earlier: group
                                                                     unresolved, and the poison reason (0 none) as
                                                                     it stands
``acc_hmsg_rd_en``, ``acc_hmsg_rd_addr``                  1, 9       host staging read, from address 0 up
``acc_hmsg_taken``                                        1          the host message has been copied or dropped
``acc_hrep_valid``, ``acc_hrep_conn``, ``acc_hrep_tag``,  1,4,16,4   a host message's report, or its drop report
``acc_hrep_reason``
``acc_ev_*``                                              1 each     counter pulses: the five drops, cancelled,
                                                                     resolve timeout, gate reject, gate ignored,
                                                                     underrun, sum mismatch
========================================================  =========  ===============================================

The report walker issues one report a cycle, connections taken round robin, and one every 2
cycles from a single connection. A drop report waits in a queue of 4 until the walker puts it
on the port, and it keeps its place there until it is taken, so ``msg_ready`` is low while
the queue and the port together hold more than 2 drop reports. Reports of removed messages count ``CANCELLED`` and
``RESOLVE_TIMEOUT`` when the walker issues them, so ``acc_ev_cancelled`` is one pulse a cycle at most. ``UNDERRUN`` and ``SUM_MISMATCH``
pulse when ``otx_end_*`` reports a data frame with that poison reason. A gate reject with
``gate_rej_tcp`` low, or with the gate disabled, is not counted. A reject that matches the first
good frame of a message whose first sequence number is before SND.UNA is stale, because the
peer has taken the message, and counts in ``GATE_IGNORED``.

A first beat, a resolve and a gate reject taken at edge n are applied at edge n + 1, together
with ``con_abort_*``, ``con_open_*`` and ``otx_timeout_*`` that are high in the cycle before
edge n + 1. A gate reject taken at edge n matches a frame whose ``otx_end_*`` was taken at
edge e when e <= n < e + ``GATE_WINDOW``, with ``GATE_WINDOW`` as it stood at edge e.

A message's rows follow each other in its connection's region and wrap at the region's end,
so a reader steps from row r to base + ((r - base + 1) mod size), with the base and size of
the connection's ``TXB`` region. The transmitter
must drop ``otx_wire_valid`` between two frames of one descriptor, because a frame counts as
started before its message was whole (and can then be poisoned for ``UNDERRUN``) only when it
starts while the last word is still missing, and a frame counts as the message's first one
only when no frame of it has been on the wire before.

A descriptor's sent flag is set when a frame of it starts on the wire. A frame whose
descriptor is freed while the frame is on the wire (its message acknowledged or removed
and its report taken) leaves poisoned with ``POISON_REMOVED``, also when an admission has
taken the descriptor again before the frame's FCS decision, because the unit keeps a
flag for the frame on the wire that the free sets, rather than reading the descriptor's
flags, which by then describe the new message. For the same reason a frame still on the
wire never marks a new message in its descriptor as sent. A host report is queued one
edge after its descriptor is freed, so the free of a host descriptor reaches the wire
status one cycle later than that of a source descriptor, and a frame leaves poisoned
from the same edge after either report.

A wrong supplied sum poisons (``SUM_MISMATCH``) every frame that started before the message
was whole and the message's first frame wherever it starts, because the first frame of a
cut-through message carries the supplied sum. The resend then carries the computed sum. We
chose this over building a late first frame with the computed sum because the scheduler
takes a first transmission's sum from the admission, before the message is whole. A message ended
early by the next first beat counts as late, its missing rows are zeroed in write cycles the
message port leaves free, and it becomes whole when they are written.

An abort reports ``ACKED`` for a message whose end was at or before SND.UNA when the abort
arrived, and ``ABORTED`` for the other outstanding ones.

Gate hold
^^^^^^^^^

With the gate enabled, a data frame must not start while an open gate queue entry of its
connection has a sequence number at or after its own. The queue reports this per connection
on ``acc_gate_hold`` and ``acc_gate_seq``, registered at the edge that pushes an entry, and
the scheduler holds every data frame of the connection at or before ``acc_gate_seq`` while
``acc_gate_hold`` is high. Because of the hold, every frame that is pushed lies above the
open entries of its connection, so the newest entry has the highest number and closes last.
The unit therefore keeps per connection only the newest entry's number and a count of the
cycles left in its window (the larger of the count and ``GATE_WINDOW`` at a push).
``acc_gate_hold`` stays high when a reject closes the newest entry early, or when the
queue was full and dropped the push, which only lengthens the wait. A first transmission of
new sequence numbers is never held. The rule needs ``otx_end_valid`` of a frame before
``otx_idle`` rises for the next one, which ``amb_oe_tx`` gives.

Rewinds
^^^^^^^

A cancel can rewind many connections in one cycle. SND.NXT on ``acc_snd_nxt`` moves at once,
and each rewound connection keeps one waiting rewind (sequence number and ring tail). A second
rewind of a connection whose rewind still waits is merged into it, keeping the one with the
earlier sequence number, or the newer one when the two are equal, because the older ring
tail may have been freed and taken again since. The waiting rewinds leave on ``acc_rewind_*`` one a cycle, connections
taken round robin. A rewind is merged in the cycle after it was applied, so it reaches
``amb_oe_conn`` at most 17 cycles after the last rewind merged into it.
``acc_rewind_wait`` is high from the cycle after the rewind was applied until the one
before it leaves. When a cancel and a gate reject rewind one connection in the same
cycle, SND.NXT takes the lower of the two, and a reject of a message that the cancel
removed in that cycle is ignored.
An OPEN of the connection drops its waiting rewind. ``amb_oe_conn`` must therefore allow
SND.NXT below SND.PTR for those cycles.

``amb_oe_conn`` outputs
~~~~~~~~~~~~~~~~~~~~~~~

=====================================================  ======  ===================================================
Signal                                                 Width   Meaning
=====================================================  ======  ===================================================
``con_state`` [c]                                      4       connection state
``con_snd_una``, ``con_snd_ptr``, ``con_snd_max`` [c]  32      send variables
``con_snd_wnd`` [c]                                    16      peer's window
``con_ptr_desc`` [c]                                   11      ``PTR.DESC``, a position
``con_look_valid``, ``con_look_conn``,                 1,4,11  a persist look-up: search the connection's ring
``con_look_desc``                                              from this position, see Persist look-up
``con_rcv_nxt`` [c], ``con_irs`` [c]                   32
``con_peer_mss`` [c]                                   16      peer MSS, 536 until the SYN-ACK, for the live state
``con_send_limit`` [c]                                 11      min(1,460, peer MSS)
``con_fin_seq`` [c]                                    32      sequence number of our FIN, once sent
``con_due_syn``, ``con_due_fin``, ``con_due_rst``,     1 [c]   owed segments without data, cleared by the
``con_due_ack``, ``con_due_dupack``,                           transmit event that sends them
``con_due_wupd``, ``con_due_probe``
``con_open_valid``, ``con_open_conn``                  1, 4    OPEN applied, SND.NXT = ISS + 1
``con_abort_valid``, ``con_abort_conn``                1, 4    abort applied, one a cycle
``con_timer`` [c]                                      16      ticks left on the running timer
``con_retries`` [c]                                    4       retry count, ``LIVE`` word 11
``con_rto`` [c]                                        16      current timeout in ticks, ``LIVE`` word 10
``con_ev_rto``, ``con_ev_fast_retransmit``,            1 each  counter pulses
``con_ev_aborts``, ``con_ev_rst_drop``,
``con_ev_syn_drop``, ``con_ev_ack_unsent``,
``con_ev_dup_acks``
``con_irq_state``                                      1       a connection changed state
``con_persist`` [c]                                    1       the persist timer runs (the timer kind of the
                                                               cycle before)
=====================================================  ======  ===================================================

Every output is a flop. An event applied at edge n shows in the state vectors after edge n,
and ``con_open_valid``, the counter pulses and ``con_irq_state`` are high for the cycle after
edge n. Aborts of different connections can meet in one cycle, so they wait in a vector of
pending flags and leave lowest connection first, one a cycle. The connection is CLOSED at
once, and ``con_abort_valid`` of a lone abort is high in the cycle after it was applied.

The events of one connection are applied in one cycle, so the chain from a rewind to a
host command has to fit 3.2 ns. We make every sequence comparison of the chain at the
start of the cycle, between the values SND.PTR, SND.MAX and SND.UNA can take during it
(their values at the start, the rewind's sequence number, the acknowledgement, SND.UNA and
the frame's end), and only the selects run through the events in order. For example, a
frame event after a rewind picks the precomputed comparison of the frame's end with the
rewind's sequence number instead of comparing with the rewound SND.PTR. The window fit of
the persist timer is likewise computed from the registered state at the start of the cycle.

After OPEN, SND.UNA and SND.MAX are ISS and SND.PTR is ISS + 1, and ``PTR.DESC`` is
``acc_head``. OPEN drops a rewind still waiting in ``amb_oe_accept``, but one already on
``acc_rewind_*`` in the cycle of OPEN belongs to the old connection, so ``amb_oe_conn``
ignores a rewind of a connection that is CLOSED or in SYN_SENT. Sending the SYN moves SND.MAX to ISS + 1. A data frame event moves SND.PTR
forward to the message's end and ``PTR.DESC`` one step only when its descriptor is still
``PTR.DESC``, so an event of a message removed in the same cycle moves neither. SND.MAX
follows every data frame event. A rewind moves ``PTR.DESC`` to ``acc_rewind_desc`` when
SND.PTR is at or beyond the new SND.NXT, because every descriptor from ``PTR.DESC`` to the
tail is then removed or already sent. A data frame event that meets a rewind of its
connection at or before the frame's first sequence number is dropped whole, because that
frame leaves poisoned. It moves nothing and clears no owed flag. A frame end poisoned for
an underrun or a sum mismatch takes SND.PTR back when its sequence number is at or after
SND.UNA (after that cycle's segment event), before SND.NXT and before SND.PTR.

The walker's head moves by at most one descriptor a cycle, so we keep last cycle's
``acc_head`` and, when it equalled ``PTR.DESC`` and has moved since, take the new head as
``PTR.DESC`` before the cycle's events. That descriptor has been freed and may be reused by
the next admission. The comparison is of positions, so in a full ring whose messages have
all been sent, ``PTR.DESC`` (the tail, at the head's index with the other wrap bit) is not
taken for the head when the head's report is taken.

The retransmission timer runs while SND.UNA is before SND.MAX, and the persist timer while
nothing is in flight, SND.PTR is before SND.NXT in a state that sends data and the message
at SND.PTR does not fit the window (it ends after SND.UNA + SND.WND). With nothing in flight
SND.PTR equals SND.MAX, so the test needs the length of the message at SND.MAX, and that
message changes only when SND.MAX moves or a rewind removes it. We keep per connection
``MAX.DESC``, the descriptor that holds or will hold the message at SND.MAX, and the bytes
from SND.MAX to the end of that message, or the fact that we do not know them.

``MAX.DESC`` is ``acc_head`` at OPEN, the position after the frame's when a data frame event
moves SND.MAX, and ``acc_rewind_desc`` for a rewind at or before SND.MAX. The length is
dropped whenever SND.MAX takes a value, by a rewind at or before SND.MAX (which removes the
message there) and when the connection leaves the states that send data. It is learned in
two ways:

- An admission whose first sequence number is SND.MAX (``acc_adm_write``, every admission,
  also one removed in its own cycle) gives its length in that cycle, and the timer test of
  that cycle already uses it.
- Otherwise by the persist look-up below, which every connection in a state that sends data
  with SND.MAX before SND.NXT and no length asks for.

Persist look-up
^^^^^^^^^^^^^^^

Live messages of a connection sit in its ring in sequence order, and a removed message
keeps its place until its report is taken. So the message at SND.MAX is the first live
descriptor from ``MAX.DESC`` on, however many removed descriptors lie before it, and the
look-up finds it in a fixed number of cycles from the live flops instead of stepping over
the removed ones:

- ``amb_oe_conn`` raises ``con_look_valid`` with the connection and ``MAX.DESC`` as
  ``con_look_desc``. A request can leave in every cycle.
- ``amb_oe_accept`` answers exactly 3 cycles later, in request order, with
  ``acc_look_found`` and ``acc_look_desc``: the first descriptor from ``con_look_desc`` on
  and before the connection's ring tail, in ring order, that is live, with the
  descriptors and the tail as they stand after the events of the request cycle. It finds
  it with a masked search of the 1,024 live flops, pipelined over its two stages.
- ``amb_oe_conn`` reads the message lengths RAM at the answer's index in a cycle without an
  admission write. Every admission writes that RAM at its descriptor with bits 20:0 of its
  first sequence number and its length. A message that holds SND.MAX gives the length
  from SND.MAX to its end.

A frame event that moves SND.MAX asks at once, ahead of every other request, so the
length of the next message, when it has been admitted, is known at most 16 cycles after
the frame event, whatever the other connections and the message port do. That frame's
data is then still in flight, so its acknowledgement cannot be applied so soon. When a
rewind of the connection waits or arrives in those cycles, the answer is discarded and
the connection asks again round robin once the rewind has arrived. Other requests (a
connection whose length was dropped by a rewind that met an admission at its new
SND.MAX) are taken round robin. An answer is discarded when its connection's length
was dropped or set after the request, and a connection that finds no live descriptor
asks again.

A rewind reaches ``amb_oe_conn`` up to 17 cycles after ``amb_oe_accept`` applied it, and in
those cycles SND.MAX and ``MAX.DESC`` still describe messages that are gone, while new
admissions may already reuse their sequence numbers. A connection therefore sends no
request while ``acc_rewind_wait`` is high for it or its rewind is on ``acc_rewind_*``, and
an answer that returns in such a cycle is discarded. The rewind then drops the length and
sets ``MAX.DESC`` afresh.

While the length is not known the persist timer is not armed. A rewind at or before
SND.MAX leaves no message beyond it, and the next admission there gives its length
directly.

The walker frees a descriptor once its message is acknowledged or removed and its report
taken. ``MAX.DESC`` follows the head off a freed descriptor as ``PTR.DESC`` does, so a
look-up never starts behind the head, and an answer to a request from the freed position
is discarded. Bits 20:0 are enough to place a message against
SND.MAX, because the answer lies at or after the message at SND.MAX and everything between
is still in the TX buffer, at most 2^16 bytes. A difference SND.MAX - SEQ taken mod 2^21 at
or above 2^20 would mean a live message that starts after SND.MAX, and one that ends at or
before SND.MAX would mean a live message between ``MAX.DESC`` and the message at SND.MAX.
The checker asserts that neither happens for an answer that is not discarded, and such
an answer changes nothing.

For example, with SND.WND 1,000 a 600-byte message with a second one of 600 bytes behind it
never arms the timer. The first is known from its admission. The second is looked up while
the first is in flight, also with any number of cancelled messages between the two, and
arms the timer only if the window left after the first one's acknowledgement is below 600.

The timer follows the state one cycle late. A timer expires on the first tick after its
count has reached zero, and the scanner takes the expiry within 16 cycles. An expiry that meets any other event of its connection
in a cycle waits for the scanner's next visit. On that visit
it is taken after the cycle's other events unless an acknowledgement of that cycle moved
SND.UNA or the connection was aborted, so an expiry is taken at most 33 cycles after its
tick, also with a tick every cycle. The retry limit is checked at the timeout,
and a timeout with the retry count at ``RETRY_LIMIT`` aborts, so ``RETRY_LIMIT`` resends
happen first. That timeout is not counted in ``RTO``.

The duplicate count goes back to zero on a new acknowledgement and on an acknowledgement
equal to SND.UNA that is not a duplicate. A segment with a FIN that is not taken owes an
acknowledgement. Every segment we send clears an owed acknowledgement and window update, and
only an ACK frame clears an owed duplicate acknowledgement. A flag raised in the cycle that
a transmit event arrives is kept, because the frame's header was formed before it. Only an
owed RST survives the move to CLOSED, and OPEN clears it.

A data frame can still fail to reach the peer, so we keep per connection the acknowledgement
and window update flags that its transmit event cleared. Only one frame is on the wire at a
time, and its end comes before the next transmit event. A frame end of the connection drops
the record, and when the end is poisoned the recorded flags are owed again. A gate reject
that matches a queue entry (``acc_reject_valid``) owes an acknowledgement on the entry's
connection, also when the reject does not rewind. Both are taken only on a synchronized
connection. A control frame never leaves poisoned, so its transmit event records nothing.

The connection unit takes these inputs beside those named in the tables of other units:
``or_mdesc_log2`` to step ``PTR.DESC`` around its ring, ``acc_head`` for a go-back and OPEN,
``acc_adm_write``, ``acc_adm_conn``, ``acc_adm_desc``, ``acc_adm_seq``, ``acc_adm_len`` and
``acc_look_*`` for the persist timer, ``acc_rewind_wait`` to hold a look-up while a rewind
waits, ``acc_reject_valid`` and ``acc_reject_conn``, and every field of ``rcv_ev_*``,
``sch_ev_*`` and ``otx_end_*``.

``amb_oe_sched`` outputs
~~~~~~~~~~~~~~~~~~~~~~~~

===================================================  ==========  =================================================
Signal                                               Width       Meaning
===================================================  ==========  =================================================
``sch_frm_valid``                                    1           a frame is chosen, edge n + 2 at best
``sch_frm_kind``, ``sch_frm_conn``                   4, 4        frame kind, connection
``sch_frm_seq``, ``sch_frm_ack``, ``sch_frm_wnd``,   32,32,16,6  header fields as they stand now
``sch_frm_flags``
``sch_frm_desc``, ``sch_frm_len``, ``sch_frm_sum``,  10,11,16,   data frames: descriptor, payload length, sum,
``sch_frm_row``, ``sch_frm_first``                   13, 1       first row, first transmission
``sch_desc_rd``, ``sch_desc_idx``                    1, 10       descriptor read
``sch_find_valid``, ``sch_find_conn``,               1, 4, 11    a look-up: the first live descriptor of the
``sch_find_desc``                                                connection's ring from this position on
``sch_ev_valid``, ``sch_ev_conn``, ``sch_ev_kind``,  1,4,4,      transmit event to ``amb_oe_conn``: a frame chosen
``sch_ev_seq``, ``sch_ev_len``, ``sch_ev_desc``,     32,11,11,1  or a skip of ``PTR.DESC`` (``desc`` a position)
``sch_ev_skip``
``sch_ev_jump``, ``sch_ev_to``                       1, 11       with a skip: ``PTR.DESC`` moves to ``to`` rather
                                                                 than to the position after ``desc``
===================================================  ==========  =================================================

``sch_frm_valid`` is high for one cycle, and a frame is chosen only in a cycle where
``otx_idle`` is high and ``sch_frm_valid`` is low, so ``amb_oe_tx`` must hold ``otx_idle``
low from the cycle after ``sch_frm_valid`` until it can take the next frame. A raw frame has
connection 0 and ``sch_frm_len`` set to ``or_raw_len``, and is chosen once for each rise of
``or_raw_pending``. A SYN has acknowledgement number 0. Within one connection, class 3 sends
an RST first, then a SYN, a FIN, a probe and an ACK, and one ACK settles an owed
acknowledgement, duplicate acknowledgement and window update together.

The admission queue holds 16 messages, and an admission that finds it full goes to the
backlog class.

``WAIT_BOUND`` is kept by 33 wait counters of 12 bits. Wait c is class 2 of connection c,
wait 16 + c is class 3 of connection c, and wait 32 is the raw frame. A counter runs only
in cycles in which its class could be chosen, so it holds still while its connection is
stale. A class 1 frame clears the class 2 wait of its connection because both send at
SND.PTR, and so does a descriptor read that returns a live message that cannot be sent
yet, or a look-up that finds no live descriptor. A running persist timer of the connection
(``con_persist``) holds the wait at zero too, because the message at SND.PTR then lies
outside the window with nothing in flight. A connection stuck on a closed window
therefore never counts for long. A counter that
passes ``or_wait_bound`` sets its wait's late flag, and a late wait enters the late queue
at the next edge, lowest number first when several are late together. Each wait is queued
at most once, so the queue has 33 entries.

A class 2 wait also holds at zero while the message at SND.PTR has its class 1 turn
ahead, because class 1 will send it in admission order at line rate. Two registers per
connection track this:

=================  =====  ============================================================
Register           Width  Meaning
=================  =====  ============================================================
``turn_count``     5      live admission queue entries of the connection
``turn_missed``    1      an entry left the queue unsent, or a rewind emptied it, since
                          SND.PTR last reached SND.NXT
=================  =====  ============================================================

The turn is ahead while ``turn_count`` is not zero, ``turn_missed`` is clear and SND.PTR is
not before SND.MAX, so a resend always counts. An admission counts up, a live head that
leaves counts down, and a rewind clears the count and sets ``turn_missed``. A head that
leaves unsent sets ``turn_missed`` when it is at SND.PTR or when its connection has no turn
ahead. A head that fails only because an earlier message of its connection overflowed the
queue leaves the flag clear. Class 2 sends that earlier message in its round robin, and
its wait starts once the connection has no entry left. ``turn_missed`` clears when SND.PTR
is not before SND.NXT on a connection that is not stale. Every input of the condition is a
flop or a compare of ``amb_oe_conn`` flops, and it feeds only the wait counters, so it
adds nothing to the choice path.

While the late queue holds a wait, only the frame of its front can be chosen, and class 1
is held back. A class 2 front steers the descriptor reads to its connection and drops a
candidate held for another one, and a class 3 front masks the round robin to its
connection. A class 2 front whose candidate is not held is still looking for its frame,
and holds nothing back: the choice then runs in class order as if no wait were late, with
no class 2 candidate of another connection, since the reads serve the front. Once its
candidate is held, only that frame can be chosen. So a connection still looking for its
frame never holds the wire while other frames are due, and the frames that go ahead of it
are those chosen while its reads and look-up are in flight, usually one, since they take
about 14 cycles and the shortest frame 21. The front leaves the queue one cycle after its late flag clears, and nothing
is chosen in that cycle. A queued wait that is not at the front is not cleared when
nothing is due, which keeps its place until its turn. The queue front, the late flags and the
candidate's state are flops, so the choice gains only a mask ahead of each round robin pick
and no search.

For example, with ``WAIT_BOUND`` at 100 and six connections sending 8-byte messages back to
back, each connection sends about every 130 cycles. Its waiting messages are first
transmissions with entries in the admission queue, so no class 2 wait counts. An ACK owed on a seventh connection
passes the bound 101 cycles after it became owed and leaves right after the frame on the
wire. If one of the six connections has a frame poisoned, its resend counts from the
poisoned frame's end and goes the same way, and the connection's later messages, which
fail at their turns behind it, count as class 2 until its backlog is empty.

``sch_ev_*`` is registered in the same cycle as ``sch_frm_*`` for every frame but a raw one.
``sch_ev_seq`` and ``sch_ev_len`` are the frame's sequence number and payload length (0 for
control segments), and ``sch_ev_desc`` is the data frame's descriptor. A skip has
``sch_ev_skip`` set, ``sch_ev_kind`` NONE and the skipped descriptor in ``sch_ev_desc``, and
never meets a frame event. ``sch_ev_jump`` and ``sch_ev_to`` are read only with a skip.

A connection's state is not used in the cycle that a transmit
event of ours or an ``acc_rewind_valid`` on it is pending, because ``amb_oe_conn`` has not yet
applied it, nor while ``acc_rewind_wait`` is high, because SND.NXT has moved back and SND.PTR
has not. A rewind also takes the connection's entries out of the admission queue, so
they go to the backlog class and are read again before they are sent. A FIN waits while
``acc_group_open`` is high.

Backlog reads
^^^^^^^^^^^^^

At most one descriptor read or look-up is in flight. A connection with backlog that is not
stale is picked round robin (only the front's connection while a class 2 wait is the late
front), and its descriptor at ``PTR.DESC`` is read: ``sch_desc_rd``, answered exactly two
cycles later on ``acc_desc_*``. The answer is used only while the read is current: nothing
made the connection stale since the read left, it is in a state that sends data, and
``PTR.DESC`` still equals the position read. A current answer ends in one of four ways:

- Live, ending after SND.UNA, ready, inside the window and not gated: the candidate is held
  for class 2 until it is sent, stops being current or no longer fits.
- Live and ending after SND.UNA but not sendable: nothing is held, and the connection's
  class 2 wait clears.
- Live and ending at or before SND.UNA (acknowledged after a go-back): a skip to the next
  position.
- Not live (removed, or freed meanwhile): a look-up from that position on ``sch_find_*``,
  also when ``PTR.DESC`` no longer equals it. ``amb_oe_accept`` answers exactly 3 cycles
  later on ``acc_find_*`` with the first live descriptor from that position on and before
  the ring tail, found in the live flops as the persist look-up finds its answer. A found
  descriptor gives a skip with ``sch_ev_jump`` set, the read position in ``sch_ev_desc`` and
  the found one in ``sch_ev_to``, unless the connection went stale or left the states that
  send data in the meantime. No descriptor found counts as an answer that is not sendable
  while the look-up is current.

The connection's next read is then of the found descriptor, so the message at SND.PTR is
found with two reads and one look-up, about 14 cycles, however many removed descriptors lie
before it. The descriptors that the skip passes were not live when the look-up searched, and
none of them can be live again before the walker frees it, because admissions land only at
the ring tail, beyond the found one. The walker frees removed descriptors one at a time as
their reports are taken, and ``PTR.DESC`` follows its head, so over a long run it moves
during nearly every read and look-up. ``amb_oe_conn`` therefore applies a jump wherever
``PTR.DESC`` lies in the passed span, and drops it only when ``PTR.DESC`` has left the span
(a rewind to the ring tail, a go-back behind it, or the head past the found descriptor).
The span test compares positions, which repeat every two laps of the region. The walker
frees at most one descriptor of a connection every 2 cycles, about 4 between a read and its
jump, so from a region of 8 descriptors up the read position, ``PTR.DESC`` and the found
descriptor lie within one lap and the test is exact. A smaller region keeps the rule that
``PTR.DESC`` must still be at the read position, and its runs are short. A rewind puts
``PTR.DESC`` at the ring tail, beyond every run, so a jump never applies in a cycle whose
rewind moved ``PTR.DESC``.
A skip is not sent in a cycle that chooses a frame, and the connection is then read again. Acknowledged
descriptors are passed one read each, because they are live. The walker frees them as
their reports are taken, and ``PTR.DESC`` then follows the head past them.

The gate hold (see Gate hold under ``amb_oe_accept``) is checked with SND.PTR for class 1
and for the choice of a backlog connection, since both send at SND.PTR, and with the read
sequence number for the class 2 frame itself. A head held this way goes to the backlog
class like any other head that fails at a boundary. The compare runs per connection on
flops, in parallel with the rest of the choice, so class 1 keeps its latency.

``amb_oe_tx`` outputs
~~~~~~~~~~~~~~~~~~~~~

===========================================  ======  ==============================================
Signal                                       Width   Meaning
===========================================  ======  ==============================================
``xgmii_txd``, ``xgmii_txc``                 32, 4   port
``otx_idle``                                 1       a frame may be chosen this cycle
``otx_txb_rd``, ``otx_txb_row``              1, 13   TX buffer read
``otx_wire_valid``, ``otx_wire_desc``        1, 10   a data frame of this descriptor is on the wire
``otx_raw_pop``                              1       the raw FIFO's head word is taken at this edge
``otx_end_valid``                            1       a frame's last FCS byte has left
``otx_end_conn``, ``otx_end_kind``           4, 4    with ``otx_end_valid``
``otx_end_desc``, ``otx_end_seq``            10, 32  data descriptor, sequence number
``otx_end_poison``                           3       poison reason, 0 for a good FCS
``otx_end_first``                            1       ``sch_frm_first`` of the frame
``otx_timeout_valid``, ``otx_timeout_desc``  1, 10   a frame reached ``MAX_FRAME`` unresolved
``otx_ev_frames``, ``otx_ev_data``,          1 each  counter pulses with ``otx_end_valid``: every
``otx_ev_resend``, ``otx_ev_control``,               frame, data frames with and without
``otx_ev_raw``, ``otx_ev_poisoned``                  ``first``, kinds ACK to RST, raw, poisoned
===========================================  ======  ==============================================

``amb_oe_tx`` drives XGMII itself. We do not reuse ``amb_tx_mac``, because it caps a held
frame at a fixed 1,518 bytes where this engine ends it at the ``MAX_FRAME`` register and
must report the timeout and the poison reason, and it fetches host frames from its own
buffer over the table bus rather than from the raw FIFO.

Besides the scheduler's command, the unit reads the connection's entry fields
(``or_peer_mac``, ``or_peer_ip``, ``or_peer_port``, ``or_local_port``, ``or_vlan_en``,
``or_tci`` and ``or_txb_log2``) and ``or_local_mac``, ``or_local_ip``, ``or_mss``,
``or_max_frame`` and ``or_raw_len``, all captured when the command is taken. A message's
rows wrap inside its connection's TX buffer region, which is why ``or_txb_log2`` is needed.
``sch_frm_len`` and ``sch_frm_sum`` count only for kinds DATA and RESEND, and kind SYN gets
data offset 6 and the MSS option. The flags are sent as given.

The timing below counts from edge t, the edge at which ``sch_frm_valid`` and ``otx_idle``
are both high and the command is taken (t = n + 3 in the cut-through budget).

========================  =====================================================================
Event                     Edge
========================  =====================================================================
``otx_idle`` falls        t. It rises with the word that holds /T/ when /T/ is in lane 0 and
                          one edge later otherwise, so a command taken two edges after the
                          rise gives the shortest gap (12 to 15 bytes). The scheduler never
                          raises ``sch_frm_valid`` in two cycles in a row.
/S/ in ``xgmii_txd``      t + 1, then the preamble word, then frame word k at t + 3 + k
``otx_wire_valid`` high   t up to the edge that registers the FCS decision
``otx_txb_rd`` for row r  t + 9 + 2r, or t + 10 + 2r behind a VLAN tag. A cut-through row must
                          be complete by the edge after that, three cycles after its payload
                          deadline. ``acc_txb_rdata`` is taken 2 or 3 cycles later into a
                          two-row queue
``otx_raw_pop``           high in the cycles ending at t + 2 to t + 1 + ceil(``or_raw_len``/4),
                          one head word taken at each of those edges, so ``amb_oe_regs`` must
                          show the next word in the following cycle
FCS decision              at the edge that registers the word where the content ends. The
                          word goes out one edge later with the FCS from its end lane
========================  =====================================================================

At the decision, ``acc_wire_hold`` and ``acc_wire_poison`` are sampled. For a data frame whose
content (packet and padding to 60 bytes) ends with ``acc_wire_hold`` high, the words that
follow are zero, and the decision is taken again at each word. The first word seen with
``acc_wire_hold`` low carries the whole FCS from lane 0, so a hold that falls at edge m
starts the FCS on ``xgmii_txd`` at edge m + 2. A frame still held when its content reaches
``MAX_FRAME`` - 4 bytes ends there, or at once when the packet alone is that long, with a
poisoned FCS and ``otx_timeout_valid`` registered with the decision, one edge before the FCS
word leaves. The FCS is poisoned whenever the sampled ``acc_wire_poison`` is not 0, and
``otx_end_poison`` carries that reason, or ``POISON_TIMEOUT`` for a timeout when it is 0.
Frames of other kinds never hold and never poison.

The unit also takes ``con_abort_valid`` and ``con_abort_conn`` from ``amb_oe_conn``, because
``acc_wire_poison`` shows an abort only two cycles after ``con_abort_valid``. A data frame of
the aborted connection is poisoned when the abort comes at any edge from its take up to and
including its FCS decision. A held frame then ends at once, as if the hold had fallen, and
``otx_end_poison`` is ``POISON_ABORT`` unless ``acc_wire_poison`` already gave a reason.

``otx_end_valid`` and the ``otx_ev_*`` pulses are registered with the word that carries the
last FCS byte. That is the /T/ word, or the word before it when /T/ is in lane 0.

Unit boundaries
---------------

No output of an engine unit has a combinational path from an input of the same unit.
``make elab`` checks this, as for the other blocks, and the table of exceptions is empty.
