// Receive MAC.
// The XGMII pins are registered in s1, where we follow the frame, check the preamble,
// count bytes and run the CRC-32, and every output is registered from s1. Each lane-0
// /S/ ends with exactly one verdict: a fail one cycle after a bad preamble, an init drop,
// an abort or an over-length is seen in s1, or the FCS result one cycle after that for a
// frame that reached /T/.
module amb_rx_mac (
    clk,
    rst_n,
    xgmii_rxd,
    xgmii_rxc,
    rg_max_frame,
    rg_active_bank,
    rg_now,
    init_done,
    rxm_valid,
    rxm_data,
    rxm_be,
    rxm_sof,
    rxm_offset,
    rxm_bank,
    rxm_ts,
    rxm_verdict_valid,
    rxm_verdict_pass,
    rxm_verdict_bank,
    rxm_frame_start,
    rxm_frame_bank,
    rxm_ev_frame,
    rxm_ev_ok,
    rxm_ev_preamble_err,
    rxm_ev_abort,
    rxm_ev_runt,
    rxm_ev_oversize,
    rxm_ev_fcs_err,
    rxm_ev_init_drop
);

  `include "amb_defs.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PRE = 2'd1;
  localparam [1:0] ST_DATA = 2'd2;

  localparam integer CRC_W = 32;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  // Register value after the FCS bytes of a good frame have been shifted in
  localparam [CRC_W-1:0] CRC_RESIDUE = 32'hDEBB_20E3;
  localparam [AMB_DATA_W-1:0] PREAMBLE_WORD = {AMB_XGMII_SFD, {3{AMB_XGMII_PREAMBLE}}};

  localparam integer BYTE_W = 8;
  localparam integer CNT_W = AMB_FOFF_W + 1;

  // Lane of the first control character, AMB_BE_W when there is none
  localparam integer LANE_W = 3;
  localparam [LANE_W-1:0] LANE_NONE = AMB_BE_W[LANE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [AMB_DATA_W-1:0] xgmii_rxd;
  input wire [AMB_BE_W-1:0] xgmii_rxc;
  input wire [AMB_FOFF_W-1:0] rg_max_frame;
  input wire rg_active_bank;
  input wire [AMB_TS_W-1:0] rg_now;
  input wire init_done;
  output reg rxm_valid;
  output reg [AMB_DATA_W-1:0] rxm_data;
  output reg [AMB_BE_W-1:0] rxm_be;
  output reg rxm_sof;
  output reg [AMB_FOFF_W-1:0] rxm_offset;
  output reg rxm_bank;
  output reg [AMB_TS_W-1:0] rxm_ts;
  output reg rxm_verdict_valid;
  output reg rxm_verdict_pass;
  output reg rxm_verdict_bank;
  output wire rxm_frame_start;
  output wire rxm_frame_bank;
  output reg rxm_ev_frame;
  output reg rxm_ev_ok;
  output reg rxm_ev_preamble_err;
  output reg rxm_ev_abort;
  output reg rxm_ev_runt;
  output reg rxm_ev_oversize;
  output reg rxm_ev_fcs_err;
  output reg rxm_ev_init_drop;

  function [CRC_W-1:0] crc_byte;
    input [CRC_W-1:0] crc;
    input [BYTE_W-1:0] data;
    integer bit_index;
    reg [CRC_W-1:0] value;
    begin
      value = crc;
      for (bit_index = 0; bit_index < BYTE_W; bit_index = bit_index + 1) begin
        value = (value >> 1) ^ ((value[0] ^ data[bit_index]) ? CRC_POLY : 32'd0);
      end
      crc_byte = value;
    end
  endfunction

  // Pin register
  reg [AMB_DATA_W-1:0] rxm_rxd_s1;
  reg [AMB_BE_W-1:0] rxm_rxc_s1;
  reg rxm_start_s1;
  reg rxm_bank_s1;
  reg [AMB_TS_W-1:0] rxm_ts_s1;
  reg rxm_init_s1;
  reg [AMB_FOFF_W-1:0] rxm_fr_max_frame;

  wire pin_start = xgmii_rxc[0] && (xgmii_rxd[BYTE_W-1:0] == AMB_XGMII_START);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_rxc_s1   <= {AMB_BE_W{1'b1}};
      rxm_start_s1 <= 1'b0;
      rxm_bank_s1  <= 1'b0;
      rxm_init_s1  <= 1'b0;
    end else begin
      rxm_rxc_s1   <= xgmii_rxc;
      rxm_start_s1 <= pin_start;
      rxm_bank_s1  <= rg_active_bank;
      rxm_init_s1  <= init_done;
    end
  end

  always @(posedge clk) begin
    rxm_rxd_s1 <= xgmii_rxd;
    rxm_ts_s1  <= rg_now;
  end

  // The frame's limit is taken from the /S/ at the pins, not from rxm_start_s1, because
  // rg_max_frame changes in the cycle after a write's access cycle. A frame whose /S/ is
  // in the access cycle then keeps the old limit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_fr_max_frame <= {AMB_FOFF_W{1'b0}};
    end else if (pin_start) begin
      rxm_fr_max_frame <= rg_max_frame;
    end
  end

  assign rxm_frame_start = rxm_start_s1;
  assign rxm_frame_bank  = rxm_bank_s1;

  // Frame state
  reg [1:0] rxm_state;
  reg rxm_lane_ok;
  reg rxm_fr_init;
  reg rxm_fr_bank;
  reg [AMB_TS_W-1:0] rxm_fr_ts;
  reg [AMB_FOFF_W-1:0] rxm_count;
  reg [CRC_W-1:0] rxm_crc;

  // End of frame, one cycle before its verdict
  reg rxm_end_s2;
  reg rxm_runt_s2;
  reg rxm_end_bank_s2;

  // Word decode
  reg [LANE_W-1:0] term_lane;
  reg word_ctl;
  reg word_term;
  reg [AMB_BE_W-1:0] term_be;
  wire [AMB_BE_W-1:0] pre_lane_bad;

  integer lane;
  always @* begin
    term_lane = LANE_NONE;
    for (lane = AMB_BE_W - 1; lane >= 0; lane = lane - 1) begin
      if (rxm_rxc_s1[lane]) begin
        term_lane = lane[LANE_W-1:0];
      end
    end
    word_ctl  = |rxm_rxc_s1;
    word_term = 1'b0;
    case (term_lane)
      3'd0: word_term = rxm_rxd_s1[0*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      3'd1: word_term = rxm_rxd_s1[1*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      3'd2: word_term = rxm_rxd_s1[2*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      3'd3: word_term = rxm_rxd_s1[3*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      default: word_term = 1'b0;
    endcase
    case (term_lane)
      3'd0: term_be = 4'b0000;
      3'd1: term_be = 4'b0001;
      3'd2: term_be = 4'b0011;
      3'd3: term_be = 4'b0111;
      default: term_be = 4'b1111;
    endcase
  end

  assign pre_lane_bad = {
    rxm_rxc_s1[3] || (rxm_rxd_s1[3*BYTE_W+:BYTE_W] != AMB_XGMII_PREAMBLE),
    rxm_rxc_s1[2] || (rxm_rxd_s1[2*BYTE_W+:BYTE_W] != AMB_XGMII_PREAMBLE),
    rxm_rxc_s1[1] || (rxm_rxd_s1[1*BYTE_W+:BYTE_W] != AMB_XGMII_PREAMBLE),
    1'b0
  };

  wire pre_word_ok = (rxm_rxc_s1 == {AMB_BE_W{1'b0}}) && (rxm_rxd_s1 == PREAMBLE_WORD);

  // Byte count and CRC of this word
  wire [CNT_W-1:0] count_full = {1'b0, rxm_count} + AMB_BE_W[CNT_W-1:0];
  wire [CNT_W-1:0] count_term = {1'b0, rxm_count} + {{(CNT_W - LANE_W) {1'b0}}, term_lane};
  wire [CNT_W-1:0] count_next = word_ctl ? count_term : count_full;
  wire over_length = count_next > {1'b0, rxm_fr_max_frame};

  wire [CRC_W-1:0] crc_1 = crc_byte(rxm_crc, rxm_rxd_s1[0*BYTE_W+:BYTE_W]);
  wire [CRC_W-1:0] crc_2 = crc_byte(crc_1, rxm_rxd_s1[1*BYTE_W+:BYTE_W]);
  wire [CRC_W-1:0] crc_3 = crc_byte(crc_2, rxm_rxd_s1[2*BYTE_W+:BYTE_W]);
  wire [CRC_W-1:0] crc_4 = crc_byte(crc_3, rxm_rxd_s1[3*BYTE_W+:BYTE_W]);
  reg [CRC_W-1:0] crc_next;

  always @* begin
    case (term_lane)
      3'd0: crc_next = rxm_crc;
      3'd1: crc_next = crc_1;
      3'd2: crc_next = crc_2;
      3'd3: crc_next = crc_3;
      default: crc_next = crc_4;
    endcase
  end

  // Frame tracking in s1
  wire in_data = (rxm_state == ST_DATA) && !rxm_start_s1;
  wire data_abort = in_data && word_ctl && !word_term;
  wire data_over = in_data && !data_abort && over_length;
  wire data_word = in_data && !data_abort && !data_over && (term_lane != {LANE_W{1'b0}});
  wire data_end = in_data && !data_abort && !data_over && word_term;
  wire start_abort = rxm_start_s1 && (rxm_state == ST_DATA);
  wire pre_check = rxm_state == ST_PRE;
  wire pre_drop = pre_check && !rxm_fr_init;
  wire pre_bad = pre_check && rxm_fr_init && (rxm_start_s1 || !rxm_lane_ok || !pre_word_ok);
  wire pre_good = pre_check && rxm_fr_init && !rxm_start_s1 && rxm_lane_ok && pre_word_ok;
  // A bad byte in the /S/ word fails the frame at once, unless that /S/ also aborts a
  // frame, whose verdict takes this cycle. The preamble check then catches it a word later.
  wire start_bad = rxm_start_s1 && rxm_init_s1 && (|pre_lane_bad) && !start_abort;
  wire early_fail = start_abort || data_abort || data_over || pre_drop || pre_bad || start_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_state   <= ST_IDLE;
      rxm_lane_ok <= 1'b0;
      rxm_fr_init <= 1'b0;
      rxm_fr_bank <= 1'b0;
      rxm_count   <= {AMB_FOFF_W{1'b0}};
    end else begin
      if (rxm_start_s1) begin
        rxm_state   <= start_bad ? ST_IDLE : ST_PRE;
        rxm_lane_ok <= ~|pre_lane_bad;
        rxm_fr_init <= rxm_init_s1;
        rxm_fr_bank <= rxm_bank_s1;
      end else if (pre_good) begin
        rxm_state <= ST_DATA;
        rxm_count <= {AMB_FOFF_W{1'b0}};
      end else if (pre_check || data_abort || data_over || data_end) begin
        rxm_state <= ST_IDLE;
      end
      if (data_word) begin
        rxm_count <= count_next[AMB_FOFF_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rxm_start_s1) begin
      rxm_fr_ts <= rxm_ts_s1;
    end
    if (pre_good) begin
      rxm_crc <= CRC_INIT;
    end else if (data_word) begin
      rxm_crc <= crc_next;
    end
  end

  // Data words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_valid <= 1'b0;
      rxm_sof <= 1'b0;
      rxm_be <= {AMB_BE_W{1'b0}};
      rxm_offset <= {AMB_FOFF_W{1'b0}};
      rxm_bank <= 1'b0;
    end else begin
      rxm_valid <= data_word;
      if (data_word) begin
        rxm_sof <= rxm_count == {AMB_FOFF_W{1'b0}};
        rxm_be <= term_be;
        rxm_offset <= rxm_count;
        rxm_bank <= rxm_fr_bank;
      end
    end
  end

  always @(posedge clk) begin
    if (data_word) begin
      rxm_data <= rxm_rxd_s1;
      rxm_ts   <= rxm_fr_ts;
    end
  end

  // End of frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_end_s2 <= 1'b0;
      rxm_runt_s2 <= 1'b0;
      rxm_end_bank_s2 <= 1'b0;
    end else begin
      rxm_end_s2 <= data_end;
      if (data_end) begin
        rxm_runt_s2 <= count_next < AMB_MIN_FRAME[CNT_W-1:0];
        rxm_end_bank_s2 <= rxm_fr_bank;
      end
    end
  end

  wire fcs_ok = rxm_crc == CRC_RESIDUE;

  // Verdicts and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxm_verdict_valid <= 1'b0;
      rxm_verdict_pass <= 1'b0;
      rxm_verdict_bank <= 1'b0;
      rxm_ev_frame <= 1'b0;
      rxm_ev_ok <= 1'b0;
      rxm_ev_preamble_err <= 1'b0;
      rxm_ev_abort <= 1'b0;
      rxm_ev_runt <= 1'b0;
      rxm_ev_oversize <= 1'b0;
      rxm_ev_fcs_err <= 1'b0;
      rxm_ev_init_drop <= 1'b0;
    end else begin
      rxm_verdict_valid <= early_fail || rxm_end_s2;
      rxm_verdict_pass <= rxm_end_s2 && !rxm_runt_s2 && fcs_ok;
      rxm_verdict_bank <= rxm_end_s2 ? rxm_end_bank_s2 : (start_bad ? rxm_bank_s1 : rxm_fr_bank);
      rxm_ev_frame <= pre_good;
      rxm_ev_ok <= rxm_end_s2 && !rxm_runt_s2 && fcs_ok;
      rxm_ev_preamble_err <= pre_bad || start_bad;
      rxm_ev_abort <= start_abort || data_abort;
      rxm_ev_runt <= rxm_end_s2 && rxm_runt_s2;
      rxm_ev_oversize <= data_over;
      rxm_ev_fcs_err <= rxm_end_s2 && !rxm_runt_s2 && !fcs_ok;
      rxm_ev_init_drop <= pre_drop;
    end
  end

endmodule
