// Checker for amb_price_scale
module amb_price_scale_chk (
    input logic clk,
    input logic rst_n,
    input logic fx_rec_valid,
    input logic [63:0] fx_rec_bid_px,
    input logic [63:0] fx_rec_ask_px,
    input logic [63:0] fx_rec_trade_px,
    input logic [15:0] fx_rec_mult,
    input logic fx_verdict_valid,
    input logic ps_rec_valid,
    input logic [63:0] ps_rec_bid_px,
    input logic [63:0] ps_rec_ask_px,
    input logic [63:0] ps_rec_trade_px,
    input logic ps_verdict_valid
);

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  function automatic logic [63:0] sat_scale(input logic [63:0] price, input logic [15:0] mult);
    logic signed [80:0] product;
    product = $signed({{17{price[63]}}, price}) * $signed({65'd0, mult});
    if (product > 81'sh0_7FFF_FFFF_FFFF_FFFF) return 64'h7FFF_FFFF_FFFF_FFFF;
    if (product < -81'sh0_8000_0000_0000_0000) return 64'h8000_0000_0000_0000;
    return product[63:0];
  endfunction

  // Two-cycle delay
  a_rec_delay :
  assert property (@(posedge clk) disable iff (checks_off) ps_rec_valid == $past(fx_rec_valid, 2));
  a_verdict_delay :
  assert property (@(posedge clk) disable iff (checks_off) ps_verdict_valid == $past(
      fx_verdict_valid, 2
  ));

  // Scaled prices
  a_bid :
  assert property (@(posedge clk) disable iff (checks_off) ps_rec_valid |-> ps_rec_bid_px == sat_scale(
      $past(fx_rec_bid_px, 2), $past(fx_rec_mult, 2)
  ));
  a_ask :
  assert property (@(posedge clk) disable iff (checks_off) ps_rec_valid |-> ps_rec_ask_px == sat_scale(
      $past(fx_rec_ask_px, 2), $past(fx_rec_mult, 2)
  ));
  a_trade :
  assert property (@(posedge clk) disable iff (checks_off) ps_rec_valid |->
      ps_rec_trade_px == sat_scale(
      $past(fx_rec_trade_px, 2), $past(fx_rec_mult, 2)
  ));

  // Inputs keep records and verdicts apart
  a_no_share :
  assert property (@(posedge clk) disable iff (checks_off) !(fx_rec_valid && fx_verdict_valid));

endmodule

bind amb_price_scale amb_price_scale_chk u_amb_price_scale_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fx_rec_valid(fx_rec_valid),
    .fx_rec_bid_px(fx_rec_bid_px),
    .fx_rec_ask_px(fx_rec_ask_px),
    .fx_rec_trade_px(fx_rec_trade_px),
    .fx_rec_mult(fx_rec_mult),
    .fx_verdict_valid(fx_verdict_valid),
    .ps_rec_valid(ps_rec_valid),
    .ps_rec_bid_px(ps_rec_bid_px),
    .ps_rec_ask_px(ps_rec_ask_px),
    .ps_rec_trade_px(ps_rec_trade_px),
    .ps_verdict_valid(ps_verdict_valid)
);
