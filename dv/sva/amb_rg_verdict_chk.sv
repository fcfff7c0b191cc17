// Assertions for amb_rg_verdict
module amb_rg_verdict_chk (
    input wire clk,
    input wire rst_n,
    input wire rxm_frame_start,
    input wire rx_fr_valid,
    input wire [3:0] rx_fr_checked,
    input wire rc_res_valid,
    input wire [1:0] rc_res_frame,
    input wire [4:0] rc_res_order_reason,
    input wire [4:0] rc_res_cumul_reason,
    input wire rv_form,
    input wire rv_frq_push,
    input wire rv_frq_pop,
    input wire [3:0] rv_frq_count_q,
    input wire [4:0] rv_tsq_count_q,
    input wire [3:0] rv_slot_count_q[4],
    input wire rv_host_go,
    input wire rr_rv_req,
    input wire rv_dl_valid,
    input wire [1:0] rv_dl_action,
    input wire rv_commit_valid,
    input wire rv_commit_pass,
    input wire rv_tok_valid,
    input wire rv_tok_commit,
    input wire [3:0] rv_tok_count,
    input wire rej_valid,
    input wire [4:0] rej_reason,
    input wire [2:0] rej_class,
    input wire [8:0] rej_msg_index,
    input wire rej_msg_valid,
    input wire [4:0] rej_session,
    input wire rej_session_valid,
    input wire [11:0] rej_instr,
    input wire rej_instr_valid,
    input wire rej_tcp,
    input wire [31:0] rej_seq,
    input wire [63:0] rej_ts,
    input wire rv_ev_passed,
    input wire rv_ev_default_pass,
    input wire rv_ev_arp,
    input wire rv_ev_retrans,
    input wire rv_tbl_ack
);

  localparam [1:0] ACT_POISON = 2'd1;

  // Records and actions, one action per record in order
  int records_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_open <= 0;
    end else begin
      records_open <= records_open + int'(rx_fr_valid) - int'(rv_form);
    end
  end

  ap_form_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) rv_form |-> records_open > 0 || rx_fr_valid);

  // Queues
  ap_frq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_frq_push && !rv_frq_pop |-> rv_frq_count_q < 4'd8);
  ap_tsq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_frame_start && !rv_form |-> rv_tsq_count_q < 5'd16);
  ap_tsq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rv_form |-> rv_tsq_count_q != 5'd0);

  // Result slots
  ap_record_count :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fr_valid |-> rx_fr_checked <= 4'd8);

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    ap_slot_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        rc_res_valid && rc_res_frame == slot |-> rv_slot_count_q[slot] < 4'd8);
  end

  ap_order_reason_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_res_valid && rc_res_order_reason != 0 |->
      rc_res_order_reason >= 5'd15 && rc_res_order_reason <= 5'd22);
  ap_cumul_reason_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rc_res_valid && rc_res_cumul_reason != 0 |->
      rc_res_cumul_reason >= 5'd23 && rc_res_cumul_reason <= 5'd25);

  // Verdict outputs
  ap_commit_with_action :
  assert property (@(posedge clk) disable iff (!rst_n) rv_commit_valid |-> rv_dl_valid);
  ap_tok_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) rv_tok_valid == rv_commit_valid);
  ap_tok_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_tok_valid |-> rv_tok_commit == rv_commit_pass);
  ap_tok_count :
  assert property (@(posedge clk) disable iff (!rst_n) rv_tok_valid |-> rv_tok_count != 4'd0);
  ap_reject_poisons :
  assert property (@(posedge clk) disable iff (!rst_n)
      rej_valid |-> rv_dl_valid && rv_dl_action == ACT_POISON && !rv_commit_pass);
  ap_reject_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rej_valid |-> rej_reason != 5'd0 && rej_reason <= 5'd26);
  ap_msg_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rej_msg_valid |-> rej_valid && rej_reason >= 5'd11 && rej_reason <= 5'd25);
  ap_instr_needs_msg :
  assert property (@(posedge clk) disable iff (!rst_n) rej_instr_valid |-> rej_msg_valid);
  ap_fields_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rej_valid || (rej_reason == 0 && !rej_session_valid && !rej_tcp && rej_ts == 0)) &&
      (rej_msg_valid || (rej_msg_index == 0 && rej_class == 0)) &&
      (rej_session_valid || rej_session == 0) && (rej_instr_valid || rej_instr == 0) &&
      (rej_tcp || rej_seq == 0));
  ap_events_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rv_ev_passed, rv_ev_default_pass, rv_ev_arp, rej_valid}
  ));
  ap_events_with_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_ev_passed || rv_ev_default_pass || rv_ev_arp |-> rv_dl_valid);
  ap_retrans_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_ev_retrans |-> rv_ev_passed && !rv_commit_pass);
  ap_commit_is_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_commit_valid && rv_commit_pass |-> rv_ev_passed && !rv_ev_retrans);

  // Host sequence commands
  ap_host_not_in_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) rv_host_go |-> !rv_form && rr_rv_req);
  ap_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rv_tbl_ack |-> $past(rv_host_go));

endmodule

bind amb_rg_verdict amb_rg_verdict_chk u_amb_rg_verdict_chk (.*);

bind amb_rg_verdict amb_assert_arm u_rv_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
