// Cover points of the test plan, one bound module per unit

module amb_rx_mac_cover (
    input wire clk,
    input wire rst_n,
    input wire data_end,
    input wire [2:0] term_lane,
    input wire rxm_ev_preamble_err,
    input wire rxm_ev_abort,
    input wire start_abort,
    input wire rxm_ev_runt,
    input wire rxm_ev_oversize,
    input wire rxm_ev_fcs_err,
    input wire rxm_ev_init_drop
);

  // Terminate lanes
  c_rx_term_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) data_end && term_lane == 3'd0);
  c_rx_term_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) data_end && term_lane == 3'd1);
  c_rx_term_lane2 :
  cover property (@(posedge clk) disable iff (!rst_n) data_end && term_lane == 3'd2);
  c_rx_term_lane3 :
  cover property (@(posedge clk) disable iff (!rst_n) data_end && term_lane == 3'd3);

  // Error classes
  c_rx_preamble_err :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ev_preamble_err);
  c_rx_abort :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ev_abort);
  c_rx_abort_by_start :
  cover property (@(posedge clk) disable iff (!rst_n) start_abort);
  c_rx_runt :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ev_runt);
  c_rx_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ev_oversize);
  c_rx_fcs_err :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ev_fcs_err);
  c_rx_init_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rxm_ev_init_drop);

endmodule

module amb_fx_cover (
    input wire clk,
    input wire rst_n,
    input wire fx_rec_valid,
    input wire [1:0] fx_rec_kind
);

  `include "amb_defs.vh"

c_fx_abandon :
  cover property (@(posedge clk) disable iff (!rst_n)
      fx_rec_valid && fx_rec_kind == AMB_REC_ABANDON);
  c_fx_nokey :
  cover property (@(posedge clk) disable iff (!rst_n) fx_rec_valid && fx_rec_kind == AMB_REC_NOKEY);

endmodule

module amb_fx_frame_cover (
    input wire clk,
    input wire rst_n,
    input wire fx_hd_go_s0,
    input wire [9:0] fx_hd_size_s0,
    input wire hp_ctx_type_w2,
    input wire [15:0] type_value_s0
);

  // Cycles since the last 8-byte message was matched, saturating
  reg [1:0] since_short;
  wire short_go = fx_hd_go_s0 && fx_hd_size_s0 == 10'd8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_short <= 2'd3;
    end else if (short_go) begin
      since_short <= 2'd1;
    end else if (since_short != 2'd3) begin
      since_short <= since_short + 2'd1;
    end
  end

  // At most one message starts per word, so two cycles apart is back to back
  c_fx_back_to_back_8 :
  cover property (@(posedge clk) disable iff (!rst_n) short_go && since_short <= 2'd2);
  c_fx_type_match_2byte :
  cover property (@(posedge clk) disable iff (!rst_n)
      fx_hd_go_s0 && hp_ctx_type_w2 && type_value_s0[15:8] != 8'd0);

endmodule

module amb_fx_fields_cover (
    input wire clk,
    input wire rst_n,
    input wire fx_cx_load_s1,
    input wire fx_cx_on,
    input wire [7:0] cap_s2
);

  reg first_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle <= 1'b0;
    end else begin
      first_cycle <= fx_cx_load_s1;
    end
  end

  // A field whose end is already in the window when the context loads comes from history
  c_fx_capture_history :
  cover property (@(posedge clk) disable iff (!rst_n) fx_cx_on && first_cycle && |cap_s2);
  c_fx_capture_live :
  cover property (@(posedge clk) disable iff (!rst_n) fx_cx_on && !first_cycle && |cap_s2);

endmodule

module amb_instr_lookup_cover (
    input wire clk,
    input wire rst_n,
    input wire lk_valid,
    input wire lk_hit,
    input wire [7:0] lk_match_s2
);

  c_lk_miss :
  cover property (@(posedge clk) disable iff (!rst_n) lk_valid && !lk_hit);
  c_lk_both_tables :
  cover property (@(posedge clk) disable iff (!rst_n)
      lk_valid && |lk_match_s2[3:0] && |lk_match_s2[7:4]);

endmodule

module amb_instr_state_cover (
    input wire clk,
    input wire rst_n,
    input wire st_rec_go_s6,
    input wire st_apply_s6,
    input wire st_last_fwd_s6,
    input wire st_last_valid_s7,
    input wire [11:0] st_last_idx_s7,
    input wire st_verdict_go_s6,
    input wire st_cand_pass_s6,
    input wire st_dirty_any,
    input wire st_host_rd_s3,
    input wire st_host_wr_go_s6,
    input wire st_host_dirty,
    input wire [1:0] st_wait_rd_ptr,
    input wire [2:0] st_wait_count,
    input wire st_wait_pop,
    input wire [11:0] st_wait_idx0,
    input wire [11:0] st_wait_idx1,
    input wire [11:0] st_wait_idx2,
    input wire [11:0] st_wait_idx3
);

  // Last merge-stage write was a message merge
  reg last_merge;
  // Cycles since a fail verdict dropped dirty rows, saturating
  reg [3:0] since_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_merge <= 1'b0;
      since_fail <= 4'hF;
    end else begin
      last_merge <= st_rec_go_s6 && st_apply_s6;
      if (st_verdict_go_s6 && !st_cand_pass_s6 && st_dirty_any) begin
        since_fail <= 4'd0;
      end else if (since_fail != 4'hF) begin
        since_fail <= since_fail + 4'd1;
      end
    end
  end

  // Waiting rows that the merge write of this cycle replaces, not counting the head that
  // leaves in this cycle
  wire [11:0] wait_idx[0:3];
  assign wait_idx[0] = st_wait_idx0;
  assign wait_idx[1] = st_wait_idx1;
  assign wait_idx[2] = st_wait_idx2;
  assign wait_idx[3] = st_wait_idx3;

  reg [3:0] replaced;
  reg [1:0] age;
  integer entry;

  always @* begin
    for (entry = 0; entry < 4; entry = entry + 1) begin
      age = entry[1:0] - st_wait_rd_ptr;
      replaced[entry] = st_last_valid_s7 && wait_idx[entry] == st_last_idx_s7 &&
          {1'b0, age} < st_wait_count && !(st_wait_pop && age == 2'd0);
    end
  end

  c_st_merge_after_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
      st_rec_go_s6 && st_apply_s6 && st_last_fwd_s6 && last_merge);
  c_st_waiting_row_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) |replaced);
  c_st_read_after_fail :
  cover property (@(posedge clk) disable iff (!rst_n) st_host_rd_s3 && since_fail < 4'd8);
  c_st_host_write_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) st_host_wr_go_s6 && st_host_dirty);

endmodule

module amb_commit_ctrl_cover (
    input wire clk,
    input wire rst_n,
    input wire cc_handover,
    input wire cc_head_known,
    input wire cc_head_policy,
    input wire cc_drop_failed,
    input wire cc_discard,
    input wire cc_fire_queue_full,
    input wire cc_fire_rate_limited
);

  `include "amb_defs.vh"

  // Policies at the queue head
  c_cc_handover_pending :
  cover property (@(posedge clk) disable iff (!rst_n) cc_handover && !cc_head_known);
  c_cc_poison_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      cc_drop_failed && cc_head_policy == AMB_POL_POISON);
  c_cc_wait_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      cc_handover && cc_head_policy == AMB_POL_WAIT);
  c_cc_wait_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      cc_drop_failed && cc_head_policy == AMB_POL_WAIT);

  // Drops
  c_cc_kill_discard :
  cover property (@(posedge clk) disable iff (!rst_n) cc_discard);
  c_cc_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cc_fire_queue_full);
  c_cc_rate_limited :
  cover property (@(posedge clk) disable iff (!rst_n) cc_fire_rate_limited);

endmodule

module amb_tx_mac_cover (
    input wire clk,
    input wire rst_n,
    input wire [2:0] tx_state,
    input wire tx_order,
    input wire tx_can_end,
    input wire tx_cap,
    input wire tx_start_host,
    input wire tx_ev_poisoned
);

  localparam [2:0] ST_VERDICT = 3'd4;

  wire waiting = tx_order && tx_state == ST_VERDICT && !tx_can_end;

  c_tx_verdict_padding :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !tx_cap);
  c_tx_cap_1518 :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && tx_cap);
  c_tx_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n) tx_ev_poisoned);

  // tx_order still names the previous frame when the next one starts
  c_tx_host_after_order :
  cover property (@(posedge clk) disable iff (!rst_n) tx_start_host && tx_order);

endmodule

module amb_regs_cover (
    input wire clk,
    input wire rst_n,
    input wire rg_swap_pending_q,
    input wire [5:0] rg_old_frames,
    input wire rg_wr,
    input wire rg_sel_stage,
    input wire ta_busy
);

  c_rg_swap_held_by_frame :
  cover property (@(posedge clk) disable iff (!rst_n) rg_swap_pending_q && rg_old_frames != 6'd0);
  c_rg_stage_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n) rg_wr && rg_sel_stage && ta_busy);

endmodule

module amb_table_access_cover (
    input wire clk,
    input wire rst_n,
    input wire [1:0] ta_state,
    input wire [1:0] ta_check_err
);

  `include "amb_regmap.vh"

  localparam [1:0] TA_CHECK = 2'd1;

  c_ta_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      ta_state == TA_CHECK && ta_check_err == AMB_TBL_ERR_REFUSED);

endmodule

bind amb_rx_mac amb_rx_mac_cover u_rx_mac_cover (
    .clk(clk),
    .rst_n(rst_n),
    .data_end(data_end),
    .term_lane(term_lane),
    .rxm_ev_preamble_err(rxm_ev_preamble_err),
    .rxm_ev_abort(rxm_ev_abort),
    .start_abort(start_abort),
    .rxm_ev_runt(rxm_ev_runt),
    .rxm_ev_oversize(rxm_ev_oversize),
    .rxm_ev_fcs_err(rxm_ev_fcs_err),
    .rxm_ev_init_drop(rxm_ev_init_drop)
);

bind amb_field_extract amb_fx_cover u_fx_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fx_rec_valid(fx_rec_valid),
    .fx_rec_kind(fx_rec_kind)
);

bind amb_fx_frame amb_fx_frame_cover u_fx_frame_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fx_hd_go_s0(fx_hd_go_s0),
    .fx_hd_size_s0(fx_hd_size_s0),
    .hp_ctx_type_w2(hp_ctx_type_w2),
    .type_value_s0(type_value_s0)
);

bind amb_fx_fields amb_fx_fields_cover u_fx_fields_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fx_cx_load_s1(fx_cx_load_s1),
    .fx_cx_on(fx_cx_on),
    .cap_s2(cap_s2)
);

bind amb_instr_lookup amb_instr_lookup_cover u_instr_lookup_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(lk_valid),
    .lk_hit(lk_hit),
    .lk_match_s2(lk_match_s2)
);

bind amb_instr_state amb_instr_state_cover u_instr_state_cover (
    .clk(clk),
    .rst_n(rst_n),
    .st_rec_go_s6(st_rec_go_s6),
    .st_apply_s6(st_apply_s6),
    .st_last_fwd_s6(st_last_fwd_s6),
    .st_last_valid_s7(st_last_valid_s7),
    .st_last_idx_s7(st_last_idx_s7),
    .st_verdict_go_s6(st_verdict_go_s6),
    .st_cand_pass_s6(st_cand_pass_s6),
    .st_dirty_any(|st_dirty),
    .st_host_rd_s3(st_host_rd_s3),
    .st_host_wr_go_s6(st_host_wr_go_s6),
    .st_host_dirty(st_dirty[st_host_idx]),
    .st_wait_rd_ptr(st_wait_rd_ptr),
    .st_wait_count(st_wait_count),
    .st_wait_pop(st_wait_pop),
    .st_wait_idx0(st_wait_idx[0]),
    .st_wait_idx1(st_wait_idx[1]),
    .st_wait_idx2(st_wait_idx[2]),
    .st_wait_idx3(st_wait_idx[3])
);

bind amb_commit_ctrl amb_commit_ctrl_cover u_commit_ctrl_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cc_handover(cc_handover),
    .cc_head_known(cc_q_known[0]),
    .cc_head_policy(cc_q_policy[0]),
    .cc_drop_failed(cc_drop_failed),
    .cc_discard(cc_discard),
    .cc_fire_queue_full(cc_fire_queue_full),
    .cc_fire_rate_limited(cc_fire_rate_limited)
);

bind amb_tx_mac amb_tx_mac_cover u_tx_mac_cover (
    .clk(clk),
    .rst_n(rst_n),
    .tx_state(tx_state),
    .tx_order(tx_order),
    .tx_can_end(tx_can_end),
    .tx_cap(tx_cap),
    .tx_start_host(tx_start_host),
    .tx_ev_poisoned(tx_ev_poisoned)
);

bind amb_regs amb_regs_cover u_regs_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rg_swap_pending_q(rg_swap_pending_q),
    .rg_old_frames(rg_old_frames),
    .rg_wr(rg_wr),
    .rg_sel_stage(rg_sel_stage),
    .ta_busy(ta_busy)
);

bind amb_table_access amb_table_access_cover u_table_access_cover (
    .clk(clk),
    .rst_n(rst_n),
    .ta_state(ta_state),
    .ta_check_err(ta_check_err)
);
