// Per-message checks.
// Each NEW or REPLACE record is checked in a fixed eight-cycle pipeline. The notional
// multiply starts when the scaled price arrives, the limit and exposure record from the
// state unit meets it three cycles later, and the first failing per-order and cumulative
// reasons leave together. Each session keeps its own token bucket, in which the tokens of
// frames without a verdict yet count as spent.
module amb_rg_check (
    clk,
    rst_n,
    rx_rec_valid,
    rx_rec_msg,
    rx_rec_frame,
    rx_rec_abandon,
    rx_rec_msg_index,
    rx_rec_class,
    rx_rec_session,
    rx_rec_desc_ok,
    rx_rec_side_ok,
    rx_rec_buy,
    rx_rec_qty,
    rx_rec_qty_ok,
    ps_rec_valid,
    ps_rec_msg,
    ps_rec_price,
    rs_valid,
    rs_msg,
    rs_hit,
    rs_index,
    rs_lim_enable,
    rs_lim_ref_valid,
    rs_lim_max_qty,
    rs_lim_ref_price,
    rs_lim_buy_band,
    rs_lim_sell_band,
    rs_lim_max_notional,
    rs_lim_max_open_buy,
    rs_lim_max_open_sell,
    rs_lim_max_long,
    rs_lim_max_short,
    rs_open_buy,
    rs_open_sell,
    rs_position,
    rr_kill_active,
    rv_tok_valid,
    rv_tok_commit,
    rv_tok_session,
    rv_tok_count,
    rc_res_valid,
    rc_res_msg,
    rc_res_frame,
    rc_res_msg_index,
    rc_res_class,
    rc_res_hit,
    rc_res_index,
    rc_res_order_reason,
    rc_res_cumul_reason,
    rc_ev_check_pass,
    rc_ev_check_fail,
    rr_rc_req,
    rr_tbl_we,
    rr_tbl_table,
    rr_tbl_index,
    rr_tbl_wdata,
    rc_tbl_ack
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  localparam integer IAW = AMB_RG_INSTR_AW;
  localparam integer QTY_W = AMB_RG_QTY_W;
  localparam integer PX_W = AMB_RG_PX_W;
  localparam integer EXP_W = AMB_RG_EXP_W;
  localparam integer OPEN_W = AMB_RG_OPEN_SUM_W;
  localparam integer NOT_W = AMB_RG_NOTIONAL_W;
  localparam integer SAW = AMB_RG_SESSION_AW;
  localparam integer SESSIONS = AMB_RG_SESSIONS;
  localparam integer RATE_W = AMB_RG_RATE_W;
  localparam integer TAG_W = AMB_RG_FRAME_TAG_W;
  localparam integer CNT_W = AMB_RG_CHECKED_W;

  // Multiply in 16-bit digits
  localparam integer DIGIT_W = 16;
  localparam integer PX_DIGITS = PX_W / DIGIT_W;
  localparam integer QTY_DIGITS = QTY_W / DIGIT_W;
  localparam integer PP_W = 2 * DIGIT_W;
  localparam integer ROW_SUM_W = PX_W + DIGIT_W;
  localparam integer PRODUCT_W = PX_W + QTY_W;

  // Sums of the cumulative checks
  localparam integer OPEN_Q_W = OPEN_W + 1;
  localparam integer POS_SUM_W = OPEN_W + 3;
  localparam integer BAND_W = PX_W + 2;

  // Tokens, with room for four frames of eight records
  localparam integer PENDING_TOK_W = 6;
  localparam integer TOKQ_DEPTH = 32;
  localparam integer TOKQ_AW = 5;

  // Record fields carried down the pipeline
  localparam integer REC_MSG = 0;
  localparam integer REC_FRAME = REC_MSG + AMB_MSGNUM_W;
  localparam integer REC_ABANDON = REC_FRAME + TAG_W;
  localparam integer REC_MSG_INDEX = REC_ABANDON + 1;
  localparam integer REC_CLASS = REC_MSG_INDEX + AMB_RG_MSG_INDEX_W;
  localparam integer REC_SESSION = REC_CLASS + AMB_RG_CLASS_W;
  localparam integer REC_DESC_OK = REC_SESSION + SAW;
  localparam integer REC_SIDE_OK = REC_DESC_OK + 1;
  localparam integer REC_BUY = REC_SIDE_OK + 1;
  localparam integer REC_QTY = REC_BUY + 1;
  localparam integer REC_QTY_OK = REC_QTY + QTY_W;
  localparam integer REC_W = REC_QTY_OK + 1;

  // Pipeline stages by cycle of the budget, records arrive in cycle 4
  localparam integer FIRST = 5;
  localparam integer LAST = 11;

  input wire clk;
  input wire rst_n;

  input wire rx_rec_valid;
  input wire [AMB_MSGNUM_W-1:0] rx_rec_msg;
  input wire [TAG_W-1:0] rx_rec_frame;
  input wire rx_rec_abandon;
  input wire [AMB_RG_MSG_INDEX_W-1:0] rx_rec_msg_index;
  input wire [AMB_RG_CLASS_W-1:0] rx_rec_class;
  input wire [SAW-1:0] rx_rec_session;
  input wire rx_rec_desc_ok;
  input wire rx_rec_side_ok;
  input wire rx_rec_buy;
  input wire [QTY_W-1:0] rx_rec_qty;
  input wire rx_rec_qty_ok;

  // Valid and message number are only compared by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ps_rec_valid;
  input wire [AMB_MSGNUM_W-1:0] ps_rec_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PX_W-1:0] ps_rec_price;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire rs_valid;
  input wire [AMB_MSGNUM_W-1:0] rs_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rs_hit;
  input wire [IAW-1:0] rs_index;
  input wire rs_lim_enable;
  input wire rs_lim_ref_valid;
  input wire [QTY_W-1:0] rs_lim_max_qty;
  input wire [PX_W-1:0] rs_lim_ref_price;
  input wire [PX_W-1:0] rs_lim_buy_band;
  input wire [PX_W-1:0] rs_lim_sell_band;
  input wire [NOT_W-1:0] rs_lim_max_notional;
  input wire [EXP_W-1:0] rs_lim_max_open_buy;
  input wire [EXP_W-1:0] rs_lim_max_open_sell;
  input wire [EXP_W-1:0] rs_lim_max_long;
  input wire [EXP_W-1:0] rs_lim_max_short;
  input wire [OPEN_W-1:0] rs_open_buy;
  input wire [OPEN_W-1:0] rs_open_sell;
  input wire [EXP_W-1:0] rs_position;

  input wire rr_kill_active;

  input wire rv_tok_valid;
  input wire rv_tok_commit;
  // The frame record's session is zero for a frame with a header reason, which can still
  // have sent records, so tokens are released against the records' own session instead.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SAW-1:0] rv_tok_session;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CNT_W-1:0] rv_tok_count;

  output reg rc_res_valid;
  output reg [AMB_MSGNUM_W-1:0] rc_res_msg;
  output reg [TAG_W-1:0] rc_res_frame;
  output reg [AMB_RG_MSG_INDEX_W-1:0] rc_res_msg_index;
  output reg [AMB_RG_CLASS_W-1:0] rc_res_class;
  output reg rc_res_hit;
  output reg [IAW-1:0] rc_res_index;
  output reg [AMB_RG_REASON_W-1:0] rc_res_order_reason;
  output reg [AMB_RG_REASON_W-1:0] rc_res_cumul_reason;
  output reg rc_ev_check_pass;
  output reg rc_ev_check_fail;

  input wire rr_rc_req;
  // Only SESSION writes come here, and only their rate fields are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rr_tbl_we;
  input wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  input wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  input wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg rc_tbl_ack;

  // Record pipeline
  reg [LAST:FIRST] rc_valid_s;
  reg [REC_W-1:0] rc_rec_s[FIRST:LAST];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_valid_s <= {(LAST - FIRST + 1) {1'b0}};
    end else begin
      rc_valid_s <= {rc_valid_s[LAST-1:FIRST], rx_rec_valid};
    end
  end

  always @(posedge clk) begin
    rc_rec_s[FIRST] <= {
      rx_rec_qty_ok,
      rx_rec_qty,
      rx_rec_buy,
      rx_rec_side_ok,
      rx_rec_desc_ok,
      rx_rec_session,
      rx_rec_class,
      rx_rec_msg_index,
      rx_rec_abandon,
      rx_rec_frame,
      rx_rec_msg
    };
    for (stage = FIRST + 1; stage <= LAST; stage = stage + 1) begin
      rc_rec_s[stage] <= rc_rec_s[stage-1];
    end
  end

  // Price magnitude, cycle 6
  wire [PX_W-1:0] rc_price_neg_s6 = ~ps_rec_price + 1'b1;
  reg  [PX_W-1:0] rc_mag_s7;
  reg  [PX_W-1:0] rc_price_s7;

  always @(posedge clk) begin
    rc_mag_s7   <= ps_rec_price[PX_W-1] ? rc_price_neg_s6 : ps_rec_price;
    rc_price_s7 <= ps_rec_price;
  end

  // Partial products, cycle 7
  wire [QTY_W-1:0] rc_qty_s7 = rc_rec_s[7][REC_QTY+:QTY_W];
  reg [PP_W-1:0] rc_pp_s8[0:PX_DIGITS*QTY_DIGITS-1];
  reg [PX_W-1:0] rc_price_s8;
  integer px_digit;
  integer qty_digit;

  always @(posedge clk) begin
    for (px_digit = 0; px_digit < PX_DIGITS; px_digit = px_digit + 1) begin
      for (qty_digit = 0; qty_digit < QTY_DIGITS; qty_digit = qty_digit + 1) begin
        rc_pp_s8[qty_digit*PX_DIGITS+px_digit] <= rc_mag_s7[px_digit*DIGIT_W+:DIGIT_W] *
            rc_qty_s7[qty_digit*DIGIT_W+:DIGIT_W];
      end
    end
    rc_price_s8 <= rc_price_s7;
  end

  // Reduce to one row per quantity digit, cycle 8. Products of even and odd price digits
  // do not overlap, so each row is one add.
  reg [ROW_SUM_W-1:0] rc_row_s9[0:QTY_DIGITS-1];
  reg [PX_W-1:0] rc_price_s9;
  integer row;

  always @(posedge clk) begin
    for (row = 0; row < QTY_DIGITS; row = row + 1) begin
      rc_row_s9[row] <= {{DIGIT_W{1'b0}}, rc_pp_s8[row*PX_DIGITS+2], rc_pp_s8[row*PX_DIGITS]} +
          {rc_pp_s8[row*PX_DIGITS+3], rc_pp_s8[row*PX_DIGITS+1], {DIGIT_W{1'b0}}};
    end
    rc_price_s9 <= rc_price_s8;
  end

  // Final add and saturation, cycle 9
  wire [PRODUCT_W-1:0] rc_product_s9 = {{(PRODUCT_W - ROW_SUM_W) {1'b0}}, rc_row_s9[0]} +
      {rc_row_s9[1], {DIGIT_W{1'b0}}};
  wire rc_product_high_s9 = |rc_product_s9[PRODUCT_W-1:NOT_W];
  reg [NOT_W-1:0] rc_notional_s10;
  reg [PX_W-1:0] rc_price_s10;

  always @(posedge clk) begin
    rc_notional_s10 <= rc_product_high_s9 ? {NOT_W{1'b1}} : rc_product_s9[NOT_W-1:0];
    rc_price_s10 <= rc_price_s9;
  end

  // Cumulative sums and limits, cycle 9
  wire [QTY_W-1:0] rc_qty_s9 = rc_rec_s[9][REC_QTY+:QTY_W];
  wire [SAW-1:0] rc_session_s9 = rc_rec_s[9][REC_SESSION+:SAW];
  wire [OPEN_Q_W-1:0] rc_qty_open_s9 = {{(OPEN_Q_W - QTY_W) {1'b0}}, rc_qty_s9};
  wire signed [POS_SUM_W-1:0] rc_qty_pos_s9 = {{(POS_SUM_W - QTY_W) {1'b0}}, rc_qty_s9};
  wire signed [POS_SUM_W-1:0] rc_position_s9 = {
    {(POS_SUM_W - EXP_W) {rs_position[EXP_W-1]}}, rs_position
  };
  wire signed [POS_SUM_W-1:0] rc_open_buy_pos_s9 = {{(POS_SUM_W - OPEN_W) {1'b0}}, rs_open_buy};
  wire signed [POS_SUM_W-1:0] rc_open_sell_pos_s9 = {{(POS_SUM_W - OPEN_W) {1'b0}}, rs_open_sell};
  wire signed [BAND_W-1:0] rc_ref_s9 = {
    {(BAND_W - PX_W) {rs_lim_ref_price[PX_W-1]}}, rs_lim_ref_price
  };
  wire signed [BAND_W-1:0] rc_buy_band_s9 = {{(BAND_W - PX_W) {1'b0}}, rs_lim_buy_band};
  wire signed [BAND_W-1:0] rc_sell_band_s9 = {{(BAND_W - PX_W) {1'b0}}, rs_lim_sell_band};

  reg [OPEN_Q_W-1:0] rc_open_buy_q_s10;
  reg [OPEN_Q_W-1:0] rc_open_sell_q_s10;
  reg signed [POS_SUM_W-1:0] rc_long_s10;
  reg signed [POS_SUM_W-1:0] rc_short_s10;
  reg signed [BAND_W-1:0] rc_collar_high_s10;
  reg signed [BAND_W-1:0] rc_collar_low_s10;
  reg rc_qty_over_s10;
  reg rc_hit_s10;
  reg [IAW-1:0] rc_index_s10;
  reg rc_enable_s10;
  reg rc_ref_valid_s10;
  reg [NOT_W-1:0] rc_max_notional_s10;
  reg [EXP_W-1:0] rc_max_open_buy_s10;
  reg [EXP_W-1:0] rc_max_open_sell_s10;
  reg [EXP_W-1:0] rc_max_long_s10;
  reg signed [POS_SUM_W-1:0] rc_min_short_s10;
  reg rc_kill_s10;
  reg rc_rate_fail_s10;

  always @(posedge clk) begin
    rc_open_buy_q_s10 <= {1'b0, rs_open_buy} + rc_qty_open_s9;
    rc_open_sell_q_s10 <= {1'b0, rs_open_sell} + rc_qty_open_s9;
    rc_long_s10 <= rc_position_s9 + rc_open_buy_pos_s9 + rc_qty_pos_s9;
    rc_short_s10 <= rc_position_s9 - rc_open_sell_pos_s9 - rc_qty_pos_s9;
    rc_collar_high_s10 <= rc_ref_s9 + rc_buy_band_s9;
    rc_collar_low_s10 <= rc_ref_s9 - rc_sell_band_s9;
    rc_qty_over_s10 <= rc_qty_s9 > rs_lim_max_qty;
    rc_hit_s10 <= rs_hit;
    rc_index_s10 <= rs_index;
    rc_enable_s10 <= rs_lim_enable;
    rc_ref_valid_s10 <= rs_lim_ref_valid;
    rc_max_notional_s10 <= rs_lim_max_notional;
    rc_max_open_buy_s10 <= rs_lim_max_open_buy;
    rc_max_open_sell_s10 <= rs_lim_max_open_sell;
    rc_max_long_s10 <= rs_lim_max_long;
    rc_min_short_s10 <= -$signed({{(POS_SUM_W - EXP_W) {1'b0}}, rs_lim_max_short});
    rc_kill_s10 <= rr_kill_active;
  end

  // Session rate fields and token buckets
  reg [RATE_W-1:0] rc_refill[0:SESSIONS-1];
  reg [RATE_W-1:0] rc_burst[0:SESSIONS-1];
  reg [RATE_W-1:0] rc_tokens[0:SESSIONS-1];
  reg [RATE_W-1:0] rc_refill_count[0:SESSIONS-1];
  reg [PENDING_TOK_W-1:0] rc_pending[0:SESSIONS-1];
  reg rc_tbl_done;

  wire rc_tbl_load = rr_rc_req && !rc_tbl_ack && !rc_tbl_done;
  wire [SAW-1:0] rc_tbl_session = rr_tbl_index[SAW-1:0];
  wire [RATE_W-1:0] rc_tbl_refill = rr_tbl_wdata[AMB_RG_SESSION_RATE_REFILL_LSB+:RATE_W];
  wire [RATE_W-1:0] rc_tbl_burst = rr_tbl_wdata[AMB_RG_SESSION_RATE_BURST_LSB+:RATE_W];

  // Sessions of records with pending tokens, oldest first. Verdicts come in frame order
  // and release whole frames, so a release starts at the oldest record.
  reg [SAW-1:0] rc_tokq[0:TOKQ_DEPTH-1];
  reg [TOKQ_AW-1:0] rc_tokq_rd_q;
  reg [TOKQ_AW-1:0] rc_tokq_wr_q;
  reg [TOKQ_AW:0] rc_tokq_count_q;

  wire [SAW-1:0] rc_release_session = rc_tokq[rc_tokq_rd_q];
  wire [TOKQ_AW:0] rc_release_count = rv_tok_valid ?
      {{(TOKQ_AW + 1 - CNT_W) {1'b0}}, rv_tok_count} : {(TOKQ_AW + 1) {1'b0}};

  always @(posedge clk) begin
    if (rc_valid_s[9]) begin
      rc_tokq[rc_tokq_wr_q] <= rc_session_s9;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_tokq_rd_q <= {TOKQ_AW{1'b0}};
      rc_tokq_wr_q <= {TOKQ_AW{1'b0}};
      rc_tokq_count_q <= {(TOKQ_AW + 1) {1'b0}};
    end else begin
      if (rc_valid_s[9]) begin
        rc_tokq_wr_q <= rc_tokq_wr_q + 1'b1;
      end
      rc_tokq_rd_q <= rc_tokq_rd_q + rc_release_count[TOKQ_AW-1:0];
      rc_tokq_count_q <= rc_tokq_count_q + {{TOKQ_AW{1'b0}}, rc_valid_s[9]} - rc_release_count;
    end
  end

  wire rc_rate_on_s9 = (rc_refill[rc_session_s9] != {RATE_W{1'b0}});
  wire [PENDING_TOK_W-1:0] rc_pending_s9 = rc_pending[rc_session_s9];
  wire [RATE_W-1:0] rc_tokens_s9 = rc_tokens[rc_session_s9];
  wire rc_no_token_s9 = rc_tokens_s9 <= {{(RATE_W - PENDING_TOK_W) {1'b0}}, rc_pending_s9};

  always @(posedge clk) begin
    rc_rate_fail_s10 <= rc_rate_on_s9 && rc_no_token_s9;
  end

  reg [RATE_W:0] rc_count_next[0:SESSIONS-1];
  reg rc_tick[0:SESSIONS-1];
  reg [RATE_W:0] rc_refilled[0:SESSIONS-1];
  reg [RATE_W:0] rc_take[0:SESSIONS-1];
  reg [PENDING_TOK_W-1:0] rc_pending_add[0:SESSIONS-1];
  reg [PENDING_TOK_W-1:0] rc_pending_release[0:SESSIONS-1];
  integer session;

  always @* begin
    for (session = 0; session < SESSIONS; session = session + 1) begin
      rc_count_next[session] = {1'b0, rc_refill_count[session]} + 1'b1;
      rc_tick[session] = (rc_refill[session] != {RATE_W{1'b0}}) &&
          (rc_count_next[session] >= {1'b0, rc_refill[session]});
      rc_refilled[session] = {1'b0, rc_tokens[session]} + {{RATE_W{1'b0}}, rc_tick[session]};
      if (rc_refilled[session] > {1'b0, rc_burst[session]}) begin
        rc_refilled[session] = {1'b0, rc_burst[session]};
      end
      rc_take[session] = {(RATE_W + 1) {1'b0}};
      if (rv_tok_valid && rv_tok_commit && rc_release_session == session[SAW-1:0] &&
          rc_refill[session] != {RATE_W{1'b0}}) begin
        rc_take[session] = {{(RATE_W + 1 - CNT_W) {1'b0}}, rv_tok_count};
      end
      rc_pending_add[session] = {
        {(PENDING_TOK_W - 1) {1'b0}}, rc_valid_s[9] && rc_session_s9 == session[SAW-1:0]
      };
      rc_pending_release[session] = (rv_tok_valid && rc_release_session == session[SAW-1:0]) ?
          {{(PENDING_TOK_W - CNT_W) {1'b0}}, rv_tok_count} : {PENDING_TOK_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_tbl_ack  <= 1'b0;
      rc_tbl_done <= 1'b0;
      for (session = 0; session < SESSIONS; session = session + 1) begin
        rc_refill[session] <= {RATE_W{1'b0}};
        rc_burst[session] <= {RATE_W{1'b0}};
        rc_tokens[session] <= {RATE_W{1'b0}};
        rc_refill_count[session] <= {RATE_W{1'b0}};
        rc_pending[session] <= {PENDING_TOK_W{1'b0}};
      end
    end else begin
      rc_tbl_ack <= rc_tbl_load;
      if (rc_tbl_ack) begin
        rc_tbl_done <= 1'b1;
      end else if (!rr_rc_req) begin
        rc_tbl_done <= 1'b0;
      end
      for (session = 0; session < SESSIONS; session = session + 1) begin
        rc_pending[session] <= rc_pending[session] + rc_pending_add[session] -
            rc_pending_release[session];
        if (rc_tbl_load && rc_tbl_session == session[SAW-1:0]) begin
          rc_refill[session] <= rc_tbl_refill;
          rc_burst[session] <= rc_tbl_burst;
          rc_tokens[session] <= rc_tbl_burst;
          // The refill count starts at one because the request comes a cycle after the
          // write's access cycle, which is the first cycle counted.
          rc_refill_count[session] <= {{(RATE_W - 1) {1'b0}}, 1'b1};
        end else begin
          // A refill in the same cycle as a take is added first, up to the burst
          if (rc_refilled[session] < rc_take[session]) begin
            rc_tokens[session] <= {RATE_W{1'b0}};
          end else begin
            rc_tokens[session] <= rc_refilled[session][RATE_W-1:0] - rc_take[session][RATE_W-1:0];
          end
          if (rc_tick[session] || rc_refill[session] == {RATE_W{1'b0}}) begin
            rc_refill_count[session] <= {RATE_W{1'b0}};
          end else begin
            rc_refill_count[session] <= rc_count_next[session][RATE_W-1:0];
          end
        end
      end
    end
  end

  // Compares, cycle 10
  wire rc_side_ok_s10 = rc_rec_s[10][REC_SIDE_OK];
  wire rc_buy_s10 = rc_side_ok_s10 && rc_rec_s[10][REC_BUY];
  wire rc_sell_s10 = rc_side_ok_s10 && !rc_rec_s[10][REC_BUY];

  // Open and position are judged only for a message that makes a charge
  wire rc_exposure_check_s10 = rc_hit_s10 && rc_rec_s[10][REC_QTY_OK] && rc_rec_s[10][REC_DESC_OK];
  wire signed [BAND_W-1:0] rc_price_wide_s10 = {
    {(BAND_W - PX_W) {rc_price_s10[PX_W-1]}}, rc_price_s10
  };
  wire signed [POS_SUM_W-1:0] rc_max_long_s10_wide = {
    {(POS_SUM_W - EXP_W) {1'b0}}, rc_max_long_s10
  };

  reg rc_fail_kill_s11;
  reg rc_fail_desc_s11;
  reg rc_fail_no_instr_s11;
  reg rc_fail_restricted_s11;
  reg rc_fail_side_s11;
  reg rc_fail_qty_s11;
  reg rc_fail_collar_s11;
  reg rc_fail_notional_s11;
  reg rc_fail_open_s11;
  reg rc_fail_position_s11;
  reg rc_fail_rate_s11;
  reg rc_hit_s11;
  reg [IAW-1:0] rc_index_s11;

  always @(posedge clk) begin
    rc_fail_kill_s11 <= rc_kill_s10;
    rc_fail_desc_s11 <= !rc_rec_s[10][REC_DESC_OK];
    rc_fail_no_instr_s11 <= !rc_hit_s10;
    rc_fail_restricted_s11 <= rc_hit_s10 && !rc_enable_s10;
    rc_fail_side_s11 <= !rc_side_ok_s10;
    rc_fail_qty_s11 <= !rc_rec_s[10][REC_QTY_OK] || (rc_hit_s10 && rc_qty_over_s10);
    rc_fail_collar_s11 <= rc_hit_s10 && (!rc_ref_valid_s10 ||
        (rc_buy_s10 && rc_price_wide_s10 > rc_collar_high_s10) ||
        (rc_sell_s10 && rc_price_wide_s10 < rc_collar_low_s10));
    rc_fail_notional_s11 <= rc_hit_s10 && (rc_notional_s10 > rc_max_notional_s10);
    rc_fail_open_s11 <= rc_exposure_check_s10 &&
        ((rc_buy_s10 && rc_open_buy_q_s10 > {{(OPEN_Q_W - EXP_W) {1'b0}}, rc_max_open_buy_s10}) ||
        (rc_sell_s10 && rc_open_sell_q_s10 > {{(OPEN_Q_W - EXP_W) {1'b0}}, rc_max_open_sell_s10}));
    rc_fail_position_s11 <= rc_exposure_check_s10 &&
        ((rc_buy_s10 && rc_long_s10 > rc_max_long_s10_wide) ||
        (rc_sell_s10 && rc_short_s10 < rc_min_short_s10));
    rc_fail_rate_s11 <= rc_rate_fail_s10;
    rc_hit_s11 <= rc_hit_s10;
    rc_index_s11 <= rc_index_s10;
  end

  // First failing reasons, cycle 11
  reg [AMB_RG_REASON_W-1:0] rc_order_reason_s11;
  reg [AMB_RG_REASON_W-1:0] rc_cumul_reason_s11;
  wire rc_abandon_s11 = rc_rec_s[11][REC_ABANDON];

  always @* begin
    rc_order_reason_s11 = AMB_RG_RSN_NONE;
    if (rc_fail_kill_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_KILL;
    end else if (rc_fail_desc_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_DESC;
    end else if (rc_fail_no_instr_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_NO_INSTR;
    end else if (rc_fail_restricted_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_RESTRICTED;
    end else if (rc_fail_side_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_SIDE;
    end else if (rc_fail_qty_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_QTY;
    end else if (rc_fail_collar_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_COLLAR;
    end else if (rc_fail_notional_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_NOTIONAL;
    end
    rc_cumul_reason_s11 = AMB_RG_RSN_NONE;
    if (rc_fail_open_s11) begin
      rc_cumul_reason_s11 = AMB_RG_RSN_OPEN;
    end else if (rc_fail_position_s11) begin
      rc_cumul_reason_s11 = AMB_RG_RSN_POSITION;
    end else if (rc_fail_rate_s11) begin
      rc_cumul_reason_s11 = AMB_RG_RSN_RATE;
    end
    if (rc_abandon_s11) begin
      rc_order_reason_s11 = AMB_RG_RSN_NONE;
      rc_cumul_reason_s11 = AMB_RG_RSN_NONE;
    end
  end

  // Result
  wire rc_fail_s11 = (rc_order_reason_s11 != AMB_RG_RSN_NONE) ||
      (rc_cumul_reason_s11 != AMB_RG_RSN_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_res_valid <= 1'b0;
      rc_ev_check_pass <= 1'b0;
      rc_ev_check_fail <= 1'b0;
    end else begin
      rc_res_valid <= rc_valid_s[11];
      rc_ev_check_pass <= rc_valid_s[11] && !rc_abandon_s11 && !rc_fail_s11;
      rc_ev_check_fail <= rc_valid_s[11] && !rc_abandon_s11 && rc_fail_s11;
    end
  end

  always @(posedge clk) begin
    rc_res_msg <= rc_rec_s[11][REC_MSG+:AMB_MSGNUM_W];
    rc_res_frame <= rc_rec_s[11][REC_FRAME+:TAG_W];
    rc_res_msg_index <= rc_rec_s[11][REC_MSG_INDEX+:AMB_RG_MSG_INDEX_W];
    rc_res_class <= rc_rec_s[11][REC_CLASS+:AMB_RG_CLASS_W];
    rc_res_hit <= rc_hit_s11;
    rc_res_index <= rc_index_s11;
    rc_res_order_reason <= rc_order_reason_s11;
    rc_res_cumul_reason <= rc_cumul_reason_s11;
  end

endmodule
