// Delay line.
// Every XGMII word walks through DELAY - 1 stage registers and the output register, so it
// leaves exactly DELAY cycles after it arrived. We follow frames on the raw words at the
// input and tag each word, and when the word holding a frame's first FCS byte reaches the
// output mux we either keep it or overwrite the four FCS bytes with the inverted CRC of the
// bytes sent so far, by the frame's action or, when no action has come, as a late frame.
module amb_rg_delay #(
    parameter integer DELAY = 14
) (
    clk,
    rst_n,
    xgmii_rxd,
    xgmii_rxc,
    xgmii_txd,
    xgmii_txc,
    rv_dl_valid,
    rv_dl_action,
    rd_late,
    rd_ev_poisoned,
    rd_ev_late
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"

  localparam integer STAGES = DELAY - 1;
  localparam integer BYTE_W = 8;
  localparam integer CRC_W = 32;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam integer LANE_W = 2;
  localparam integer PTR_W = AMB_RG_FRAME_Q_AW + 1;

  // Input tracker states
  localparam [1:0] TS_OUT = 2'd0;
  localparam [1:0] TS_PRE = 2'd1;
  localparam [1:0] TS_FIRST = 2'd2;
  localparam [1:0] TS_DATA = 2'd3;

  // Stage word: XGMII word plus the tags of the input tracker
  localparam integer SW_DATA = 0;
  localparam integer SW_CTRL = SW_DATA + AMB_DATA_W;
  localparam integer SW_SOF = SW_CTRL + AMB_BE_W;
  localparam integer SW_FIRST = SW_SOF + 1;
  localparam integer SW_BODY = SW_FIRST + 1;
  localparam integer SW_END = SW_BODY + 1;
  localparam integer SW_END_LANE = SW_END + 1;
  localparam integer SW_W = SW_END_LANE + LANE_W;
  localparam [SW_W-1:0] SW_IDLE = {{LANE_W{1'b0}}, 4'b0000, {AMB_BE_W{1'b1}}, AMB_XGMII_IDLE_WORD};

  input wire clk;
  input wire rst_n;
  input wire [AMB_DATA_W-1:0] xgmii_rxd;
  input wire [AMB_BE_W-1:0] xgmii_rxc;
  output reg [AMB_DATA_W-1:0] xgmii_txd;
  output reg [AMB_BE_W-1:0] xgmii_txc;
  input wire rv_dl_valid;
  input wire [AMB_RG_ACT_W-1:0] rv_dl_action;
  output wire rd_late;
  output reg rd_ev_poisoned;
  output reg rd_ev_late;

  // Parameter range
  // The first FCS byte sits in the word before /T/, so the mux needs the word behind it
  // to place the FCS. A single-cycle line has no such word, and elaboration stops here.
  generate
    if ((DELAY < 2) || (DELAY > AMB_RG_DELAY_MAX)) begin : g_delay_range
      amb_rg_delay_range_2_to_16 u_bad_delay ();
    end
  endgenerate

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

  // Input word decode
  reg [1:0] rd_track;

  wire in_start = xgmii_rxc[0] && (xgmii_rxd[BYTE_W-1:0] == AMB_XGMII_START);

  reg [LANE_W:0] ctl_lane;
  reg ctl_term;

  integer lane;
  always @* begin
    ctl_lane = 3'd4;
    for (lane = AMB_BE_W - 1; lane >= 0; lane = lane - 1) begin
      if (xgmii_rxc[lane]) begin
        ctl_lane = lane[LANE_W:0];
      end
    end
    case (ctl_lane)
      3'd0: ctl_term = xgmii_rxd[0*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      3'd1: ctl_term = xgmii_rxd[1*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      3'd2: ctl_term = xgmii_rxd[2*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      3'd3: ctl_term = xgmii_rxd[3*BYTE_W+:BYTE_W] == AMB_XGMII_TERM;
      default: ctl_term = 1'b0;
    endcase
  end

  // A control character in lanes 1 to 3 of the /S/ word already closes the frame
  wire start_closed = |xgmii_rxc[AMB_BE_W-1:1];

  wire in_open = rd_track != TS_OUT;
  wire in_ctl = ctl_lane != 3'd4;
  wire in_first = !in_start && (rd_track == TS_FIRST);
  wire in_body = !in_start && ((rd_track == TS_FIRST) || (rd_track == TS_DATA));
  // A /T/ from the second data word on leaves at least four bytes after the SFD
  wire in_end = !in_start && (rd_track == TS_DATA) && in_ctl && ctl_term;
  wire [LANE_W-1:0] in_end_lane = ctl_lane[LANE_W-1:0];

  reg [1:0] track_next;
  always @* begin
    track_next = rd_track;
    if (in_start) begin
      track_next = start_closed ? TS_OUT : TS_PRE;
    end else if (in_open && in_ctl) begin
      track_next = TS_OUT;
    end else if (rd_track == TS_PRE) begin
      track_next = TS_FIRST;
    end else if (rd_track == TS_FIRST) begin
      track_next = TS_DATA;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_track <= TS_OUT;
    end else begin
      rd_track <= track_next;
    end
  end

  wire [SW_W-1:0] in_word = {
    in_end_lane, in_end, in_body, in_first, in_start, xgmii_rxc, xgmii_rxd
  };

  // Stage registers
  reg [STAGES*SW_W-1:0] rd_pipe;

  generate
    if (STAGES > 1) begin : g_shift
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_pipe <= {STAGES{SW_IDLE}};
        end else begin
          rd_pipe <= {rd_pipe[(STAGES-1)*SW_W-1:0], in_word};
        end
      end
    end else begin : g_single
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_pipe <= SW_IDLE;
        end else begin
          rd_pipe <= in_word;
        end
      end
    end
  endgenerate

  // Word at the mux and the word behind it
  wire [SW_W-1:0] mux_word = rd_pipe[(STAGES-1)*SW_W+:SW_W];
  wire [SW_W-1:0] next_word;

  generate
    if (STAGES > 1) begin : g_next_stage
      assign next_word = rd_pipe[(STAGES-2)*SW_W+:SW_W];
    end else begin : g_next_pins
      assign next_word = in_word;
    end
  endgenerate

  wire [AMB_DATA_W-1:0] mux_data = mux_word[SW_DATA+:AMB_DATA_W];
  wire [AMB_BE_W-1:0] mux_ctrl = mux_word[SW_CTRL+:AMB_BE_W];
  wire mux_sof = mux_word[SW_SOF];
  wire mux_first = mux_word[SW_FIRST];
  wire mux_body = mux_word[SW_BODY];
  wire mux_end = mux_word[SW_END];
  wire [LANE_W-1:0] mux_end_lane = mux_word[SW_END_LANE+:LANE_W];
  wire next_end = next_word[SW_END];
  wire [LANE_W-1:0] fcs_lane = next_word[SW_END_LANE+:LANE_W];

  // The word before a /T/ holds the first FCS byte, in the /T/ lane
  wire mux_fcs_first = mux_body && next_end;

  // Frame queue
  reg [PTR_W-1:0] rd_wr_ptr;
  reg [PTR_W-1:0] rd_act_ptr;
  reg [PTR_W-1:0] rd_out_ptr;
  reg [AMB_RG_FRAME_Q_DEPTH-1:0] rd_act_have;
  reg [AMB_RG_FRAME_Q_DEPTH-1:0] rd_act_poison;
  reg [AMB_RG_FRAME_Q_DEPTH-1:0] rd_late_mark;

  wire [AMB_RG_FRAME_Q_AW-1:0] wr_slot = rd_wr_ptr[AMB_RG_FRAME_Q_AW-1:0];
  wire [AMB_RG_FRAME_Q_AW-1:0] act_slot = rd_act_ptr[AMB_RG_FRAME_Q_AW-1:0];
  wire [PTR_W-1:0] cur_ptr = rd_out_ptr - 1'b1;
  wire [AMB_RG_FRAME_Q_AW-1:0] cur_slot = cur_ptr[AMB_RG_FRAME_Q_AW-1:0];

  // Action of the frame at the output, including one that arrives now
  wire act_now_cur = rv_dl_valid && (rd_act_ptr == cur_ptr);
  wire cur_have = rd_act_have[cur_slot] || act_now_cur;
  wire cur_poison = act_now_cur ? (rv_dl_action == AMB_RG_ACT_POISON) : rd_act_poison[cur_slot];

  wire fcs_late = mux_fcs_first && !cur_have;
  wire fcs_poison = mux_fcs_first && (!cur_have || cur_poison);

  // Late pulse for the verdict unit, once per late frame
  // The pulse waits until the late frame is the oldest one still owed an action, after
  // this cycle's action is taken. With a short DELAY an earlier aborted or short frame can
  // still be owed one, and the verdict unit would otherwise mark that frame.
  wire [PTR_W-1:0] owed_ptr = rd_act_ptr + {{(PTR_W - 1) {1'b0}}, rv_dl_valid};
  wire [AMB_RG_FRAME_Q_AW-1:0] owed_slot = owed_ptr[AMB_RG_FRAME_Q_AW-1:0];
  wire owed_waiting = owed_ptr != rd_wr_ptr;
  wire late_now_owed = fcs_late && (owed_ptr == cur_ptr);
  assign rd_late = owed_waiting && (rd_late_mark[owed_slot] || late_now_owed);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wr_ptr <= {PTR_W{1'b0}};
      rd_act_ptr <= {PTR_W{1'b0}};
      rd_out_ptr <= {PTR_W{1'b0}};
      rd_act_have <= {AMB_RG_FRAME_Q_DEPTH{1'b0}};
      rd_act_poison <= {AMB_RG_FRAME_Q_DEPTH{1'b0}};
      rd_late_mark <= {AMB_RG_FRAME_Q_DEPTH{1'b0}};
    end else begin
      if (rv_dl_valid) begin
        rd_act_ptr <= rd_act_ptr + 1'b1;
        rd_act_have[act_slot] <= 1'b1;
        rd_act_poison[act_slot] <= rv_dl_action == AMB_RG_ACT_POISON;
      end
      if (fcs_late && !late_now_owed) begin
        rd_late_mark[cur_slot] <= 1'b1;
      end
      if (rd_late) begin
        rd_late_mark[owed_slot] <= 1'b0;
      end
      if (mux_sof) begin
        rd_out_ptr <= rd_out_ptr + 1'b1;
      end
      // A new frame clears its slot last, so it wins over a stale action or mark
      if (in_start) begin
        rd_wr_ptr <= rd_wr_ptr + 1'b1;
        rd_act_have[wr_slot] <= 1'b0;
        rd_late_mark[wr_slot] <= 1'b0;
      end
    end
  end

  // CRC of the bytes sent, up to the first FCS byte
  reg [CRC_W-1:0] rd_crc;
  reg [CRC_W-1:0] rd_fcs_hold;
  reg rd_fcs_pending;

  wire [CRC_W-1:0] crc_base = mux_first ? CRC_INIT : rd_crc;
  wire [CRC_W-1:0] crc_1 = crc_byte(crc_base, mux_data[0*BYTE_W+:BYTE_W]);
  wire [CRC_W-1:0] crc_2 = crc_byte(crc_1, mux_data[1*BYTE_W+:BYTE_W]);
  wire [CRC_W-1:0] crc_3 = crc_byte(crc_2, mux_data[2*BYTE_W+:BYTE_W]);
  wire [CRC_W-1:0] crc_4 = crc_byte(crc_3, mux_data[3*BYTE_W+:BYTE_W]);

  // Without the final inversion the CRC register is already the inverted CRC-32
  reg [CRC_W-1:0] fcs_value;
  always @* begin
    case (fcs_lane)
      2'd0: fcs_value = crc_base;
      2'd1: fcs_value = crc_1;
      2'd2: fcs_value = crc_2;
      default: fcs_value = crc_3;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_fcs_pending <= 1'b0;
    end else begin
      rd_fcs_pending <= fcs_poison && (fcs_lane != 2'd0);
    end
  end

  always @(posedge clk) begin
    if (mux_body) begin
      rd_crc <= crc_4;
    end
    if (fcs_poison) begin
      rd_fcs_hold <= fcs_value;
    end
  end

  // Output mux
  // FCS byte n sits n lanes after the first FCS lane, wrapping into the /T/ word
  reg [AMB_DATA_W-1:0] out_data;
  reg [LANE_W-1:0] fcs_index;

  integer out_lane;
  always @* begin
    out_data = mux_data;
    for (out_lane = 0; out_lane < AMB_BE_W; out_lane = out_lane + 1) begin
      if (fcs_poison && (out_lane >= fcs_lane)) begin
        fcs_index = out_lane[LANE_W-1:0] - fcs_lane;
        out_data[out_lane*BYTE_W+:BYTE_W] = fcs_value[fcs_index*BYTE_W+:BYTE_W];
      end else if (rd_fcs_pending && mux_end && (out_lane < mux_end_lane)) begin
        fcs_index = out_lane[LANE_W-1:0] - mux_end_lane;
        out_data[out_lane*BYTE_W+:BYTE_W] = rd_fcs_hold[fcs_index*BYTE_W+:BYTE_W];
      end else begin
        fcs_index = {LANE_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xgmii_txd <= AMB_XGMII_IDLE_WORD;
      xgmii_txc <= {AMB_BE_W{1'b1}};
      rd_ev_poisoned <= 1'b0;
      rd_ev_late <= 1'b0;
    end else begin
      xgmii_txd <= out_data;
      xgmii_txc <= mux_ctrl;
      rd_ev_poisoned <= fcs_poison;
      rd_ev_late <= fcs_late;
    end
  end

endmodule
