// Simulation model of the ASAP7 fakeram7_128x64 macro: read data changes only on a read
module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam integer BITS = 64;
  localparam integer WORD_DEPTH = 128;
  localparam integer ADDR_WIDTH = 7;

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [ADDR_WIDTH-1:0] addr_in;
  input wire [BITS-1:0] wd_in;
  output reg [BITS-1:0] rd_out;

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
