// Formal harness for amb_rg_delay, bound into the unit
// We keep our own copy of the last DELAY input words, follow frames on it by the rules of
// the specification and check every output word against the word DELAY cycles earlier. The
// FCS of a poisoned frame must be the inverted CRC-32 of the bytes that left before it,
// which we compute from the output. One frame, picked by a free number, is followed from its
// /S/ to its FCS to check the poison decision, and since the number is free this covers
// every frame.
module amb_rg_delay_fv #(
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
    input wire rd_ev_late,
    input wire [1:0] rd_track,
    input wire [(DELAY-1)*42-1:0] rd_pipe,
    input wire [4:0] rd_wr_ptr,
    input wire [4:0] rd_act_ptr,
    input wire [4:0] rd_out_ptr,
    input wire [15:0] rd_act_have,
    input wire [15:0] rd_act_poison,
    input wire [31:0] rd_crc,
    input wire [31:0] rd_fcs_hold,
    input wire rd_fcs_pending
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"

  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam integer STAGES = DELAY - 1;
  localparam integer STAGE_W = 42;

  // History word: data, control, /S/, inside a frame, word number from /S/ (saturating at
  // 3), a /T/ that ends a frame with an FCS, and the /T/ lane
  localparam integer HW_DATA = 0;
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

  // CRC over the lanes below a given lane
  function automatic [31:0] crc_lanes(input [31:0] crc, input [31:0] data, input [2:0] lanes);
    integer lane;
    begin
      crc_lanes = crc;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (lane < lanes) crc_lanes = crc_byte(crc_lanes, data[lane*8+:8]);
      end
    end
  endfunction

  // Reset in the first cycle, and at any time after
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) begin
    if (!fv_started) assume (!rst_n);
  end

  // Frame rules on the input words
  reg fv_open;
  reg [1:0] fv_index;

  wire in_start = xgmii_rxc[0] && (xgmii_rxd[7:0] == AMB_XGMII_START);
  reg in_has_ctl;
  reg [1:0] in_ctl_lane;

  integer lane;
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
  wire in_frame = !in_start && fv_open;
  wire in_end = in_frame && (fv_index == 2'd3) && in_has_ctl && in_term;
  wire [HW_W-1:0] in_word = {
    in_ctl_lane, in_end, (in_start ? 2'd0 : fv_index), in_frame, in_start, xgmii_rxc, xgmii_rxd
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_open  <= 1'b0;
      fv_index <= 2'd0;
    end else if (in_start) begin
      fv_open  <= !(|xgmii_rxc[3:1]);
      fv_index <= (|xgmii_rxc[3:1]) ? 2'd0 : 2'd1;
    end else if (fv_open && in_has_ctl) begin
      fv_open  <= 1'b0;
      fv_index <= 2'd0;
    end else if (fv_open && fv_index != 2'd3) begin
      fv_index <= fv_index + 2'd1;
    end
  end

  // Input history, index i holds the word of i cycles ago
  reg [HW_W-1:0] fv_hist[1:DELAY];
  integer age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (age = 1; age <= DELAY; age = age + 1) fv_hist[age] <= HW_IDLE;
    end else begin
      fv_hist[1] <= in_word;
      for (age = 2; age <= DELAY; age = age + 1) fv_hist[age] <= fv_hist[age-1];
    end
  end

  wire [HW_W-1:0] cur = fv_hist[DELAY];
  wire [HW_W-1:0] nxt = fv_hist[DELAY-1];
  wire [31:0] cur_data = cur[HW_DATA+:32];
  wire cur_body = cur[HW_FRAME] && cur[HW_INDEX+1];
  wire cur_end = cur[HW_END];
  wire [1:0] cur_lane = cur[HW_LANE+:2];
  wire fcs_first = cur_body && nxt[HW_END];
  wire [1:0] fcs_lane = nxt[HW_LANE+:2];

  // CRC of the bytes that left, from the output
  reg [31:0] fv_crc;
  wire [31:0] crc_base = (cur[HW_INDEX+:2] == 2'd2) ? CRC_INIT : fv_crc;
  wire [31:0] crc_word = crc_lanes(crc_base, xgmii_txd, 3'd4);
  wire [31:0] fcs_expect = crc_lanes(crc_base, xgmii_txd, {1'b0, fcs_lane});

  // The poisoned FCS of the word before, carried into the /T/ word
  reg fv_poison_q;
  reg [31:0] fv_fcs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_crc <= CRC_INIT;
      fv_poison_q <= 1'b0;
      fv_fcs_q <= 32'd0;
    end else begin
      if (cur_body) fv_crc <= crc_word;
      fv_poison_q <= fcs_first && rd_ev_poisoned;
      fv_fcs_q <= fcs_expect;
    end
  end

  // Expected output bytes
  reg [31:0] out_expect;
  reg [ 1:0] fcs_index;

  always @(*) begin
    out_expect = cur_data;
    for (lane = 0; lane < 4; lane = lane + 1) begin
      fcs_index = 2'd0;
      if (fcs_first && lane >= fcs_lane) begin
        fcs_index = lane[1:0] - fcs_lane;
        if (rd_ev_poisoned) out_expect[lane*8+:8] = fcs_expect[fcs_index*8+:8];
      end else if (cur_end && lane < cur_lane) begin
        fcs_index = lane[1:0] - cur_lane;
        if (fv_poison_q) out_expect[lane*8+:8] = fv_fcs_q[fcs_index*8+:8];
      end
    end
  end

  // Frame, action and output counts
  reg [4:0] fv_in_frames;
  reg [4:0] fv_actions;
  reg [4:0] fv_out_frames;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_in_frames <= 5'd0;
      fv_actions <= 5'd0;
      fv_out_frames <= 5'd0;
    end else begin
      if (in_start) fv_in_frames <= fv_in_frames + 5'd1;
      if (rv_dl_valid) fv_actions <= fv_actions + 5'd1;
      if (cur[HW_START]) fv_out_frames <= fv_out_frames + 5'd1;
    end
  end

  wire [4:0] fv_owed = fv_in_frames - fv_actions;

  // Verdict unit
  // Actions come in frame order, one per /S/ and never ahead of it. The verdict unit holds
  // at most 16 frames, so no /S/ arrives while 16 frames are owed an action.
  always @(*) begin
    if (rv_dl_valid) assume (rst_n && fv_owed != 5'd0);
    if (in_start) assume (fv_owed < 5'd16);
  end

  // Watched frame
  // The frame number has no reset and holds its value, so it starts anywhere and stays
  reg [4:0] fv_watch;
  reg fv_watch_seen;
  reg fv_watch_have;
  reg fv_watch_poison;

  always @(posedge clk) fv_watch <= fv_watch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_watch_seen   <= 1'b0;
      fv_watch_have   <= 1'b0;
      fv_watch_poison <= 1'b0;
    end else begin
      if (in_start && fv_in_frames == fv_watch) begin
        fv_watch_seen <= 1'b1;
        fv_watch_have <= 1'b0;
      end
      if (rv_dl_valid && fv_actions == fv_watch) begin
        fv_watch_have   <= 1'b1;
        fv_watch_poison <= rv_dl_action == AMB_RG_ACT_POISON;
      end
    end
  end

  wire out_watched = fcs_first && (fv_out_frames - 5'd1 == fv_watch);
  wire watch_poison = !fv_watch_have || fv_watch_poison;

  // Properties
  always @(*) begin
    if (!rst_n) begin
      a_idle_in_reset : assert (xgmii_txd == AMB_XGMII_IDLE_WORD && xgmii_txc == 4'hF);
    end
    if (fv_started && rst_n) begin
      a_ctrl_delayed : assert (xgmii_txc == cur[HW_CTRL+:4]);
      a_data_delayed : assert (xgmii_txd == out_expect);
      a_poison_at_fcs : assert (!rd_ev_poisoned || fcs_first);
      a_late_poisoned : assert (!rd_ev_late || rd_ev_poisoned);
      a_watch_poison : assert (!out_watched || rd_ev_poisoned == watch_poison);
      a_watch_late : assert (!out_watched || rd_ev_late == !fv_watch_have);
    end
  end

  // Lemmas tying the unit's state to the harness, proof aids only
  wire [4:0] cur_ptr = rd_out_ptr - 5'd1;
  wire [4:0] watch_from_cur = fv_watch - cur_ptr;
  wire [4:0] watch_from_act = fv_watch - rd_act_ptr;
  wire watch_queued = watch_from_cur < (rd_wr_ptr - cur_ptr);
  wire watch_owed = watch_from_act < (rd_wr_ptr - rd_act_ptr);
  // A frame word follows an /S/ or a frame word without control characters, one number on
  function automatic follows(input [1:0] word_index, input [HW_W-1:0] prior);
    follows = (prior[HW_START] && prior[HW_CTRL+1+:3] == 3'd0 && word_index == 2'd1) ||
        (prior[HW_FRAME] && prior[HW_CTRL+:4] == 4'd0 &&
         word_index == (prior[HW_INDEX+:2] == 2'd3 ? 2'd3 : prior[HW_INDEX+:2] + 2'd1));
  endfunction

  // Tags that agree with the word
  function automatic consistent(input [HW_W-1:0] word);
    reg [1:0] lane;
    begin
      lane = word[HW_LANE+:2];
      consistent = (!word[HW_START] || (word[HW_CTRL] && word[7:0] == AMB_XGMII_START &&
                                    !word[HW_FRAME] && word[HW_INDEX+:2] == 2'd0)) &&
          (!word[HW_END] || (word[HW_FRAME] && word[HW_INDEX+:2] == 2'd3 &&
                             word[HW_CTRL+lane] && word[lane*8+:8] == AMB_XGMII_TERM &&
                             ((word[HW_CTRL+:4] & ((4'd1 << lane) - 4'd1)) == 4'd0)));
    end
  endfunction

  reg [DELAY:1] hist_ok;
  reg [4:0] starts_in_pipe;
  reg [STAGES-1:0] pipe_ok;
  reg [STAGE_W-1:0] stage;
  reg [HW_W-1:0] shadow;
  integer index;

  always @(*) begin
    hist_ok[1] = consistent(fv_hist[1]) && (!fv_open || follows(fv_index, fv_hist[1]));
    for (index = 2; index <= DELAY; index = index + 1) begin
      hist_ok[index] = consistent(fv_hist[index]) &&
          (!fv_hist[index-1][HW_FRAME] || follows(fv_hist[index-1][HW_INDEX+:2], fv_hist[index]));
    end
    starts_in_pipe = 5'd0;
    for (index = 0; index < STAGES; index = index + 1) begin
      starts_in_pipe = starts_in_pipe + {4'd0, fv_hist[index+1][HW_START]};
      stage = rd_pipe[index*STAGE_W+:STAGE_W];
      shadow = fv_hist[index+1];
      pipe_ok[index] = (stage[35:0] == shadow[35:0]) && (stage[36] == shadow[HW_START]) &&
          (stage[37] == (shadow[HW_FRAME] && shadow[HW_INDEX+:2] == 2'd2)) &&
          (stage[38] == (shadow[HW_FRAME] && shadow[HW_INDEX+1])) &&
          (stage[39] == shadow[HW_END]) &&
          (!shadow[HW_END] || stage[41:40] == shadow[HW_LANE+:2]);
    end
  end

  always @(*) begin
    if (fv_started && rst_n) begin
      l_track : assert (rd_track == (fv_open ? fv_index : 2'd0) && (!fv_open || fv_index != 2'd0));
      l_pipe : assert (&pipe_ok);
      l_history : assert (&hist_ok);
      l_pointers :
      assert (rd_wr_ptr == fv_in_frames && rd_act_ptr == fv_actions &&
          rd_out_ptr == fv_out_frames + {4'd0, cur[HW_START]} && fv_owed <= 5'd16 &&
          rd_wr_ptr - rd_out_ptr == starts_in_pipe);
      l_watch_owed : assert (!watch_owed || !fv_watch_have);
      l_watch_acted : assert (!watch_queued || watch_owed || !fv_watch_seen || fv_watch_have);
      l_watch_slot :
      assert (!watch_queued || (rd_act_have[fv_watch[3:0]] == fv_watch_have &&
          (!fv_watch_have || rd_act_poison[fv_watch[3:0]] == fv_watch_poison)));
      l_crc : assert (!cur_body || fcs_first || cur_end || rd_crc == crc_word);
      l_hold : assert (rd_fcs_pending == (fcs_first && rd_ev_poisoned && fcs_lane != 2'd0));
      l_hold_value : assert (!rd_fcs_pending || rd_fcs_hold == fcs_expect);
    end
  end

`ifdef FV_COVER
  // A poisoned FCS split over two words, a late frame, a passed frame, an abort and a full
  // frame queue
  always @(*) begin
    if (fv_started && rst_n) begin
      c_split_poison : cover (fv_poison_q && cur_end && cur_lane == 2'd2);
      c_late : cover (out_watched && rd_ev_late);
      c_passed : cover (out_watched && fv_watch_have && !fv_watch_poison && !rd_ev_poisoned);
      c_abort : cover (cur_body && xgmii_txc != 4'd0 && !cur_end);
      c_queue_full : cover (fv_owed == 5'd16);
    end
  end
`endif

endmodule

bind amb_rg_delay amb_rg_delay_fv #(
    .DELAY(DELAY)
) u_rg_delay_fv (
    .clk(clk),
    .rst_n(rst_n),
    .xgmii_rxd(xgmii_rxd),
    .xgmii_rxc(xgmii_rxc),
    .xgmii_txd(xgmii_txd),
    .xgmii_txc(xgmii_txc),
    .rv_dl_valid(rv_dl_valid),
    .rv_dl_action(rv_dl_action),
    .rd_ev_poisoned(rd_ev_poisoned),
    .rd_ev_late(rd_ev_late),
    .rd_track(rd_track),
    .rd_pipe(rd_pipe),
    .rd_wr_ptr(rd_wr_ptr),
    .rd_act_ptr(rd_act_ptr),
    .rd_out_ptr(rd_out_ptr),
    .rd_act_have(rd_act_have),
    .rd_act_poison(rd_act_poison),
    .rd_crc(rd_crc),
    .rd_fcs_hold(rd_fcs_hold),
    .rd_fcs_pending(rd_fcs_pending)
);
