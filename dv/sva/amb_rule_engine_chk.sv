// Rule engine checker
module amb_rule_engine_chk #(
    parameter integer INSTR_AW = 12
) (
    input wire clk,
    input wire rst_n,
    input wire lk_valid,
    input wire lk_hit,
    input wire [INSTR_AW-1:0] lk_index,
    input wire lk_bank,
    input wire st_valid,
    input wire st_hit,
    input wire [INSTR_AW-1:0] st_index,
    input wire st_bank,
    input wire st_verdict_valid,
    input wire re_init_active,
    input wire re_fifo_push,
    input wire re_fifo_pop,
    input wire [3:0] re_fifo_count,
    input wire [2:0] re_fifo_rd_ptr,
    input wire [2:0] re_fifo_wr_ptr,
    input wire re_fire_valid,
    input wire re_verdict_valid,
    input wire ta_re_req,
    input wire re_ta_ack
);

  // Shadow of the lookups that wait for their record
  localparam integer PAIR_DEPTH = 16;

  reg [INSTR_AW:0] chk_pair[0:PAIR_DEPTH-1];
  reg [3:0] chk_pair_wr;
  reg [3:0] chk_pair_rd;
  reg [4:0] chk_pair_count;

  wire chk_lk_push = lk_valid && lk_hit;
  wire chk_st_pop = st_valid && st_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pair_wr <= 4'd0;
      chk_pair_rd <= 4'd0;
      chk_pair_count <= 5'd0;
    end else begin
      if (chk_lk_push) begin
        chk_pair[chk_pair_wr] <= {lk_bank, lk_index};
        chk_pair_wr <= chk_pair_wr + 4'd1;
      end
      if (chk_st_pop) begin
        chk_pair_rd <= chk_pair_rd + 4'd1;
      end
      chk_pair_count <= chk_pair_count + {4'd0, chk_lk_push} - {4'd0, chk_st_pop};
    end
  end

  wire [INSTR_AW:0] chk_pair_head = chk_pair[chk_pair_rd];

  // Records pair with lookups by order
  a_pair_present :
  assert property (@(posedge clk) disable iff (!rst_n) chk_st_pop |-> chk_pair_count != 5'd0);
  a_pair_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_st_pop |-> chk_pair_head == {st_bank, st_index});

  // Rule FIFO bounds
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_fifo_push && !re_fifo_pop |-> re_fifo_count < 4'd8);
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) re_fifo_pop |-> re_fifo_count != 4'd0);
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) re_fifo_count <= 4'd8);
  a_fifo_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_fifo_wr_ptr == re_fifo_rd_ptr + re_fifo_count[2:0]);

  // No lookups while the sweep owns the RAMs
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) re_init_active |-> !lk_valid);

  // A verdict never shares a cycle with a record, so fires and verdicts never meet
  a_verdict_alone_in :
  assert property (@(posedge clk) disable iff (!rst_n) !(st_verdict_valid && st_valid));
  a_verdict_alone_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(re_verdict_valid && re_fire_valid));

  // Host port handshake
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) re_ta_ack |=> !re_ta_ack);
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) re_ta_ack |-> $past(ta_re_req));

endmodule

bind amb_rule_engine amb_rule_engine_chk #(
    .INSTR_AW(INSTR_AW)
) u_rule_engine_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(lk_valid),
    .lk_hit(lk_hit),
    .lk_index(lk_index),
    .lk_bank(lk_bank),
    .st_valid(st_valid),
    .st_hit(st_hit),
    .st_index(st_index),
    .st_bank(st_bank),
    .st_verdict_valid(st_verdict_valid),
    .re_init_active(re_init_active),
    .re_fifo_push(re_fifo_push),
    .re_fifo_pop(re_fifo_pop),
    .re_fifo_count(re_fifo_count),
    .re_fifo_rd_ptr(re_fifo_rd_ptr),
    .re_fifo_wr_ptr(re_fifo_wr_ptr),
    .re_fire_valid(re_fire_valid),
    .re_verdict_valid(re_verdict_valid),
    .ta_re_req(ta_re_req),
    .re_ta_ack(re_ta_ack)
);
