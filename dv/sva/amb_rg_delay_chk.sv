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

  // No frame is late with DELAY at 14 or more
  generate
    if (DELAY >= 14) begin : g_never_late
      a_never_late :
      assert property (@(posedge clk) disable iff (chk_off) !fcs_late);
    end
  endgenerate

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
