// Assertions for amb_table_access
module amb_table_access_chk (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire ta_busy,
    input wire ta_start,
    input wire [1:0] ta_state,
    input wire [6:0] ta_req_q,
    input wire [6:0] ta_acks,
    input wire ta_we,
    input wire [3:0] ta_table,
    input wire ta_bank,
    input wire [12:0] ta_index,
    input wire [511:0] ta_stage
);

  localparam logic [1:0] TA_CHECK = 2'd1;

  wire ta_done = |(ta_acks & ta_req_q);

  // One request at a time, only after initialization
  ap_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ta_req_q));
  ap_req_init :
  assert property (@(posedge clk) disable iff (!rst_n) |ta_req_q |-> init_done);
  ap_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) |ta_req_q |-> ta_busy);

  // A request holds, with its command, until its ack
  ap_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) |ta_req_q && !ta_done |=> ta_req_q == $past(
      ta_req_q
  ));
  ap_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ta_done |=> ta_req_q == 0);
  ap_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) (ta_acks & ~ta_req_q) == 0);

  // Nothing staged changes under a busy command, except read data at its ack
  ap_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ta_busy |=> $stable(
      ta_we
  ) && $stable(
      ta_table
  ) && $stable(
      ta_bank
  ) && $stable(
      ta_index
  ));
  ap_stage_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ta_busy && !(ta_done && !ta_we) |=> $stable(
      ta_stage
  ));
  ap_stage_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ta_busy && ta_we |=> $stable(ta_stage));

  // A command is checked in the cycle after its write
  ap_start_check :
  assert property (@(posedge clk) disable iff (!rst_n) ta_start |=> ta_state == TA_CHECK);
  ap_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ta_start |-> !ta_busy);

endmodule

bind amb_table_access amb_table_access_chk u_amb_table_access_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .ta_busy(ta_busy),
    .ta_start(ta_start),
    .ta_state(ta_state),
    .ta_req_q(ta_req_q),
    .ta_acks(ta_acks),
    .ta_we(ta_we),
    .ta_table(ta_table),
    .ta_bank(ta_bank),
    .ta_index(ta_index),
    .ta_stage(ta_stage)
);
