// Synchronous FIFO of flops with a combinational head, DEPTH a power of two
// A push and a pop in the same cycle both apply, also when the FIFO is full, because the
// head is read before the edge that writes the free slot. The user keeps pushes and pops
// within the count, since neither is refused here.
module amb_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 8,
    parameter integer AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire fifo_push,
    input wire [WIDTH-1:0] fifo_wdata,
    input wire fifo_pop,
    output wire [WIDTH-1:0] fifo_rdata,
    output wire fifo_empty,
    output wire fifo_full,
    output wire [AW:0] fifo_count
);

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [AW-1:0] fifo_rd_q;
  reg [AW-1:0] fifo_wr_q;
  reg [AW:0] fifo_count_q;

  // Data array, no reset
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_q] <= fifo_wdata;
    end
  end

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_q <= {AW{1'b0}};
      fifo_wr_q <= {AW{1'b0}};
      fifo_count_q <= {(AW + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  assign fifo_rdata = fifo_mem[fifo_rd_q];
  assign fifo_empty = (fifo_count_q == {(AW + 1) {1'b0}});
  assign fifo_full = (fifo_count_q == DEPTH[AW:0]);
  assign fifo_count = fifo_count_q;

endmodule
