// Checker for amb_oe_sched
module amb_oe_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic otx_idle,
    input logic [63:0] con_state,
    input logic [511:0] con_snd_una,
    input logic [511:0] con_snd_ptr,
    input logic [511:0] con_snd_max,
    input logic [255:0] con_snd_wnd,
    input logic [175:0] con_ptr_desc,
    input logic [15:0] con_due_rst,
    input logic [15:0] con_due_syn,
    input logic [15:0] con_due_fin,
    input logic [511:0] acc_snd_nxt,
    input logic [15:0] acc_group_open,
    input logic [15:0] acc_gate_hold,
    input logic [511:0] acc_gate_seq,
    input logic acc_desc_valid,
    input logic acc_desc_live,
    input logic acc_find_valid,
    input logic acc_find_found,
    input logic [10:0] acc_find_desc,
    input logic sch_frm_valid,
    input logic [3:0] sch_frm_kind,
    input logic [3:0] sch_frm_conn,
    input logic [31:0] sch_frm_seq,
    input logic [9:0] sch_frm_desc,
    input logic [10:0] sch_frm_len,
    input logic sch_frm_first,
    input logic sch_desc_rd,
    input logic [9:0] sch_desc_idx,
    input logic sch_find_valid,
    input logic [3:0] sch_find_conn,
    input logic [10:0] sch_find_desc,
    input logic sch_ev_valid,
    input logic [3:0] sch_ev_conn,
    input logic [3:0] sch_ev_kind,
    input logic [31:0] sch_ev_seq,
    input logic [10:0] sch_ev_len,
    input logic [10:0] sch_ev_desc,
    input logic sch_ev_skip,
    input logic sch_ev_jump,
    input logic [10:0] sch_ev_to,
    input logic [4:0] aq_count,
    input logic [1:0] pf_state,
    input logic take1,
    input logic take2,
    input logic take3,
    input logic take4,
    input logic [15:0] stale,
    input logic [3:0] pf_conn,
    input logic [10:0] pf_pos,
    input logic [3:0] c3_conn,
    input logic [32:0] queued,
    input logic [32:0] late,
    input logic [5:0] late_count,
    input logic [5:0] late_front,
    input logic [3:0] aq_rd,
    input logic [15:0] aq_alive,
    input logic [3:0] aq_conn[16],
    input logic [79:0] turn_count,
    input logic [15:0] con_persist,
    input logic [395:0] wait_count
);

  localparam logic [3:0] KIND_DATA = 4'd1;
  localparam logic [3:0] KIND_RESEND = 4'd2;
  localparam logic [3:0] KIND_SYN = 4'd5;
  localparam logic [3:0] KIND_FIN = 4'd6;
  localparam logic [3:0] KIND_RST = 4'd7;
  localparam logic [3:0] KIND_RAW = 4'd8;
  localparam logic [3:0] ST_SYN_SENT = 4'd1;
  localparam logic [1:0] PF_READ = 2'd1;
  localparam logic [1:0] PF_HOLD = 2'd2;
  localparam logic [1:0] PF_FIND = 2'd3;
  localparam logic [5:0] WAIT_CLASS3 = 6'd16;
  localparam logic [5:0] WAIT_RAW = 6'd32;

  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // Values of the cycle before, indexed by the frame's connection
  logic [511:0] con_snd_una_q, con_snd_ptr_q, con_snd_max_q, acc_snd_nxt_q;
  logic [255:0] con_snd_wnd_q;
  logic [175:0] con_ptr_desc_q;
  logic [63:0] con_state_q;
  logic [15:0] con_due_rst_q, con_due_syn_q, con_due_fin_q, acc_group_open_q, stale_q;
  logic [15:0] acc_gate_hold_q;
  logic [511:0] acc_gate_seq_q;

  always_ff @(posedge clk) begin
    con_snd_una_q <= con_snd_una;
    con_snd_ptr_q <= con_snd_ptr;
    con_snd_max_q <= con_snd_max;
    acc_snd_nxt_q <= acc_snd_nxt;
    con_snd_wnd_q <= con_snd_wnd;
    con_ptr_desc_q <= con_ptr_desc;
    con_state_q <= con_state;
    con_due_rst_q <= con_due_rst;
    con_due_syn_q <= con_due_syn;
    con_due_fin_q <= con_due_fin;
    acc_group_open_q <= acc_group_open;
    stale_q <= stale;
    acc_gate_hold_q <= acc_gate_hold;
    acc_gate_seq_q <= acc_gate_seq;
  end

  wire frm_data = sch_frm_kind == KIND_DATA || sch_frm_kind == KIND_RESEND;

  // Window of a data frame against the state it was chosen on
  function automatic logic fits(input logic [31:0] seq, input logic [10:0] len,
                                input logic [31:0] una, input logic [15:0] wnd);
    logic [31:0] over;
    over = seq + {21'd0, len} - una;
    return over <= {16'd0, wnd};
  endfunction

  // Descriptor read protocol of the accept unit
  a_desc_return :
  assert property (@(posedge clk) disable iff (checks_off) sch_desc_rd |-> ##2 acc_desc_valid);
  a_desc_only_asked :
  assert property (@(posedge clk) disable iff (checks_off) acc_desc_valid |-> $past(sch_desc_rd, 2));
  a_one_read :
  assert property (@(posedge clk) disable iff (checks_off) sch_desc_rd |=> !sch_desc_rd);

  // Look-up protocol of the accept unit
  a_find_return :
  assert property (@(posedge clk) disable iff (checks_off) sch_find_valid |-> ##3 acc_find_valid);
  a_find_only_asked :
  assert property (@(posedge clk) disable iff (checks_off)
      acc_find_valid |-> $past(sch_find_valid, 3));

  // At most one read or look-up in flight, counted from the request to its answer
  logic [1:0] rd_flight;
  logic [2:0] find_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_flight <= '0;
      find_flight <= '0;
    end else begin
      rd_flight <= {rd_flight[0], sch_desc_rd};
      find_flight <= {find_flight[1:0], sch_find_valid};
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_desc_rd || sch_find_valid |->
      !(sch_desc_rd && sch_find_valid) && rd_flight == 2'd0 && find_flight == 3'd0);

  // The read carries the index of PTR.DESC of its issue cycle, and the candidate keeps the
  // whole position
  a_read_at_pointer :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_desc_rd |-> pf_pos == con_ptr_desc_q[pf_conn*11+:11] && sch_desc_idx == pf_pos[9:0]);

  // A skip names the position its read was issued for, and that read was issued while the
  // connection had unsent data, so PTR.DESC lay inside the ring then. A jump names it too,
  // because its look-up starts at the position read. A descriptor the walker frees while
  // the read is out starts a look-up too.
  logic rd_unsent;
  logic [3:0] rd_conn;
  logic [10:0] rd_pos;
  wire [31:0] rd_ahead = acc_snd_nxt_q[pf_conn*32+:32] - con_snd_ptr_q[pf_conn*32+:32];

  always_ff @(posedge clk) begin
    if (sch_desc_rd) begin
      rd_conn <= pf_conn;
      rd_pos <= pf_pos;
      rd_unsent <= rd_ahead != 32'd0 && !rd_ahead[31];
    end
  end

  a_skip_in_ring :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip |->
      rd_unsent && sch_ev_conn == rd_conn && sch_ev_desc == rd_pos);

  // A look-up follows a read that found the descriptor removed, and starts where it read.
  // A plain skip follows a live read, and a jump carries the answer of its own look-up.
  logic [3:0] find_conn;
  logic [10:0] find_pos;

  always_ff @(posedge clk) begin
    if (sch_find_valid) begin
      find_conn <= sch_find_conn;
      find_pos <= sch_find_desc;
    end
  end

  a_find_removed :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_find_valid |->
      $past(acc_desc_valid) && !$past(acc_desc_live) &&
      sch_find_conn == rd_conn && sch_find_desc == rd_pos);
  a_skip_live :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip && !sch_ev_jump |->
      $past(acc_desc_valid) && $past(acc_desc_live));
  a_jump_answer :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip && sch_ev_jump |->
      $past(acc_find_valid) && $past(acc_find_found) && sch_ev_to == $past(acc_find_desc) &&
      sch_ev_conn == find_conn && sch_ev_desc == find_pos);

  // Choice
  a_one_class :
  assert property (@(posedge clk) disable iff (checks_off)
      $onehot0({take1, take2, take3, take4}));
  a_frame_on_idle :
  assert property (@(posedge clk) disable iff (checks_off) sch_frm_valid |-> $past(otx_idle));
  a_frame_pulse :
  assert property (@(posedge clk) disable iff (checks_off) sch_frm_valid |=> !sch_frm_valid);
  a_frame_fresh :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && sch_frm_kind != KIND_RAW |-> !stale_q[sch_frm_conn]);
  a_data_window :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data |->
      fits(sch_frm_seq, sch_frm_len, con_snd_una_q[sch_frm_conn*32+:32],
           con_snd_wnd_q[sch_frm_conn*16+:16]));
  a_data_at_pointer :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data |-> sch_frm_desc == con_ptr_desc_q[sch_frm_conn*11+:10]);
  a_data_above_gate :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data && acc_gate_hold_q[sch_frm_conn] |->
      acc_gate_seq_q[sch_frm_conn*32+:32] - sch_frm_seq >= 32'h8000_0000);
  a_first_is_new :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data && $past(take1) |->
      sch_frm_first && sch_frm_seq == con_snd_ptr_q[sch_frm_conn*32+:32] &&
      sch_frm_seq - con_snd_max_q[sch_frm_conn*32+:32] < 32'h8000_0000);
  a_kind_first :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data |-> sch_frm_first == (sch_frm_kind == KIND_DATA));
  a_data_len :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data |-> sch_frm_len != 11'd0 && sch_frm_len <= 11'd1460);
  a_rst_due :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && sch_frm_kind == KIND_RST |-> con_due_rst_q[sch_frm_conn]);
  a_syn_due :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && sch_frm_kind == KIND_SYN |->
      con_due_syn_q[sch_frm_conn] && con_state_q[sch_frm_conn*4+:4] == ST_SYN_SENT);
  a_fin_after_data :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && sch_frm_kind == KIND_FIN |->
      con_due_fin_q[sch_frm_conn] && !acc_group_open_q[sch_frm_conn] &&
      con_snd_ptr_q[sch_frm_conn*32+:32] == acc_snd_nxt_q[sch_frm_conn*32+:32] &&
      sch_frm_seq == acc_snd_nxt_q[sch_frm_conn*32+:32]);

  // Transmit events follow the frames
  a_event_with_frame :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && sch_frm_kind != KIND_RAW |->
      sch_ev_valid && !sch_ev_skip && sch_ev_conn == sch_frm_conn &&
      sch_ev_kind == sch_frm_kind && sch_ev_seq == sch_frm_seq);
  a_event_data :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_frm_valid && frm_data |->
      sch_ev_desc == con_ptr_desc_q[sch_frm_conn*11+:11] && sch_ev_len == sch_frm_len);
  a_skip_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip |-> !sch_frm_valid);
  // A jump may find PTR.DESC moved on by the walker, and amb_oe_conn places it in the run
  a_skip_at_pointer :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip && !sch_ev_jump |->
      sch_ev_desc == con_ptr_desc_q[sch_ev_conn*11+:11]);
  a_no_event_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && !sch_ev_skip |-> sch_frm_valid);

  // Queue bound
  a_queue_bound :
  assert property (@(posedge clk) disable iff (checks_off) aq_count <= 5'd16);

  // Late queue: one entry per queued wait, and only the front is chosen, unless it is a
  // class 2 wait still looking for its frame
  wire late_any = late_count != 6'd0;
  wire front_late = late_any && late[late_front];
  wire front_class2 = front_late && late_front < WAIT_CLASS3;
  wire front_held = front_class2 && pf_state == PF_HOLD && pf_conn == late_front[3:0];
  wire front_looking = front_class2 && !front_held;
  wire late_rules = late_any && !front_looking;
  wire take_any = take1 || take2 || take3 || take4;

  a_late_count :
  assert property (@(posedge clk) disable iff (checks_off) late_count == 6'($countones(queued)));
  a_late_front_queued :
  assert property (@(posedge clk) disable iff (checks_off) late_any |-> queued[late_front]);
  a_late_leaving :
  assert property (@(posedge clk) disable iff (checks_off) late_any && !front_late |-> !take_any);
  a_late_no_first :
  assert property (@(posedge clk) disable iff (checks_off) late_rules |-> !take1);
  a_late_class2 :
  assert property (@(posedge clk) disable iff (checks_off)
      late_any && take2 |-> late_front < WAIT_CLASS3 && pf_conn == late_front[3:0]);
  a_late_class3 :
  assert property (@(posedge clk) disable iff (checks_off)
      late_rules && take3 |->
      late_front >= WAIT_CLASS3 && late_front < WAIT_RAW && c3_conn == late_front[3:0]);
  a_late_raw :
  assert property (@(posedge clk) disable iff (checks_off)
      late_rules && take4 |-> late_front == WAIT_RAW);
  a_late_held_only :
  assert property (@(posedge clk) disable iff (checks_off)
      front_held && take_any |-> take2 && pf_conn == late_front[3:0]);
  a_late_looking_class2 :
  assert property (@(posedge clk) disable iff (checks_off)
      front_looking && take2 |-> pf_conn == late_front[3:0]);

  // Class 1 turns: each connection's count matches its live entries in the admission queue
  logic [79:0] live_entries;
  logic [3:0] slot;

  always_comb begin
    live_entries = '0;
    for (int q = 0; q < 16; q++) begin
      slot = aq_rd + 4'(q);
      if (5'(q) < aq_count && aq_alive[slot]) begin
        live_entries[aq_conn[slot]*5+:5] = live_entries[aq_conn[slot]*5+:5] + 5'd1;
      end
    end
  end

  a_turn_count :
  assert property (@(posedge clk) disable iff (checks_off) turn_count == live_entries);

  // A running persist timer holds the class 2 wait at zero, unless the wait is queued
  // behind another front and keeps its count for its turn
  for (genvar p = 0; p < 16; p++) begin : g_persist
    a_persist_wait :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(con_persist[p] && !queued[p]) |-> wait_count[p*12+:12] == 12'd0);
  end

  c_class1 :
  cover property (@(posedge clk) disable iff (checks_off) take1);
  c_class2 :
  cover property (@(posedge clk) disable iff (checks_off) take2);
  c_skip :
  cover property (@(posedge clk) disable iff (checks_off) sch_ev_valid && sch_ev_skip);
  c_jump :
  cover property (@(posedge clk) disable iff (checks_off)
      sch_ev_valid && sch_ev_skip && sch_ev_jump);
  c_find :
  cover property (@(posedge clk) disable iff (checks_off) pf_state == PF_FIND);
  c_read :
  cover property (@(posedge clk) disable iff (checks_off) pf_state == PF_READ);
  c_late_class2 :
  cover property (@(posedge clk) disable iff (checks_off) late_any && take2);
  c_late_class3 :
  cover property (@(posedge clk) disable iff (checks_off) late_any && take3);
  c_late_raw :
  cover property (@(posedge clk) disable iff (checks_off) late_any && take4);
  c_late_looking_frame :
  cover property (@(posedge clk) disable iff (checks_off) front_looking && take_any);

endmodule

bind amb_oe_sched amb_oe_sched_chk u_amb_oe_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .otx_idle(otx_idle),
    .con_state(con_state),
    .con_snd_una(con_snd_una),
    .con_snd_ptr(con_snd_ptr),
    .con_snd_max(con_snd_max),
    .con_snd_wnd(con_snd_wnd),
    .con_ptr_desc(con_ptr_desc),
    .con_due_rst(con_due_rst),
    .con_due_syn(con_due_syn),
    .con_due_fin(con_due_fin),
    .acc_snd_nxt(acc_snd_nxt),
    .acc_group_open(acc_group_open),
    .acc_gate_hold(acc_gate_hold),
    .acc_gate_seq(acc_gate_seq),
    .acc_desc_valid(acc_desc_valid),
    .acc_desc_live(acc_desc_live),
    .acc_find_valid(acc_find_valid),
    .acc_find_found(acc_find_found),
    .acc_find_desc(acc_find_desc),
    .sch_frm_valid(sch_frm_valid),
    .sch_frm_kind(sch_frm_kind),
    .sch_frm_conn(sch_frm_conn),
    .sch_frm_seq(sch_frm_seq),
    .sch_frm_desc(sch_frm_desc),
    .sch_frm_len(sch_frm_len),
    .sch_frm_first(sch_frm_first),
    .sch_desc_rd(sch_desc_rd),
    .sch_desc_idx(sch_desc_idx),
    .sch_find_valid(sch_find_valid),
    .sch_find_conn(sch_find_conn),
    .sch_find_desc(sch_find_desc),
    .sch_ev_valid(sch_ev_valid),
    .sch_ev_conn(sch_ev_conn),
    .sch_ev_kind(sch_ev_kind),
    .sch_ev_seq(sch_ev_seq),
    .sch_ev_len(sch_ev_len),
    .sch_ev_desc(sch_ev_desc),
    .sch_ev_skip(sch_ev_skip),
    .sch_ev_jump(sch_ev_jump),
    .sch_ev_to(sch_ev_to),
    .aq_count(aq_count),
    .pf_state(pf_state),
    .take1(take1),
    .take2(take2),
    .take3(take3),
    .take4(take4),
    .stale(stale),
    .pf_conn(pf_conn),
    .pf_pos(pf_pos),
    .c3_conn(c3_conn),
    .queued(queued),
    .late(late),
    .late_count(late_count),
    .late_front(late_front),
    .aq_rd(aq_rd),
    .aq_alive(aq_alive),
    .aq_conn(aq_conn),
    .turn_count(turn_count),
    .con_persist(con_persist),
    .wait_count(wait_count)
);
