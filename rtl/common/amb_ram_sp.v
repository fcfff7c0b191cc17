// Single-port RAM wrapper, one read or write per cycle, read data one cycle later.
// With AMB_RAM_MACROS defined, arrays over AMB_RAM_FLOP_MAX_BITS are built from ASAP7
// fakeram macros tiled in width and depth, and smaller ones stay as flops. Read data
// holds until the next read in both forms.
module amb_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8
) (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  `include "amb_defs.vh"

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [AW-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  // Macro kinds
  localparam integer KIND_64X256 = 0;
  localparam integer KIND_128X64 = 1;
  localparam integer KIND_256X32 = 2;
  localparam integer KIND_256X34 = 3;
  localparam integer KIND_2048X39 = 4;

  // Macro shapes
  localparam integer BITS_64X256 = 256;
  localparam integer BITS_128X64 = 64;
  localparam integer BITS_256X32 = 32;
  localparam integer BITS_256X34 = 34;
  localparam integer BITS_2048X39 = 39;
  localparam integer AW_64X256 = 6;
  localparam integer AW_128X64 = 7;
  localparam integer AW_256X32 = 8;
  localparam integer AW_2048X39 = 11;

  // Up to this many rows of a 256-word macro are tiled before the 2048-word one is used
  localparam integer ROWS_256_MAX = 4;

`ifdef AMB_RAM_MACROS
  localparam USE_MACRO = WIDTH * DEPTH > AMB_RAM_FLOP_MAX_BITS;
`else
  localparam USE_MACRO = 1'b0;
`endif

  // Pick the macro that wastes the fewest rows and columns for this shape
  function integer pick_kind;
    input integer width;
    input integer depth;
    begin
      if (depth <= (1 << AW_64X256)) begin
        pick_kind = KIND_64X256;
      end else if (depth <= (1 << AW_128X64)) begin
        pick_kind = KIND_128X64;
      end else if (depth <= ROWS_256_MAX * (1 << AW_256X32)) begin
        pick_kind = ((width + BITS_256X34 - 1) / BITS_256X34 <
                     (width + BITS_256X32 - 1) / BITS_256X32) ? KIND_256X34 : KIND_256X32;
      end else begin
        pick_kind = KIND_2048X39;
      end
    end
  endfunction

  function integer kind_bits;
    input integer kind;
    begin
      case (kind)
        KIND_64X256: kind_bits = BITS_64X256;
        KIND_128X64: kind_bits = BITS_128X64;
        KIND_256X32: kind_bits = BITS_256X32;
        KIND_256X34: kind_bits = BITS_256X34;
        default: kind_bits = BITS_2048X39;
      endcase
    end
  endfunction

  function integer kind_aw;
    input integer kind;
    begin
      case (kind)
        KIND_64X256: kind_aw = AW_64X256;
        KIND_128X64: kind_aw = AW_128X64;
        KIND_256X32: kind_aw = AW_256X32;
        KIND_256X34: kind_aw = AW_256X32;
        default: kind_aw = AW_2048X39;
      endcase
    end
  endfunction

  generate
    if (USE_MACRO) begin : g_macro
      localparam integer KIND = pick_kind(WIDTH, DEPTH);
      localparam integer M_BITS = kind_bits(KIND);
      localparam integer M_AW = kind_aw(KIND);
      localparam integer M_DEPTH = 1 << M_AW;
      localparam integer COLS = (WIDTH + M_BITS - 1) / M_BITS;
      localparam integer ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
      localparam integer ROW_AW = (AW > M_AW) ? AW - M_AW : 1;
      localparam integer PAD_W = COLS * M_BITS;

      wire [  M_AW-1:0] macro_addr;
      wire [ROW_AW-1:0] macro_row;
      wire [ PAD_W-1:0] macro_wdata;
      wire [ PAD_W-1:0] macro_rdata [0:ROWS-1];

      if (AW > M_AW) begin : g_row
        assign macro_addr = ram_addr[M_AW-1:0];
        assign macro_row  = ram_addr[AW-1:M_AW];
      end else begin : g_one_row
        assign macro_addr = {{(M_AW - AW) {1'b0}}, ram_addr};
        assign macro_row  = {ROW_AW{1'b0}};
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign macro_wdata = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_no_pad
        assign macro_wdata = ram_wdata;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_rows
        wire row_ce = ram_en && (macro_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_cols
          wire [M_BITS-1:0] tile_wdata = macro_wdata[col*M_BITS+:M_BITS];
          wire [M_BITS-1:0] tile_rdata;
          assign macro_rdata[row][col*M_BITS+:M_BITS] = tile_rdata;
          if (KIND == KIND_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(ram_we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(ram_we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(ram_we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else if (KIND == KIND_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(ram_we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_ce),
                .we_in(ram_we),
                .addr_in(macro_addr),
                .wd_in(tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        end
      end

      // Padding columns are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_AW-1:0] ram_row_q;

        // Row of the last read, so read data holds like the flop model
        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            ram_row_q <= macro_row;
          end
        end

        assign row_rdata = macro_rdata[ram_row_q];
      end else begin : g_row_one
        assign row_rdata = macro_rdata[0];
      end
      assign ram_rdata = row_rdata[WIDTH-1:0];
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata_q <= mem[ram_addr];
          end
        end
      end

      assign ram_rdata = ram_rdata_q;
    end
  endgenerate

endmodule
