// Checker for amb_instr_state
module amb_instr_state_chk #(
    parameter int WAIT_DEPTH = 4,
    parameter int QUEUE_DEPTH = 4,
    parameter int WB_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lk_valid,
    input logic st_init_done,
    input logic ps_rec_valid,
    input logic ps_verdict_valid,
    input logic wait_push,
    input logic wait_pop,
    input logic [$clog2(WAIT_DEPTH):0] wait_count,
    input logic wait_arriving,
    input logic queue_push,
    input logic queue_pop,
    input logic [$clog2(QUEUE_DEPTH):0] queue_count,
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
      verdict_go |-> (wait_count == 0) && !wait_arriving);

  // Queue bounds
  a_wait_overflow :
  assert property (@(posedge clk) disable iff (checks_off) wait_push |-> (int'(wait_count) < WAIT_DEPTH) || wait_pop);
  a_wait_underflow :
  assert property (@(posedge clk) disable iff (checks_off) wait_pop |-> wait_count != 0);
  a_queue_overflow :
  assert property (@(posedge clk) disable iff (checks_off) queue_push |-> (int'(queue_count) < QUEUE_DEPTH) || queue_pop);
  a_queue_underflow :
  assert property (@(posedge clk) disable iff (checks_off) queue_pop |-> queue_count != 0);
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
    .WAIT_DEPTH(WAIT_DEPTH),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .WB_DEPTH(WB_DEPTH)
) u_amb_instr_state_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(lk_valid),
    .st_init_done(st_init_done),
    .ps_rec_valid(ps_rec_valid),
    .ps_verdict_valid(ps_verdict_valid),
    .wait_push(st_wait_push),
    .wait_pop(st_wait_pop),
    .wait_count(st_wait_count),
    .wait_arriving(st_lk_valid_s3),
    .queue_push(st_queue_push),
    .queue_pop(st_queue_pop),
    .queue_count(st_queue_count),
    .wb_push(st_wb_push),
    .wb_pop(st_wb_pop),
    .wb_count(st_wb_count),
    .rec_go(st_rec_go_s6),
    .verdict_go(st_verdict_go_s6),
    .rec_msg(st_rec_msg_s6),
    .row_msg(st_wait_msg[st_wait_rd_ptr]),
    .st_valid(st_valid),
    .st_verdict_valid(st_verdict_valid),
    .ta_st_req(ta_st_req),
    .st_ta_ack(st_ta_ack)
);
