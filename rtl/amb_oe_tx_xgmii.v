// Output stage of the order-entry transmitter: /S/, preamble, the built frame words with
// the FCS placed after the last content byte, and the /T/ word. We run the CRC over the
// word going into the output register, so the FCS can share a word with the last bytes.
module amb_oe_tx_xgmii (
    clk,
    rst_n,
    otx_out_start,
    otx_out_pre,
    otx_bld_valid,
    otx_bld_data,
    otx_bld_end,
    otx_bld_lane,
    otx_bld_poison,
    xgmii_txd,
    xgmii_txc,
    otx_tail,
    otx_tail_lane
);

  `include "amb_oe_defs.vh"

  localparam integer LANE_AW = 2;
  localparam integer CRC_W = 32;
  localparam integer TAIL_FCS_W = CRC_W - 8;

  localparam [AMB_OE_DATA_W-1:0] IDLE_WORD = {4{AMB_OE_XGMII_IDLE}};
  localparam [AMB_OE_DATA_W-1:0] START_WORD = {{3{AMB_OE_XGMII_PREAMBLE}}, AMB_OE_XGMII_START};
  localparam [AMB_OE_DATA_W-1:0] PREAMBLE_WORD = {AMB_OE_XGMII_SFD, {3{AMB_OE_XGMII_PREAMBLE}}};
  localparam [AMB_OE_BE_W-1:0] START_CTL = 4'b0001;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  input wire clk;
  input wire rst_n;

  input wire otx_out_start;
  input wire otx_out_pre;
  input wire otx_bld_valid;
  input wire [AMB_OE_DATA_W-1:0] otx_bld_data;
  input wire otx_bld_end;
  input wire [LANE_AW-1:0] otx_bld_lane;
  input wire otx_bld_poison;

  output reg [AMB_OE_DATA_W-1:0] xgmii_txd;
  output reg [AMB_OE_BE_W-1:0] xgmii_txc;
  output reg otx_tail;
  output reg [LANE_AW-1:0] otx_tail_lane;

  // Reflected CRC-32, one byte
  function automatic [CRC_W-1:0] crc_byte;
    input [CRC_W-1:0] crc;
    input [7:0] data;
    integer bit_idx;
    begin
      crc_byte = crc;
      for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
        crc_byte = (crc_byte >> 1) ^ ((crc_byte[0] ^ data[bit_idx]) ? CRC_POLY : 32'd0);
      end
    end
  endfunction

  reg [CRC_W-1:0] otx_crc_q;
  reg [TAIL_FCS_W-1:0] otx_tail_fcs_q;

  // CRC through each lane of the word
  wire [CRC_W-1:0] otx_crc1 = crc_byte(otx_crc_q, otx_bld_data[7:0]);
  wire [CRC_W-1:0] otx_crc2 = crc_byte(otx_crc1, otx_bld_data[15:8]);
  wire [CRC_W-1:0] otx_crc3 = crc_byte(otx_crc2, otx_bld_data[23:16]);
  wire [CRC_W-1:0] otx_crc4 = crc_byte(otx_crc3, otx_bld_data[31:24]);

  // FCS placement
  reg [CRC_W-1:0] otx_crc_end;

  always @* begin
    case (otx_bld_lane)
      2'd0: otx_crc_end = otx_crc_q;
      2'd1: otx_crc_end = otx_crc1;
      2'd2: otx_crc_end = otx_crc2;
      default: otx_crc_end = otx_crc3;
    endcase
  end

  // A poisoned frame carries the CRC register itself, the complement of the good FCS
  wire [CRC_W-1:0] otx_fcs = otx_bld_poison ? otx_crc_end : ~otx_crc_end;
  wire [LANE_AW-1:0] otx_end_rest = {LANE_AW{1'b1}} - otx_bld_lane;
  wire [AMB_OE_DATA_W-1:0] otx_fcs_placed = otx_fcs << (8 * otx_bld_lane);

  // Tail word: rest of the FCS, then /T/ and idles
  reg [AMB_OE_DATA_W-1:0] otx_tail_data;
  reg [AMB_OE_BE_W-1:0] otx_tail_ctl;
  integer lane;

  always @* begin
    for (lane = 0; lane < AMB_OE_BE_W; lane = lane + 1) begin
      if (lane[LANE_AW-1:0] < otx_tail_lane) begin
        otx_tail_data[8*lane+:8] = otx_tail_fcs_q[8*lane+:8];
        otx_tail_ctl[lane] = 1'b0;
      end else if (lane[LANE_AW-1:0] == otx_tail_lane) begin
        otx_tail_data[8*lane+:8] = AMB_OE_XGMII_TERM;
        otx_tail_ctl[lane] = 1'b1;
      end else begin
        otx_tail_data[8*lane+:8] = AMB_OE_XGMII_IDLE;
        otx_tail_ctl[lane] = 1'b1;
      end
    end
  end

  // Output word
  reg [AMB_OE_DATA_W-1:0] otx_txd_next;
  reg [  AMB_OE_BE_W-1:0] otx_txc_next;

  always @* begin
    otx_txd_next = IDLE_WORD;
    otx_txc_next = {AMB_OE_BE_W{1'b1}};
    if (otx_out_start) begin
      otx_txd_next = START_WORD;
      otx_txc_next = START_CTL;
    end else if (otx_out_pre) begin
      otx_txd_next = PREAMBLE_WORD;
      otx_txc_next = {AMB_OE_BE_W{1'b0}};
    end else if (otx_bld_valid) begin
      otx_txd_next = otx_bld_end ? (otx_bld_data | otx_fcs_placed) : otx_bld_data;
      otx_txc_next = {AMB_OE_BE_W{1'b0}};
    end else if (otx_tail) begin
      otx_txd_next = otx_tail_data;
      otx_txc_next = otx_tail_ctl;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xgmii_txd <= IDLE_WORD;
      xgmii_txc <= {AMB_OE_BE_W{1'b1}};
      otx_tail <= 1'b0;
      otx_tail_lane <= {LANE_AW{1'b0}};
    end else begin
      xgmii_txd <= otx_txd_next;
      xgmii_txc <= otx_txc_next;
      otx_tail  <= otx_bld_valid && otx_bld_end;
      if (otx_bld_valid && otx_bld_end) otx_tail_lane <= otx_bld_lane;
    end
  end

  // CRC and the FCS bytes left for the tail word
  always @(posedge clk) begin
    if (otx_out_pre) otx_crc_q <= CRC_INIT;
    else if (otx_bld_valid) otx_crc_q <= otx_crc4;
    if (otx_bld_valid && otx_bld_end) otx_tail_fcs_q <= otx_fcs[CRC_W-1:8] >> (8 * otx_end_rest);
  end

endmodule
