// Assertions for amb_oe_tx
module amb_oe_tx_chk (
    input wire clk,
    input wire rst_n,
    input wire sch_frm_valid,
    input wire [31:0] xgmii_txd,
    input wire [3:0] xgmii_txc,
    input wire otx_idle,
    input wire otx_take,
    input wire otx_wire_valid,
    input wire [9:0] otx_wire_desc,
    input wire otx_raw_pop,
    input wire otx_is_raw,
    input wire otx_is_data,
    input wire otx_end_valid,
    input wire [3:0] otx_end_kind,
    input wire [2:0] otx_end_poison,
    input wire otx_timeout_valid,
    input wire otx_bld_active,
    input wire otx_bld_hold,
    input wire [8:0] otx_bld_word,
    input wire otx_bld_valid,
    input wire otx_bld_end,
    input wire otx_bld_poison,
    input wire [2:0] otx_bld_reason,
    input wire otx_ev_frames,
    input wire otx_ev_poisoned,
    input wire con_abort_valid,
    input wire [3:0] con_abort_conn,
    input wire [3:0] otx_cap_conn,
    input wire [2:0] acc_wire_poison,
    input wire otx_end,
    input wire [3:0] sch_frm_conn
);

  localparam [3:0] KIND_DATA = 4'd1;
  localparam [3:0] KIND_RESEND = 4'd2;
  localparam [2:0] POISON_TIMEOUT = 3'd2;
  localparam [2:0] POISON_ABORT = 3'd6;

  // Command handshake and latency
  ap_command_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sch_frm_valid |-> otx_idle);
  ap_idle_falls_on_take :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(otx_idle) |-> $past(otx_take));
  ap_start_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_take |=> ##1 xgmii_txc == 4'b0001 && xgmii_txd[7:0] == 8'hFB);

  // One frame at a time
  int frames_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) frames_open <= 0;
    else frames_open <= frames_open + int'(otx_take) - int'(otx_end_valid);
  end

  ap_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frames_open >= 0 && frames_open <= 1);
  ap_no_take_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) otx_take |-> frames_open == 0);

  // Raw words and the wire descriptor
  ap_raw_pop_raw_only :
  assert property (@(posedge clk) disable iff (!rst_n) otx_raw_pop |-> otx_is_raw && otx_bld_active);
  ap_wire_data_only :
  assert property (@(posedge clk) disable iff (!rst_n) otx_wire_valid |-> otx_is_data);
  ap_wire_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_wire_valid && $past(otx_wire_valid) |-> $stable(otx_wire_desc));
  ap_hold_data_only :
  assert property (@(posedge clk) disable iff (!rst_n) otx_bld_hold |-> otx_is_data);

  // Poison and timeouts
  ap_timeout_poisons :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_timeout_valid |-> otx_bld_valid && otx_bld_end && otx_bld_poison);
  ap_timeout_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_bld_valid && otx_bld_end && otx_bld_reason == POISON_TIMEOUT |-> otx_timeout_valid);
  ap_poison_data_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_end_valid && otx_end_poison != 3'd0 |->
      otx_end_kind == KIND_DATA || otx_end_kind == KIND_RESEND);
  ap_events_with_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_ev_frames == otx_end_valid && (!otx_ev_poisoned || otx_end_poison != 3'd0));

  // An abort of the connection while its data frame is on the wire poisons the frame,
  // even when the abort comes with the FCS decision
  bit abort_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_pending <= 1'b0;
    else if (otx_take) abort_pending <= con_abort_valid && con_abort_conn == sch_frm_conn;
    else if (otx_wire_valid && con_abort_valid && con_abort_conn == otx_cap_conn)
      abort_pending <= 1'b1;
  end

  ap_abort_poisons :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_end && otx_wire_valid && (abort_pending ||
      (con_abort_valid && con_abort_conn == otx_cap_conn)) |=>
      otx_bld_poison && otx_bld_reason != POISON_TIMEOUT);
  ap_abort_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_end && otx_wire_valid && acc_wire_poison == 3'd0 && (abort_pending ||
      (con_abort_valid && con_abort_conn == otx_cap_conn)) |=> otx_bld_reason == POISON_ABORT);
  ap_abort_on_wire_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_bld_valid && otx_bld_end && otx_bld_reason == POISON_ABORT && $past(
      acc_wire_poison == 3'd0) |->
      $past(abort_pending || (con_abort_valid && con_abort_conn == otx_cap_conn)));

  // XGMII framing: /S/ only in lane 0, and 12 to 15 idle bytes from /T/ to /S/
  ap_start_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xgmii_txc[1] && xgmii_txd[15:8] == 8'hFB) && !(xgmii_txc[2] && xgmii_txd[23:16] == 8'hFB)
      && !(xgmii_txc[3] && xgmii_txd[31:24] == 8'hFB));

  int gap_bytes;
  bit term_seen;
  bit is_start;
  int term_lane;

  always_comb begin
    is_start = xgmii_txc[0] && xgmii_txd[7:0] == 8'hFB;
    term_lane = -1;
    for (int lane = 3; lane >= 0; lane--) begin
      if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == 8'hFD) term_lane = lane;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_bytes <= 0;
      term_seen <= 1'b0;
    end else if (term_lane >= 0) begin
      gap_bytes <= 4 - term_lane;
      term_seen <= 1'b1;
    end else if (xgmii_txc == 4'hF && !is_start) begin
      gap_bytes <= gap_bytes + 4;
    end else if (is_start) begin
      term_seen <= 1'b0;
    end
  end

  ap_gap_min :
  assert property (@(posedge clk) disable iff (!rst_n) is_start && term_seen |-> gap_bytes >= 12);

  // A command taken in the first cycle it could be puts /S/ after at most 15 idle bytes
  bit idle_q;
  bit idle_qq;

  always @(posedge clk) begin
    idle_q  <= otx_idle;
    idle_qq <= idle_q;
  end

  ap_gap_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      otx_take && idle_q && !idle_qq && term_seen |=> ##1 gap_bytes <= 15);

endmodule

// Assertions for amb_oe_tx_payload
module amb_oe_tx_payload_chk (
    input wire clk,
    input wire rst_n,
    input wire otx_is_data,
    input wire otx_bld_active,
    input wire [8:0] otx_bld_word,
    input wire [8:0] otx_pay_word,
    input wire [10:0] otx_cap_len,
    input wire acc_txb_rvalid,
    input wire otx_txb_rd,
    input wire otx_in_payload,
    input wire otx_pay_odd,
    input wire [1:0] otx_row_count,
    input wire otx_row_pop
);

  // Reads and the row queue
  ap_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) otx_txb_rd |=> !otx_txb_rd);
  ap_read_data_frames :
  assert property (@(posedge clk) disable iff (!rst_n) otx_txb_rd |-> otx_is_data);
  ap_row_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_txb_rvalid |-> otx_row_count != 2'd2 || otx_row_pop);

  // Word k of the payload holds bytes 4k - 2 to 4k + 1, and a byte before the length
  // needs its row in the queue
  wire [10:0] pay_byte = {otx_bld_word - otx_pay_word, 2'b00};
  wire head_needed = otx_bld_active && otx_in_payload &&
      (otx_pay_odd ? pay_byte - 11'd2 < otx_cap_len : pay_byte < otx_cap_len);

  ap_row_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) head_needed |-> otx_row_count != 2'd0);

endmodule

bind amb_oe_tx amb_oe_tx_chk u_amb_oe_tx_chk (.*);

bind amb_oe_tx_payload amb_oe_tx_payload_chk u_amb_oe_tx_payload_chk (.*);

bind amb_oe_tx amb_assert_arm u_otx_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
