// Transmit MAC checks
module amb_tx_mac_chk (
    input logic clk,
    input logic rst_n,
    input logic [31:0] xgmii_txd,
    input logic [3:0] xgmii_txc,
    input logic [2:0] tx_state,
    input logic [1:0] tx_gap,
    input logic tx_ord_ready,
    input logic ob_valid,
    input logic ob_last,
    input logic tx_in_data,
    input logic tx_order,
    input logic rg_htx_send,
    input logic tx_htx_busy,
    input logic tx_ts_valid,
    input logic tx_ord_done,
    input logic tx_ev_sent,
    input logic tx_ev_poisoned,
    input logic tx_ev_host
);

  localparam logic [7:0] START = 8'hFB;
  localparam logic [7:0] TERM = 8'hFD;
  localparam logic [7:0] IDLE = 8'h07;
  localparam int MIN_GAP = 12;
  localparam int MIN_FRAME = 64;
  localparam int ORDER_CAP = 1518;
  localparam logic [2:0] ST_IDLE = 3'd0;

  // Word decode
  logic start_word;
  logic all_idle;
  logic has_term;
  logic [2:0] term_lane;
  logic [2:0] data_lanes;

  always_comb begin
    start_word = xgmii_txc[0] && xgmii_txd[7:0] == START;
    all_idle = xgmii_txc == 4'hF && xgmii_txd == {4{IDLE}};
    has_term = 1'b0;
    term_lane = 3'd4;
    for (int lane = 3; lane >= 0; lane--) begin
      if (xgmii_txc[lane] && xgmii_txd[8*lane+:8] == TERM) begin
        has_term = 1'b1;
        term_lane = 3'(lane);
      end
    end
    data_lanes = 3'd0;
    for (int lane = 0; lane < 4; lane++) begin
      if (!xgmii_txc[lane] && lane < int'(term_lane)) data_lanes = data_lanes + 3'd1;
    end
  end

  // Idle bytes since the last FCS byte, and bytes of the frame on the wire
  logic [4:0] gap_bytes;
  logic [12:0] frame_bytes;
  logic in_frame;
  logic in_preamble;
  logic frame_order;
  logic order_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_bytes <= 5'd16;
      frame_bytes <= '0;
      in_frame <= 1'b0;
      in_preamble <= 1'b0;
      frame_order <= 1'b0;
      order_open <= 1'b0;
    end else begin
      if (has_term) gap_bytes <= 5'd4 - 5'(term_lane);
      else if (all_idle && gap_bytes < 5'd16) gap_bytes <= gap_bytes + 5'd4;

      if (start_word) begin
        in_frame <= 1'b1;
        in_preamble <= 1'b1;
        frame_bytes <= '0;
        frame_order <= tx_order;
      end else if (in_preamble) begin
        in_preamble <= 1'b0;
      end else if (in_frame) begin
        frame_bytes <= frame_bytes + 13'(data_lanes);
        if (has_term) in_frame <= 1'b0;
      end

      if (tx_ts_valid) order_open <= 1'b1;
      else if (tx_ord_done) order_open <= 1'b0;
    end
  end

  wire [12:0] frame_bytes_end = frame_bytes + 13'(data_lanes);

  // Output coding
  assert property (@(posedge clk) !rst_n |-> xgmii_txd == {4{IDLE}} && xgmii_txc == 4'hF)
  else $error("transmit not idle in reset");

  for (genvar lane = 1; lane < 4; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        !(xgmii_txc[lane] && xgmii_txd[8*lane+:8] == START))
    else $error("/S/ outside lane 0");
  end

  assert property (@(posedge clk) disable iff (!rst_n) start_word |-> int'(gap_bytes) >= MIN_GAP)
  else $error("inter-frame gap of %0d bytes", gap_bytes);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && !in_preamble && !start_word && has_term |-> int'(frame_bytes_end) >= MIN_FRAME)
  else $error("frame of %0d bytes is a runt", frame_bytes_end);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && !in_preamble && frame_order |-> int'(frame_bytes_end) <= ORDER_CAP)
  else $error("order frame passes %0d bytes", ORDER_CAP);

  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && !in_preamble && !has_term |-> xgmii_txc == 4'h0)
  else $error("control character inside a frame");

  // Handover and builder stream
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_ord_ready == (tx_state == ST_IDLE && tx_gap == 2'd0))
  else $error("ready out of step with the idle state and the gap");

  assert property (@(posedge clk) disable iff (!rst_n) ob_valid |-> tx_in_data && tx_order)
  else $error("builder word lost");

  assert property (@(posedge clk) disable iff (!rst_n) tx_in_data && tx_order |-> ob_valid)
  else $error("builder stream stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      tx_in_data && tx_order && ob_last |=> !tx_in_data)
  else $error("order data past the builder's last word");

  // Status and events
  assert property (@(posedge clk) disable iff (!rst_n) tx_ts_valid |-> start_word && tx_order)
  else $error("timestamp pulse without an order /S/");

  assert property (@(posedge clk) disable iff (!rst_n) tx_ts_valid |-> !order_open)
  else $error("order started before the last one was done");

  assert property (@(posedge clk) disable iff (!rst_n) tx_ord_done |-> order_open && has_term)
  else $error("order done without an order frame ending");

  assert property (@(posedge clk) disable iff (!rst_n)
      tx_ord_done == (tx_ev_sent || tx_ev_poisoned) && !(tx_ev_sent && tx_ev_poisoned))
  else $error("order done without exactly one outcome");

  assert property (@(posedge clk) disable iff (!rst_n) tx_ev_host |-> has_term && !frame_order)
  else $error("host frame event without a host frame ending");

  assert property (@(posedge clk) disable iff (!rst_n) rg_htx_send |-> !tx_htx_busy)
  else $error("host send while busy");

endmodule

bind amb_tx_mac amb_tx_mac_chk u_tx_mac_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xgmii_txd(xgmii_txd),
    .xgmii_txc(xgmii_txc),
    .tx_state(tx_state),
    .tx_gap(tx_gap),
    .tx_ord_ready(tx_ord_ready),
    .ob_valid(ob_valid),
    .ob_last(ob_last),
    .tx_in_data(tx_in_data),
    .tx_order(tx_order),
    .rg_htx_send(rg_htx_send),
    .tx_htx_busy(tx_htx_busy),
    .tx_ts_valid(tx_ts_valid),
    .tx_ord_done(tx_ord_done),
    .tx_ev_sent(tx_ev_sent),
    .tx_ev_poisoned(tx_ev_poisoned),
    .tx_ev_host(tx_ev_host)
);
