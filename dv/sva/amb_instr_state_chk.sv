// Checker for amb_instr_state
module amb_instr_state_chk #(
    parameter int RF_DEPTH = 4,
    parameter int OQ_DEPTH = 4,
    parameter int WB_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lk_valid,
    input logic st_init_done,
    input logic ps_rec_valid,
    input logic ps_verdict_valid,
    input logic rf_push,
    input logic rf_pop,
    input logic [$clog2(RF_DEPTH):0] rf_count,
    input logic rf_arriving,
    input logic oq_push,
    input logic oq_pop,
    input logic [$clog2(OQ_DEPTH):0] oq_count,
    input logic wb_push,
    input logic wb_pop,
    input logic [$clog2(WB_DEPTH):0] wb_count,
    input logic rec_go,
    input logic verdict_go,
    input logic [3:0] rec_msg,
    input logic [3:0] row_msg,
    input logic st_valid,
    input logic st_verdict_valid,
    input logic ta_st_req,
    input logic st_ta_ack
);

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // The join is empty when a verdict is applied
  a_join_empty :
  assert property (@(posedge clk) disable iff (checks_off)
      verdict_go |-> (rf_count == 0) && !rf_arriving);

  // Queue bounds
  a_rf_overflow :
  assert property (@(posedge clk) disable iff (checks_off) rf_push |-> (int'(rf_count) < RF_DEPTH) || rf_pop);
  a_rf_underflow :
  assert property (@(posedge clk) disable iff (checks_off) rf_pop |-> rf_count != 0);
  a_oq_overflow :
  assert property (@(posedge clk) disable iff (checks_off) oq_push |-> (int'(oq_count) < OQ_DEPTH) || oq_pop);
  a_oq_underflow :
  assert property (@(posedge clk) disable iff (checks_off) oq_pop |-> oq_count != 0);
  a_wb_overflow :
  assert property (@(posedge clk) disable iff (checks_off) wb_push |-> (int'(wb_count) < WB_DEPTH) || wb_pop);
  a_wb_underflow :
  assert property (@(posedge clk) disable iff (checks_off) wb_pop |-> wb_count != 0);

  // A record merges with the row of its own message
  a_pair_msg :
  assert property (@(posedge clk) disable iff (checks_off) rec_go |-> rec_msg == row_msg);

  // Upstream protocol
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (checks_off) lk_valid |-> st_init_done);
  a_no_share :
  assert property (@(posedge clk) disable iff (checks_off) !(ps_rec_valid && ps_verdict_valid));

  // Outputs
  a_out_apart :
  assert property (@(posedge clk) disable iff (checks_off) !(st_valid && st_verdict_valid));
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (checks_off) st_ta_ack |-> ta_st_req);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (checks_off) st_ta_ack |=> !st_ta_ack);
  a_init_stays :
  assert property (@(posedge clk) disable iff (checks_off) st_init_done |=> st_init_done);

endmodule

bind amb_instr_state amb_instr_state_chk #(
    .RF_DEPTH(RF_DEPTH),
    .OQ_DEPTH(OQ_DEPTH),
    .WB_DEPTH(WB_DEPTH)
) u_amb_instr_state_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(lk_valid),
    .st_init_done(st_init_done),
    .ps_rec_valid(ps_rec_valid),
    .ps_verdict_valid(ps_verdict_valid),
    .rf_push(st_rf_push),
    .rf_pop(st_rf_pop),
    .rf_count(st_rf_count),
    .rf_arriving(st_lk_valid_s3),
    .oq_push(st_oq_push),
    .oq_pop(st_oq_pop),
    .oq_count(st_oq_count),
    .wb_push(st_wb_push),
    .wb_pop(st_wb_pop),
    .wb_count(st_wb_count),
    .rec_go(st_rec_go_s6),
    .verdict_go(st_vd_go_s6),
    .rec_msg(st_c_msg),
    .row_msg(st_rf_msg[st_rf_rd_ptr]),
    .st_valid(st_valid),
    .st_verdict_valid(st_verdict_valid),
    .ta_st_req(ta_st_req),
    .st_ta_ack(st_ta_ack)
);
