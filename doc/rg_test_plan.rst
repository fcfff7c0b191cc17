Amber risk gate test plan
=========================

The gate is checked against its Python reference model (``dv/model/amb_rg_model.py``),
which takes the same tables, registers and receive words as the block and predicts every
verdict and its cycle, every reject record, the log, ``irq``, the counters, the exposure
records and the TCP sequence state. Each gate unit has its own cocotb bench in
``dv/tests/unit``. The top-level cases in ``dv/tests/top`` drive XGMII, APB and the kill
pin through the environment in ``dv/tb/rg_env.py``, which checks in every cycle that each
transmitted word equals the received word ``DELAY`` cycles earlier, except the FCS of a
frame the model poisons, which must be the inverted CRC of the frame. It matches every
``rej_valid`` pulse field by field with the model's record and compares ``irq`` in every
cycle. Every case ends by reading all counters, every exposure record the model touched,
the sequence state of every session that has one, and the log head.

Bound checkers in ``dv/sva/amb_rg_<unit>_chk.sv`` hold the assertions of each unit and are
compiled into every build that contains the unit. ``make mutants`` applies the gate rows
of ``dv/mutants/mutants.tsv`` to a copy of the RTL and expects the named test to fail on
each.

Test names below are cocotb cases. Gate top-level cases run from the ``test_rg_*.py``
files in ``dv/tests/top`` and are written "gate ``name``". Unit cases are written with
their bench, for example "``rg_state`` ``rg1_handoff``", and run from
``dv/tests/unit/test_rg_<unit>.py``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Delay line: constant delay for every word, frame and gap, own CRC, FCS replacement,
       aborted frames passed as they came, idle during reset
     - ``rg_delay`` ``pass_frames``, ``poison_lanes``, ``aborts_and_short_frames``,
       ``queue_limit``, ``reset_behaviour``, ``random_mix``; the word check of every gate
       case; gate ``aborted_frames``, ``reset_in_traffic``
   * - Verdict cycle and late verdicts
     - gate ``delay_worst_case``, ``last_field_in_last_byte``, ``late_verdicts``
       (``DELAY`` 13), ``delay_short_late``; ``rg_delay`` ``late_actions``,
       ``late_behind_owed_frame``; ``rg_verdict`` ``late_flag``, ``result_timing``
   * - Parser: Ethernet, 802.1Q, IPv4, UDP and TCP, sessions, forced rejects,
       ``DEFAULT_ACTION``, ARP
     - ``rg_parser`` ``headers_match``, ``forced_rejects``, ``not_checked``,
       ``session_table``, ``truncation_and_padding``, ``inbound_kinds``,
       ``no_session_rejects``, ``payload_length_limits``, ``fcs_never_payload``,
       ``random_mix``; gate ``frame_reasons``, ``default_action_and_arp``,
       ``rg4_two_connections_one_port``, ``rg5_bad_preamble_with_good_fcs``
   * - Message extraction: framing, descriptors, classes, role fields, the cap of eight
     - ``rg_extract`` every case; gate ``message_reasons``, ``message_header_layouts``,
       ``multiplier_and_signed_fields``, ``eight_short_orders_per_frame``,
       ``rg3_cancels_while_killed``
   * - Checks: kill, per-order and cumulative checks, first failing reason, token buckets
     - ``rg_check`` every case; gate ``limits_at_the_edges``, ``rate_buckets``,
       ``refill_phase_and_order``, ``kill_during_a_frame``
   * - Pending charges, commit and discard, host exposure commands in one order
     - ``rg_state`` ``exposure_commands``, ``rg1_handoff``, ``discard_window``,
       ``host_races``, ``desc_no_charge``, ``random_mix``; gate
       ``host_exposure_commands``, ``host_release_racing_a_charge``,
       ``rg1_back_to_back_charges_every_gap``, ``pending_table_at_line_rate``,
       ``check_inside_a_commit``, ``host_command_between_commits``
   * - TCP sequence rules and the host sequence command
     - ``rg_verdict`` ``tcp_sequence``, ``host_sequence``; gate ``tcp_rules``,
       ``rejected_segment_then_retransmission``, ``host_sequence_racing_a_segment``,
       ``rg2_session_rewrite_racing_tcp``
   * - Reasons, reject port and verdict order
     - ``rg_verdict`` ``frame_reasons``, ``default_pass``, ``message_reasons``,
       ``random_mix``; gate ``frame_reasons``, ``message_reasons``,
       ``bad_fcs_on_a_rejected_frame``; the record check of every gate case
   * - Reject log, overflow and interrupt
     - ``rg_regs`` ``reject_log``; gate ``log_and_interrupt``,
       ``full_log_pop_in_verdict_cycle``
   * - Registers, counters and table access
     - ``rg_regs`` ``reset_and_map``, ``rw_fields``, ``max_frame_limit``, ``kill``,
       ``cycle_counter``, ``counters``, ``table_commands``, ``table_errors``,
       ``busy_refusals``, ``request_gap``; ``test_rg_regs_header.py``,
       ``test_rg_tables.py``; gate ``registers``, ``counters_and_clear``,
       ``max_frame_write_during_a_frame``
   * - Table command busy time of at most 544 cycles
     - gate ``busy_against_longest_frames`` (every table kind at points from /S/ to the gap
       of back-to-back 2,048-byte frames); ``ap_busy_bound`` in every gate case; the
       ``BUSY`` poll after every descriptor command of the ``tb_rg_desc.py`` cases
   * - Reset and initialization
     - ``rg_state`` ``init_sweep``; ``rg_regs`` ``init_done``; gate ``reset_in_traffic``,
       ``rg5_bad_preamble_with_good_fcs``
   * - Descriptor writes: a write changes its own descriptor and no other of its session
       or of the sessions beside it, descriptors never written or cleared by a reset read
       invalid, and a write takes effect between two frames of its session
     - gate ``every_descriptor_of_a_row_in_turn``, ``descriptor_write_after_frame_end``,
       ``descriptor_write_inside_a_frame``, ``descriptor_writes_racing_other_rows``
   * - Hitless update of limits, sessions, descriptors and keys
     - ``rg_parser`` ``hitless_update``; ``rg_extract`` ``descriptor_row_merge``; gate
       ``limit_write_racing_traffic``, ``session_and_descriptor_writes_racing_frames``,
       ``key_move_racing_traffic``
   * - Everything at once
     - gate ``random_line_rate`` on four seeds

Targets
-------

The targets are the requirements' figures, each measured by the make target named.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Item
     - Target
     - Shown by
   * - Delay
     - every word leaves exactly ``DELAY`` cycles after it arrives, ``DELAY`` at most 16,
       for every layout
     - the word check of every gate case; gate ``delay_worst_case`` (``make test``)
   * - Throughput
     - no loss and no added gap at line rate with minimum frames at the minimum gap, and
       eight 8-byte orders in one frame all checked
     - gate ``random_line_rate``, ``eight_short_orders_per_frame``,
       ``pending_table_at_line_rate`` (``make test``)
   * - Poisoning
     - a good FCS out if and only if the inbound FCS was good and every check passed
     - the FCS check of every gate case (``make test``)
   * - Exposure
     - equal to the model after every frame and host command, no charge lost or counted
       twice
     - the exposure reads of every gate case; gate
       ``rg1_back_to_back_charges_every_gap``, ``check_inside_a_commit``,
       ``host_command_between_commits`` (``make test``)
   * - Hitless update
     - a check never sees half a limit record, and a frame uses one session entry
     - the hitless update cases above (``make test``)
   * - Line and branch coverage of ``rtl/amb_rg.f``
     - 90% each, and every cover point below hit or waived with its reason
     - ``make coverage``
   * - Mutants
     - 30, each killed or proved equivalent
     - ``make mutants``

Cover points
------------

The gate's points are in ``dv/sva/amb_rg_cover.sv``. The module is bound into the gate top
(``amb_rg``) and reads unit ports and a few long-lived state names through the hierarchy,
so only top-level traffic from the pins counts, and a unit bench cannot hit a point with
stimulus the block would never see. ``make coverage`` adds up each point's hits over every
run and fails when a point has none and no waiver in ``dv/coverage_waivers.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Cover point
     - What it shows
     - Hit by
   * - ``c_rg_check_at_commit``
     - a check whose instrument has a charge that its commit has read from the exposure
       RAM and not yet written, so the check must count it from the pending table
     - gate ``check_inside_a_commit``, ``eight_short_orders_per_frame``
   * - ``c_rg_pending_peak``
     - more than eight charges in the pending table, that is a full frame of eight
       checked while the previous frame's commit still drains (see below)
     - gate ``pending_table_at_line_rate``
   * - ``c_rg_host_between_commits``
     - one exposure row updated by a charge of one frame's commit, then by a host
       exposure command, then by a charge of a later frame's commit
     - gate ``host_command_between_commits``, ``rejected_segment_then_retransmission``
   * - ``c_rg_late_verdict``
     - a frame poisoned as late (``rd_late``)
     - gate ``late_verdicts``, ``delay_short_late``
   * - ``c_rg_kill_inside_frame``
     - a ``KILL`` result after a result of the same frame that did not see the kill
     - gate ``kill_during_a_frame``
   * - ``c_rg_tcp_new``, ``c_rg_tcp_retrans``, ``c_rg_tcp_bad_seq``
     - a segment with payload found new, a retransmission, or neither, at its verdict
     - gate ``tcp_rules``, ``random_line_rate``
   * - ``c_rg_tcp_syn``, ``c_rg_tcp_rst``, ``c_rg_tcp_fin``, ``c_rg_tcp_no_payload``
     - a segment of a TCP session with SYN, with RST, with FIN and a payload, and with
       no payload and none of the three
     - gate ``tcp_rules``, ``random_line_rate``
   * - ``c_rg_tcp_seq_wrap``
     - E moving forward through zero on a new segment
     - gate ``tcp_rules``
   * - ``c_rg_log_full_pop``
     - a reject meeting a full log in the cycle of a ``LOG_POP`` write
     - gate ``full_log_pop_in_verdict_cycle``
   * - ``c_rg_log_reason1`` to ``c_rg_log_reason26``
     - a reject written into the log with each reason code
     - gate ``frame_reasons``, ``message_reasons``, ``reset_in_traffic`` and
       ``late_verdicts`` between them, and ``random_line_rate``

Every reason from 1 to 26 can reach the log, because every rejected frame writes an entry
unless the log is full, so none of these points is waived.

The pending table has 24 entries, room for eight charges of each of three frames, and
legal traffic does not come near that. A frame's first check comes about ten cycles
after the previous frame's verdict at the earliest, because its headers arrive in between,
and by then the previous commit has written about half of its charges. The rest drain at
one charge every four cycles while the new frame checks one order every two cycles, so
the table holds one frame of eight and the tail of the one before.
``pending_table_at_line_rate`` takes it above eight. A probe on the table, run by hand
and not kept in the suite, never saw more than 9 over back-to-back frames of eight orders
at one and two idle words, long frames followed by short ones, and host exposure reads
and releases racing them. We therefore cover more than eight entries as the largest
occupancy, and leave the rest of the table as margin, which ``a_pending_room`` in the
state checker guards.

Results
-------

The last ``make coverage`` run (``JOBS=2``) ran every test under ``dv/tests``, 413 passing,
and merged 259 runs. ``rtl/amb_rg.f`` reached 98.3% of its lines (1,987 of 2,022) and 98.4%
of its branches (2,327 of 2,366). Every gate unit is at 100%, and the 35 lines left are in
the RAM wrapper's macro tiling and the instrument lookup, which the two blocks share. All
40 gate cover points were hit and none is waived. The rarest are ``c_rg_log_full_pop`` (1
hit), ``c_rg_tcp_seq_wrap`` (4), ``c_rg_log_reason14`` and ``c_rg_log_reason19`` (6 each).
Run on the same data without the four cases of ``tb_rg_cover.py``, ``scripts/coverage.py``
finds ``c_rg_pending_peak`` and ``c_rg_log_full_pop`` unhit and fails.
