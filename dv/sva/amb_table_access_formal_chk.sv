// Simulation twins of the table access formal properties
// The command bound is checked in its one-cycle steps, because units may hold an ack back
// for a whole frame in simulation.
module amb_table_access_formal_chk (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire rg_tbl_wr,
    input wire [7:0] rg_tbl_addr,
    input wire ta_busy,
    input wire [1:0] ta_err,
    input wire ta_we,
    input wire [3:0] ta_table,
    input wire ta_bank,
    input wire [12:0] ta_index,
    input wire [511:0] ta_wdata,
    input wire [6:0] ta_reqs,
    input wire [6:0] ta_acks
);

  `include "amb_regmap.vh"

  wire acked = (ta_reqs & ta_acks) != 7'd0;

  // One request at a time, only while busy
  ap_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ta_reqs));
  ap_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ta_reqs != 7'd0 |-> ta_busy);

  // A request holds with its command until its ack, then drops
  ap_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ta_reqs != 7'd0 && !acked |=> $stable(
      ta_reqs
  ) && $stable(
      ta_we
  ) && $stable(
      ta_table
  ) && $stable(
      ta_bank
  ) && $stable(
      ta_index
  ));
  ap_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) acked |=> ta_reqs == 7'd0 && !ta_busy);

  // Command and staging words never change while busy
  ap_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ta_busy ##1 ta_busy |-> $stable(
      ta_we
  ) && $stable(
      ta_table
  ) && $stable(
      ta_bank
  ) && $stable(
      ta_index
  ));
  ap_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ta_busy |-> $stable(ta_wdata));

  // A TBL_CMD write while idle starts a command, and ERR reads 0 until it ends
  ap_cmd_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_tbl_wr && !ta_busy && rg_tbl_addr == AMB_REG_TBL_CMD[7:0] |=> ta_busy);
  ap_err_clear_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ta_busy |-> ta_err == 2'd0);

  // A checked command raises its request or ends in the next cycle
  ap_check_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      ta_busy && ta_reqs == 7'd0 && init_done |=> !ta_busy || ta_reqs != 7'd0);

endmodule

bind amb_table_access amb_table_access_formal_chk u_table_access_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .rg_tbl_wr(rg_tbl_wr),
    .rg_tbl_addr(rg_tbl_addr),
    .ta_busy(ta_busy),
    .ta_err(ta_err),
    .ta_we(ta_we),
    .ta_table(ta_table),
    .ta_bank(ta_bank),
    .ta_index(ta_index),
    .ta_wdata(ta_wdata),
    .ta_reqs({ta_tx_req, ta_ob_req, ta_re_req, ta_st_req, ta_lk_req, ta_fx_req, ta_hp_req}),
    .ta_acks({tx_ta_ack, ob_ta_ack, re_ta_ack, st_ta_ack, lk_ta_ack, fx_ta_ack, hp_ta_ack})
);
