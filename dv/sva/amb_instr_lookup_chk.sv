// Checker for amb_instr_lookup
module amb_instr_lookup_chk (
    input logic clk,
    input logic rst_n,
    input logic fx_key_valid,
    input logic lk_valid,
    input logic lk_hit,
    input logic lk_init_done,
    input logic lk_ev_no_instr,
    input logic ta_lk_req,
    input logic lk_ta_ack
);

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // Frames are dropped until initialization ends
  a_no_key_in_init :
  assert property (@(posedge clk) disable iff (checks_off) fx_key_valid |-> lk_init_done);

  // Compare one cycle after capture
  a_compare_cycle :
  assert property (@(posedge clk) disable iff (checks_off) lk_valid == $past(fx_key_valid));

  // Misses are counted
  a_miss_count :
  assert property (@(posedge clk) disable iff (checks_off) lk_ev_no_instr == $past(
      lk_valid && !lk_hit
  ));

  // Host handshake
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (checks_off) lk_ta_ack |-> ta_lk_req);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (checks_off) lk_ta_ack |=> !lk_ta_ack);

  // Initialization ends once
  a_init_stays :
  assert property (@(posedge clk) disable iff (checks_off) lk_init_done |=> lk_init_done);

endmodule

bind amb_instr_lookup amb_instr_lookup_chk u_amb_instr_lookup_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fx_key_valid(fx_key_valid),
    .lk_valid(lk_valid),
    .lk_hit(lk_hit),
    .lk_init_done(lk_init_done),
    .lk_ev_no_instr(lk_ev_no_instr),
    .ta_lk_req(ta_lk_req),
    .lk_ta_ack(lk_ta_ack)
);
