// Receive MAC checker
module amb_rx_mac_chk (
    input wire clk,
    input wire rst_n,
    input wire [31:0] xgmii_rxd,
    input wire [3:0] xgmii_rxc,
    input wire [13:0] rg_max_frame,
    input wire rxm_valid,
    input wire [3:0] rxm_be,
    input wire rxm_sof,
    input wire [13:0] rxm_offset,
    input wire rxm_verdict_valid,
    input wire rxm_verdict_pass,
    input wire rxm_frame_start,
    input wire rxm_ev_frame,
    input wire rxm_ev_ok,
    input wire rxm_ev_preamble_err,
    input wire rxm_ev_abort,
    input wire rxm_ev_runt,
    input wire rxm_ev_oversize,
    input wire rxm_ev_fcs_err,
    input wire rxm_ev_init_drop
);

  // Frames started and not yet retired, and the shape of the data stream
  reg [2:0] chk_pending;
  reg [2:0] chk_received;
  reg chk_last_seen;
  reg [13:0] chk_next_offset;

  wire chk_outcome = rxm_ev_abort || rxm_ev_oversize || rxm_ev_runt || rxm_ev_fcs_err || rxm_ev_ok;

  // Limit in force at each /S/, and bytes forwarded of the current frame
  reg [13:0] chk_limit;
  reg [13:0] chk_frame_limit;
  reg [14:0] chk_forwarded;

  wire chk_pin_start = xgmii_rxc[0] && (xgmii_rxd[7:0] == 8'hFB);
  wire [2:0] chk_be_bytes = {2'd0, rxm_be[3]} + {2'd0, rxm_be[2]} + {2'd0, rxm_be[1]} +
      {2'd0, rxm_be[0]};
  wire [14:0] chk_word_end = {1'b0, rxm_offset} + {12'd0, chk_be_bytes};

  // A word leaves two cycles after its pins, and the next /S/ can be on the pins in the
  // cycle between, so the limit is checked one cycle behind the latch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_limit <= 14'd0;
      chk_frame_limit <= 14'd0;
      chk_forwarded <= 15'd0;
    end else begin
      if (chk_pin_start) begin
        chk_limit <= rg_max_frame;
      end
      chk_frame_limit <= chk_limit;
      if (rxm_ev_frame) begin
        chk_forwarded <= 15'd0;
      end else if (rxm_valid) begin
        chk_forwarded <= chk_word_end;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pending <= 3'd0;
      chk_received <= 3'd0;
      chk_last_seen <= 1'b0;
      chk_next_offset <= 14'd0;
    end else begin
      chk_pending  <= chk_pending + {2'd0, rxm_frame_start} - {2'd0, rxm_verdict_valid};
      chk_received <= chk_received + {2'd0, rxm_ev_frame} - {2'd0, chk_outcome};
      if (rxm_valid) begin
        chk_last_seen   <= rxm_be != 4'hF;
        chk_next_offset <= rxm_offset + 14'd4;
      end
    end
  end

  // One verdict per /S/
  a_verdict_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_verdict_valid |-> chk_pending != 3'd0 || rxm_frame_start);
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_pending <= 3'd2);
  a_received_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_received <= 3'd1);
  a_outcome_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) chk_outcome |-> chk_received != 3'd0);

  // Exactly one outcome with every verdict
  a_outcome_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        rxm_ev_ok,
        rxm_ev_preamble_err,
        rxm_ev_abort,
        rxm_ev_runt,
        rxm_ev_oversize,
        rxm_ev_fcs_err,
        rxm_ev_init_drop
      }
  ));
  a_outcome_is_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_verdict_valid == (chk_outcome || rxm_ev_preamble_err || rxm_ev_init_drop));
  a_pass_is_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_verdict_valid |-> rxm_verdict_pass == rxm_ev_ok);

  // Data words
  a_verdict_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxm_verdict_valid && rxm_valid));
  a_be_from_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_valid |-> rxm_be inside {4'h1, 4'h3, 4'h7, 4'hF});
  a_sof_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_valid |-> rxm_sof == (rxm_offset == 14'd0));
  a_offset_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_valid && !rxm_sof |-> rxm_offset == chk_next_offset && !chk_last_seen);
  a_data_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_valid |-> chk_pending != 3'd0 && chk_received != 3'd0);

  // MAX_FRAME as it was at the frame's /S/
  a_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_valid |-> chk_word_end <= {1'b0, chk_frame_limit});
  a_oversize_past_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxm_ev_oversize |-> chk_forwarded + 15'd4 > {1'b0, chk_frame_limit});

endmodule

bind amb_rx_mac amb_rx_mac_chk u_rx_mac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xgmii_rxd(xgmii_rxd),
    .xgmii_rxc(xgmii_rxc),
    .rg_max_frame(rg_max_frame),
    .rxm_valid(rxm_valid),
    .rxm_be(rxm_be),
    .rxm_sof(rxm_sof),
    .rxm_offset(rxm_offset),
    .rxm_verdict_valid(rxm_verdict_valid),
    .rxm_verdict_pass(rxm_verdict_pass),
    .rxm_frame_start(rxm_frame_start),
    .rxm_ev_frame(rxm_ev_frame),
    .rxm_ev_ok(rxm_ev_ok),
    .rxm_ev_preamble_err(rxm_ev_preamble_err),
    .rxm_ev_abort(rxm_ev_abort),
    .rxm_ev_runt(rxm_ev_runt),
    .rxm_ev_oversize(rxm_ev_oversize),
    .rxm_ev_fcs_err(rxm_ev_fcs_err),
    .rxm_ev_init_drop(rxm_ev_init_drop)
);
