// Simulation twins of the delay line formal properties
// The formal harness follows one frame with a free number. Here every frame's action is
// kept, by frame number, and every poison decision is checked.
module amb_rg_delay_formal_chk #(
    parameter integer DELAY = 14
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] xgmii_rxd,
    input wire [3:0] xgmii_rxc,
    input wire [31:0] xgmii_txd,
    input wire [3:0] xgmii_txc,
    input wire rv_dl_valid,
    input wire [1:0] rv_dl_action,
    input wire rd_ev_poisoned,
    input wire rd_ev_late
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"

  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_POLY = 32'hEDB8_8320;

  // History word: data, control, /S/, inside a frame, word number from /S/ (saturating at
  // 3), a /T/ that ends a frame with an FCS, and the /T/ lane
  localparam integer HW_CTRL = 32;
  localparam integer HW_START = 36;
  localparam integer HW_FRAME = 37;
  localparam integer HW_INDEX = 38;
  localparam integer HW_END = 40;
  localparam integer HW_LANE = 41;
  localparam integer HW_W = 43;
  localparam [HW_W-1:0] HW_IDLE = {7'd0, 4'hF, AMB_XGMII_IDLE_WORD};

  function automatic [31:0] crc_byte(input [31:0] crc, input [7:0] data);
    integer bit_index;
    begin
      crc_byte = crc;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        crc_byte = (crc_byte >> 1) ^ ((crc_byte[0] ^ data[bit_index]) ? CRC_POLY : 32'd0);
      end
    end
  endfunction

  function automatic [31:0] crc_lanes(input [31:0] crc, input [31:0] data, input [2:0] lanes);
    integer lane;
    begin
      crc_lanes = crc;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (lane < lanes) crc_lanes = crc_byte(crc_lanes, data[lane*8+:8]);
      end
    end
  endfunction

  // Armed from the edge after one that saw reset
  reg chk_armed;

  initial chk_armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) chk_armed <= 1'b1;
  end

  // Frame rules on the input words
  reg open_q;
  reg [1:0] index_q;
  reg in_has_ctl;
  reg [1:0] in_ctl_lane;
  integer lane;

  wire in_start = xgmii_rxc[0] && (xgmii_rxd[7:0] == AMB_XGMII_START);

  always @(*) begin
    in_has_ctl  = 1'b0;
    in_ctl_lane = 2'd0;
    for (lane = 3; lane >= 0; lane = lane - 1) begin
      if (xgmii_rxc[lane]) begin
        in_has_ctl  = 1'b1;
        in_ctl_lane = lane[1:0];
      end
    end
  end

  wire in_term = xgmii_rxd[in_ctl_lane*8+:8] == AMB_XGMII_TERM;
  wire in_frame = !in_start && open_q;
  wire in_end = in_frame && (index_q == 2'd3) && in_has_ctl && in_term;
  wire [HW_W-1:0] in_word = {
    in_ctl_lane, in_end, (in_start ? 2'd0 : index_q), in_frame, in_start, xgmii_rxc, xgmii_rxd
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      index_q <= 2'd0;
    end else if (in_start) begin
      open_q  <= !(|xgmii_rxc[3:1]);
      index_q <= (|xgmii_rxc[3:1]) ? 2'd0 : 2'd1;
    end else if (open_q && in_has_ctl) begin
      open_q  <= 1'b0;
      index_q <= 2'd0;
    end else if (open_q && index_q != 2'd3) begin
      index_q <= index_q + 2'd1;
    end
  end

  // Input history, index i holds the word of i cycles ago
  reg [HW_W-1:0] hist[1:DELAY];
  integer age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (age = 1; age <= DELAY; age = age + 1) hist[age] <= HW_IDLE;
    end else begin
      hist[1] <= in_word;
      for (age = 2; age <= DELAY; age = age + 1) hist[age] <= hist[age-1];
    end
  end

  wire [HW_W-1:0] cur = hist[DELAY];
  wire [HW_W-1:0] nxt = hist[DELAY-1];
  wire cur_body = cur[HW_FRAME] && cur[HW_INDEX+1];
  wire cur_end = cur[HW_END];
  wire [1:0] cur_lane = cur[HW_LANE+:2];
  wire fcs_first = cur_body && nxt[HW_END];
  wire [1:0] fcs_lane = nxt[HW_LANE+:2];

  // CRC of the bytes that left, from the output
  reg [31:0] crc_q;
  reg poison_q;
  reg [31:0] fcs_q;

  wire [31:0] crc_base = (cur[HW_INDEX+:2] == 2'd2) ? CRC_INIT : crc_q;
  wire [31:0] crc_word = crc_lanes(crc_base, xgmii_txd, 3'd4);
  wire [31:0] fcs_expect = crc_lanes(crc_base, xgmii_txd, {1'b0, fcs_lane});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CRC_INIT;
      poison_q <= 1'b0;
      fcs_q <= 32'd0;
    end else begin
      if (cur_body) crc_q <= crc_word;
      poison_q <= fcs_first && rd_ev_poisoned;
      fcs_q <= fcs_expect;
    end
  end

  // Expected output bytes
  reg [31:0] out_expect;
  reg [ 1:0] fcs_index;

  always @(*) begin
    out_expect = cur[31:0];
    for (lane = 0; lane < 4; lane = lane + 1) begin
      fcs_index = 2'd0;
      if (fcs_first && lane >= fcs_lane) begin
        fcs_index = lane[1:0] - fcs_lane;
        if (rd_ev_poisoned) out_expect[lane*8+:8] = fcs_expect[fcs_index*8+:8];
      end else if (cur_end && lane < cur_lane) begin
        fcs_index = lane[1:0] - cur_lane;
        if (poison_q) out_expect[lane*8+:8] = fcs_q[fcs_index*8+:8];
      end
    end
  end

  // Actions by frame number
  reg [ 4:0] in_frames;
  reg [ 4:0] actions;
  reg [ 4:0] out_frames;
  reg [31:0] have;
  reg [31:0] poison;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frames <= 5'd0;
      actions <= 5'd0;
      out_frames <= 5'd0;
      have <= 32'd0;
      poison <= 32'd0;
    end else begin
      if (in_start) begin
        in_frames <= in_frames + 5'd1;
        have[in_frames] <= 1'b0;
      end
      if (rv_dl_valid) begin
        actions <= actions + 5'd1;
        have[actions] <= 1'b1;
        poison[actions] <= rv_dl_action == AMB_RG_ACT_POISON;
      end
      if (cur[HW_START]) out_frames <= out_frames + 5'd1;
    end
  end

  wire [4:0] out_frame = out_frames - 5'd1;
  wire out_poison = !have[out_frame] || poison[out_frame];

  // Properties
  ap_idle_in_reset :
  assert property (@(posedge clk) disable iff (!chk_armed)
      !rst_n |-> xgmii_txd == AMB_XGMII_IDLE_WORD && xgmii_txc == 4'hF);
  ap_ctrl_delayed :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) xgmii_txc == cur[HW_CTRL+:4]);
  ap_data_delayed :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) xgmii_txd == out_expect);
  ap_poison_at_fcs :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) rd_ev_poisoned |-> fcs_first);
  ap_late_poisoned :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n) rd_ev_late |-> rd_ev_poisoned);
  ap_poison_decision :
  assert property (@(posedge clk) disable iff (!chk_armed || !rst_n)
      fcs_first |-> rd_ev_poisoned == out_poison && rd_ev_late == !have[out_frame]);

endmodule

bind amb_rg_delay amb_rg_delay_formal_chk #(
    .DELAY(DELAY)
) u_rg_delay_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xgmii_rxd(xgmii_rxd),
    .xgmii_rxc(xgmii_rxc),
    .xgmii_txd(xgmii_txd),
    .xgmii_txc(xgmii_txc),
    .rv_dl_valid(rv_dl_valid),
    .rv_dl_action(rv_dl_action),
    .rd_ev_poisoned(rd_ev_poisoned),
    .rd_ev_late(rd_ev_late)
);
