// Delay line checker
module amb_rg_delay_chk #(
    parameter integer DELAY = 14
) (
    input wire clk,
    input wire rst_n,
    input wire [31:0] xgmii_rxd,
    input wire [3:0] xgmii_rxc,
    input wire [31:0] xgmii_txd,
    input wire [3:0] xgmii_txc,
    input wire rv_dl_valid,
    input wire rd_late,
    input wire rd_ev_poisoned,
    input wire rd_ev_late,
    input wire in_start,
    input wire [4:0] rd_wr_ptr,
    input wire [4:0] rd_act_ptr,
    input wire [4:0] rd_out_ptr,
    input wire mux_fcs_first,
    input wire mux_end,
    input wire fcs_late,
    input wire rd_fcs_pending
);

  // Armed after the first reset, and history valid DELAY cycles later
  reg chk_armed;
  integer chk_since_reset;

  initial begin
    chk_armed = 1'b0;
    chk_since_reset = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b1;
      chk_since_reset <= 0;
    end else if (chk_since_reset <= DELAY) begin
      chk_since_reset <= chk_since_reset + 1;
    end
  end

  wire chk_off = !rst_n || !chk_armed;
  wire chk_full_history = chk_since_reset > DELAY;

  // Frames owed an action and frames still held for the output
  wire [4:0] owed = rd_wr_ptr - rd_act_ptr;
  wire [4:0] held = rd_wr_ptr - rd_out_ptr + 5'd1;

  a_queue_owed_bound :
  assert property (@(posedge clk) disable iff (chk_off) owed <= 5'd16);
  a_queue_room :
  assert property (@(posedge clk) disable iff (chk_off) in_start |-> owed < 5'd16 && held < 5'd16);
  a_action_has_frame :
  assert property (@(posedge clk) disable iff (chk_off) rv_dl_valid |-> owed != 5'd0);

  // Control characters and lanes never change
  a_ctrl_delayed :
  assert property (@(posedge clk) disable iff (chk_off || !chk_full_history) xgmii_txc == $past(
      xgmii_rxc, DELAY
  ));
  a_ctrl_bytes_delayed :
  assert property (@(posedge clk) disable iff (chk_off || !chk_full_history)
      (xgmii_txd & {{8{xgmii_txc[3]}}, {8{xgmii_txc[2]}}, {8{xgmii_txc[1]}}, {8{xgmii_txc[0]}}}) ==
      ($past(
      xgmii_rxd, DELAY
  ) & {{8{xgmii_txc[3]}}, {8{xgmii_txc[2]}}, {8{xgmii_txc[1]}}, {8{xgmii_txc[0]}}}));

  // A straddled FCS always carries on into the /T/ word
  a_fcs_pending_ends :
  assert property (@(posedge clk) disable iff (chk_off) rd_fcs_pending |-> mux_end);

  // Events
  a_late_is_poisoned :
  assert property (@(posedge clk) disable iff (chk_off) rd_ev_late |-> rd_ev_poisoned);
  a_late_at_fcs :
  assert property (@(posedge clk) disable iff (chk_off) fcs_late |-> mux_fcs_first);
  a_late_pulse_owed :
  assert property (@(posedge clk) disable iff (chk_off) rd_late |-> owed != 5'd0);

endmodule

bind amb_rg_delay amb_rg_delay_chk #(
    .DELAY(DELAY)
) u_rg_delay_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xgmii_rxd(xgmii_rxd),
    .xgmii_rxc(xgmii_rxc),
    .xgmii_txd(xgmii_txd),
    .xgmii_txc(xgmii_txc),
    .rv_dl_valid(rv_dl_valid),
    .rd_late(rd_late),
    .rd_ev_poisoned(rd_ev_poisoned),
    .rd_ev_late(rd_ev_late),
    .in_start(in_start),
    .rd_wr_ptr(rd_wr_ptr),
    .rd_act_ptr(rd_act_ptr),
    .rd_out_ptr(rd_out_ptr),
    .mux_fcs_first(mux_fcs_first),
    .mux_end(mux_end),
    .fcs_late(fcs_late),
    .rd_fcs_pending(rd_fcs_pending)
);

// Never-late check, bound at the gate's top
// Only the parser and extraction know whether a frame's end cut a checked message short,
// and such a frame may be late at any DELAY, so the check lives where it can see them.
module amb_rg_delay_late_chk #(
    parameter integer DELAY = 14,
    parameter integer POS_W = 13,
    parameter integer END_W = 17
) (
    input wire clk,
    input wire rst_n,
    input wire fcs_late,
    input wire [4:0] cur_ptr,
    input wire rxm_verdict_valid,
    input wire rp_fact_valid,
    input wire rp_fr_sent,
    input wire [END_W-1:0] rp_frame_bytes,
    input wire [END_W-1:0] rp_pay_start,
    input wire rp_sess_valid,
    input wire head_checked,
    input wire [POS_W-1:0] next_start
);

  localparam integer FCS_BYTES = 4;
  localparam integer PL_PHASE = 2;

  reg chk_armed;

  initial begin
    chk_armed = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b1;
    end
  end

  wire chk_off = !rst_n || !chk_armed;

  // Furthest end of a checked message of the open frame, in extraction positions
  reg chk_checked;
  reg [END_W-1:0] chk_msg_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_checked <= 1'b0;
      chk_msg_end <= {END_W{1'b0}};
    end else if (rp_sess_valid || rp_fact_valid) begin
      chk_checked <= 1'b0;
      chk_msg_end <= {END_W{1'b0}};
    end else if (head_checked) begin
      chk_checked <= 1'b1;
      chk_msg_end <= {{(END_W - POS_W) {1'b0}}, next_start};
    end
  end

  // End of the frame's bytes before its FCS, in the same positions
  // The parser streams the FCS of a frame cut short as payload, so its bytes are taken
  // off here rather than at the extraction's own end.
  reg chk_sent;
  reg [END_W:0] chk_real_end;

  always @(posedge clk) begin
    if (rxm_verdict_valid) begin
      chk_sent <= rp_fr_sent;
      chk_real_end <= {1'b0, rp_frame_bytes} + PL_PHASE[END_W:0] - FCS_BYTES[END_W:0] -
          {1'b0, rp_pay_start};
    end
  end

  wire cut_now = chk_sent && chk_checked && ({1'b0, chk_msg_end} > chk_real_end) &&
      !chk_real_end[END_W];

  // One mark per frame, numbered as the delay line's frame queue
  reg [4:0] chk_fact_ptr;
  reg [31:0] chk_cut;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fact_ptr <= 5'd0;
      chk_cut <= 32'd0;
    end else if (rp_fact_valid) begin
      chk_fact_ptr <= chk_fact_ptr + 5'd1;
      chk_cut[chk_fact_ptr] <= cut_now;
    end
  end

  // No frame is late with DELAY at 14 or more, except one cut inside a checked message
  generate
    if (DELAY >= 14) begin : g_never_late
      a_never_late :
      assert property (@(posedge clk) disable iff (chk_off) fcs_late |-> chk_cut[cur_ptr]);
    end
  endgenerate

endmodule

bind amb_rg amb_rg_delay_late_chk #(
    .DELAY(DELAY)
) u_rg_delay_late_chk (
    .clk(clk),
    .rst_n(u_delay.rst_n),
    .fcs_late(u_delay.fcs_late),
    .cur_ptr(u_delay.cur_ptr),
    .rxm_verdict_valid(u_parser.rxm_verdict_valid),
    .rp_fact_valid(u_parser.rp_fact_valid),
    .rp_fr_sent(u_parser.rp_fr_sent),
    .rp_frame_bytes(u_parser.rp_frame_bytes),
    .rp_pay_start(u_parser.rp_pay_start),
    .rp_sess_valid(u_extract.rp_sess_valid),
    .head_checked(u_extract.head_checked),
    .next_start(u_extract.next_start)
);
