Amber order-entry engine interface specification
================================================

The Amber order-entry engine keeps up to 16 TCP connections from the chip to an
exchange's order gateways over one 10GBASE-R port pair. Order sources hand it messages on
the message port, and it sends each message as one TCP segment, cut-through, so the
segment's /S/ leaves four cycles after the message's first beat. A source may start a
message before it has decided that the message must go, and decides later with a resolve
beat. A committed message stays in the byte stream, and a cancelled one leaves with a
corrupted FCS and gives its sequence numbers back. The engine retransmits, follows the
peer's receive window, acknowledges, and delivers received data in order to an on-chip
consumer. The host opens and closes connections and reads every counter through APB.

This document is what a verifier needs to predict what is seen at the ports. It is
written against the shipped sizes in ``rtl/include/amb_oe_defs.vh`` and the register map
in ``rtl/include/amb_oe_regmap.vh``. Sequence numbers are 32-bit and compared modulo
2^32 (``a < b`` means ``(b - a) mod 2^32`` is between 1 and 2^31 - 1).

Ports
-----

Every port is synchronous to ``clk`` except ``rst_n``. A transfer happens at the rising
edge where its qualifiers are high, and "edge n" below names that edge.

=====================  ===  =====  ==================================================================
Port                   Dir  Width  Description
=====================  ===  =====  ==================================================================
``clk``                in   1      312.5 MHz clock
``rst_n``              in   1      asynchronous active-low reset
``xgmii_rxd/rxc``      in   32, 4  receive data and control from the network, lane 0 (bits 7:0) first
``xgmii_txd/txc``      out  32, 4  transmit data and control toward the network
``psel``, ``penable``  in   1      APB control
``pwrite``             in   1      APB write
``paddr``              in   16     APB byte address, bits 1:0 ignored
``pwdata``             in   32     APB write data
``prdata``             out  32     APB read data
``pready``             out  1      APB ready
``pslverr``            out  1      APB error, a refused command or a write to a read-only register
``msg_valid``          in   1      message beat valid
``msg_first``          in   1      the beat is a message's first beat
``msg_ready``          out  1      first beats are taken, see Message port
``msg_data``           in   32     payload word, payload byte 4k+i in lane i (bits 8i+7:8i)
``msg_conn``           in   4      connection, first beat only
``msg_len``            in   11     payload length in bytes, first beat only
``msg_tag``            in   16     source's tag, returned in the report, first beat only
``msg_spec``           in   1      speculative, first beat only
``msg_group``          in   4      speculation group, first beat only, used when ``msg_spec``
``msg_sum_valid``      in   1      ``msg_sum`` is supplied, first beat only
``msg_sum``            in   16     ones'-complement sum of the payload, first beat only
``res_valid``          in   1      resolve beat
``res_group``          in   4      group resolved
``res_commit``         in   1      1 commits the group, 0 cancels it
``rep_valid``          out  1      report valid
``rep_ready``          in   1      report taken
``rep_conn``           out  4      connection of the reported message
``rep_tag``            out  16     tag of the reported message
``rep_reason``         out  4      final reason, see Reports
``gate_rej_valid``     in   1      reject from the Amber risk gate's ``rej_*`` port
``gate_rej_session``   in   5      gate session of the rejected frame
``gate_rej_tcp``       in   1      the rejected frame was TCP, rejects with 0 are ignored
``gate_rej_seq``       in   32     TCP sequence number of the rejected frame
``cons_valid``         out  1      consumer beat valid
``cons_ready``         in   1      consumer beat taken
``cons_conn``          out  4      connection of the burst
``cons_data``          out  32     received bytes, first byte in lane 0
``cons_bytes``         out  3      valid bytes in the beat from lane 0, 0 on an end-of-stream beat
``cons_last``          out  1      last beat of a segment's burst
``cons_eos``           out  1      end-of-stream beat, the peer's FIN
``irq``                out  1      interrupt, high while an unmasked cause is pending
=====================  ===  =====  ==================================================================

Reset and initialization
------------------------

``rst_n`` resets the whole engine, which is one clock domain. It passes through the reset
synchronizer, so the engine leaves reset on the second edge after ``rst_n`` rises. Every
register takes its reset value, every connection is CLOSED with the equal-split regions,
and every counter is zero. RAM contents are not reset, and no RAM word is read before it
has been written, so the stores need no sweep. ``STATUS.INIT_DONE`` is set at most 1,100
cycles after reset (a few cycles in this design).

APB works from the first cycle after reset. Until ``INIT_DONE`` the datapath ports take
nothing: ``msg_ready`` is low, resolve beats and gate rejects are ignored, received frames
are dropped (counted in ``RX_MAC_FAIL``), ``rep_valid`` and ``cons_valid`` are low and
``xgmii_txd`` carries idles. A reset in mid-traffic ends every frame on the transmit port
at once (the next word is idle), and the peer sees a truncated frame with a bad FCS.

Message port
------------

A message is a first beat (``msg_valid`` and ``msg_first``), which carries the connection,
length, tag, speculative flag, group and optional sum, followed by exactly
ceil(``msg_len``/4) payload beats (``msg_valid`` high, ``msg_first`` low), one word a cycle
at most. Bytes of the last word past the length are ignored. ``msg_ready`` qualifies first
beats only. A first beat is taken at an edge where ``msg_valid``, ``msg_first`` and
``msg_ready`` are high, and payload beats are always taken. The source may send the next
first beat in the cycle after a message's last payload beat.

``msg_ready`` is low only during initialization and while the queue of drop reports has
no room, so it does not wait on the transmitter, the buffers or the host.

Admission
~~~~~~~~~

Every first beat that is taken is admitted or dropped at once. The checks run in this
order and the first that fails gives the drop reason:

==================  ==================================================================================
Reason              Condition
==================  ==================================================================================
``DROP_STATE``      the connection is not ESTABLISHED or CLOSE_WAIT
``DROP_LENGTH``     ``msg_len`` is 0 or over the connection's send limit, min(1,460, peer MSS)
``DROP_SPEC_BUSY``  a group is open on the connection and the message is not speculative in that group
``DROP_DESC``       the connection's message descriptor region is full
``DROP_BUFFER``     the connection's transmit buffer region lacks ceil(``msg_len``/8) free rows
==================  ==================================================================================

A dropped message gets one report with its reason on the report port, ahead of any
report of a later event, and its payload beats are ignored. An admitted message takes the
sequence numbers SND.NXT to SND.NXT + ``msg_len`` - 1 and moves SND.NXT past them. A
message is sent whole as one segment, never split or merged.

Cut-through and the payload deadline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A message with ``msg_sum_valid`` is cut-through: its frame may start before its payload has
arrived. Payload word k (from 0) of a message whose first beat is taken at edge n must be
taken by edge n + 1 + k + 8 (``AMB_OE_MSG_SLACK``). A word taken later, or a payload whose
ones'-complement sum differs from ``msg_sum``, makes the frame on the wire leave poisoned
(``UNDERRUN`` or ``SUM_MISMATCH`` counted) if the frame has started, and the message stays
in the stream: it is resent from the buffer with the computed sum. A frame built with the
supplied sum leaves poisoned for a wrong sum whenever the difference is found, also when
the frame starts after the message is whole. A first beat that
arrives before the previous message's last payload beat ends that message early: its
missing bytes are zero and it counts as an underrun.

A message without ``msg_sum_valid``, and every host message, is sent only after its last
payload word has been written and its sum computed.

The sum is the 16-bit ones'-complement sum of the payload taken as big-endian 16-bit
words, with a zero byte after an odd last byte, as in the TCP checksum. 0xFFFF and 0x0000
are both accepted as a zero sum.

Latency
~~~~~~~

When the transmitter is idle, the connection has no backlog (SND.PTR is at the message),
the peer's window admits the message and no other class is due, a cut-through message
whose first beat is taken at edge n has its /S/ on ``xgmii_txd`` after edge n + 4.

Speculative messages and resolves
---------------------------------

A speculative message (``msg_spec``) belongs to group ``msg_group``. Admitting it opens the
group on its connection. At most one group is open on a connection. A resolve beat at edge
n covers every message of its group admitted at edge n or earlier, on every connection,
whether it is arriving, waiting, on the wire or already sent, and closes the group on
those connections. A resolve is not remembered: a message of the group admitted after
edge n opens the group again and waits for a new resolve. A resolve that covers no
message changes nothing.

A commit makes the messages ordinary committed messages. A cancel removes them: on each
connection, SND.NXT goes back to the first sequence number of the group's messages there,
each message gets the report ``CANCELLED`` and ``CANCELLED`` counts it, and SND.PTR and SND.MAX
come back to SND.NXT if they were beyond it. Messages admitted later reuse those sequence
numbers. A removed message never starts on the wire after the cancel has been applied, and
a frame of it that has started leaves poisoned.

The frame of an unresolved message is sent with its IPv4 packet and its normal padding
and then padded with zero bytes until the group resolves. On a commit the FCS follows,
good. On a cancel it follows poisoned. A frame that reaches ``MAX_FRAME`` bytes (counted from
the destination address through the FCS) unresolved is sent poisoned, and its group is
cancelled with reason ``RESOLVE_TIMEOUT`` on every connection (counted in
``RESOLVE_TIMEOUT``, once per message). A cancel or commit in the cycle that a frame of
the group reaches ``MAX_FRAME`` is applied first. The timeout covers every message of the
group admitted at edge n or earlier, where the frame's FCS starts after edge n + 1.

A resolve at edge n is applied to a frame on the wire so that the FCS reflects it when the
FCS starts after edge n + 3 or later. A frame of a cancelled message may still start if
its /S/ is on ``xgmii_txd`` in the cycle after edge n + 3 or earlier, and then leaves
poisoned. The stream seen by the peer is the same either way.

Reports
-------

Every admitted message ends with exactly one final report, and every dropped message
with one drop report. Source messages report on the ``rep_*`` port, host messages into the
host report queue (see Host messages).

=====================  ========  ==============================================================
Reason                 Encoding  The message
=====================  ========  ==============================================================
``ACKED``              0         was acknowledged whole by the peer
``CANCELLED``          1         was removed by a cancel of its group
``RESOLVE_TIMEOUT``    2         was removed because a frame of its group reached ``MAX_FRAME``
``GATE_REJECTED``      3         was rejected by the gate (see Gate rejects)
``BEHIND_REJECT``      4         was admitted after a gate-rejected message on its connection
``ABORTED``            5         was outstanding when its connection was aborted
The five drop reasons  8 to 12   was dropped at its first beat, see Admission
=====================  ========  ==============================================================

A message's final reason is fixed by the first event that ends it, and later events
change nothing. Reports of one connection's admitted messages come out in admission
order, and a drop report comes before the reports of messages admitted after it.
Connections are served round robin. A report is held stable on the port until it is
taken. A message's descriptor and buffer rows are freed only when its report is taken, so
a consumer that holds ``rep_ready`` low holds back room, and admissions then drop with
``DROP_DESC`` or ``DROP_BUFFER``. No report is ever lost.

The drop report queue holds 4 reports. ``msg_ready`` goes low in the cycle after a drop
leaves it with fewer than 2 free places and comes back when 2 are free.

Gate rejects
------------

When the Amber risk gate sits on the transmit path, its ``rej_*`` port is wired to the
``gate_rej_*`` inputs. ``CTRL.GATE_ENABLE`` turns the input on. With it off the inputs are
ignored and no frame is queued.

With the gate enabled the engine keeps a queue of its data frames (first transmissions and
resends) in send order. An entry holds the connection's gate session, the frame's sequence
number, whether the frame left with a good FCS, whether it was the message's first frame
to leave with a good FCS, and whether the message is still live. An entry is added when
the frame's last FCS byte leaves and leaves the queue ``GATE_WINDOW`` cycles later. A
reject (``gate_rej_valid`` with ``gate_rej_tcp``) is matched to the oldest entry in the queue
with its session and sequence number. The queue holds 16 frames, which covers the largest
``GATE_WINDOW`` of 255 cycles at the shortest data frame.

Only a match to an entry that was the message's first good frame, with the message still
live, rewinds. It counts ``GATE_REJECT``. A matched entry is closed, so it takes one reject
at most. The rejected message and every message admitted
after it on the connection are removed: SND.NXT goes back to the rejected message's
first sequence number, SND.PTR and SND.MAX follow as for a cancel, the rejected message
gets ``GATE_REJECTED`` and the later live ones ``BEHIND_REJECT``, and an open group on the
connection ends as cancelled. A frame of a removed message that is on the wire leaves
poisoned. A reject that matches a resend, a frame the engine poisoned itself, a removed
message, or no entry at all is counted in ``GATE_IGNORED`` and changes nothing.

A frame that left poisoned never reached the gate's sequence state, so the gate takes the
message's next good frame as new, and that frame is the one whose reject counts.

Every reject must match the frame it belongs to, and the gate may or may not reject a
frame that the engine poisoned. So a data frame does not start while an open queue entry
of its connection has a sequence number at or after the frame's own. A resend, or a new
message that reuses sequence numbers after a rewind, then waits at most ``GATE_WINDOW``
cycles, and every reject matches exactly one entry. Without this rule a rejected
retransmission of a message whose first good frame is still queued would match that
first frame and remove a message the peer already holds (found by the message model, see
Protocol models).

Consumer port
-------------

Received data is delivered in order and exactly once per connection, one committed
segment as one burst of beats on one ``cons_conn``. Every beat but the last carries 4
bytes. The last beat has ``cons_last`` and carries 1 to 4 bytes. A peer FIN is delivered,
once it is in order, as a burst of one beat with ``cons_eos``, ``cons_last`` and
``cons_bytes`` 0, after the data before it. Bursts of different connections are taken
round robin and never interleave, and the connection of the next burst is chosen while
the current burst waits on the port. Once ``cons_valid`` is high, it and the beat stay
until ``cons_ready`` takes it. A consumer that is always ready takes 4 bytes a cycle.

Only data of frames that passed every receive check is delivered.

Transmitted frames
------------------

Every frame starts with /S/ in lane 0, six preamble bytes and the SFD, and ends with the
FCS and /T/. Between frames at least 12 bytes of idle, the /T/ included, go out, and at
most 15, so /S/ stays in lane 0. Frames are built as follows.

===========================  ===================================================================
Field                        Value
===========================  ===================================================================
Destination, source address  the entry's peer MAC, ``LOCAL_MAC``
802.1Q tag                   0x8100 and the entry's TCI, when the entry's ``VLAN_EN`` is set
EtherType                    0x0800
IPv4 header                  version 4, IHL 5, TOS 0, total length, identification 0, DF set,
                             TTL 64, protocol 6, header checksum, ``LOCAL_IP``, the peer address
TCP header                   local port, peer port, sequence number, acknowledgement number
                             RCV.NXT, data offset 5 (6 on SYN), flags, window RCV.WND, checksum,
                             urgent pointer 0
SYN option                   MSS (kind 2, length 4) with the ``MSS`` register
Padding                      zero bytes up to 60 bytes before the FCS
===========================  ===================================================================

=================  ========  =====================================
Segment            Flags     Sequence number
=================  ========  =====================================
data, first        ACK, PSH  the message's first sequence number
data, resend       ACK, PSH  the message's first sequence number
acknowledgement    ACK       SND.PTR
window update      ACK       SND.PTR
zero-window probe  ACK       SND.NXT - 1
SYN                SYN       ISS, acknowledgement number 0
FIN                FIN, ACK  SND.NXT, the end of the admitted data
RST                RST, ACK  SND.MAX
=================  ========  =====================================

The acknowledgement number and window are RCV.NXT and RCV.WND as they stand when the
frame's header is formed, so every segment that reaches the peer settles any
acknowledgement or window update owed on its connection. A frame that leaves poisoned
settles nothing, so what it settled is owed again at its end, and when a gate reject of a
frame arrives an acknowledgement is owed on that frame's connection. The TCP checksum of a data segment uses the supplied sum on a
first transmission of a cut-through message and the computed sum otherwise.

A poisoned frame has the FCS of its bytes inverted (XOR 0xFFFFFFFF). A frame is poisoned
for a cancel, a resolve timeout, a gate-rejected or otherwise removed message, an underrun,
a sum mismatch, or an abort of its connection while it is on the wire. A data frame is
also poisoned when its message is acknowledged and its report is taken (for a host
message, queued) while the frame is on the wire, as can happen to a resend. As for a
resolve, a report taken at edge n poisons the frame when its FCS starts after edge n + 3
or later, whether or not a new message has taken the descriptor since.

Scheduling
~~~~~~~~~~

At every frame boundary the engine chooses one frame, in this order:

1. A first transmission: the oldest admitted message, across connections, that is
   at its connection's SND.PTR, has never been sent, is ready (cut-through, or its last word
   written), and whose end is at or before SND.UNA + SND.WND. An admitted message that
   fails one of these when its turn comes is sent later under class 2.
2. Retransmissions and backlog: a connection whose SND.PTR is before SND.NXT and whose
   message at SND.PTR is ready and inside the window sends that message. Connections are
   taken round robin.
3. Segments without data: SYN, FIN and RST due, acknowledgements owed, duplicate
   acknowledgements, window updates and zero-window probes. Connections are taken round
   robin.
4. The host's raw frames, one whole frame at a time.

A frame of class 2, 3 or 4 that has waited more than ``WAIT_BOUND`` cycles goes next,
ahead of every frame that has waited less, and such frames go in the order in which they
passed the bound. The wait is kept per connection for classes 2 and 3, and once for raw
frames. It counts the cycles in which the class has a frame due, and starts again from
zero when the class sends a frame or has none due. Class 2 has a frame due while SND.PTR
is before SND.NXT in a state that sends data and the message at SND.PTR has no class 1
turn ahead. It has one while all of these hold:

- it has never been sent (SND.PTR is at or after SND.MAX),
- a message of the connection, this one or a later one, still waits for its class 1 turn,
- since SND.PTR last reached SND.NXT, no message of the connection has failed at its turn
  and no rewind (cancel or gate reject) has taken the connection's messages out of class 1.

Class 1 holds at most 16 admitted messages, and a message admitted while 16 are held goes
to class 2. A message that then fails at its turn only because such an earlier message
of its connection has not been sent does not count as failed. Every data frame of the
connection counts as sent, and a message at SND.PTR that is found not ready, outside the
window or held for the gate (see Gate rejects) counts as none due. Class 3 has a frame due
while a segment without data is owed, and class 4 from ``RAW_TX_SEND`` until its frame is
chosen. A wait that has passed the bound keeps its place in that order until its frame is
chosen, or until its turn comes with none due. A class 2 wait holds nothing back while
the engine is still finding the message at SND.PTR, which takes a bounded time however
many removed messages lie before it, and frames chosen meanwhile go first. So no frame of
these classes waits much longer than ``WAIT_BOUND`` cycles, the frame then on the wire and
one frame for each wait that passed the bound before it. A first transmission with its class 1 turn ahead waits
for the messages admitted before it instead, and one that went to class 2 because 16 were
held waits in the class 2 round robin while later messages of its connection are held.

There is no congestion control: the peer's receive window is the only limit on sending,
and the window check applies to every data segment.

Receive
-------

Every received frame is checked in this order, and the first failure drops it and counts
its reason: the receive MAC's verdict (``RX_MAC_FAIL``); for IPv4 frames, version 4, IHL at
least 5, the header checksum (``RX_IP_CSUM``), and no fragment (MF clear and offset 0,
``RX_FRAGMENT``); for TCP, the data offset at least 5 and inside the IPv4 payload and the
total length inside the frame (``RX_MALFORMED``), and the checksum over the pseudo-header
(``RX_TCP_CSUM``). Every frame that passes the MAC counts in ``RX_FRAMES``.

An IPv4 TCP frame is matched on (source address, source port, destination port) against
the (peer address, peer port, local port) of every connection that is not CLOSED. A frame
that is not IPv4 TCP, or that matches no connection, goes whole (without its FCS) to the
raw receive FIFO when it passes the MAC check. The FIFO holds 2 KiB. A frame that does not
fit when it ends is dropped and counted in ``RX_RAW_DROP``.

A matched segment that passes every check is applied at its frame's end as one event of
its connection (see Connection events).

Receive data
~~~~~~~~~~~~

Data is taken in ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2 only, and only in order. Of a
segment's payload, the bytes from RCV.NXT up to RCV.NXT + RCV.WND (as it stood when the
segment's header arrived) are written to the connection's receive buffer, so a segment
that overlaps data already received is trimmed at its front. On a good frame RCV.NXT moves
past them, one segment descriptor is written, ``RX_SEGMENTS`` counts and an acknowledgement
is owed. On a failed frame nothing moves. A segment that starts after RCV.NXT is dropped,
counted in ``RX_OUT_OF_ORDER``, and a duplicate acknowledgement is owed. A segment whose
data lies wholly before RCV.NXT counts in ``RX_DUPLICATE`` and an acknowledgement is owed.

RCV.WND is 8 times the free rows of the connection's receive buffer region, at most
65,535, and 0 when the region's segment descriptors are all in use. A segment's rows and
descriptor are freed once its last row has been read into the delivery unit's queue of
four rows, before the consumer takes it. A segment starts on a
row boundary, so short segments use more of the window than their length. A FIN is not
taken while every segment descriptor of its connection is in use, because its
end-of-stream marker needs one, so the peer must send it again once RCV.WND has opened. A window update
is owed when RCV.WND grows from under T to at least T, where T is the smaller of the
connection's send limit and half of its receive region's bytes. Every window sent counts
the segments already written, the one that its acknowledgement covers included.

Connection events
-----------------

Every connection is in one of the states below. The host writes a connection's entry
while it is CLOSED and gives the commands of Commands.

===========  =======================================================================
State        Meaning
===========  =======================================================================
CLOSED       no traffic, the entry may be written
SYN_SENT     SYN sent after OPEN, waiting for the SYN-ACK
ESTABLISHED  messages are admitted, data is taken
FIN_WAIT_1   CLOSE given, FIN due or sent and not yet acknowledged
FIN_WAIT_2   our FIN acknowledged, waiting for the peer's FIN
CLOSING      both FINs sent, ours not yet acknowledged
TIME_WAIT    both FINs done, waiting ``TIME_WAIT`` ticks
CLOSE_WAIT   the peer's FIN taken, messages still admitted
LAST_ACK     CLOSE given after the peer's FIN, waiting for our FIN's acknowledgement
===========  =======================================================================

Segments
~~~~~~~~

In SYN_SENT only a SYN-ACK with acknowledgement ISS + 1 is taken: IRS is its sequence
number, RCV.NXT = IRS + 1, SND.UNA = ISS + 1, SND.WND, SND.WL1 and SND.WL2 come from it, the
peer MSS comes from its MSS option (536 without one), an acknowledgement is owed and the
state becomes ESTABLISHED. Any other segment in SYN_SENT is dropped. An RST counts in
``RX_RST_DROP``, any other segment with SYN set in ``RX_SYN_DROP`` (a SYN without ACK, since
simultaneous open is not implemented, or a SYN-ACK with another acknowledgement number),
and a segment with neither flag counts nothing.

On a synchronized connection a segment is applied in this order:

1. RST: taken only when its sequence number equals RCV.NXT. The connection is aborted
   without sending an RST. Any other RST counts ``RX_RST_DROP`` and is ignored.
2. SYN: dropped and counted in ``RX_SYN_DROP``.
3. ACK: an acknowledgement number after SND.MAX drops the whole segment, counts
   ``RX_ACK_UNSENT`` and owes a duplicate acknowledgement. One after SND.UNA moves SND.UNA,
   which frees every message whose end it passes (each reported ``ACKED``), resets the
   timeout to ``RTO_INIT``, the retry count and the duplicate count. One equal to SND.UNA
   is a duplicate when the segment has no data and no FIN, its window equals SND.WND and
   SND.UNA is before SND.MAX; it counts ``DUP_ACKS``, and the third in a row sets SND.PTR back
   to the message holding SND.UNA once (``FAST_RETRANSMIT``), without doubling the timeout.
   An acknowledgement that moves SND.UNA, or one equal to SND.UNA that is not a duplicate,
   starts the row again, and no other segment changes it.
   The window is taken when SND.WL1 < SEG.SEQ, or SND.WL1 = SEG.SEQ and SND.WL2 <= SEG.ACK,
   for an acknowledgement at or after SND.UNA: SND.WND = SEG.WND, SND.WL1 = SEG.SEQ and
   SND.WL2 = SEG.ACK.
4. Data, as in Receive data.
5. FIN: taken when it is in order (its sequence number, after the data, equals RCV.NXT and
   no data was trimmed at the window's end). RCV.NXT moves one on, an end-of-stream marker
   is queued behind the data, an acknowledgement is owed, and the state moves
   ESTABLISHED to CLOSE_WAIT, FIN_WAIT_1 to CLOSING (or TIME_WAIT when this segment also
   acknowledged our FIN), and FIN_WAIT_2 to TIME_WAIT.

Our FIN is acknowledged when SND.UNA passes it. FIN_WAIT_1 then moves to FIN_WAIT_2,
CLOSING to TIME_WAIT and LAST_ACK to CLOSED.

Timers
~~~~~~

A tick is ``TICK_PERIOD`` cycles. Each connection has one timer, armed for its state:

- retransmission, while SND.UNA is before SND.MAX (data, SYN or FIN unacknowledged), for
  the connection's timeout, which starts at ``RTO_INIT`` ticks;
- persist, while nothing is in flight and the message at SND.PTR does not fit the window,
  for ``PERSIST_TIME`` ticks;
- TIME_WAIT, for ``TIME_WAIT`` ticks.

A timer expires within one tick and 40 cycles after its programmed count of ticks,
because a scanner visits one connection a cycle and an expiry that meets another event
of its connection waits for the next visit. A retransmission
timeout sets SND.PTR back to the message holding SND.UNA (or back to the SYN or FIN),
doubles the timeout up to ``RTO_MAX``, counts ``RTO`` and adds one retry. A timeout that finds
the retry count already at ``RETRY_LIMIT`` aborts the connection instead of resending and
does not count in ``RTO``, so ``RETRY_LIMIT`` resends are made. A persist timeout sends a probe
and rearms. The TIME_WAIT timeout closes the connection.

Writing ``RTO_INIT`` or ``RTO_MAX`` changes no connection's current timeout. The new values
are used from the next acknowledgement or timeout that sets it.

Aborts
~~~~~~

An abort (ABORT command, an accepted RST, or the retry limit) sends an RST unless it was
caused by a received RST, makes the connection CLOSED, reports every outstanding message
``ABORTED``, ends an open group on the connection as cancelled, poisons a frame of the
connection on the wire, counts ``ABORTS`` and sets ``IRQ_STATUS.ABORT``. Data already
committed on the receive side is still delivered.

Events that meet
~~~~~~~~~~~~~~~~

Events of one connection that meet in one cycle are applied in this order, each reading
the state left by the ones before: a first beat (admission), a resolve, a gate reject, a
received segment, a transmit event (a frame chosen or ended), a timer expiry, a host
command. For example:

- a resolve in the cycle of a first beat of its group covers that message;
- a report taken at the edge of a first beat frees its descriptor and rows for that
  admission;
- a gate reject in the cycle of an admission on its connection removes the new message as
  well (``BEHIND_REJECT``);
- an acknowledgement and a retransmission timeout in one cycle: the acknowledgement
  restarts the timer, and the timeout is not taken when the acknowledgement moved SND.UNA;
- an ABORT and a resolve in one cycle: a cancel reports its messages ``CANCELLED`` and the
  rest are ``ABORTED``;
- a cancel and the start of one of its messages on the wire: see Speculative messages.

Host messages
-------------

The host writes the payload words to ``HMSG_DATA`` (lane order as on the message port) and
then writes ``HMSG_SEND`` with the connection, length and tag. The message is admitted like a
non-speculative message without a sum, ahead of no source message that is already
arriving, and its report goes into the host report queue of 16 entries, read by
``HREP_POP``. ``HMSG_SEND`` is refused (``PSLVERR``, nothing sent) while a host message is being
taken, when the staging buffer holds fewer than ceil(length/4) words, or when the host
messages admitted and not yet reported plus the reports queued would reach 16. The
staging buffer is emptied by the send.

Raw frames
----------

The host writes a raw frame's words to ``RAW_TX_DATA`` and then its length in bytes (14 to
1,518) to ``RAW_TX_SEND``. The frame leaves as class 4 with preamble, padding to 60 bytes
and FCS added. The send is refused while a raw frame is pending or when the FIFO holds
fewer than ceil(length/4) words.

``RAW_RX_INFO`` shows the head frame of the raw receive FIFO (valid, kind, length in bytes
without the FCS). Each read of ``RAW_RX_DATA`` takes the next word of it, and after its last
word the next frame is at the head. A write to ``RAW_RX_DROP`` discards the rest of the
head frame.

Registers
---------

Writes complete with no wait state and reads with one (``pready`` low in the first access
cycle of a read). A write to a read-only register, a read of a write-only register and an
access to an unmapped address complete with ``PSLVERR`` and change nothing. A refused command
completes with ``PSLVERR``.

=================  =======  ======  =====================================================================
Register           Address  Access  Fields and reset value
=================  =======  ======  =====================================================================
``ID``             0x0000   RO      0x414D4F45
``VERSION``        0x0004   RO      0x00000001
``CTRL``           0x0008   RW      0: ``GATE_ENABLE``. Reset 0
``STATUS``         0x000C   RO      0: ``INIT_DONE``, 1: ``CMD_BUSY``
``IRQ_STATUS``     0x0010   RW1C    0: ``STATE`` (a connection changed state), 1: ``ABORT``,
                                    2: ``RAW_RX`` (raw receive FIFO not empty, read-only level),
                                    3: ``HOST_REPORT`` (host report queue not empty, read-only level)
``IRQ_MASK``       0x0014   RW      bits 3:0, 1 enables the cause. Reset 0
``MAX_FRAME``      0x0018   RW      10:0, 64 to 1,522, reset 1,522. Other values are refused
``MSS``            0x001C   RW      10:0, the MSS option of our SYN, 64 to 1,460, reset 1,460
``TICK_PERIOD``    0x0020   RW      15:0, cycles per tick, at least 1, reset 312
``RTO_INIT``       0x0024   RW      15:0, ticks, at least 1, reset 200
``RTO_MAX``        0x0028   RW      15:0, ticks, reset 6,400
``RETRY_LIMIT``    0x002C   RW      3:0, at least 1, reset 8
``PERSIST_TIME``   0x0030   RW      15:0, ticks, at least 1, reset 200
``TIME_WAIT``      0x0034   RW      15:0, ticks, at least 1, reset 1,000
``GATE_WINDOW``    0x0038   RW      7:0, cycles, reset 64
``WAIT_BOUND``     0x003C   RW      11:0, cycles, reset 256
``LOCAL_MAC_LO``   0x0040   RW      address bytes 0 to 3, byte 0 (first on the wire) in bits 7:0. Reset 0
``LOCAL_MAC_HI``   0x0044   RW      15:0, address bytes 4 and 5. Reset 0
``LOCAL_IP``       0x0048   RW      the local IPv4 address, first byte on the wire in bits 31:24. Reset 0
``CNT_CLEAR``      0x004C   WO      any write clears every counter
``CONN_STAGE``     0x0100   RW      10 words of a connection entry, see below
``CONN_CMD``       0x0140   WO      3:0 connection, 10:8 command
``CONN_SEL``       0x0144   RW      3:0, the connection whose live state ``LIVE`` shows
``LIVE``           0x0180   RO      12 words of live state, see below
``HMSG_DATA``      0x0200   WO      pushes a word into the host message staging buffer (512 words),
                                    refused while ``HMSG_STATUS`` bit 16 is set or 512 words
                                    are staged
``HMSG_SEND``      0x0204   WO      10:0 length, 15:12 connection, 31:16 tag
``HMSG_STATUS``    0x0208   RO      9:0 words staged, 16: a host message is being taken
``HREP_POP``       0x020C   RO      pops a host report: 15:0 tag, 19:16 connection, 23:20 reason,
                                    31 valid (0 when the queue was empty, nothing popped)
``HREP_STATUS``    0x0210   RO      4:0 reports queued, 12:8 host messages outstanding
``RAW_TX_DATA``    0x0300   WO      pushes a word into the raw transmit FIFO (512 words)
``RAW_TX_SEND``    0x0304   WO      10:0 frame length in bytes
``RAW_TX_STATUS``  0x0308   RO      9:0 words in the FIFO, 16: a frame is pending
``RAW_RX_DATA``    0x0310   RO      pops the next word of the head frame (0 when empty)
``RAW_RX_INFO``    0x0314   RO      10:0 length, 17:16 kind (0 not IPv4 TCP, 1 no connection), 31 valid
``RAW_RX_DROP``    0x0318   WO      discards the rest of the head frame
``CNT``            0x0400   RO      35 counters of 32 bits, in the order of Counters, wrapping
=================  =======  ======  =====================================================================

Connection entry
~~~~~~~~~~~~~~~~

``CONN_CMD`` with ``WRITE`` (1) copies the 10 staging words into the connection's entry, and
``READ`` (2) copies the entry into them. A write is refused unless the connection is
CLOSED, every report of its messages has been taken and every byte of its received data
has been delivered. Regions are aligned: a base must be a multiple of the region's size,
and a write whose region is not aligned or runs past its store is refused. Regions of
different connections must not overlap, which the engine does not check.

====  ===============  ===================================================================
Word  Name             Fields
====  ===============  ===================================================================
0     ``PEER_IP``      the peer's IPv4 address, first byte on the wire in bits 31:24
1     ``PORTS``        15:0 peer port, 31:16 local port
2     ``PEER_MAC_LO``  peer address bytes 0 to 3, byte 0 in bits 7:0
3     ``PEER_MAC_HI``  15:0 peer address bytes 4 and 5, 31:16 VLAN TCI
4     ``OPTIONS``      0: ``VLAN_EN``, 12:8 gate session
5     ``ISS``          initial send sequence number
6     ``TXB``          12:0 base row of the transmit buffer region, 19:16 log2 of its rows
7     ``MDESC``        9:0 base of the message descriptor region, 19:16 log2 of its size
8     ``RXB``          12:0 base row of the receive buffer region, 19:16 log2 of its rows
9     ``RSEG``         8:0 base of the segment descriptor region, 19:16 log2 of its size
====  ===============  ===================================================================

At reset connection c has the regions ``TXB`` c x 512 rows (log2 9), ``MDESC`` c x 64
(log2 6), ``RXB`` c x 512 rows (log2 9) and ``RSEG`` c x 32 (log2 5), and every other word 0.

Commands
~~~~~~~~

``CONN_CMD`` takes one command on one connection. ``STATUS.CMD_BUSY`` is high until it has been
applied, at most 4 cycles, and a command written while it is high is refused.

=======  ====  ===================================================================================
Command  Code  Action, and when it is refused
=======  ====  ===================================================================================
WRITE    1     staging words into the entry, see Connection entry
READ     2     entry into the staging words
OPEN     3     SND.NXT = SND.PTR = ISS + 1, SYN due, SYN_SENT. Refused unless CLOSED
CLOSE    4     FIN due after the admitted data (once SND.PTR reaches SND.NXT and no group is
               open), ESTABLISHED to FIN_WAIT_1 or CLOSE_WAIT to LAST_ACK. Refused in other states
ABORT    5     abort, see Aborts. Refused when CLOSED
=======  ====  ===================================================================================

Live state
~~~~~~~~~~

The ``LIVE`` words show the connection in ``CONN_SEL`` as it stands at the read: 0 state,
1 SND.UNA, 2 SND.PTR, 3 SND.NXT, 4 SND.MAX, 5 SND.WND, 6 RCV.NXT, 7 RCV.WND, 8 IRS,
9 peer MSS, 10 the timeout in ticks, 11 the retry count.

Counters
--------

Each counter counts once per event. Counters with a message count once per message.

=====  ===================  =====================================================================
Index  Name                 Counts
=====  ===================  =====================================================================
0      ``TX_FRAMES``        every frame sent, raw frames included
1      ``TX_DATA``          first transmissions of messages
2      ``TX_RESEND``        data frames that resend a message
3      ``TX_CONTROL``       segments without data (ACK, window update, probe, SYN, FIN, RST)
4      ``TX_RAW``           raw frames sent
5      ``TX_POISONED``      frames sent with a poisoned FCS
6      ``RTO``              retransmission timeouts
7      ``FAST_RETRANSMIT``  fast retransmits
8      ``CANCELLED``        messages removed by a cancel
9      ``RESOLVE_TIMEOUT``  messages removed by a resolve timeout
10     ``GATE_REJECT``      gate rejects that rewound
11     ``GATE_IGNORED``     gate rejects that changed nothing
12     ``UNDERRUN``         data frames poisoned for a late payload word
13     ``SUM_MISMATCH``     data frames poisoned for a wrong supplied sum
14     ``RX_FRAMES``        received frames that passed the MAC check
15     ``RX_MAC_FAIL``      received frames the MAC failed or dropped
16     ``RX_IP_CSUM``       IPv4 header checksum or header errors
17     ``RX_TCP_CSUM``      TCP checksum errors
18     ``RX_FRAGMENT``      fragments
19     ``RX_MALFORMED``     bad data offset or lengths
20     ``RX_RAW``           frames put into the raw receive FIFO
21     ``RX_RAW_DROP``      raw frames dropped for lack of room
22     ``RX_SEGMENTS``      segments whose data was taken
23     ``RX_OUT_OF_ORDER``  segments starting after RCV.NXT
24     ``RX_DUPLICATE``     segments with data wholly before RCV.NXT
25     ``RX_ACK_UNSENT``    segments acknowledging data not sent
26     ``RX_RST_DROP``      RSTs not taken
27     ``RX_SYN_DROP``      SYNs not taken
28-32  ``DROP_*``           messages dropped at the first beat, one per reason in encoding order:
                            ``STATE``, ``LENGTH``, ``BUFFER``, ``DESC``, ``SPEC_BUSY``
33     ``ABORTS``           connections aborted
34     ``DUP_ACKS``         duplicate acknowledgements received
=====  ===================  =====================================================================

Errors
------

=====================================================  =============================================================
Case                                                   Result
=====================================================  =============================================================
message to a connection that cannot send, bad length,  dropped at its first beat, one report, counted
no room, or another group open
cut-through payload late, or supplied sum wrong        frame poisoned, message kept and resent with the computed sum
group cancelled                                        frame poisoned, messages removed, ``CANCELLED``
group unresolved at ``MAX_FRAME``                      as a cancel, ``RESOLVE_TIMEOUT``
gate reject of a message's first good frame            rewind, ``GATE_REJECTED`` and ``BEHIND_REJECT``
received frame with a bad FCS, IPv4 or TCP checksum,   dropped, counted, nothing moves
or a fragment
segment out of order, or acknowledging unsent data     dropped, duplicate acknowledgement owed, counted
acceptable RST, ABORT, retry limit                     abort
raw receive FIFO full                                  whole raw frame dropped and counted
report port held                                       descriptors held, admissions drop for room, no report lost
=====================================================  =============================================================

Protocol models
---------------

The send sequence rules are model-checked in Murphi by ``make model`` (``dv/murphi``). The
message model runs one connection, three messages, two descriptors, two groups, a lossy and
reordering path to the peer, duplicated acknowledgements, and a gate that rejects at E,
rejects retransmissions and poisons frames after E, with rejects that arrive late. It
checks that the peer's stream is the committed messages minus the removed ones, that an
acknowledged message is in the stream and a removed one never, that every message ends
with one report, and that no state is stuck.

The plan matched a reject to the oldest open queue entry with its sequence number. The
model found that a retransmission rejected by the gate then matched the message's first
frame, still queued, and removed a message the peer held. The rule of Gate rejects that
holds a data frame behind a queued entry of its connection fixes this, and the model runs
clean with it.

A second, pipeline model follows one connection cycle by cycle through admission, the
scheduler, the transmitter and the connection unit, with the two-cycle descriptor read and
the registered events between units. It found ten counterexamples to the plain sender
pointer rules where events meet (an admission cancelled in its own cycle, a frame chosen
in the cycle of a rewind, a go-back meeting the walker, a skip racing a go-back, a
self-poisoned resend meeting an acknowledgement and others). The rules that fix them are
part of the engine's microarchitecture, and ``dv/murphi/README.rst`` lists the sizes and
what each model leaves out.

