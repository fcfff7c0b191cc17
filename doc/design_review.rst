Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and
the plan. They worked concrete cases through it and recomputed its budgets. A second
review of the plan followed. Each fault below has its failing case, its severity, the fix
now in the design, and the test or run that covers it. Test names are the pytest cases
of ``dv/tests/top/test_top.py`` (top) and ``dv/tests/unit/test_<unit>.py`` (unit), all
run by ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A 40-byte message sends its instrument key to lookup and its frame aborts at byte
       20. No record follows, so the next frame's first record is merged with the stale
       lookup result, and every later message pairs with the previous message's
       instrument.
     - Critical
     - Keys and records carry a message number, every key is followed by exactly one
       record (an abandon record when the message is cut short), and an assertion checks
       that no lookup result waits when a verdict is applied.
     - top ``cut_messages``; unit ``field_extract`` ``cut_packets`` and ``cut_inside_word``, ``instr_state`` ``abandons`` and ``join_rule``; the join assertion in the state checker
   * - DR-2
     - A host write to instrument X lands in a free RAM cycle between a message's read of
       X and its merge. The message writes back its stale row and the host write is lost.
       A host write to the committed copy of a dirty row is also lost on a pass verdict.
     - High
     - Host state reads and writes travel the state pipeline as pseudo-messages,
       forwarding is applied at the merge, and a host write sets both copies and leaves
       ``dirty`` alone.
     - top ``host_state_race``; unit ``instr_state`` ``host_in_window`` and ``random_streams``
   * - DR-3
     - Two back-to-back 8-byte messages on X in one frame. The second reads its row in the
       first one's merge cycle, before ``dirty`` is set, merges into the committed copy and
       loses the first update. A verdict that overtakes the last merge commits the update
       with the wrong frame.
     - High
     - ``dirty`` is set in the merge cycle, the merge takes the previous merge's row, and
       the verdict is applied in the merge stage behind the frame's last merge.
     - top ``same_instrument``; unit ``instr_state`` ``back_to_back`` and ``full_rate``
   * - DR-4
     - A message in lane 1 with the instrument at offsets 0 and 1, the type byte at 7 and
       the deciding field at 9 and 10. Both fields come from history two cycles late and
       /S/ leaves at cycle 15. The rule stage also held two chained 64-bit carry chains.
     - High (target missed)
     - The type match is made in the parser stage, the hash is computed in the capture
       cycle, the key compare drives the state and rule RAM addresses directly, and the
       spread test is one three-operand compare. The worst case is 13 cycles.
     - top ``latency`` (worst case 13 cycles over 192 cases); ``make synth`` (data paths meet 3.2 ns at the slow corner before placement, with 1.21 ns to spare)
   * - DR-5
     - The host writes a rule into the inactive bank and the write waits for a RAM cycle.
       BANK_SWAP is written meanwhile and the write lands in the now active bank under
       traffic. A second BANK_SWAP during a pending swap clears ``SWAP_PENDING`` while
       orders still use the old bank.
     - High
     - BANK_SWAP is refused with ``pslverr`` while a table command is busy or a swap is
       pending, and per-bank counts of frames and orders in flight clear
       ``SWAP_PENDING``.
     - top ``bank_swap_race`` and ``busy_refusals``; unit ``regs_ta`` ``test_bank_swap``; ``make formal`` bank swap proof
   * - DR-6
     - The bid saturates to -2^63, the ask is 100, the buy limit 200 and the maximum spread
       50. In 64 bits, ask minus bid wraps negative and a buy fires that should not.
     - Medium
     - The spread test is exact in 66 bits.
     - unit ``rule_engine`` ``directed_compares``; model self-tests
   * - DR-7
     - A feed quotes in 0.01 units with a multiplier of 100, and the gateway reads the
       order price in a different unit, so the order is off by a factor of 100.
     - High
     - The common scale is defined as the order gateway's price unit, and each feed's
       multiplier converts its price unit into it.
     - top ``multipliers``
   * - DR-8
     - With ``MAX_FRAME`` above about 1,560, a padded send-and-poison order grows past
       1,518 bytes while it waits for its verdict.
     - Medium
     - An order that reaches 1,518 bytes with its verdict pending ends with an inverted
       FCS.
     - top ``max_frame_cap``; unit ``order_tx`` ``test_order_cap``

The first review also recomputed these and found them sound: the state RAM port load for
back-to-back 8-byte messages, a frame's verdict reaching commit control before any fire of
the next frame, send-and-poison padding for a 1,522-byte inbound frame (about 1,476 bytes),
the checksum positions of untagged templates, and the wide ``committed`` and ``dirty``
vectors and feed flops at 3.2 ns.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Message A on X ends with its bid in lane 0 of a word, and message B on X starts in
       the same word with its ask 60 bytes later. B's row is read early and waits for its
       record. By B's merge, A's write has left every forwarding source, so B writes back
       its old row and A's bid is lost. A host write in the same window is lost too.
     - High
     - Every row that waits for its record is compared with every merge write and host
       write and replaced on a match.
     - top ``review_forwarding``; unit ``instr_state`` ``long_wait``
   * - SR-2
     - A feed with the two-byte types 0x0000 and the sixteen codes with one bit set. Any
       8 of 16 type bits map several of them to one type map entry, and all but one are
       skipped as unknown.
     - High
     - The type map is replaced by a parallel compare with the feed's 32 type codes, read
       once per frame.
     - unit ``field_extract`` ``two_byte_codes_one_bit_apart``
   * - SR-3
     - A table command waits for a RAM port (for example during the init sweep) while the
       host stages the next rule. The waiting command writes a mix of the two rules.
     - High
     - Writes to the staging words, index and command are refused with ``pslverr`` while
       ``TBL_STATUS.BUSY`` is set.
     - top ``busy_refusals``; unit ``regs_ta`` ``test_busy_refusals``
   * - SR-4
     - A failed frame's last update of X is still in the write buffer when the host reads
       X. The forwarded row carries its speculative copy selector, so the read returns the
       discarded value.
     - Medium
     - The copy is selected at the merge with the current ``committed`` and ``dirty``
       bits, never with a selection carried by a forwarded row.
     - top ``review_failed_read``; unit ``instr_state`` ``read_after_fail``
   * - SR-5
     - Packets 100, 101 and 102 arrive and 101 has a bad FCS. If the sequence state is
       updated at extraction, 102 looks consecutive and the lost packet is not reported.
     - Medium
     - The sequence number is held until the frame's verdict and the sequence state is
       updated and checked only on a pass.
     - top ``review_seq_gap``; unit ``hdr_parser`` ``sequence_numbers``

Unit boundaries
---------------

Each unit is laid out alone against budgets taken from the whole block, so the boundaries
between units were reviewed against the first unit layouts. Every unit that missed timing
after clock tree synthesis missed on a path from one of its input ports straight to one of
its output ports.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UB-1
     - ``paddr`` runs through the register read multiplexer of ``amb_regs`` and the
       read-data selection of ``amb_table_access`` to ``prdata`` in one cycle. It was the
       worst path at full size before placement (+675 ps) and -243 ps in the table access
       layout.
     - High (timing)
     - ``amb_regs`` decodes each transfer in its setup cycle and registers ``prdata``,
       ``pslverr`` and the write strobes. The table registers are read in ``amb_regs`` from
       table access's own flops. Neither unit has an input-to-output path.
     - unit ``regs_ta`` (every case, and ``test_no_port_to_port_path``); ``make formal``
       (``amb_regs``, ``amb_table_access``); ``make elab``
   * - UB-2
     - ``fx_key_space`` and ``fx_key_bank`` pass through the extractor as wires from the
       parser, and ``ob_ts`` through the transmit MAC to ``tx_ts_rx``. The budget leaves
       the unit in the middle no time for them (-41 ps in the extractor layout).
     - Medium (timing)
     - The key space and bank are loaded into the extractor's capture context with the
       descriptor, and ``ob_ts`` goes from the order builder to the registers at the top.
     - unit ``field_extract`` ``random_layouts`` with a random feed, key space and bank per
       packet; the ``a_key_context`` and ``ob_ts`` assertions; ``make elab``
   * - UB-3
     - ``tx_ob_ready`` reaches ``ob_ord_ready`` and commit control's queue pop through the
       order builder in the same cycle (-33 ps in the builder layout). A skid stage would
       let commit control pop one order early, so the queue would hold nine and the
       in-flight verdict would point at the wrong order.
     - Medium (timing)
     - The MAC's ready is a flop computed from its next state, and commit control, the
       builder and the MAC each form the handover from ``cc_ord_valid`` and that ready.
       Latency is unchanged (13 cycles worst case).
     - unit ``order_tx`` and ``commit_ctrl``; top ``test_top_latency.py`` and
       ``test_performance[latency]``; ``make formal`` (``amb_commit_ctrl``)
   * - UB-4
     - A new input-to-output path in any unit would go unnoticed until its layout.
     - Medium
     - ``make elab`` traces every output of the twelve units back to their input ports and
       fails on a path that the microarchitecture's Unit boundaries table does not list, or
       on a listed path that is gone. One path is listed (kill to ``cc_ord_valid``).
     - ``make elab``; unit ``unit_paths``
   * - UB-5
     - The budget split a path's slack evenly between the driving and the loading unit,
       so a unit in the middle of a path got nothing and a unit with long logic after a
       port got as much time as one with a single gate.
     - Medium
     - ``syn/budgets.tcl`` shares each path's slack among its units in proportion to
       their own delays on it. The budgets were regenerated from the registered
       boundaries.
     - ``make -C syn budgets``; ``make pnr``
   * - UB-6
     - The wires between units are outside every unit layout.
     - Medium
     - ``make -C syn place-block`` places the whole block at the layout sizes and reports
       the worst setup paths between units at the slow corner.
     - ``make -C syn place-block`` (see the README for what it measured)

Amber risk gate
---------------

The risk gate plan (Amber risk gate architecture) was reviewed once by reading, for faults
in ordinary operation, at limits, errors and mode changes, and against its budgets. Test
names are the cases of ``dv/tests/top/test_rg_top.py``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RG-1
     - X has a maximum open buy of 150 and nothing open. Frame 1 (NEW buy 100 on X)
       commits with a read at c and a write at c+2. Frame 2 (NEW buy 100 on X, minimum gap)
       reads X at c+1 and searches the pending table at c+2, after the charge left it. It
       sees 0 open and passes, so 200 is open. Dropping the entry after the write instead
       counts it twice and rejects a good order.
     - High
     - A charge leaves the pending table in the cycle its exposure write is issued, and a
       check takes its pending sum in the cycle it issues its exposure read.
     - ``rg1_back_to_back_charges_every_gap``; unit ``rg_state`` ``rg1_handoff``;
       ``make formal`` (``amb_rg_state_count``, ``a_once``)
   * - RG-2
     - TCP session 3 has E = 1000. The host reads the session entry to change the
       multiplier, segment 1000 (16 bytes) commits and E becomes 1016, and the host writes
       the entry back with E = 1000. Segment 1016 is then rejected forever, or a lost
       segment's retransmission is charged twice.
     - High
     - E and its valid bit live in a per-session register of the verdict unit. A session
       write leaves it alone, and the host sets E by a command ordered in the verdict
       stream.
     - ``rg2_session_rewrite_racing_tcp``
   * - RG-3
     - After a kill the source sends 12 CANCELs in one frame. The cap of 8 checked
       messages rejects it, and on TCP every resend is rejected too, so the session stalls.
     - High
     - Only NEW and REPLACE count toward the cap. CANCEL and PASS messages use no check
       slot, pending entry or token.
     - ``rg3_cancels_while_killed``
   * - RG-4
     - A TCP session ignores the source port and two connections match it. Connection B's
       segment falls before connection A's E, is classed as a retransmission and is never
       charged. B's SYN also resets A's E.
     - High
     - A TCP session cannot ignore the source port. Such a session write is refused with
       an error status.
     - ``rg4_two_connections_one_port``
   * - RG-5
     - With ``DEFAULT_ACTION`` at pass, a bit error in a preamble byte of a TCP order frame
       leaves its FCS good. The receive MAC ignores the frame, so it leaves unchecked, and
       a gateway MAC that checks only /S/ and the SFD takes the order. Frames dropped
       during the RAM sweeps take the same path.
     - Medium-high
     - The delay line tracks frames on the raw words. A frame that the MAC does not take
       or drops leaves poisoned whatever ``DEFAULT_ACTION`` says.
     - ``rg5_bad_preamble_with_good_fcs``

The review also recomputed these and found them sound: the delay budget (the verdict
reaches the delay line 13 cycles after the last field byte at the latest, so ``DELAY`` 14
fits within 16, including a price that ends last), the RAM load of eight 8-byte orders in
a minimum-gap frame, the pending table sized for three frames, FCS replacement with the
gate's own CRC, single-row limit writes, and retransmissions counted once.

Risk gate closure
-----------------

The gate's closure for release was reviewed against what a release needs beyond its
top-level tests: proofs, cover points, the unit path check, exact counters and the layout
setup. Each row gives what was missing or found, and the run that now shows it. Formal
task names are those of ``dv/formal/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GC-1
     - The RG-1 hand-off was shown only by simulation at the gaps the test sweeps. A
       check that meets an earlier charge in the merge stage, in the write buffer or in
       the cycle its write lands could count it twice or not at all at some other timing.
     - High
     - A proof of ``amb_rg_state`` at 4 instruments and 4 pending entries against a model
       of the pending charges: every check counts each earlier charge exactly once,
       commits, discards and host commands apply in the order they enter, the table has
       room under frame pacing and drains within 41 cycles (121 at shipped sizes).
     - ``make formal`` (``amb_rg_state_*``, 7 tasks, 5 deliberate test bugs caught)
   * - GC-2
     - The verdict unit's frame order, its one action and one commit or discard per
       frame, ``rej_valid`` and the TCP sequence register were shown only by simulation.
     - High
     - A proof of ``amb_rg_verdict`` at its shipped sizes, and the proof's traffic
       assumptions checked as assertions in every gate top-level test.
     - ``make formal`` (``amb_rg_verdict_*``, 5 deliberate test bugs caught); the
       ``amb_rg_verdict_env_chk`` assertions in ``make test``
   * - GC-3
     - Five frame records waiting at once would fill the verdict unit's four result slots,
       and the fifth would share a slot with the oldest frame.
     - Low
     - No change. Frames are at least 16 cycles apart and a verdict follows its last
       record within a few cycles, so at most two wait. The proof states this as an
       assumption, and ``ap_env_open`` checks it in simulation.
     - ``make formal`` (``amb_rg_verdict_prove``); ``test_rg_top``, ``test_rg_random``
   * - GC-4
     - The delay line's constant delay, its FCS replacement and idle output in reset
       were shown only by simulation.
     - High
     - Unbounded proofs at ``DELAY`` 2, 3 and 14 with the full CRC-32.
     - ``make formal`` (``amb_rg_delay_*``, 4 deliberate test bugs caught)
   * - GC-5
     - The specification bounded a table command's wait only in frames, so no test or
       proof could fail it.
     - Medium
     - The specification gives at most 544 busy cycles after ``INIT_DONE``. The register
       proof shows it under the assumption that each datapath port acknowledges within
       543 cycles, and shows that the reject log loses, duplicates and reorders no entry
       and counts every overflow, including one with a ``LOG_POP`` in the same cycle.
     - ``make formal`` (``amb_rg_regs_*``, 6 deliberate test bugs caught); ``ap_busy_bound``
       in every gate top-level test; gate ``busy_against_longest_frames`` (509 cycles at
       most, on a descriptor write, against back-to-back 2,048-byte frames)
   * - GC-6
     - The verdict unit's frame queue and timestamp queue repeated the same pointer and
       count logic.
     - Low
     - One FIFO module, ``amb_fifo``, with its own checker and unit test, serves both.
       An equivalence check of the unit before and after found the same behaviour.
     - unit ``fifo``; unit ``rg_verdict``; ``make formal`` (``amb_rg_verdict_*``)
   * - GC-7
     - The gate model allowed one extra count per cut message and compared counters only
       with no frame in flight, so a counting fault at a frame's end could pass.
     - Medium
     - The specification defines when a cut message counts and the cycle of every
       counter. The model counts every event in its cycle, and the tests compare all 51
       counters exactly after every directed test, every reason case and every random
       burst, and around counter clears in every cycle of a frame.
     - ``test_rg_counters`` (4 cases), ``test_rg_random``
   * - GC-8
     - The model skipped the open and position checks for a cut message whose record
       left extraction whole, so its ``MSG_CHECK_*`` count was one off the design.
     - Low (model)
     - Such a record is judged on every check and charges nothing.
     - ``test_rg_random`` (seeds 5202 and 5404); model self-test
       ``test_whole_record_of_a_cut_message_fails_open_and_charges_nothing``
   * - GC-9
     - The gate's corner cases had no cover points, so nothing showed that they happened.
     - Medium
     - 40 cover points in ``dv/sva/amb_rg_cover.sv``, judged by ``make coverage``, with
       four directed tests for the points no other test reached. The test plan is
       ``doc/rg_test_plan.rst``.
     - ``make coverage``; ``test_rg_cover``
   * - GC-10
     - The pending sum adds four groups of ``PENDING / 4`` entries indexed in 5 bits. A
       table size that is not a multiple of 4 up to 32 would leave entries out of the
       sum.
     - Low
     - The shipped size is 24. The state checker stops any simulation built with a size
       that breaks the rule.
     - the size assertion in ``amb_rg_state_chk``
   * - GC-11
     - The gate's ``VERSION`` read 1.0 while the gate was not released.
     - Low
     - ``VERSION`` reads 0.9 until the release is declared.
     - unit ``rg_regs`` and ``rg_regs_header``; ``test_rg_top``
   * - GC-12
     - The gate had no layout setup, and the reused units might meet tighter budgets in
       the gate than in Amber-T2T.
     - Medium
     - Layout sizes of 256 instruments and 8 sessions, the gate's own budgets from its
       hierarchical synthesis, a layout target per unit, and a port-by-port comparison
       with Amber-T2T's budgets. All three reused units are tighter at some port and get
       a gate layout of their own.
     - ``make -C syn budgets-rg``, ``make -C syn rg-reuse``, ``make -C syn pnr-rg``
   * - GC-13
     - A gate unit could gain a path from an input to an output with no flop between,
       which nothing would catch until its layout budget failed.
     - Medium
     - ``make elab`` checks the seven gate units against the Unit boundaries table of the
       gate microarchitecture. Three paths are listed with their reasons: the late pulse
       of the delay line, and ``pready`` and ``pslverr`` of APB writes.
     - ``make elab``; unit ``unit_paths``
   * - GC-14
     - A simulation that hangs outside simulated time held CI until its own time limit.
     - Low
     - Every test has a wall-clock limit of 900 s, and 1,800 s for the random,
       latency sweep and worst-delay tests. A timeout fails the test.
     - ``dv/tests/conftest.py``, tried with hanging tests that were not committed
   * - GC-15
     - The gate's full-size timing had been measured on an earlier snapshot of its RTL.
     - Low
     - ``make synth-rg`` was run on the final RTL and reports the worst path into each
       gate unit. No path has negative slack, so none was pipelined.
     - ``make synth-rg`` (+861.7 ps)
   * - GC-16
     - The gate had no gate-level check.
     - Medium
     - ``make gate-rg`` runs one top-level test on the netlist at the layout sizes, and
       ``make gate-rg-x`` checks the control outputs from X.
     - ``make gate-rg``, ``make gate-rg-x``
   * - GC-17
     - The extraction unit held its descriptors in 16 RAMs of 32 rows by 82 bits, each
       under the wrapper's 4,096-bit limit, so all were flops: about 215,000 cells at full
       size, nearly half the gate, and 69,000 of the unit's cells at the layout sizes.
     - Medium
     - One RAM row per session holds its 16 descriptors and maps to fakeram macros at
       both sizes. A host write is a read-modify-write of the row between frames, and a
       session match in the write cycle drops the write, which runs again after the
       frame. The busy bound of 544 cycles holds.
     - gate ``every_descriptor_of_a_row_in_turn``, ``descriptor_write_after_frame_end``,
       ``descriptor_write_inside_a_frame``, ``descriptor_writes_racing_other_rows``; unit
       ``rg_extract`` ``descriptor_row_merge``; ``test_rg_busy`` (509 cycles); ``make
       synth-rg`` (230,293 cells, +917.4 ps); ``make -C syn budgets-rg``

Amber order-entry engine
------------------------

The order-entry engine plan (Amber order-entry engine architecture) was reviewed once by
reading, for faults in ordinary operation, at limits, errors and mode changes, and
against its budgets. Its send sequence rules were then model-checked in Murphi
(``make model``), and the two rows found by the models follow the review's five. Test
names are the cases of ``dv/tests/top/test_oe_top.py``, ``test_oe_perf.py`` and
``test_oe_system.py`` (system, the engine through the Amber risk gate). The change that gave
descriptor positions a wrap bit and the persist timer a fixed-time look-up (OE-12 and
OE-13) was reviewed the same way, and OE-15 to OE-18 are that review's rows.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OE-1
     - A peer acknowledges 5 us after each segment. One connection sending back-to-back
       8-byte messages fills 64 fixed descriptors by cycle 1,376, so messages are dropped
       and the wire idles 12% of the time. With 1,460-byte messages a fixed 4 KiB buffer
       holds only two.
     - High
     - The four stores are shared, with a power-of-two region per connection that the
       host sizes for its peer's round trip (equal split at reset).
     - perf ``oe1_whole_store`` (440 messages at line rate, acknowledgements 20 us late,
       none dropped); perf ``oe1_equal_split`` (the first drop at exactly 64 outstanding)
   * - OE-2
     - Group 5 is committed for a message on connection 2. The source reuses group 5 for
       a speculative message on connection 7 and cancels it, but under a remembered
       resolution the new message takes the old commit.
     - High
     - A resolve covers the group's messages admitted before it or in its cycle, and is
       not remembered.
     - ``group_reused_at_once``, ``resolve_with_the_first_beat``
   * - OE-3
     - One delayed acknowledgement ends 30 host messages and 30 reports reach a report
       queue of 16. An ABORT with 64 outstanding does the same.
     - High
     - The ending event writes the final reason into the descriptor, a walker issues one
       report a cycle and frees a descriptor only once its report is taken, and the
       host's send is refused while its report queue could overfill.
     - ``one_ack_ends_64_messages``, ``abort_with_messages_outstanding``,
       ``host_message_and_report``
   * - OE-4
     - A message's first frame leaves poisoned (wrong supplied sum), so the gate's E does
       not move. Its resend is new to the gate and is rejected, the reject is ignored,
       and every resend is rejected until the connection aborts.
     - High
     - Each queued frame records whether it was the message's first good frame, and only
       a reject of that frame rewinds.
     - system ``wrong_sum_resend_rejected``, ``wrong_sum_resend_behind_a_charge``
   * - OE-5
     - Gate verdicts come 40 cycles after each frame. M1's reject rewinds the connection,
       new messages reuse the sequence numbers, and M3's stale reject removes an order
       that passed.
     - High
     - A queue of data frames in send order, each reject matched to its frame. Frames of
       removed messages stay queued and absorb their own rejects.
     - system ``first_of_three_rejected``, ``first_of_three_reuse_at_once``;
       ``gate_reject_rewinds``
   * - OE-6
     - Found by the message model. The gate rejects a retransmission of a message whose
       first good frame is still queued. The reject matches the older entry with the same
       sequence number and rewinds a message the peer already holds. A resend after a
       self-poisoned frame does the same when the gate gives no reject for the poisoned
       frame.
     - High
     - A data frame does not start while an open queue entry of its connection has a
       sequence number at or after its own, so every reject matches exactly one entry.
     - ``make model``; system ``retransmission_waits_for_the_first_frame``,
       ``rejected_retransmission_keeps_the_message``
   * - OE-7
     - Found by the pipeline model: ten cases where events meet on one connection and the
       plain sender pointer rules fail, for example an admission cancelled in its own
       cycle that the scheduler still picks, a go-back meeting the walker that leaves
       ``PTR.DESC`` behind the ring head, and a self-poisoned resend meeting an
       acknowledgement that moves SND.PTR below SND.UNA.
     - High
     - The rules of The sender pointer in the engine microarchitecture.
     - ``make model``; ``resolve_timeout``, ``speculative_commit_and_cancel``,
       ``random_traffic``
   * - OE-8
     - A raw frame and an acknowledgement owed on an idle connection wait for the end of a
       burst of 240 cut-through messages on six connections with ``WAIT_BOUND`` 100, about
       4,950 cycles, because one wait counter served classes 2 to 4 and the queued first
       transmissions kept class 2 busy and the counter cleared.
     - High
     - A wait per connection and class, a late queue served in the order waits pass the
       bound, and no class 2 wait while a message still has its class 1 turn ahead.
     - ``wait_bound_under_a_burst``; unit ``starved_classes``,
       ``queued_first_transmissions``
   * - OE-9
     - The window sent with an acknowledgement was two registers behind the receive ring,
       so the acknowledgement of the 32nd segment of a full region advertised 872 bytes
       while no descriptor was free. A poisoned or gate-rejected frame settled an owed
       acknowledgement that the peer never received. A region smaller than the send limit
       never owed a window update.
     - High
     - The window follows the ring one register behind, the same cycle as RCV.NXT. A
       poisoned frame restores what it settled, a gate reject owes an acknowledgement, and
       the update threshold is the smaller of the send limit and half the region.
     - ``window_counts_the_acknowledged_segment``, ``ack_after_a_cancelled_frame``,
       ``ack_after_a_resolve_timeout``, ``window_update_after_a_cancelled_frame``,
       ``window_update_of_a_small_region``, system ``ack_after_a_gate_reject``
   * - OE-10
     - The persist timer armed whenever nothing was in flight and SND.PTR was before
       SND.NXT, so a 1,400-byte message whose payload was still arriving drew three
       zero-window probes with the window open.
     - Low
     - The timer arms only when the message at SND.PTR does not fit the window. OE-11
       gives the way its length is learned.
     - ``no_probe_while_the_message_is_written``; unit ``persist_waits_for_fit``
   * - OE-11
     - The length for the persist timer came from the scheduler's descriptor reads, which
       reach a connection's message only when its class 1 turn comes. Behind seven busy
       connections a 600-byte message that fitted a window of 1,000 drew two zero-window
       probes. Looking the length up from ``PTR.DESC`` instead took the length of a
       cancelled message whose sequence numbers had been given out again, and walked for
       many cycles after an acknowledgement passed SND.PTR.
     - Medium
     - The timer tests the message at SND.MAX, which is the message at SND.PTR whenever
       nothing is in flight. ``amb_oe_conn`` tracks its descriptor exactly, takes its
       length from an admission there or from a look-up in its own RAM of message lengths.
       OE-12 gives the look-up its fixed time.
     - ``no_probe_behind_seven_busy_connections``, ``no_probe_behind_fifteen_busy_connections``,
       ``go_back_first_message_fits``, ``host_message_fits``, ``close_wait``; unit
       ``removed_shorter_at_max``, ``removed_longer_at_max``, ``known_after_go_back``
   * - OE-12
     - One connection, the peer's window 100. F (100 bytes) is sent, then M1 (60 bytes),
       60 speculative one-byte messages, a cancel of their group and M2 (200 bytes). The
       peer acknowledges F and then M1 with a window of 60. The look-up for M2's length
       stepped over the 60 removed descriptors, three cycles each, so the first probe came
       140 cycles after the acknowledgement instead of 27.
     - Medium
     - ``amb_oe_accept`` finds the first live descriptor from ``MAX.DESC`` on in 3 cycles, by a
       masked search of its live flops, and a frame event that moves SND.MAX asks first,
       so the length is known at most 16 cycles after the frame event.
     - ``test_oe_persist_late`` (every case but the last); random
       ``persist_behind_cancelled_groups``; unit ``sixty_removed_before_next``,
       ``persist_lookup``
   * - OE-13
     - Descriptor indices had no wrap bit. In a region of one descriptor the walker took
       the full ring for an empty one, so an acknowledged message was never reported and
       every later message dropped with ``DROP_DESC``. In a full region of two with A and B
       sent, taking A's report moved ``PTR.DESC`` onto B, which was sent again
       (``TX_RESEND`` up to 88 over a stream of 120 messages).
     - High
     - Every pointer into a connection's ring is an 11-bit position with a wrap bit, in
       the walker, the head rule of ``PTR.DESC`` and ``MAX.DESC``, the look-up and the
       scheduler.
     - ``test_oe_rings`` (the first five cases and ``stream_through_two_descriptors``),
       ``one_descriptor_region``, ``two_descriptor_region``; random
       ``small_rings_and_removals``; unit ``ring_of_one``, ``full_ring_of_two``,
       ``full_ring``, ``one_descriptor_region``, ``gate_reject_full_two``
   * - OE-14
     - A descriptor freed while a timeout resend of its message was on the wire was taken
       at once by a new message. The resend then ended with a good FCS, because the wire
       status read the new message's flags, and the new message's first frame counted as
       ``TX_RESEND``, because the resend kept setting its sent flag.
     - Medium
     - A free of the descriptor on the wire sets a flag kept for that frame, and the sent
       flag is set only when a frame starts.
     - ``freed_descriptor_resend``, ``freed_descriptor_taken_again`` and their
       ``_first_resend`` cases; unit ``freed_while_on_wire``
   * - OE-15
     - Review of OE-12 and OE-13. A cancel applies at once in ``amb_oe_accept`` but reaches
       ``amb_oe_conn`` up to 17 cycles later. A frame of a cancelled message chosen in the
       cancel's cycle moved SND.MAX, a new message took the cancelled one's sequence
       number, and the look-up found a message ending at or before SND.MAX, or gave a
       wrong length until the rewind arrived.
     - Low
     - No look-up leaves for a connection while its rewind waits (``acc_rewind_wait``), and
       an answer that returns then is discarded.
     - unit ``lookup_waits_for_rewind``
   * - OE-16
     - Review of OE-12 and OE-13. A rewind already on ``acc_rewind_*`` when OPEN was applied
       belonged to the old connection but was applied after OPEN, so SND.PTR and SND.MAX
       took an old sequence number and ``PTR.DESC`` a descriptor of the old region.
     - High
     - ``amb_oe_conn`` ignores a rewind of a connection that is CLOSED or in SYN_SENT.
     - unit ``rewind_after_open``
   * - OE-17
     - Review of OE-14. The specification gave no edge for a report taken near the end of
       a frame, and a host descriptor's free reached the wire status one edge earlier than
       a source descriptor's.
     - Low
     - A report taken at edge n poisons a frame whose FCS starts after edge n + 3 or later,
       for both kinds of report.
     - unit ``report_poison_edge``
   * - OE-18
     - Review of OE-12. Two rewinds of one connection with equal sequence numbers merged
       into the older ring tail by the plan's wording, which the walker may have freed and
       reused since, so the look-up range would be empty for ever.
     - Low
     - The merge keeps the newer of two equal rewinds, as the RTL already did, and the
       microarchitecture now says so.
     - unit ``rewind_merge_equal``
   * - OE-19
     - A connection with 34 removed descriptors in front of a message outside the window
       became the late queue's front and stepped over them one read every 5 cycles, while
       a probe of another connection was owed. The wire idled for 116 cycles.
     - Medium
     - A running persist timer holds the connection's class 2 wait at zero, because it has
       nothing to send.
     - random ``persist_behind_cancelled_groups``; unit ``probe_behind_removed``
   * - OE-20
     - A message at SND.PTR behind 60 removed descriptors, with the peer's acknowledgement
       of the frame before it still out. The scheduler stepped over them one read every 5
       cycles, the connection's class 2 wait passed ``WAIT_BOUND``, and as the late front
       it held the whole transmitter. The message left 306 cycles after the frame before
       it, a first transmission of another connection on the idle wire waited 160 cycles
       and an acknowledgement 139. With 400 removed descriptors the figures were 2,006,
       1,660 and 1,639.
     - High
     - A read that returns a descriptor that is not live starts a look-up of the live
       flops, and one skip moves ``PTR.DESC`` to the first live descriptor, so the message
       is found in about 14 cycles however many removed descriptors lie before it. A
       class 2 front whose candidate is not held holds nothing back.
     - ``message_behind_a_removed_run`` (60 and 400); unit ``removed_run_lookup``,
       ``late_front_looking``, ``late_front_held``, ``lookup_answer_dropped``,
       ``sched_lookup``, ``jump_skip_moves_ptr_desc``; the pipeline model
   * - OE-21
     - Review of OE-20. Over a long run the walker frees the removed descriptors one by
       one as their reports are taken, and ``PTR.DESC`` follows its head, so a jump that
       needed ``PTR.DESC`` still at the read position was dropped nearly every time. The
       wire idled about 160 cycles in a random stress. Allowing the jump wherever
       ``PTR.DESC`` lies in the passed span then failed the pipeline model in a ring of 2,
       where a rewind's ring tail two laps on passed the span test.
     - Medium
     - A jump applies wherever ``PTR.DESC`` lies in the passed span in a region of 8 or
       more, needs ``PTR.DESC`` at the read position in a smaller one, and never applies
       after a rewind of its cycle moved ``PTR.DESC``.
     - ``removed_run_stress`` (seeds 102 and 104); unit ``jump_skip_moves_ptr_desc``,
       ``jump_in_small_region``, ``stale_jump_changes_nothing``; the pipeline model
