// Rule engine.
// The rule of every looked-up instrument is read from its frame's bank in the lookup compare
// cycle and waits in a short FIFO until the message's merged state arrives. An evaluated
// message then runs the buy, sell and spread compares in one stage and the fire select in
// the next. Verdicts take the same two stages, so they stay behind their frame's fires.
module amb_rule_engine #(
    parameter integer FEED_AW  = 6,
    parameter integer INSTR_AW = 12,
    parameter integer TMPL_AW  = 8
) (
    clk,
    rst_n,
    lk_valid,
    lk_hit,
    lk_index,
    lk_bank,
    st_valid,
    st_msg,
    st_hit,
    st_eval,
    st_index,
    st_bid_px,
    st_bid_qty,
    st_bid_valid,
    st_ask_px,
    st_ask_qty,
    st_ask_valid,
    st_feed,
    st_bank,
    st_policy,
    st_ts,
    st_verdict_valid,
    st_verdict_pass,
    st_verdict_bank,
    re_fire_valid,
    re_fire_sell,
    re_fire_tmpl,
    re_fire_bank,
    re_fire_price,
    re_fire_qty,
    re_fire_policy,
    re_fire_ts,
    re_verdict_valid,
    re_verdict_pass,
    re_verdict_bank,
    re_init_done,
    ta_re_req,
    ta_we,
    ta_bank,
    ta_index,
    ta_wdata,
    re_ta_ack,
    re_ta_rdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  input wire clk;
  input wire rst_n;

  input wire lk_valid;
  input wire lk_hit;
  input wire [INSTR_AW-1:0] lk_index;
  input wire lk_bank;

  input wire st_valid;
  // Message number, feed and index are only checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_MSGNUM_W-1:0] st_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire st_hit;
  input wire st_eval;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [INSTR_AW-1:0] st_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMB_PX_W-1:0] st_bid_px;
  input wire [AMB_QTY_W-1:0] st_bid_qty;
  input wire st_bid_valid;
  input wire [AMB_PX_W-1:0] st_ask_px;
  input wire [AMB_QTY_W-1:0] st_ask_qty;
  input wire st_ask_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FEED_AW-1:0] st_feed;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire st_bank;
  input wire st_policy;
  input wire [AMB_TS_W-1:0] st_ts;
  input wire st_verdict_valid;
  input wire st_verdict_pass;
  input wire st_verdict_bank;

  output reg re_fire_valid;
  output reg re_fire_sell;
  output reg [TMPL_AW-1:0] re_fire_tmpl;
  output reg re_fire_bank;
  output reg [AMB_PX_W-1:0] re_fire_price;
  output reg [AMB_QTY_W-1:0] re_fire_qty;
  output reg re_fire_policy;
  output reg [AMB_TS_W-1:0] re_fire_ts;
  output reg re_verdict_valid;
  output reg re_verdict_pass;
  output reg re_verdict_bank;
  output reg re_init_done;

  input wire ta_re_req;
  input wire ta_we;
  input wire ta_bank;
  // Only the low INSTR_AW index bits and the RULE fields of the staging vector are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg re_ta_ack;
  output wire [AMB_TBL_DATA_W-1:0] re_ta_rdata;

  // Packed rule row
  localparam integer ROW_BUY_EN = 0;
  localparam integer ROW_SELL_EN = 1;
  localparam integer ROW_SPREAD_EN = 2;
  localparam integer ROW_BUY_LIMIT_LSB = 3;
  localparam integer ROW_SELL_LIMIT_LSB = ROW_BUY_LIMIT_LSB + AMB_PX_W;
  localparam integer ROW_MAX_SPREAD_LSB = ROW_SELL_LIMIT_LSB + AMB_PX_W;
  localparam integer ROW_MIN_QTY_LSB = ROW_MAX_SPREAD_LSB + AMB_PX_W;
  localparam integer ROW_ORDER_QTY_LSB = ROW_MIN_QTY_LSB + AMB_QTY_W;
  localparam integer ROW_BUY_TMPL_LSB = ROW_ORDER_QTY_LSB + AMB_QTY_W;
  localparam integer ROW_SELL_TMPL_LSB = ROW_BUY_TMPL_LSB + TMPL_AW;
  localparam integer ROW_W = ROW_SELL_TMPL_LSB + TMPL_AW;

  localparam integer FIFO_DEPTH = 8;
  localparam integer FIFO_AW = 3;
  localparam integer SPREAD_W = AMB_PX_W + 2;
  localparam integer TMPL_FIELD_W = AMB_RULE_SELL_TMPL_LSB - AMB_RULE_BUY_TMPL_LSB;
  localparam [INSTR_AW-1:0] LAST_ROW = {INSTR_AW{1'b1}};

  // Reset sweep
  reg re_init_active;
  reg [INSTR_AW-1:0] re_init_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_init_active <= 1'b1;
      re_init_row <= {INSTR_AW{1'b0}};
      re_init_done <= 1'b0;
    end else if (re_init_active) begin
      re_init_row <= re_init_row + 1'b1;
      if (re_init_row == LAST_ROW) begin
        re_init_active <= 1'b0;
        re_init_done   <= 1'b1;
      end
    end
  end

  // RAM port arbitration
  wire re_dp_read = lk_valid && lk_hit;
  reg re_host_wait_ack;
  wire re_host_go = ta_re_req && !re_host_wait_ack && !re_init_active &&
      !(re_dp_read && (lk_bank == ta_bank));

  wire [ROW_W-1:0] re_host_row;
  assign re_host_row[ROW_BUY_EN] = ta_wdata[AMB_RULE_BUY_EN];
  assign re_host_row[ROW_SELL_EN] = ta_wdata[AMB_RULE_SELL_EN];
  assign re_host_row[ROW_SPREAD_EN] = ta_wdata[AMB_RULE_SPREAD_EN];
  assign re_host_row[ROW_BUY_LIMIT_LSB+:AMB_PX_W] = ta_wdata[AMB_RULE_BUY_LIMIT_LSB+:AMB_PX_W];
  assign re_host_row[ROW_SELL_LIMIT_LSB+:AMB_PX_W] = ta_wdata[AMB_RULE_SELL_LIMIT_LSB+:AMB_PX_W];
  assign re_host_row[ROW_MAX_SPREAD_LSB+:AMB_PX_W] = ta_wdata[AMB_RULE_MAX_SPREAD_LSB+:AMB_PX_W];
  assign re_host_row[ROW_MIN_QTY_LSB+:AMB_QTY_W] = ta_wdata[AMB_RULE_MIN_QTY_LSB+:AMB_QTY_W];
  assign re_host_row[ROW_ORDER_QTY_LSB+:AMB_QTY_W] = ta_wdata[AMB_RULE_ORDER_QTY_LSB+:AMB_QTY_W];
  assign re_host_row[ROW_BUY_TMPL_LSB+:TMPL_AW] = ta_wdata[AMB_RULE_BUY_TMPL_LSB+:TMPL_AW];
  assign re_host_row[ROW_SELL_TMPL_LSB+:TMPL_AW] = ta_wdata[AMB_RULE_SELL_TMPL_LSB+:TMPL_AW];

  // Rule RAMs, one per bank
  wire [ROW_W-1:0] re_ram_rdata[0:AMB_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < AMB_BANKS; bank = bank + 1) begin : g_bank
      localparam BANK_ID = (bank == 1) ? 1'b1 : 1'b0;
      wire re_dp_sel = re_dp_read && (lk_bank == BANK_ID);
      wire re_host_sel = re_host_go && (ta_bank == BANK_ID);
      reg re_ram_en;
      reg re_ram_we;
      reg [INSTR_AW-1:0] re_ram_addr;
      reg [ROW_W-1:0] re_ram_wdata;

      always @(*) begin
        re_ram_en = 1'b0;
        re_ram_we = 1'b0;
        re_ram_addr = lk_index;
        re_ram_wdata = re_host_row;
        if (re_init_active) begin
          re_ram_en = 1'b1;
          re_ram_we = 1'b1;
          re_ram_addr = re_init_row;
          re_ram_wdata = {ROW_W{1'b0}};
        end else if (re_dp_sel) begin
          re_ram_en = 1'b1;
        end else if (re_host_sel) begin
          re_ram_en   = 1'b1;
          re_ram_we   = ta_we;
          re_ram_addr = ta_index[INSTR_AW-1:0];
        end
      end

      amb_ram_sp #(
          .WIDTH(ROW_W),
          .DEPTH(1 << INSTR_AW),
          .AW(INSTR_AW)
      ) u_ram (
          .clk(clk),
          .ram_en(re_ram_en),
          .ram_we(re_ram_we),
          .ram_addr(re_ram_addr),
          .ram_wdata(re_ram_wdata),
          .ram_rdata(re_ram_rdata[bank])
      );
    end
  endgenerate

  // Host port ack, read data straight from the RAM
  reg re_host_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_host_wait_ack <= 1'b0;
      re_ta_ack <= 1'b0;
      re_host_bank_s1 <= 1'b0;
    end else begin
      re_host_wait_ack <= re_host_go;
      re_ta_ack <= re_host_go;
      if (re_host_go) begin
        re_host_bank_s1 <= ta_bank;
      end
    end
  end

  wire [ROW_W-1:0] re_rd_row = re_ram_rdata[re_host_bank_s1];
  wire [TMPL_FIELD_W-1:0] re_host_buy_tmpl = re_rd_row[ROW_BUY_TMPL_LSB+:TMPL_AW];
  wire [TMPL_FIELD_W-1:0] re_host_sell_tmpl = re_rd_row[ROW_SELL_TMPL_LSB+:TMPL_AW];

  assign re_ta_rdata[AMB_RULE_BUY_EN] = re_rd_row[ROW_BUY_EN];
  assign re_ta_rdata[AMB_RULE_SELL_EN] = re_rd_row[ROW_SELL_EN];
  assign re_ta_rdata[AMB_RULE_SPREAD_EN] = re_rd_row[ROW_SPREAD_EN];
  assign re_ta_rdata[AMB_RULE_BUY_LIMIT_LSB-1:AMB_RULE_SPREAD_EN+1] = 0;
  assign re_ta_rdata[AMB_RULE_BUY_LIMIT_LSB+:AMB_PX_W] = re_rd_row[ROW_BUY_LIMIT_LSB+:AMB_PX_W];
  assign re_ta_rdata[AMB_RULE_SELL_LIMIT_LSB+:AMB_PX_W] = re_rd_row[ROW_SELL_LIMIT_LSB+:AMB_PX_W];
  assign re_ta_rdata[AMB_RULE_MAX_SPREAD_LSB+:AMB_PX_W] = re_rd_row[ROW_MAX_SPREAD_LSB+:AMB_PX_W];
  assign re_ta_rdata[AMB_RULE_MIN_QTY_LSB+:AMB_QTY_W] = re_rd_row[ROW_MIN_QTY_LSB+:AMB_QTY_W];
  assign re_ta_rdata[AMB_RULE_ORDER_QTY_LSB+:AMB_QTY_W] = re_rd_row[ROW_ORDER_QTY_LSB+:AMB_QTY_W];
  assign re_ta_rdata[AMB_RULE_BUY_TMPL_LSB+:TMPL_FIELD_W] = re_host_buy_tmpl;
  assign re_ta_rdata[AMB_RULE_SELL_TMPL_LSB+:TMPL_FIELD_W] = re_host_sell_tmpl;
  assign re_ta_rdata[AMB_TBL_DATA_W-1:AMB_RULE_SELL_TMPL_LSB+TMPL_FIELD_W] = 0;

  // Rule FIFO, pushed the cycle the RAM data is out and popped by every hit record
  reg re_lk_read_s1;
  reg re_lk_bank_s1;
  reg [ROW_W-1:0] re_fifo_mem[0:FIFO_DEPTH-1];
  reg [FIFO_AW-1:0] re_fifo_wr_ptr;
  reg [FIFO_AW-1:0] re_fifo_rd_ptr;
  reg [FIFO_AW:0] re_fifo_count;

  wire re_fifo_push = re_lk_read_s1;
  wire re_fifo_pop = st_valid && st_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_lk_read_s1  <= 1'b0;
      re_lk_bank_s1  <= 1'b0;
      re_fifo_wr_ptr <= {FIFO_AW{1'b0}};
      re_fifo_rd_ptr <= {FIFO_AW{1'b0}};
      re_fifo_count  <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      re_lk_read_s1 <= re_dp_read;
      re_lk_bank_s1 <= lk_bank;
      if (re_fifo_push) begin
        re_fifo_wr_ptr <= re_fifo_wr_ptr + 1'b1;
      end
      if (re_fifo_pop) begin
        re_fifo_rd_ptr <= re_fifo_rd_ptr + 1'b1;
      end
      if (re_fifo_push && !re_fifo_pop) begin
        re_fifo_count <= re_fifo_count + 1'b1;
      end else if (re_fifo_pop && !re_fifo_push) begin
        re_fifo_count <= re_fifo_count - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (re_fifo_push) begin
      re_fifo_mem[re_fifo_wr_ptr] <= re_ram_rdata[re_lk_bank_s1];
    end
  end

  wire [ROW_W-1:0] re_rule = re_fifo_mem[re_fifo_rd_ptr];

  // Compare stage
  wire re_buy_en = re_rule[ROW_BUY_EN];
  wire re_sell_en = re_rule[ROW_SELL_EN];
  wire re_spread_en = re_rule[ROW_SPREAD_EN];
  wire signed [AMB_PX_W-1:0] re_buy_limit = re_rule[ROW_BUY_LIMIT_LSB+:AMB_PX_W];
  wire signed [AMB_PX_W-1:0] re_sell_limit = re_rule[ROW_SELL_LIMIT_LSB+:AMB_PX_W];
  wire [AMB_PX_W-1:0] re_max_spread = re_rule[ROW_MAX_SPREAD_LSB+:AMB_PX_W];
  wire [AMB_QTY_W-1:0] re_min_qty = re_rule[ROW_MIN_QTY_LSB+:AMB_QTY_W];

  wire signed [SPREAD_W-1:0] re_ask_wide = {
    {(SPREAD_W - AMB_PX_W) {st_ask_px[AMB_PX_W-1]}}, st_ask_px
  };
  wire signed [SPREAD_W-1:0] re_bid_wide = {
    {(SPREAD_W - AMB_PX_W) {st_bid_px[AMB_PX_W-1]}}, st_bid_px
  };
  wire signed [SPREAD_W-1:0] re_max_wide = {
    {(SPREAD_W - AMB_PX_W) {re_max_spread[AMB_PX_W-1]}}, re_max_spread
  };

  // ask - bid - max <= 0 exactly when ask - bid - max - 1 is negative, so only the sign of
  // one 66-bit three-operand sum is needed
  wire [SPREAD_W-1:0] re_spread_sum = re_ask_wide - re_bid_wide - re_max_wide - 1'b1;
  wire re_spread_ok = !re_spread_en || (st_bid_valid && st_ask_valid && re_spread_sum[SPREAD_W-1]);

  wire re_buy_ok = re_buy_en && st_ask_valid && ($signed(
      st_ask_px
  ) <= re_buy_limit) && (st_ask_qty >= re_min_qty) && re_spread_ok;
  wire re_sell_ok = re_sell_en && st_bid_valid && ($signed(
      st_bid_px
  ) >= re_sell_limit) && (st_bid_qty >= re_min_qty) && re_spread_ok;

  reg re_eval_s1;
  reg re_buy_s1;
  reg re_sell_s1;
  reg re_verdict_valid_s1;
  reg re_verdict_pass_s1;
  reg re_verdict_bank_s1;
  reg [AMB_PX_W-1:0] re_bid_px_s1;
  reg [AMB_QTY_W-1:0] re_bid_qty_s1;
  reg [AMB_PX_W-1:0] re_ask_px_s1;
  reg [AMB_QTY_W-1:0] re_ask_qty_s1;
  reg [AMB_QTY_W-1:0] re_order_qty_s1;
  reg [TMPL_AW-1:0] re_buy_tmpl_s1;
  reg [TMPL_AW-1:0] re_sell_tmpl_s1;
  reg re_bank_s1;
  reg re_policy_s1;
  reg [AMB_TS_W-1:0] re_ts_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_eval_s1 <= 1'b0;
      re_buy_s1 <= 1'b0;
      re_sell_s1 <= 1'b0;
      re_verdict_valid_s1 <= 1'b0;
      re_verdict_pass_s1 <= 1'b0;
      re_verdict_bank_s1 <= 1'b0;
    end else begin
      re_eval_s1 <= st_valid && st_hit && st_eval;
      re_buy_s1 <= re_buy_ok;
      re_sell_s1 <= re_sell_ok;
      re_verdict_valid_s1 <= st_verdict_valid;
      re_verdict_pass_s1 <= st_verdict_pass;
      re_verdict_bank_s1 <= st_verdict_bank;
    end
  end

  always @(posedge clk) begin
    re_bid_px_s1 <= st_bid_px;
    re_bid_qty_s1 <= st_bid_qty;
    re_ask_px_s1 <= st_ask_px;
    re_ask_qty_s1 <= st_ask_qty;
    re_order_qty_s1 <= re_rule[ROW_ORDER_QTY_LSB+:AMB_QTY_W];
    re_buy_tmpl_s1 <= re_rule[ROW_BUY_TMPL_LSB+:TMPL_AW];
    re_sell_tmpl_s1 <= re_rule[ROW_SELL_TMPL_LSB+:TMPL_AW];
    re_bank_s1 <= st_bank;
    re_policy_s1 <= st_policy;
    re_ts_s1 <= st_ts;
  end

  // Fire select, buy wins
  wire re_fire = re_eval_s1 && (re_buy_s1 || re_sell_s1);
  wire re_take_sell = !re_buy_s1;
  wire [AMB_QTY_W-1:0] re_touch_qty = re_take_sell ? re_bid_qty_s1 : re_ask_qty_s1;
  wire [AMB_QTY_W-1:0] re_qty = (re_order_qty_s1 < re_touch_qty) ? re_order_qty_s1 : re_touch_qty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_fire_valid <= 1'b0;
      re_verdict_valid <= 1'b0;
      re_verdict_pass <= 1'b0;
      re_verdict_bank <= 1'b0;
    end else begin
      re_fire_valid <= re_fire;
      re_verdict_valid <= re_verdict_valid_s1;
      re_verdict_pass <= re_verdict_pass_s1;
      re_verdict_bank <= re_verdict_bank_s1;
    end
  end

  always @(posedge clk) begin
    re_fire_sell <= re_take_sell;
    re_fire_tmpl <= re_take_sell ? re_sell_tmpl_s1 : re_buy_tmpl_s1;
    re_fire_bank <= re_bank_s1;
    re_fire_price <= re_take_sell ? re_bid_px_s1 : re_ask_px_s1;
    re_fire_qty <= re_qty;
    re_fire_policy <= re_policy_s1;
    re_fire_ts <= re_ts_s1;
  end

endmodule
