// Order builder and transmit MAC, wired as in the top level
module amb_order_tx_tb #(
    parameter integer TMPL_AW = 8
) (
    input wire clk,
    input wire rst_n,

    input wire cc_ord_valid,
    output wire tx_ord_ready,
    input wire [TMPL_AW-1:0] cc_ord_tmpl,
    input wire cc_ord_bank,
    input wire [63:0] cc_ord_price,
    input wire [31:0] cc_ord_qty,
    input wire [63:0] cc_ord_oid,
    input wire [63:0] cc_ord_ts,
    input wire cc_inflight_known,
    input wire cc_inflight_pass,
    output wire tx_ord_done,

    input wire rg_htx_send,
    input wire [11:0] rg_htx_len,
    output wire tx_htx_busy,
    output wire tx_ts_valid,
    output wire [63:0] tx_ts_rx,

    input wire ta_we,
    input wire [3:0] ta_table,
    input wire ta_bank,
    input wire [12:0] ta_index,
    input wire [511:0] ta_wdata,
    input wire ta_ob_req,
    input wire ta_tx_req,
    output wire ob_ta_ack,
    output wire tx_ta_ack,
    output wire [511:0] ob_ta_rdata,
    output wire [511:0] tx_ta_rdata,

    output wire [31:0] xgmii_txd,
    output wire [3:0] xgmii_txc,
    output wire tx_ev_sent,
    output wire tx_ev_poisoned,
    output wire tx_ev_host
);

  wire ob_valid;
  wire [31:0] ob_data;
  wire [3:0] ob_be;
  wire ob_last;
  wire [63:0] ob_ts;

  assign tx_ts_rx = ob_ts;

  amb_order_builder #(
      .TMPL_AW(TMPL_AW)
  ) u_order_builder (
      .clk(clk),
      .rst_n(rst_n),
      .cc_ord_valid(cc_ord_valid),
      .tx_ord_ready(tx_ord_ready),
      .cc_ord_tmpl(cc_ord_tmpl),
      .cc_ord_bank(cc_ord_bank),
      .cc_ord_price(cc_ord_price),
      .cc_ord_qty(cc_ord_qty),
      .cc_ord_oid(cc_ord_oid),
      .cc_ord_ts(cc_ord_ts),
      .ob_valid(ob_valid),
      .ob_data(ob_data),
      .ob_be(ob_be),
      .ob_last(ob_last),
      .ob_ts(ob_ts),
      .ta_ob_req(ta_ob_req),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .ob_ta_ack(ob_ta_ack),
      .ob_ta_rdata(ob_ta_rdata)
  );

  amb_tx_mac u_tx_mac (
      .clk(clk),
      .rst_n(rst_n),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc),
      .cc_ord_valid(cc_ord_valid),
      .tx_ord_ready(tx_ord_ready),
      .ob_valid(ob_valid),
      .ob_data(ob_data),
      .ob_be(ob_be),
      .ob_last(ob_last),
      .cc_inflight_known(cc_inflight_known),
      .cc_inflight_pass(cc_inflight_pass),
      .tx_ord_done(tx_ord_done),
      .rg_htx_send(rg_htx_send),
      .rg_htx_len(rg_htx_len),
      .tx_htx_busy(tx_htx_busy),
      .tx_ts_valid(tx_ts_valid),
      .ta_tx_req(ta_tx_req),
      .ta_we(ta_we),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .tx_ta_ack(tx_ta_ack),
      .tx_ta_rdata(tx_ta_rdata),
      .tx_ev_sent(tx_ev_sent),
      .tx_ev_poisoned(tx_ev_poisoned),
      .tx_ev_host(tx_ev_host)
  );

endmodule
