// Two-flop synchronizer wrapper
module amb_sync #(
    parameter integer WIDTH = 1
) (
    input wire clk,
    input wire rst_n,
    input wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);

  reg [WIDTH-1:0] sync_meta;
  reg [WIDTH-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta <= {WIDTH{1'b0}};
      sync_q <= {WIDTH{1'b0}};
    end else begin
      sync_meta <= sync_in;
      sync_q <= sync_meta;
    end
  end

  assign sync_out = sync_q;

endmodule
