// Checker for amb_rg_check
module amb_rg_check_chk #(
    parameter int SESSIONS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic rx_rec_valid,
    input logic [3:0] rx_rec_msg,
    input logic rx_rec_abandon,
    input logic ps_rec_valid,
    input logic [3:0] ps_rec_msg,
    input logic rs_valid,
    input logic [3:0] rs_msg,
    input logic rc_res_valid,
    input logic [3:0] rc_res_msg,
    input logic [4:0] rc_res_order_reason,
    input logic [4:0] rc_res_cumul_reason,
    input logic rc_ev_check_pass,
    input logic rc_ev_check_fail,
    input logic rv_tok_valid,
    input logic [3:0] rv_tok_count,
    input logic [4:0] release_session,
    input logic [5:0] tokq_count,
    input logic [5:0] pending[SESSIONS],
    input logic [15:0] tokens[SESSIONS],
    input logic [15:0] burst[SESSIONS],
    input logic rr_rc_req,
    input logic rc_tbl_ack
);

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // The scaled price joins its record two cycles later, the state record five
  a_price_join :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_rec_valid |-> ##2 ps_rec_valid && ps_rec_msg == $past(rx_rec_msg, 2));
  a_price_only :
  assert property (@(posedge clk) disable iff (checks_off) ps_rec_valid |-> $past(rx_rec_valid, 2));
  a_state_join :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_rec_valid |-> ##5 rs_valid && rs_msg == $past(rx_rec_msg, 5));
  a_state_only :
  assert property (@(posedge clk) disable iff (checks_off) rs_valid |-> $past(rx_rec_valid, 5));

  // One result per record, eight cycles later
  a_result :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_rec_valid |-> ##8 rc_res_valid && rc_res_msg == $past(rx_rec_msg, 8));
  a_result_only :
  assert property (@(posedge clk) disable iff (checks_off) rc_res_valid |-> $past(rx_rec_valid, 8));

  // Reason codes of each kind, none for an abandoned record
  a_order_codes :
  assert property (@(posedge clk) disable iff (checks_off)
      rc_res_valid |-> rc_res_order_reason == 0 ||
      (rc_res_order_reason >= 15 && rc_res_order_reason <= 22));
  a_cumul_codes :
  assert property (@(posedge clk) disable iff (checks_off)
      rc_res_valid |-> rc_res_cumul_reason == 0 ||
      (rc_res_cumul_reason >= 23 && rc_res_cumul_reason <= 25));
  a_abandon_clean :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_rec_valid && rx_rec_abandon |-> ##8 rc_res_order_reason == 0 && rc_res_cumul_reason == 0 &&
      !rc_ev_check_pass && !rc_ev_check_fail);

  // Check events
  a_event_one :
  assert property (@(posedge clk) disable iff (checks_off) !(rc_ev_check_pass && rc_ev_check_fail));
  a_event_with_result :
  assert property (@(posedge clk) disable iff (checks_off)
      (rc_ev_check_pass || rc_ev_check_fail) |-> rc_res_valid);

  // A release never passes the queued records, and pending tokens never go below zero or
  // past what four frames can hold
  a_tokq_bound :
  assert property (@(posedge clk) disable iff (checks_off) tokq_count <= 6'd32);
  a_tokq_release :
  assert property (@(posedge clk) disable iff (checks_off)
      rv_tok_valid |-> int'(tokq_count) >= int'(rv_tok_count));
  a_tokens_released :
  assert property (@(posedge clk) disable iff (checks_off)
      rv_tok_valid |-> int'(pending[release_session]) >= int'(rv_tok_count));
  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    a_pending_bound :
    assert property (@(posedge clk) disable iff (checks_off) pending[s] <= 6'd32);
    a_tokens_bound :
    assert property (@(posedge clk) disable iff (checks_off) tokens[s] <= burst[s]);
  end

  // Session write handshake
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (checks_off) rc_tbl_ack |-> rr_rc_req);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (checks_off) rc_tbl_ack |=> !rc_tbl_ack);

endmodule

bind amb_rg_check amb_rg_check_chk #(
    .SESSIONS(SESSIONS)
) u_amb_rg_check_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rx_rec_valid(rx_rec_valid),
    .rx_rec_msg(rx_rec_msg),
    .rx_rec_abandon(rx_rec_abandon),
    .ps_rec_valid(ps_rec_valid),
    .ps_rec_msg(ps_rec_msg),
    .rs_valid(rs_valid),
    .rs_msg(rs_msg),
    .rc_res_valid(rc_res_valid),
    .rc_res_msg(rc_res_msg),
    .rc_res_order_reason(rc_res_order_reason),
    .rc_res_cumul_reason(rc_res_cumul_reason),
    .rc_ev_check_pass(rc_ev_check_pass),
    .rc_ev_check_fail(rc_ev_check_fail),
    .rv_tok_valid(rv_tok_valid),
    .rv_tok_count(rv_tok_count),
    .release_session(rc_release_session),
    .tokq_count(rc_tokq_count_q),
    .pending(rc_pending),
    .tokens(rc_tokens),
    .burst(rc_burst),
    .rr_rc_req(rr_rc_req),
    .rc_tbl_ack(rc_tbl_ack)
);
