// Assertions for amb_rg_regs
module amb_rg_regs_chk (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire pready,
    input wire pslverr,
    input wire rr_rd_first,
    input wire rr_rd_wait_q,
    input wire kill_sync,
    input wire rr_kill_pin_q,
    input wire rr_ctrl_kill_q,
    input wire rr_kill_active,
    input wire rr_init_done,
    input wire rr_cmd_start,
    input wire rr_tbl_busy,
    input wire rr_read_done,
    input wire [511:0] rr_stage_q,
    input wire [12:0] rr_tbl_index_q,
    input wire [3:0] rr_cmd_table_q,
    input wire rr_cmd_we_q,
    input wire rr_lk_pend_q,
    input wire rr_rp_pend_q,
    input wire rr_rx_pend_q,
    input wire rr_rs_pend_q,
    input wire rr_rc_pend_q,
    input wire rr_rv_pend_q,
    input wire rr_lk_req,
    input wire rr_rp_req,
    input wire rr_rx_req,
    input wire rr_rs_req,
    input wire rr_rc_req,
    input wire rr_rv_req,
    input wire lk_ta_ack,
    input wire rp_tbl_ack,
    input wire rx_tbl_ack,
    input wire rs_tbl_ack,
    input wire rc_tbl_ack,
    input wire rv_tbl_ack,
    input wire [5:0] rr_log_count_q,
    input wire rr_log_push,
    input wire rr_log_pop,
    input wire rr_irq_mask_q,
    input wire irq,
    input wire rr_cnt_clear,
    input wire [31:0] rr_cnt_q[51]
);

  // APB timing
  ap_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite |-> pready);
  ap_read_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rd_first |-> !pready);
  ap_read_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rd_first ##1 psel && penable && !pwrite |-> pready);
  ap_read_wait_once :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rd_wait_q |=> !rr_rd_wait_q);
  ap_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  // Kill
  ap_kill_pin_set :
  assert property (@(posedge clk) disable iff (!rst_n) kill_sync |=> rr_kill_pin_q);
  ap_kill_or :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_kill_active == (rr_ctrl_kill_q || rr_kill_pin_q));

  // Table commands: one at a time, held stable, and each unit acks only its own request
  ap_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rr_cmd_start |-> !rr_tbl_busy);
  ap_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rr_lk_pend_q, rr_rp_pend_q || rr_rc_pend_q, rr_rx_pend_q, rr_rs_pend_q, rr_rv_pend_q}
  ));
  ap_rc_with_session :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rc_pend_q && !$past(
      rr_rc_pend_q
  ) |-> rr_rp_pend_q && rr_cmd_we_q);
  ap_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rr_tbl_busy && $past(
      rr_tbl_busy
  ) |-> $stable(
      rr_tbl_index_q
  ) && $stable(
      rr_cmd_table_q
  ) && $stable(
      rr_cmd_we_q
  ));
  ap_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rr_tbl_busy && $past(
      rr_tbl_busy
  ) && !$past(
      rr_read_done
  ) |-> $stable(
      rr_stage_q
  ));
  ap_req_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_lk_req || rr_rp_req || rr_rx_req || rr_rs_req || rr_rc_req || rr_rv_req |->
      rr_init_done);
  ap_ack_lk :
  assert property (@(posedge clk) disable iff (!rst_n) lk_ta_ack |-> rr_lk_req);
  ap_ack_rp :
  assert property (@(posedge clk) disable iff (!rst_n) rp_tbl_ack |-> rr_rp_req);
  ap_ack_rx :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tbl_ack |-> rr_rx_req);
  ap_ack_rs :
  assert property (@(posedge clk) disable iff (!rst_n) rs_tbl_ack |-> rr_rs_req);
  ap_ack_rc :
  assert property (@(posedge clk) disable iff (!rst_n) rc_tbl_ack |-> rr_rc_req);
  ap_ack_rv :
  assert property (@(posedge clk) disable iff (!rst_n) rv_tbl_ack |-> rr_rv_req);

  // Every request drops for a cycle after its ack, before the next command can raise it
  ap_gap_lk :
  assert property (@(posedge clk) disable iff (!rst_n) rr_lk_req && lk_ta_ack |=> !rr_lk_req);
  ap_gap_rp :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rp_req && rp_tbl_ack |=> !rr_rp_req);
  ap_gap_rx :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rx_req && rx_tbl_ack |=> !rr_rx_req);
  ap_gap_rs :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rs_req && rs_tbl_ack |=> !rr_rs_req);
  ap_gap_rc :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rc_req && rc_tbl_ack |=> !rr_rc_req);
  ap_gap_rv :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rv_req && rv_tbl_ack |=> !rr_rv_req);

  // Reject log
  ap_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rr_log_count_q <= 6'd32);
  ap_log_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) rr_log_push |-> rr_log_count_q < 6'd32);
  ap_log_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rr_log_pop |-> rr_log_count_q != 6'd0);
  ap_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      rr_log_count_q != 6'd0 && !rr_irq_mask_q
  ));

  // Counter clear
  ap_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_cnt_clear |=> rr_cnt_q[0] == 0 && rr_cnt_q[9] == 0 && rr_cnt_q[50] == 0);

endmodule

bind amb_rg_regs amb_rg_regs_chk u_amb_rg_regs_chk (.*);

bind amb_rg_regs amb_assert_arm u_rr_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
