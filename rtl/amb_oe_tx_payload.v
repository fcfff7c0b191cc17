// Payload of a data frame: TX buffer reads paced by the word being built, a two-row queue
// for the read data, and the two-byte rotation that puts payload byte 0 in lane 2.
module amb_oe_tx_payload (
    clk,
    rst_n,
    otx_take,
    otx_out_start,
    otx_bld_active,
    otx_bld_word,
    otx_is_data,
    otx_cap_vlan,
    otx_cap_len,
    otx_cap_row,
    otx_cap_log2,
    acc_txb_rvalid,
    acc_txb_rdata,
    otx_txb_rd,
    otx_txb_row,
    otx_in_payload,
    otx_pay_data
);

  `include "amb_oe_defs.vh"

  localparam integer LANE_AW = 2;
  localparam integer WORD_AW = AMB_OE_FLEN_W - LANE_AW;
  localparam integer ROWS_W = AMB_OE_LEN_W - 3 + 1;

  // The payload starts in lane 2 of word 13, or 14 behind a VLAN tag, and each TX buffer
  // row is asked for six words before its first bytes are built. That covers the 2 or 3
  // cycles of read latency and the queue register.
  localparam [WORD_AW-1:0] PAY_WORD = 9'd13;
  localparam [WORD_AW-1:0] READ_LEAD = 9'd6;

  input wire clk;
  input wire rst_n;

  input wire otx_take;
  input wire otx_out_start;
  input wire otx_bld_active;
  input wire [WORD_AW-1:0] otx_bld_word;
  input wire otx_is_data;
  input wire otx_cap_vlan;
  input wire [AMB_OE_LEN_W-1:0] otx_cap_len;
  input wire [AMB_OE_TXB_AW-1:0] otx_cap_row;
  input wire [AMB_OE_LOG2_W-1:0] otx_cap_log2;
  input wire acc_txb_rvalid;
  input wire [AMB_OE_ROW_W-1:0] acc_txb_rdata;

  output reg otx_txb_rd;
  output reg [AMB_OE_TXB_AW-1:0] otx_txb_row;
  output wire otx_in_payload;
  output wire [AMB_OE_DATA_W-1:0] otx_pay_data;

  wire [WORD_AW-1:0] otx_pay_word = otx_cap_vlan ? PAY_WORD + 1'b1 : PAY_WORD;

  // TX buffer reads, one every two words, row r six words ahead of its first bytes
  wire [AMB_OE_TXB_AW-1:0] otx_row_mask = ~({AMB_OE_TXB_AW{1'b1}} << otx_cap_log2);
  wire [ROWS_W-1:0] otx_rows = {1'b0, otx_cap_len[AMB_OE_LEN_W-1:3]} +
      {{(ROWS_W - 1) {1'b0}}, otx_cap_len[2:0] != 3'd0};
  reg [ROWS_W-1:0] otx_rd_left;
  reg [WORD_AW-1:0] otx_rd_word;
  reg [AMB_OE_TXB_AW-1:0] otx_rd_row;
  wire otx_rd_go = otx_bld_active && otx_rd_left != {ROWS_W{1'b0}} && otx_bld_word == otx_rd_word;
  wire [AMB_OE_TXB_AW-1:0] otx_rd_row_inc = otx_rd_row + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_txb_rd  <= 1'b0;
      otx_txb_row <= {AMB_OE_TXB_AW{1'b0}};
      otx_rd_left <= {ROWS_W{1'b0}};
      otx_rd_word <= {WORD_AW{1'b0}};
      otx_rd_row  <= {AMB_OE_TXB_AW{1'b0}};
    end else begin
      otx_txb_rd <= otx_rd_go;
      if (otx_out_start) begin
        otx_rd_left <= otx_is_data ? otx_rows : {ROWS_W{1'b0}};
        otx_rd_word <= otx_pay_word - READ_LEAD;
        otx_rd_row  <= otx_cap_row;
      end else if (otx_rd_go) begin
        otx_txb_row <= otx_rd_row;
        otx_rd_left <= otx_rd_left - 1'b1;
        otx_rd_word <= otx_rd_word + 9'd2;
        otx_rd_row  <= (otx_rd_row & ~otx_row_mask) | (otx_rd_row_inc & otx_row_mask);
      end
    end
  end

  // TX buffer rows, two entries, cleared at every capture
  reg [AMB_OE_ROW_W-1:0] otx_row_mem[0:1];
  reg otx_row_rd_q;
  reg otx_row_wr_q;
  reg [1:0] otx_row_count;
  reg [15:0] otx_row_tail;
  wire [AMB_OE_ROW_W-1:0] otx_row_head = otx_row_mem[otx_row_rd_q];

  // Payload words: an even word takes the last two bytes of the previous row and the first
  // two of the head row, an odd word the middle four bytes of the head row.
  assign otx_in_payload = otx_is_data && otx_bld_word >= otx_pay_word;
  wire otx_pay_odd = otx_bld_word[0] ^ otx_pay_word[0];
  wire otx_row_pop = otx_bld_active && otx_in_payload && otx_pay_odd && otx_row_count != 2'd0;
  assign otx_pay_data = otx_pay_odd ? otx_row_head[47:16] : {otx_row_head[15:0], otx_row_tail};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_row_rd_q  <= 1'b0;
      otx_row_wr_q  <= 1'b0;
      otx_row_count <= 2'd0;
    end else if (otx_take) begin
      otx_row_rd_q  <= 1'b0;
      otx_row_wr_q  <= 1'b0;
      otx_row_count <= 2'd0;
    end else begin
      if (acc_txb_rvalid) otx_row_wr_q <= !otx_row_wr_q;
      if (otx_row_pop) otx_row_rd_q <= !otx_row_rd_q;
      otx_row_count <= otx_row_count + {1'b0, acc_txb_rvalid} - {1'b0, otx_row_pop};
    end
  end

  always @(posedge clk) begin
    if (acc_txb_rvalid) otx_row_mem[otx_row_wr_q] <= acc_txb_rdata;
    if (otx_take) otx_row_tail <= 16'd0;
    else if (otx_row_pop) otx_row_tail <= otx_row_head[63:48];
  end

endmodule
