// Single-port RAM wrapper, one read or write per cycle, read data one cycle later
module amb_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8
) (
    input wire clk,
    input wire ram_en,
    input wire ram_we,
    input wire [AW-1:0] ram_addr,
    input wire [WIDTH-1:0] ram_wdata,
    output reg [WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem[ram_addr];
      end
    end
  end

endmodule
