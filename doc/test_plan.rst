Test plan
=========

Amber-T2T is checked against a Python reference model (``dv/model``) that takes the same
tables, registers and receive frames as the block and predicts every counter, state row,
sequence entry and order byte. Each unit has its own cocotb testbench in ``dv/tests/unit``,
and the top-level tests in ``dv/tests/top`` drive XGMII and APB through the helpers in
``dv/tb``, where a scoreboard matches every transmitted frame against the model's queued
orders, including its FCS state, padding and checksums. Every test ends by comparing all
29 counters with the model.

Bound checkers in ``dv/sva`` hold the assertions of each unit and are compiled into every
build that contains the unit, unit and top alike. ``make formal`` proves the order queue,
the table command engine and the bank swap in ``dv/formal``. ``make mutants`` applies the
one-line faults of ``dv/mutants/mutants.tsv`` to a copy of the RTL and expects the named
test to fail on each. ``make coverage`` builds everything with line, branch and user
coverage, merges the runs and fails when line or branch coverage drops below 90% with
unwaived lines, or when a cover point of ``dv/sva/amb_cover.sv`` is never hit and has no
waiver in ``dv/coverage_waivers.txt``.

Test names below are the cocotb cases. Top cases are run by the ``test_top*.py`` files in
``dv/tests/top`` and are written "top ``name``". Unit cases are written with their unit,
for example "``commit_ctrl`` ``token_bucket``", and run from
``dv/tests/unit/test_<unit>.py``. The smoke benches ``fx_smoke`` and ``st_smoke`` test the
extractor and state units a second time.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Feature
     - Tests
   * - Receive MAC: decode, preamble and SFD, byte enables, CRC-32, abort, runt,
       over-length with the limit taken at /S/, one verdict per frame
     - ``rx_mac`` ``standard_frames``, ``terminate_lanes``, ``aborts``,
       ``preamble_errors``, ``max_frame_boundary``, ``max_frame_in_flight``,
       ``random_mix``; top ``failed_frames``, ``max_frame_write_during_a_frame``
   * - Header parser: Ethernet with one VLAN tag, IPv4 checks and options, UDP, feed
       match, sequence numbers, payload forwarding, cut streams
     - ``hdr_parser`` ``headers_match``, ``header_errors``, ``feed_table``,
       ``truncation``, ``sequence_numbers``, ``verdict_stream``, ``host_during_frame``,
       ``fields_past_frame_end``, ``type_valid_reset``, ``sequence_wrap``;
       top ``random_traffic``, ``review_seq_gap``, ``header_counters_of_cut_frames``,
       ``sequence_wraps_one_byte``, ``sequence_wraps_two_and_four_bytes``
   * - Field extractor over its whole range: length and type fields at offsets 0 to 7,
       1 and 2 bytes, either order, messages of 8 to 512 bytes, 8 fields of 1 to 8 bytes,
       signs, roles, side codes, malformed and unknown messages, cut packets, withdrawn
       matches
     - ``field_extract`` ``random_layouts``, ``type_offsets_and_early_fields``,
       ``back_to_back_short_messages``, ``field_straddles_packet_end``, ``cut_packets``,
       ``cut_inside_word``, ``malformed_and_unknown``, ``table_readback_and_timing``,
       ``two_byte_codes_one_bit_apart``, ``withdrawn_match``; ``fx_smoke`` every case;
       ``a_withdrawn_quiet`` in the extractor checker; top ``cut_messages``,
       ``random_line_rate``, ``latency_sweep_*``
   * - Price scaling and saturation
     - ``price_scale``; top ``multipliers``
   * - Instrument lookup: both hashes with seeds, 8-way compare, priority, misses, key
       moves, host access
     - ``instr_lookup`` ``hash_matches_spec``, ``hits_every_way``, ``misses``,
       ``key_move``, ``host_waits_for_keys``
   * - Instrument state with speculation and forwarding, verdicts, host reads and writes
       in the merge order
     - ``instr_state`` ``random_streams``, ``back_to_back``, ``long_wait``,
       ``host_in_window``, ``read_after_fail``, ``abandons``, ``join_rule``,
       ``early_records``, ``full_rate``; ``st_smoke`` every case; top ``same_instrument``,
       ``host_state_race``, ``review_forwarding``, ``review_failed_read``
   * - Rules, the exact spread test, and the two banks
     - ``rule_engine`` ``directed_compares``, ``random_traffic_with_verdicts_and_host``;
       ``regs_ta`` ``test_bank_swap``; top ``random_traffic``, ``bank_swap_race``,
       ``random_line_rate``
   * - Commit policies: send-and-poison and wait-for-check
     - ``commit_ctrl`` ``send_and_poison``, ``wait_for_check``,
       ``random_against_model``; top ``failed_frames``, ``random_line_rate``
   * - Rate limit
     - ``commit_ctrl`` ``token_bucket``; top ``rate_limit``
   * - Kill switch, pin and register
     - ``commit_ctrl`` ``kill_switch``; ``regs_ta`` ``test_kill``; top ``kill_switch``
   * - Order building: patching, order IDs and incremental checksums
     - ``order_tx`` ``test_order_frames``, ``test_udp_zero_checksum``; ``commit_ctrl``
       ``handover_latency_and_order_ids``; top ``smoke``, ``multipliers``
   * - Transmit MAC: preamble, padding, verdict padding, poisoning, the 1,518-byte cap,
       gap, host frames and their arbitration
     - ``order_tx`` ``test_reset_idle``, ``test_poison_padding``, ``test_order_cap``,
       ``test_host_frames``, ``test_arbitration``, ``test_table_port``; top
       ``max_frame_cap``
   * - Registers, table commands and refusals
     - ``regs_ta`` ``test_reset_and_map``, ``test_rw_fields``, ``test_host_tx_ctrl``,
       ``test_table_commands``, ``test_busy_refusals``, ``test_random_registers``,
       ``test_random_commands``; ``test_regs_header.py``; top ``smoke``,
       ``busy_refusals``
   * - APB timing: no wait states, read data and refusals of the setup cycle, one wait
       state for a transfer set up in reset, every register and table access output
       driven from a flop
     - every ``regs_ta`` access, which fails on a wait state after reset; ``regs_ta``
       ``test_reset_and_map``, ``test_counters``, ``test_cycle_and_timestamps``,
       ``test_busy_refusals``, ``test_bank_swap``, ``test_no_port_to_port_path`` (Yosys
       finds no combinational path from an input port to an output port of ``amb_regs``
       or ``amb_table_access``); ``amb_regs_prove``; top ``reset_mid_traffic``,
       ``order_id_read_after_write``
   * - Counters
     - ``regs_ta`` ``test_counters``; the counter comparison at the end of every top case
   * - Timestamps
     - ``regs_ta`` ``test_cycle_and_timestamps``; top ``smoke``
   * - Reset and initialization
     - ``rx_mac`` ``init_drops``; ``instr_lookup`` ``init_sweep``; ``instr_state``
       ``init_sweep``; ``rule_engine`` ``init_sweep_and_host_port``; ``regs_ta``
       ``test_init_wait``; top ``reset_mid_traffic``, ``busy_refusals``,
       ``feed_entries_clear_after_reset`` (three seeds of random power-on state)
   * - Latency of at most 14 cycles
     - top ``latency`` (192 placements of 1-byte fields, worst case 13 cycles) and
       ``latency_sweep_0`` to ``latency_sweep_5`` (288 layouts over field widths, byte
       orders, signs, distances, lanes, type offsets, type and length field formats,
       multipliers, every rule clause and message positions, worst case 13 cycles)
   * - Throughput with no loss
     - top ``throughput_min_frames``, ``throughput_max_frames``, ``random_line_rate``;
       ``instr_state`` ``full_rate``
   * - An order leaves if and only if the model fires on the same message
     - the scoreboard in every top case: each transmitted frame must match the next order
       the model queued, byte for byte, and every order the model expects to be sent must
       have been seen when the case ends
   * - Instrument state matches the model after every packet
     - every top case that sends with ``send_checked`` reads the ``STATE`` rows its packet
       touched, 32 or more cycles after the frame's /T/, and compares them with the model
   * - No trigger yields two orders
     - the scoreboard in every top case: a frame left over after its order was matched is
       reported as unexpected, and the ``ORD_*`` counters must equal the model's
   * - A failed frame leaves no trace in instrument or sequence state
     - top ``failed_frames``, ``cut_messages``, ``review_failed_read``,
       ``review_seq_gap``; ``instr_state`` ``read_after_fail``
   * - No order of a failed frame leaves with a good FCS
     - the scoreboard in every top case; top ``failed_frames``, ``max_frame_cap``,
       ``max_inbound_poison``
   * - Every fire ends in exactly one outcome counter
     - ``a_fire_one_outcome`` and ``a_counts_conserved`` in the commit checker; the
       counter comparison of every top case
   * - A field straddling two words at the end of a packet
     - top ``field_straddles_packet_end`` (signed prices of 2 to 8 bytes and 8-byte
       instrument keys in either byte order, ending on the packet's last byte in every
       lane, with the FCS right behind or Ethernet padding between); ``field_extract``
       ``field_straddles_packet_end``
   * - Two triggers for one instrument in one packet
     - top ``same_instrument``; ``instr_state`` ``back_to_back``
   * - An inbound abort after an order has started
     - top ``abort_after_order_start`` (aborts by /E/, idle and /S/ from 1 to 90 cycles
       after the order's /S/, and the same frames on a wait-for-check feed), top
       ``failed_frames`` (aborts by /E/, idle and /S/ at byte 320)
   * - A rule-bank swap racing traffic on the same instrument
     - top ``bank_swap_race``
   * - A maximum-length inbound frame under send-and-poison
     - top ``max_inbound_poison`` (1,522 bytes), ``max_frame_cap`` (over 3,000 bytes
       with ``MAX_FRAME`` at its top)

Cover points
------------

Each point in ``dv/sva/amb_cover.sv`` is a ``cover property`` in a module bound into its
unit, so unit and top builds count it alike, and ``scripts/coverage.py`` adds up its hits
by name over every run.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - What it shows
   * - ``c_rx_term_lane0`` to ``c_rx_term_lane3``
     - a frame ends with /T/ in each lane
   * - ``c_rx_preamble_err``
     - a /S/ with a bad preamble or SFD
   * - ``c_rx_abort``
     - a frame aborted by /E/, another control character or idle
   * - ``c_rx_abort_by_start``
     - a frame aborted by the /S/ of the next one
   * - ``c_rx_runt``, ``c_rx_oversize``, ``c_rx_fcs_err``
     - the remaining receive fail classes
   * - ``c_rx_init_drop``
     - a frame dropped because its /S/ came before ``INIT_DONE``
   * - ``c_fx_abandon``
     - an ``ABANDON`` record after a key went out for a message cut short
   * - ``c_fx_nokey``
     - a ``NOKEY`` record for a message without an instrument field
   * - ``c_fx_back_to_back_8``
     - two 8-byte messages matched two cycles apart, the highest message rate
   * - ``c_fx_type_match_2byte``
     - a type match on a 2-byte code with a nonzero high byte
   * - ``c_fx_capture_history``
     - a role field captured from history as soon as its context loads
   * - ``c_fx_capture_live``
     - a role field captured as its last byte arrives
   * - ``c_lk_miss``
     - a key found in neither table
   * - ``c_lk_both_tables``
     - a key found in both tables, as during a key move
   * - ``c_st_merge_after_merge``
     - two merges on one instrument in consecutive merge slots, the second forwarded
       from the first
   * - ``c_st_waiting_row_replaced``
     - a waiting row replaced by a later merge or host write of its instrument
   * - ``c_st_read_after_fail``
     - a host state read within 8 cycles of a fail verdict that dropped updates
   * - ``c_st_host_write_dirty``
     - a host state write to an instrument with a speculative update
   * - ``c_cc_handover_pending``
     - an order handed over with its verdict pending
   * - ``c_cc_poison_dropped``
     - a queued send-and-poison order dropped because its frame failed
   * - ``c_cc_wait_released``
     - a wait-for-check order handed over after its pass verdict
   * - ``c_cc_wait_dropped``
     - a wait-for-check order dropped because its frame failed
   * - ``c_cc_kill_discard``
     - a kill discarding a queued order
   * - ``c_cc_queue_full``
     - a fire dropped because the queue was full
   * - ``c_cc_rate_limited``
     - a fire dropped for lack of a token
   * - ``c_tx_verdict_padding``
     - zero padding sent while an order waits for its verdict
   * - ``c_tx_cap_1518``
     - an order ended at 1,518 bytes with its verdict still pending
   * - ``c_tx_poisoned``
     - an order sent with an inverted FCS
   * - ``c_tx_host_after_order``
     - a host frame started right behind an order
   * - ``c_rg_swap_held_by_frame``
     - ``SWAP_PENDING`` held while a frame of the old bank is in flight
   * - ``c_rg_stage_refused_busy``
     - a staging write refused while a command is busy
   * - ``c_ta_write_refused``
     - a table write refused with ``ERR`` 3

Results
-------

The last ``make coverage`` run took every test under ``dv/tests``, 109 runs merged in
all. It reached 98.1% of the lines (1,843 of 1,878) and 98.2% of the branches (2,167 of
2,206) of ``rtl/``, and hit all 37 cover points, so none is waived or removed. The rarest are
``c_tx_host_after_order`` (2 hits), ``c_tx_cap_1518`` (5) and ``c_lk_both_tables`` (8).
