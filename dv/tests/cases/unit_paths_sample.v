// Sample unit for the path check: one path through logic, one through a flop, one through a RAM
module unit_paths_sample (
    input wire clk,
    input wire rst_n,
    input wire a,
    input wire b,
    input wire c,
    input wire [1:0] addr,
    output wire y,
    output reg z,
    output wire [3:0] q
);

  reg c_q;
  reg [3:0] mem[0:3];
  reg [3:0] q_q;

  assign y = (a & b) | c_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_q <= 1'b0;
      z   <= 1'b0;
    end else begin
      c_q <= c;
      z   <= a ^ c;
    end
  end

  always @(posedge clk) begin
    if (c) mem[addr] <= {a, b, a, b};
    q_q <= mem[addr];
  end

  assign q = q_q;

endmodule
