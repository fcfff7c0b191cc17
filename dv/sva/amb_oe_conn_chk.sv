// Checker for amb_oe_conn
module amb_oe_conn_chk (
    input logic clk,
    input logic rst_n,
    input logic [15:0] or_rto_init,
    input logic [15:0] or_rto_max,
    input logic [3:0] or_retry_limit,
    input logic or_cmd_valid,
    input logic [2:0] or_cmd,
    input logic [3:0] or_cmd_conn,
    input logic [63:0] or_mdesc_log2,
    input logic rcv_ev_valid,
    input logic [3:0] rcv_ev_conn,
    input logic sch_ev_valid,
    input logic [3:0] sch_ev_conn,
    input logic sch_ev_skip,
    input logic sch_ev_jump,
    input logic [10:0] sch_ev_desc,
    input logic [10:0] sch_ev_to,
    input logic [3:0] sch_ev_kind,
    input logic [31:0] sch_ev_seq,
    input logic [10:0] sch_ev_len,
    input logic acc_rewind_valid,
    input logic [3:0] acc_rewind_conn,
    input logic [15:0] acc_rewind_wait,
    input logic [175:0] acc_head,
    input logic acc_reject_valid,
    input logic [3:0] acc_reject_conn,
    input logic [511:0] acc_snd_nxt,
    input logic acc_adm_write,
    input logic [3:0] acc_adm_conn,
    input logic [10:0] acc_adm_desc,
    input logic [31:0] acc_adm_seq,
    input logic [10:0] acc_adm_len,
    input logic acc_look_valid,
    input logic otx_end_valid,
    input logic [3:0] otx_end_conn,
    input logic [2:0] otx_end_poison,
    input logic [63:0] con_state,
    input logic [511:0] con_snd_una,
    input logic [511:0] con_snd_ptr,
    input logic [511:0] con_snd_max,
    input logic [255:0] con_snd_wnd,
    input logic [175:0] con_ptr_desc,
    input logic [175:0] con_send_limit,
    input logic [15:0] con_due_syn,
    input logic [15:0] con_due_fin,
    input logic [15:0] con_due_rst,
    input logic [15:0] con_due_ack,
    input logic [15:0] con_due_dupack,
    input logic [15:0] con_due_wupd,
    input logic [15:0] con_due_probe,
    input logic [63:0] con_retries,
    input logic [255:0] con_rto,
    input logic con_open_valid,
    input logic [3:0] con_open_conn,
    input logic con_abort_valid,
    input logic [3:0] con_abort_conn,
    input logic con_ev_aborts,
    input logic con_irq_state,
    input logic [15:0] cn_abort_pend,
    input logic [31:0] cn_tmr_kind,
    input logic [15:0] cn_tmr_expired,
    input logic [175:0] cn_head,
    input logic [15:0] cn_wire_ack,
    input logic [15:0] cn_wire_wupd,
    input logic [175:0] cn_rest_len,
    input logic [15:0] cn_rest_known,
    input logic con_look_valid,
    input logic [3:0] con_look_conn,
    input logic [2:0] look_tag_asked,
    input logic look_rd,
    input logic [9:0] look_rd_desc,
    input logic look_read_valid,
    input logic [3:0] look_read_conn,
    input logic look_back,
    input logic look_hit,
    input logic [20:0] look_dist
);

  localparam logic [3:0] ST_CLOSED = 4'd0;
  localparam logic [3:0] ST_SYN_SENT = 4'd1;
  localparam logic [3:0] ST_ESTABLISHED = 4'd2;
  localparam logic [3:0] ST_FIN_WAIT_1 = 4'd3;
  localparam logic [3:0] ST_CLOSING = 4'd5;
  localparam logic [3:0] ST_TIME_WAIT = 4'd6;
  localparam logic [3:0] ST_CLOSE_WAIT = 4'd7;
  localparam logic [3:0] ST_LAST_ACK = 4'd8;
  localparam logic [2:0] CMD_OPEN = 3'd3;
  localparam logic [1:0] TK_NONE = 2'd0;
  localparam logic [1:0] TK_PERSIST = 2'd2;
  localparam logic [1:0] TK_TIME_WAIT = 2'd3;

  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  function automatic logic seq_le(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = b - a;
    return !diff[31];
  endfunction

  function automatic logic seq_lt(input logic [31:0] a, input logic [31:0] b);
    return a != b && seq_le(a, b);
  endfunction

  function automatic logic sends_data(input logic [3:0] st);
    return st == ST_ESTABLISHED || st == ST_FIN_WAIT_1 || st == ST_CLOSING ||
        st == ST_CLOSE_WAIT || st == ST_LAST_ACK;
  endfunction

  // A message of len bytes from seq ends at or before una + wnd
  function automatic logic fits(input logic [31:0] seq, input logic [10:0] len,
                                input logic [31:0] una, input logic [15:0] wnd);
    logic [31:0] over;
    over = seq + {21'd0, len} - una;
    return over[31:16] == 16'd0 && over[15:0] <= wnd;
  endfunction

  // Inputs: segments of one connection at least 4 cycles apart, commands only as regs
  // checks them
  a_segment_spacing :
  assert property (@(posedge clk) disable iff (checks_off)
      rcv_ev_valid |=> !(rcv_ev_valid && rcv_ev_conn == $past(rcv_ev_conn))
      ##1 !(rcv_ev_valid && rcv_ev_conn == $past(rcv_ev_conn, 2)));
  a_open_only_closed :
  assert property (@(posedge clk) disable iff (checks_off)
      or_cmd_valid && or_cmd == CMD_OPEN |-> con_state[or_cmd_conn*4+:4] == ST_CLOSED);

  // Pulses
  a_open_state :
  assert property (@(posedge clk) disable iff (checks_off)
      con_open_valid |-> con_state[con_open_conn*4+:4] == ST_SYN_SENT);
  a_abort_counted :
  assert property (@(posedge clk) disable iff (checks_off) con_ev_aborts == con_abort_valid);
  a_irq_on_change :
  assert property (@(posedge clk) disable iff (checks_off)
      ##1 con_irq_state == (con_state != $past(con_state)));
  a_skip_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip |-> sch_ev_kind == 4'd0);

  // The accept unit answers every look-up request three cycles later, and only those
  a_look_answer_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      acc_look_valid == look_tag_asked[2]);

  // A connection whose rewind waits or is on acc_rewind_* sends no request
  logic [15:0] rewind_pending;
  logic [15:0] rewind_pending_q;

  always_comb begin
    rewind_pending = acc_rewind_wait;
    if (acc_rewind_valid) rewind_pending[acc_rewind_conn] = 1'b1;
  end

  always_ff @(posedge clk) rewind_pending_q <= rewind_pending;

  a_look_not_in_rewind :
  assert property (@(posedge clk) disable iff (checks_off)
      ##1 con_look_valid |-> !rewind_pending_q[con_look_conn]);

  // An answer that is not discarded is the message that holds SND.MAX, neither past it
  // nor ending at or before it
  a_look_not_ahead :
  assert property (@(posedge clk) disable iff (checks_off) look_back |-> !look_dist[20]);
  a_look_not_behind :
  assert property (@(posedge clk) disable iff (checks_off)
      look_back && !look_dist[20] |-> look_hit);

  // Our own copy of every admission's first sequence number and length, by descriptor
  logic [31:0] shadow_seq[1024];
  logic [10:0] shadow_len[1024];
  always_ff @(posedge clk) begin
    if (acc_adm_write) begin
      shadow_seq[acc_adm_desc[9:0]] <= acc_adm_seq;
      shadow_len[acc_adm_desc[9:0]] <= acc_adm_len;
    end
  end

  // An admission at SND.MAX, and the look-up compare, of the cycle before
  logic [15:0] adm_at_max;
  logic [15:0] adm_at_max_q;
  logic [15:0] cn_rest_known_q;
  logic [9:0] look_read_desc;
  logic look_read_valid_q;
  logic [3:0] look_read_conn_q;
  logic [9:0] look_read_desc_q;
  logic [31:0] look_max_q;

  always_comb begin
    for (int c = 0; c < 16; c++) begin
      adm_at_max[c] = acc_adm_write && acc_adm_conn == c && acc_adm_seq == con_snd_max[c*32+:32];
    end
  end

  always_ff @(posedge clk) begin
    adm_at_max_q <= adm_at_max;
    cn_rest_known_q <= cn_rest_known;
    if (look_rd) look_read_desc <= look_rd_desc;
    look_read_valid_q <= look_read_valid;
    look_read_conn_q <= look_read_conn;
    look_read_desc_q <= look_read_desc;
    look_max_q <= con_snd_max[look_read_conn*32+:32];
  end

  // The admission as our copy holds it now, so a word overwritten as it came back is caught
  wire [31:0] look_shadow_seq = shadow_seq[look_read_desc_q];
  wire [10:0] look_shadow_len = shadow_len[look_read_desc_q];
  wire [31:0] look_shadow_into = look_max_q - look_shadow_seq;

  // Values of the cycle before. Under Verilator, $past of a wire declared in the generate
  // block below gave the value after the edge, so we register them here.
  logic [63:0] con_state_q;
  logic [15:0] cn_abort_pend_q;
  logic [15:0] cn_tmr_expired_q;
  logic [255:0] con_rto_q;
  logic [15:0] or_rto_init_q;
  logic [15:0] or_rto_max_q;
  logic [511:0] con_snd_max_q;

  always_ff @(posedge clk) begin
    con_state_q <= con_state;
    cn_abort_pend_q <= cn_abort_pend;
    cn_tmr_expired_q <= cn_tmr_expired;
    con_rto_q <= con_rto;
    or_rto_init_q <= or_rto_init;
    or_rto_max_q <= or_rto_max;
    con_snd_max_q <= con_snd_max;
  end

  // Persist length bound. A frame event that moved SND.MAX with SND.MAX before SND.NXT
  // starts a count, which ends once the length is known, SND.MAX moves again, SND.NXT is no
  // longer past SND.MAX (the next message removed or not yet admitted) or the connection
  // leaves the states that send data. A rewind that has moved SND.NXT back and not yet
  // reached the unit can leave SND.MAX past messages admitted again at the old sequence
  // numbers, so no count runs from the move of SND.NXT until the rewind arrives, nor while
  // acc_rewind_wait is high or the rewind is on acc_rewind_*. A count that meets such a
  // cycle ends, because the unit discards the answer and asks again round robin. In the
  // engine data frame events are a whole frame apart (21 cycles or more), and only a frame
  // event 16 cycles or more after the one before starts a count, because the unit testbench
  // also sends them closer.
  logic [511:0] acc_snd_nxt_q;
  logic [15:0] nxt_back;
  logic [15:0] rewind_waits;
  logic tx_moves_q;
  logic [4:0] tx_gap;
  logic tx_spaced_q;
  logic [3:0] tx_conn_q;
  logic [31:0] tx_end_q;
  logic [15:0] bound_on;
  logic [4:0] bound_age[16];
  logic [15:0] bound_start;
  logic [15:0] bound_done;
  logic [15:0] bound_moved;

  always_comb begin
    for (int c = 0; c < 16; c++) begin
      bound_start[c] = tx_moves_q && tx_spaced_q && tx_conn_q == c &&
          con_snd_max[c*32+:32] == tx_end_q &&
          con_snd_max_q[c*32+:32] != tx_end_q;
      bound_done[c] = cn_rest_known[c] || !sends_data(con_state[c*4+:4]) ||
          !seq_lt(con_snd_max[c*32+:32], acc_snd_nxt[c*32+:32]);
      bound_moved[c] = con_snd_max[c*32+:32] != con_snd_max_q[c*32+:32];
      nxt_back[c] = seq_lt(acc_snd_nxt[c*32+:32], acc_snd_nxt_q[c*32+:32]);
    end
  end

  always_ff @(posedge clk) begin
    tx_moves_q <= sch_ev_valid && !sch_ev_skip && (sch_ev_kind == 4'd1 || sch_ev_kind == 4'd2);
    tx_spaced_q <= tx_gap >= 5'd15;
    if (checks_off) begin
      tx_gap <= 5'd31;
    end else if (tx_moves_q) begin
      tx_gap <= 5'd1;
    end else if (tx_gap != 5'd31) begin
      tx_gap <= tx_gap + 5'd1;
    end
    tx_conn_q <= sch_ev_conn;
    tx_end_q <= sch_ev_seq + {21'd0, sch_ev_len};
    acc_snd_nxt_q <= acc_snd_nxt;
    for (int c = 0; c < 16; c++) begin
      if (checks_off || (con_open_valid && con_open_conn == c)) begin
        rewind_waits[c] <= 1'b0;
      end else if (nxt_back[c]) begin
        rewind_waits[c] <= 1'b1;
      end else if (acc_rewind_valid && acc_rewind_conn == c) begin
        rewind_waits[c] <= 1'b0;
      end
      if (checks_off) begin
        bound_on[c] <= 1'b0;
      end else if (bound_start[c] && !bound_done[c] && !rewind_waits[c] && !nxt_back[c] &&
                   !rewind_pending[c]) begin
        bound_on[c] <= 1'b1;
        bound_age[c] <= 5'd2;
      end else if (bound_done[c] || bound_moved[c] || nxt_back[c] || rewind_pending[c]) begin
        bound_on[c] <= 1'b0;
      end else if (bound_on[c]) begin
        bound_age[c] <= bound_age[c] + 5'd1;
      end
    end
  end

  // Skips with no other event of their connection in the cycle. A rewind, segment
  // (fast retransmit, RST), frame end, timer expiry or host command can each move PTR.DESC
  // too, and so can the walker freeing the descriptor at PTR.DESC.
  logic [15:0] skip_alone;
  logic [15:0] jump_met;
  logic [15:0] skip_missed;
  logic [15:0] jump_met_q;
  logic [15:0] skip_missed_q;
  logic [10:0] jump_to_q;
  logic [175:0] con_ptr_desc_q;

  // Ring steps from position a to position b, in a region of 2^log2 descriptors
  function automatic int ring_steps(logic [10:0] a, logic [10:0] b, logic [3:0] log2);
    int lap;
    int place_a;
    int place_b;
    lap = 1 << ((log2 > 4'd10) ? 10 : log2);
    place_a = (a[10] ? lap : 0) + (a[9:0] % lap);
    place_b = (b[10] ? lap : 0) + (b[9:0] % lap);
    return (place_b - place_a + 2 * lap) % (2 * lap);
  endfunction

  // PTR.DESC inside the run a jump passes, from sch_ev_desc up to sch_ev_to, in a region of
  // 8 or more, else still at sch_ev_desc
  function automatic logic in_run(int c);
    logic [3:0] log2;
    log2 = or_mdesc_log2[c*4+:4];
    if (log2 < 4'd3) return con_ptr_desc[c*11+:11] == sch_ev_desc;
    return ring_steps(sch_ev_desc, con_ptr_desc[c*11+:11], log2) <
        ring_steps(sch_ev_desc, sch_ev_to, log2);
  endfunction

  always_comb begin
    for (int c = 0; c < 16; c++) begin
      skip_alone[c] = sch_ev_valid && sch_ev_skip && sch_ev_conn == c &&
          !(acc_rewind_valid && acc_rewind_conn == c) && !(rcv_ev_valid && rcv_ev_conn == c) &&
          !(otx_end_valid && otx_end_conn == c) && !(or_cmd_valid && or_cmd_conn == c) &&
          !cn_tmr_expired[c] && !(con_ptr_desc[c*11+:11] == cn_head[c*11+:11] &&
                                  acc_head[c*11+:11] != cn_head[c*11+:11]);
      jump_met[c] = skip_alone[c] && sch_ev_jump && in_run(c);
      skip_missed[c] = skip_alone[c] &&
          (sch_ev_jump ? !in_run(c) : con_ptr_desc[c*11+:11] != sch_ev_desc);
    end
  end

  always_ff @(posedge clk) begin
    jump_met_q <= checks_off ? 16'd0 : jump_met;
    skip_missed_q <= checks_off ? 16'd0 : skip_missed;
    jump_to_q <= sch_ev_to;
    con_ptr_desc_q <= con_ptr_desc;
  end

  c_jump_skip_met :
  cover property (@(posedge clk) disable iff (checks_off) |jump_met);
  c_jump_skip_stale :
  cover property (@(posedge clk) disable iff (checks_off) sch_ev_jump && |skip_missed);

  genvar g;
  generate
    for (g = 0; g < 16; g++) begin : g_conn
      wire [3:0] st = con_state[g*4+:4];
      wire [31:0] una = con_snd_una[g*32+:32];
      wire [31:0] ptr = con_snd_ptr[g*32+:32];
      wire [31:0] max = con_snd_max[g*32+:32];
      wire [3:0] st_q = con_state_q[g*4+:4];
      wire synced = st != ST_CLOSED && st != ST_SYN_SENT;

      a_state_legal :
      assert property (@(posedge clk) disable iff (checks_off) st <= 4'd8);

      // A jump skip whose run holds PTR.DESC moves it to sch_ev_to, and any other skip that
      // misses PTR.DESC leaves it
      a_jump_skip_target :
      assert property (@(posedge clk) disable iff (checks_off)
          ##1 jump_met_q[g] |-> con_ptr_desc[g*11+:11] == jump_to_q);
      a_stale_skip_holds :
      assert property (@(posedge clk) disable iff (checks_off)
          ##1 skip_missed_q[g] |-> con_ptr_desc[g*11+:11] == con_ptr_desc_q[g*11+:11]);

      // Send variables in order
      a_una_le_max :
      assert property (@(posedge clk) disable iff (checks_off)
          st != ST_CLOSED |-> seq_le(una, max));
      a_una_le_ptr :
      assert property (@(posedge clk) disable iff (checks_off)
          st != ST_CLOSED |-> seq_le(una, ptr));

      // Owed segments fit the state
      a_rst_closed :
      assert property (@(posedge clk) disable iff (checks_off) con_due_rst[g] |-> st == ST_CLOSED);
      a_syn_sent :
      assert property (@(posedge clk) disable iff (checks_off) con_due_syn[g] |-> st == ST_SYN_SENT);
      a_fin_state :
      assert property (@(posedge clk) disable iff (checks_off)
          con_due_fin[g] |-> st == ST_FIN_WAIT_1 || st == ST_CLOSING || st == ST_LAST_ACK);
      a_ack_synced :
      assert property (@(posedge clk) disable iff (checks_off)
          con_due_ack[g] || con_due_dupack[g] || con_due_wupd[g] || con_due_probe[g] |-> synced);

      // Timer and retries
      a_timer_time_wait :
      assert property (@(posedge clk) disable iff (checks_off)
          ##1 st_q == ST_TIME_WAIT && st == ST_TIME_WAIT |-> cn_tmr_kind[g*2+:2] == TK_TIME_WAIT);
      a_timer_closed :
      assert property (@(posedge clk) disable iff (checks_off)
          ##1 st_q == ST_CLOSED && st == ST_CLOSED |-> cn_tmr_kind[g*2+:2] == TK_NONE);
      a_expired_armed :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_tmr_expired[g] |-> cn_tmr_kind[g*2+:2] != TK_NONE);
      // Two scanner visits, then at most a restart by an acknowledgement of the second
      a_expiry_bound :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_tmr_expired[g] && !cn_tmr_expired_q[g] |-> ##[1:34] !cn_tmr_expired[g]);
      // The persist timer never runs for a message at SND.MAX that fits, nor while that
      // message's length is not known, nor while the whole backlog fits. The timer kind is
      // the one the state of the cycle before asked for, and an admission at SND.MAX gives
      // the length in its own cycle. The ports are named directly, because a wire of this
      // block is sampled after the edge.
      a_persist_unfit :
      assert property (@(posedge clk) disable iff (checks_off)
          (cn_rest_known[g] ? fits(con_snd_max[g*32+:32], cn_rest_len[g*11+:11],
                                   con_snd_una[g*32+:32], con_snd_wnd[g*16+:16]) :
           adm_at_max[g] && fits(con_snd_max[g*32+:32], acc_adm_len, con_snd_una[g*32+:32],
                                 con_snd_wnd[g*16+:16]))
          |=> cn_tmr_kind[g*2+:2] != TK_PERSIST);
      a_persist_known :
      assert property (@(posedge clk) disable iff (checks_off)
          !cn_rest_known[g] && !adm_at_max[g] |=> cn_tmr_kind[g*2+:2] != TK_PERSIST);
      a_persist_backlog_fits :
      assert property (@(posedge clk) disable iff (checks_off)
          fits(acc_snd_nxt[g*32+:32], 11'd0, con_snd_una[g*32+:32], con_snd_wnd[g*16+:16])
          |=> cn_tmr_kind[g*2+:2] != TK_PERSIST);
      // With nothing in flight SND.PTR is SND.MAX, which the persist test relies on
      a_ptr_le_max :
      assert property (@(posedge clk) disable iff (checks_off)
          synced |-> seq_le(ptr, max));
      // A length learned from a look-up is that of a live message that holds SND.MAX, as
      // our copy of its admission gives it
      a_lookup_length :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_rest_known[g] && !cn_rest_known_q[g] && !adm_at_max_q[g] |->
          look_read_valid_q && look_read_conn_q == g &&
          look_shadow_into < {21'd0, look_shadow_len} &&
          cn_rest_len[g*11+:11] == look_shadow_len - look_shadow_into[10:0]);
      // The length of the message after a frame event's is known 16 cycles after the event
      a_persist_length_bound :
      assert property (@(posedge clk) disable iff (checks_off)
          bound_on[g] && bound_age[g] >= 5'd16 |->
          bound_done[g] || bound_moved[g] || nxt_back[g] || rewind_pending[g]);
      a_length_data_state :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_rest_known[g] |-> st == ST_ESTABLISHED || st == ST_FIN_WAIT_1 ||
          st == ST_CLOSING || st == ST_CLOSE_WAIT || st == ST_LAST_ACK);
      // Every message holds 1 to 1,460 bytes, so a known rest does too
      a_length_range :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_rest_known[g] |-> cn_rest_len[g*11+:11] != 11'd0 &&
          cn_rest_len[g*11+:11] <= 11'd1460);

      // What a poisoned frame end or a gate reject leaves owed. In the engine a frame ends
      // before the next transmit event, so the end is checked only without one.
      a_wire_record_open :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_wire_ack[g] || cn_wire_wupd[g] |-> st != ST_CLOSED);
      a_poisoned_end_owes :
      assert property (@(posedge clk) disable iff (checks_off)
          otx_end_valid && otx_end_conn == g && otx_end_poison != 3'd0 && synced &&
          cn_wire_ack[g] && !(sch_ev_valid && sch_ev_conn == g) |=>
          con_due_ack[g] || st == ST_CLOSED);
      a_reject_owes :
      assert property (@(posedge clk) disable iff (checks_off)
          acc_reject_valid && acc_reject_conn == g && synced |=> con_due_ack[g] || st == ST_CLOSED);

      a_retries_bound :
      assert property (@(posedge clk) disable iff (checks_off)
          $stable(or_retry_limit) |-> con_retries[g*4+:4] <= or_retry_limit);
      // A connection keeps its timeout across register writes, so the bound is checked
      // when a timeout is set, against the registers that set it
      a_rto_bound :
      assert property (@(posedge clk) disable iff (checks_off)
          ##1 con_rto[g*16+:16] != con_rto_q[g*16+:16] |->
          con_rto[g*16+:16] <= (or_rto_init_q > or_rto_max_q ? or_rto_init_q : or_rto_max_q));
      a_send_limit :
      assert property (@(posedge clk) disable iff (checks_off) con_send_limit[g*11+:11] <= 11'd1460);

      // A queued abort leaves within one round of the connections
      a_abort_drains :
      assert property (@(posedge clk) disable iff (checks_off)
          cn_abort_pend[g] |-> ##[1:16] !cn_abort_pend[g]);
      a_abort_closed :
      assert property (@(posedge clk) disable iff (checks_off)
          con_abort_valid && con_abort_conn == g |-> st_q != ST_CLOSED || cn_abort_pend_q[g]);
    end
  endgenerate

endmodule

bind amb_oe_conn amb_oe_conn_chk u_amb_oe_conn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .or_rto_init(or_rto_init),
    .or_rto_max(or_rto_max),
    .or_retry_limit(or_retry_limit),
    .or_cmd_valid(or_cmd_valid),
    .or_cmd(or_cmd),
    .or_cmd_conn(or_cmd_conn),
    .or_mdesc_log2(or_mdesc_log2),
    .rcv_ev_valid(rcv_ev_valid),
    .rcv_ev_conn(rcv_ev_conn),
    .sch_ev_valid(sch_ev_valid),
    .sch_ev_conn(sch_ev_conn),
    .sch_ev_skip(sch_ev_skip),
    .sch_ev_jump(sch_ev_jump),
    .sch_ev_desc(sch_ev_desc),
    .sch_ev_to(sch_ev_to),
    .sch_ev_kind(sch_ev_kind),
    .sch_ev_seq(sch_ev_seq),
    .sch_ev_len(sch_ev_len),
    .acc_rewind_valid(acc_rewind_valid),
    .acc_rewind_conn(acc_rewind_conn),
    .acc_rewind_wait(acc_rewind_wait),
    .acc_head(acc_head),
    .acc_reject_valid(acc_reject_valid),
    .acc_reject_conn(acc_reject_conn),
    .acc_snd_nxt(acc_snd_nxt),
    .acc_adm_write(acc_adm_write),
    .acc_adm_conn(acc_adm_conn),
    .acc_adm_desc(acc_adm_desc),
    .acc_adm_seq(acc_adm_seq),
    .acc_adm_len(acc_adm_len),
    .acc_look_valid(acc_look_valid),
    .otx_end_valid(otx_end_valid),
    .otx_end_conn(otx_end_conn),
    .otx_end_poison(otx_end_poison),
    .con_state(con_state),
    .con_snd_una(con_snd_una),
    .con_snd_ptr(con_snd_ptr),
    .con_snd_max(con_snd_max),
    .con_snd_wnd(con_snd_wnd),
    .con_ptr_desc(con_ptr_desc),
    .con_send_limit(con_send_limit),
    .con_due_syn(con_due_syn),
    .con_due_fin(con_due_fin),
    .con_due_rst(con_due_rst),
    .con_due_ack(con_due_ack),
    .con_due_dupack(con_due_dupack),
    .con_due_wupd(con_due_wupd),
    .con_due_probe(con_due_probe),
    .con_retries(con_retries),
    .con_rto(con_rto),
    .con_open_valid(con_open_valid),
    .con_open_conn(con_open_conn),
    .con_abort_valid(con_abort_valid),
    .con_abort_conn(con_abort_conn),
    .con_ev_aborts(con_ev_aborts),
    .con_irq_state(con_irq_state),
    .cn_abort_pend(cn_abort_pend),
    .cn_tmr_kind(cn_tmr_kind),
    .cn_tmr_expired(cn_tmr_expired),
    .cn_head(cn_head),
    .cn_wire_ack(cn_wire_ack),
    .cn_wire_wupd(cn_wire_wupd),
    .cn_rest_len(cn_rest_len),
    .cn_rest_known(cn_rest_known),
    .con_look_valid(con_look_valid),
    .con_look_conn(con_look_conn),
    .look_tag_asked(look_tag_asked),
    .look_rd(look_rd),
    .look_rd_desc(look_rd_desc),
    .look_read_valid(look_read_valid),
    .look_read_conn(look_read_conn),
    .look_back(look_back),
    .look_hit(look_hit),
    .look_dist(look_dist)
);
