// Price scaler.
// Each of the three prices of a message record is multiplied by the feed's unsigned
// multiplier and saturated to the signed 64-bit range. Stage 1 registers four 16x16
// partial products per price and stage 2 sums and saturates them, so records and
// verdicts leave exactly two cycles after they arrive.
module amb_price_scale #(
    parameter integer FEED_AW = 6
) (
    clk,
    rst_n,
    fx_rec_valid,
    fx_rec_msg,
    fx_rec_kind,
    fx_rec_eval,
    fx_rec_present,
    fx_rec_bid_px,
    fx_rec_bid_qty,
    fx_rec_ask_px,
    fx_rec_ask_qty,
    fx_rec_trade_px,
    fx_rec_trade_qty,
    fx_rec_mult,
    fx_rec_feed,
    fx_rec_bank,
    fx_rec_policy,
    fx_rec_ts,
    fx_verdict_valid,
    fx_verdict_pass,
    fx_verdict_bank,
    ps_rec_valid,
    ps_rec_msg,
    ps_rec_kind,
    ps_rec_eval,
    ps_rec_present,
    ps_rec_bid_px,
    ps_rec_bid_qty,
    ps_rec_ask_px,
    ps_rec_ask_qty,
    ps_rec_trade_px,
    ps_rec_trade_qty,
    ps_rec_feed,
    ps_rec_bank,
    ps_rec_policy,
    ps_rec_ts,
    ps_verdict_valid,
    ps_verdict_pass,
    ps_verdict_bank
);

  `include "amb_defs.vh"

  localparam integer PART_W = 16;
  localparam integer PART_N = AMB_PX_W / PART_W;
  localparam integer PP_W = PART_W + AMB_MULT_W;
  localparam integer PROD_W = AMB_PX_W + AMB_MULT_W;
  localparam integer PRICES = 3;
  localparam [AMB_PX_W-1:0] PX_MAX = {1'b0, {(AMB_PX_W - 1) {1'b1}}};
  localparam [AMB_PX_W-1:0] PX_MIN = {1'b1, {(AMB_PX_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;

  input wire fx_rec_valid;
  input wire [AMB_MSGNUM_W-1:0] fx_rec_msg;
  input wire [AMB_REC_KIND_W-1:0] fx_rec_kind;
  input wire fx_rec_eval;
  input wire [AMB_PRES_W-1:0] fx_rec_present;
  input wire [AMB_PX_W-1:0] fx_rec_bid_px;
  input wire [AMB_QTY_W-1:0] fx_rec_bid_qty;
  input wire [AMB_PX_W-1:0] fx_rec_ask_px;
  input wire [AMB_QTY_W-1:0] fx_rec_ask_qty;
  input wire [AMB_PX_W-1:0] fx_rec_trade_px;
  input wire [AMB_QTY_W-1:0] fx_rec_trade_qty;
  input wire [AMB_MULT_W-1:0] fx_rec_mult;
  input wire [FEED_AW-1:0] fx_rec_feed;
  input wire fx_rec_bank;
  input wire fx_rec_policy;
  input wire [AMB_TS_W-1:0] fx_rec_ts;
  input wire fx_verdict_valid;
  input wire fx_verdict_pass;
  input wire fx_verdict_bank;

  output reg ps_rec_valid;
  output reg [AMB_MSGNUM_W-1:0] ps_rec_msg;
  output reg [AMB_REC_KIND_W-1:0] ps_rec_kind;
  output reg ps_rec_eval;
  output reg [AMB_PRES_W-1:0] ps_rec_present;
  output wire [AMB_PX_W-1:0] ps_rec_bid_px;
  output reg [AMB_QTY_W-1:0] ps_rec_bid_qty;
  output wire [AMB_PX_W-1:0] ps_rec_ask_px;
  output reg [AMB_QTY_W-1:0] ps_rec_ask_qty;
  output wire [AMB_PX_W-1:0] ps_rec_trade_px;
  output reg [AMB_QTY_W-1:0] ps_rec_trade_qty;
  output reg [FEED_AW-1:0] ps_rec_feed;
  output reg ps_rec_bank;
  output reg ps_rec_policy;
  output reg [AMB_TS_W-1:0] ps_rec_ts;
  output reg ps_verdict_valid;
  output reg ps_verdict_pass;
  output reg ps_verdict_bank;

  wire [PRICES*AMB_PX_W-1:0] ps_price_s0 = {fx_rec_trade_px, fx_rec_ask_px, fx_rec_bid_px};

  // Stage 1 partial products
  reg ps_rec_valid_s1;
  reg [AMB_MSGNUM_W-1:0] ps_msg_s1;
  reg [AMB_REC_KIND_W-1:0] ps_kind_s1;
  reg ps_eval_s1;
  reg [AMB_PRES_W-1:0] ps_present_s1;
  reg [AMB_QTY_W-1:0] ps_bid_qty_s1;
  reg [AMB_QTY_W-1:0] ps_ask_qty_s1;
  reg [AMB_QTY_W-1:0] ps_trade_qty_s1;
  reg [FEED_AW-1:0] ps_feed_s1;
  reg ps_bank_s1;
  reg ps_policy_s1;
  reg [AMB_TS_W-1:0] ps_ts_s1;
  reg ps_verdict_valid_s1;
  reg ps_verdict_pass_s1;
  reg ps_verdict_bank_s1;
  reg [PRICES*PART_N*PP_W-1:0] ps_pp_s1;

  // The top part is signed and the multiplier is unsigned, so it gets a zero sign bit.
  wire [PRICES*PART_N*PP_W-1:0] ps_pp_s0;

  genvar gp;
  genvar gk;
  generate
    for (gp = 0; gp < PRICES; gp = gp + 1) begin : g_price
      for (gk = 0; gk < PART_N; gk = gk + 1) begin : g_part
        wire [PART_W-1:0] part = ps_price_s0[gp*AMB_PX_W+gk*PART_W+:PART_W];
        if (gk == PART_N - 1) begin : g_signed
          // The 33-bit product always fits in 32 bits, so its top bit is dropped.
          /* verilator lint_off UNUSEDSIGNAL */
          wire signed [PP_W:0] product = $signed(part) * $signed({1'b0, fx_rec_mult});
          /* verilator lint_on UNUSEDSIGNAL */
          assign ps_pp_s0[(gp*PART_N+gk)*PP_W+:PP_W] = product[PP_W-1:0];
        end else begin : g_unsigned
          assign ps_pp_s0[(gp*PART_N+gk)*PP_W+:PP_W] = part * fx_rec_mult;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_rec_valid_s1 <= 1'b0;
      ps_verdict_valid_s1 <= 1'b0;
    end else begin
      ps_rec_valid_s1 <= fx_rec_valid;
      ps_verdict_valid_s1 <= fx_verdict_valid;
    end
  end

  always @(posedge clk) begin
    ps_msg_s1 <= fx_rec_msg;
    ps_kind_s1 <= fx_rec_kind;
    ps_eval_s1 <= fx_rec_eval;
    ps_present_s1 <= fx_rec_present;
    ps_bid_qty_s1 <= fx_rec_bid_qty;
    ps_ask_qty_s1 <= fx_rec_ask_qty;
    ps_trade_qty_s1 <= fx_rec_trade_qty;
    ps_feed_s1 <= fx_rec_feed;
    ps_bank_s1 <= fx_rec_bank;
    ps_policy_s1 <= fx_rec_policy;
    ps_ts_s1 <= fx_rec_ts;
    ps_verdict_pass_s1 <= fx_verdict_pass;
    ps_verdict_bank_s1 <= fx_verdict_bank;
    ps_pp_s1 <= ps_pp_s0;
  end

  // Stage 2 sum and saturation
  wire [PRICES*AMB_PX_W-1:0] ps_scaled_s1;

  generate
    for (gp = 0; gp < PRICES; gp = gp + 1) begin : g_sum
      wire [PP_W-1:0] pp0 = ps_pp_s1[(gp*PART_N+0)*PP_W+:PP_W];
      wire [PP_W-1:0] pp1 = ps_pp_s1[(gp*PART_N+1)*PP_W+:PP_W];
      wire [PP_W-1:0] pp2 = ps_pp_s1[(gp*PART_N+2)*PP_W+:PP_W];
      wire [PP_W-1:0] pp3 = ps_pp_s1[(gp*PART_N+3)*PP_W+:PP_W];
      wire [PROD_W-1:0] sum = {{(PROD_W - PP_W) {1'b0}}, pp0} +
          {{(PROD_W - PP_W - PART_W) {1'b0}}, pp1, {PART_W{1'b0}}} +
          {{(PROD_W - PP_W - 2 * PART_W) {1'b0}}, pp2, {(2 * PART_W) {1'b0}}} +
          {pp3, {(3 * PART_W) {1'b0}}};
      wire in_range = (sum[PROD_W-1:AMB_PX_W-1] == {(PROD_W - AMB_PX_W + 1) {1'b0}}) ||
          (sum[PROD_W-1:AMB_PX_W-1] == {(PROD_W - AMB_PX_W + 1) {1'b1}});
      assign ps_scaled_s1[gp*AMB_PX_W+:AMB_PX_W] = in_range ? sum[AMB_PX_W-1:0] :
          (sum[PROD_W-1] ? PX_MIN : PX_MAX);
    end
  endgenerate

  reg [PRICES*AMB_PX_W-1:0] ps_scaled_s2;

  assign ps_rec_bid_px   = ps_scaled_s2[0+:AMB_PX_W];
  assign ps_rec_ask_px   = ps_scaled_s2[AMB_PX_W+:AMB_PX_W];
  assign ps_rec_trade_px = ps_scaled_s2[2*AMB_PX_W+:AMB_PX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_rec_valid <= 1'b0;
      ps_verdict_valid <= 1'b0;
    end else begin
      ps_rec_valid <= ps_rec_valid_s1;
      ps_verdict_valid <= ps_verdict_valid_s1;
    end
  end

  always @(posedge clk) begin
    ps_rec_msg <= ps_msg_s1;
    ps_rec_kind <= ps_kind_s1;
    ps_rec_eval <= ps_eval_s1;
    ps_rec_present <= ps_present_s1;
    ps_rec_bid_qty <= ps_bid_qty_s1;
    ps_rec_ask_qty <= ps_ask_qty_s1;
    ps_rec_trade_qty <= ps_trade_qty_s1;
    ps_rec_feed <= ps_feed_s1;
    ps_rec_bank <= ps_bank_s1;
    ps_rec_policy <= ps_policy_s1;
    ps_rec_ts <= ps_ts_s1;
    ps_verdict_pass <= ps_verdict_pass_s1;
    ps_verdict_bank <= ps_verdict_bank_s1;
    ps_scaled_s2 <= ps_scaled_s1;
  end

endmodule
