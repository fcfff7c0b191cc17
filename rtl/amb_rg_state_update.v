// One exposure row updated by a commit charge or a host exposure command
module amb_rg_state_update (
    rs_old_row,
    rs_host_row,
    rs_write,
    rs_release,
    rs_fill,
    rs_buy,
    rs_qty,
    rs_new_row,
    rs_underflow
);

  `include "amb_rg_defs.vh"

  localparam integer EXP_W = AMB_RG_EXP_W;
  localparam integer QTY_W = AMB_RG_QTY_W;
  localparam integer ROW_W = AMB_RG_EXP_ROW_W;
  localparam integer SUM_W = AMB_RG_EXP_W + 2;
  localparam [EXP_W-1:0] OPEN_MAX = {EXP_W{1'b1}};
  localparam signed [SUM_W-1:0] POS_MAX = {{(SUM_W - EXP_W + 1) {1'b0}}, {(EXP_W - 1) {1'b1}}};
  localparam signed [SUM_W-1:0] POS_MIN = {{(SUM_W - EXP_W + 1) {1'b1}}, {(EXP_W - 1) {1'b0}}};

  input wire [ROW_W-1:0] rs_old_row;
  input wire [ROW_W-1:0] rs_host_row;
  input wire rs_write;
  input wire rs_release;
  input wire rs_fill;
  input wire rs_buy;
  input wire [QTY_W-1:0] rs_qty;
  output reg [ROW_W-1:0] rs_new_row;
  output wire rs_underflow;

  wire [EXP_W-1:0] rs_old_buy = rs_old_row[AMB_RG_ER_OPEN_BUY_LSB+:EXP_W];
  wire [EXP_W-1:0] rs_old_sell = rs_old_row[AMB_RG_ER_OPEN_SELL_LSB+:EXP_W];
  wire [EXP_W-1:0] rs_old_pos = rs_old_row[AMB_RG_ER_POSITION_LSB+:EXP_W];
  wire [EXP_W-1:0] rs_old_side = rs_buy ? rs_old_buy : rs_old_sell;

  // A charge adds, saturating at the top
  wire [  EXP_W:0] rs_add_sum = {1'b0, rs_old_side} + {{(EXP_W + 1 - QTY_W) {1'b0}}, rs_qty};
  wire [EXP_W-1:0] rs_add_side = rs_add_sum[EXP_W] ? OPEN_MAX : rs_add_sum[EXP_W-1:0];

  // A release subtracts, floored at zero
  wire [  EXP_W:0] rs_sub_diff = {1'b0, rs_old_side} - {{(EXP_W + 1 - QTY_W) {1'b0}}, rs_qty};
  wire [EXP_W-1:0] rs_sub_side = rs_sub_diff[EXP_W] ? {EXP_W{1'b0}} : rs_sub_diff[EXP_W-1:0];
  assign rs_underflow = rs_sub_diff[EXP_W];

  // A fill also moves the position, saturating both ways
  wire signed [SUM_W-1:0] rs_pos_wide = {{(SUM_W - EXP_W) {rs_old_pos[EXP_W-1]}}, rs_old_pos};
  wire signed [SUM_W-1:0] rs_qty_wide = {{(SUM_W - QTY_W) {1'b0}}, rs_qty};
  wire signed [SUM_W-1:0] rs_pos_sum = rs_buy ? rs_pos_wide + rs_qty_wide : rs_pos_wide - rs_qty_wide;
  wire [EXP_W-1:0] rs_pos_sat = (rs_pos_sum > POS_MAX) ? POS_MAX[EXP_W-1:0] :
      (rs_pos_sum < POS_MIN) ? POS_MIN[EXP_W-1:0] : rs_pos_sum[EXP_W-1:0];

  always @* begin
    rs_new_row = rs_old_row;
    if (rs_write) begin
      rs_new_row = rs_host_row;
    end else begin
      if (rs_release && rs_buy) begin
        rs_new_row[AMB_RG_ER_OPEN_BUY_LSB+:EXP_W] = rs_sub_side;
      end else if (rs_release) begin
        rs_new_row[AMB_RG_ER_OPEN_SELL_LSB+:EXP_W] = rs_sub_side;
      end else if (rs_buy) begin
        rs_new_row[AMB_RG_ER_OPEN_BUY_LSB+:EXP_W] = rs_add_side;
      end else begin
        rs_new_row[AMB_RG_ER_OPEN_SELL_LSB+:EXP_W] = rs_add_side;
      end
      if (rs_fill) begin
        rs_new_row[AMB_RG_ER_POSITION_LSB+:EXP_W] = rs_pos_sat;
      end
    end
  end

endmodule
