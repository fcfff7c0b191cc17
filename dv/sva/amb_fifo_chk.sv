// Assertions for amb_fifo
`ifndef AMB_FIFO_CHK_SV
`define AMB_FIFO_CHK_SV

module amb_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_wdata,
    input wire fifo_pop,
    input wire [WIDTH-1:0] fifo_rdata,
    input wire fifo_empty,
    input wire fifo_full,
    input wire [AW:0] fifo_count,
    input wire [AW-1:0] fifo_rd_q,
    input wire [AW-1:0] fifo_wr_q
);

  // The pointers wrap by overflow
  initial begin
    if (DEPTH != (1 << AW)) $fatal(1, "amb_fifo: DEPTH %0d is not 2**AW", DEPTH);
  end

  // Shadow queue, popped before the push of the same cycle
  logic [WIDTH-1:0] shadow[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (fifo_pop && shadow.size() != 0) void'(shadow.pop_front());
      if (fifo_push) shadow.push_back(fifo_wdata);
    end
  end

  // Handshake
  ap_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && fifo_full |-> fifo_pop);
  ap_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty);

  // Count against pointers and the shadow queue
  ap_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) <= DEPTH);
  ap_count_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      AW'(fifo_wr_q - fifo_rd_q) == fifo_count[AW-1:0]);
  ap_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_empty == (fifo_count == 0) && fifo_full == (int'(fifo_count) == DEPTH));
  ap_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_count) == shadow.size());

  // Data order
  ap_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop && shadow.size() != 0 |-> fifo_rdata == shadow[0]);

endmodule

bind amb_fifo amb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW(AW)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_wdata(fifo_wdata),
    .fifo_pop(fifo_pop),
    .fifo_rdata(fifo_rdata),
    .fifo_empty(fifo_empty),
    .fifo_full(fifo_full),
    .fifo_count(fifo_count),
    .fifo_rd_q(fifo_rd_q),
    .fifo_wr_q(fifo_wr_q)
);

bind amb_fifo amb_assert_arm u_fifo_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

`endif
