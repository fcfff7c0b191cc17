// Message field extractor.
// Framing and the type match run on each payload word as it leaves the parser, the
// descriptor is read the cycle after a match, and fields are captured from a four-word
// window of the stream. Keys go to lookup straight from their capture multiplexer and one
// record per message follows to the scaler, with verdicts held three cycles behind.
module amb_field_extract #(
    parameter integer FEED_AW = 6
) (
    clk,
    rst_n,
    hp_valid,
    hp_data,
    hp_be,
    hp_sop,
    hp_eop,
    hp_cut,
    hp_match,
    hp_ctx_feed,
    hp_ctx_bank,
    hp_ctx_policy,
    hp_ctx_ts,
    hp_ctx_mult,
    hp_ctx_keyspace,
    hp_ctx_hdr_len,
    hp_ctx_len_off,
    hp_ctx_len_w2,
    hp_ctx_len_le,
    hp_ctx_type_off,
    hp_ctx_type_w2,
    hp_ctx_type_le,
    hp_ctx_len_adj,
    hp_ctx_type_valid,
    hp_ctx_plen,
    hp_verdict_valid,
    hp_verdict_pass,
    hp_verdict_bank,
    fx_key_valid,
    fx_key_msg,
    fx_key_value,
    fx_key_space,
    fx_key_bank,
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
    ta_fx_req,
    ta_we,
    ta_table,
    ta_index,
    ta_wdata,
    fx_ta_ack,
    fx_ta_rdata,
    fx_ev_msg,
    fx_ev_malformed,
    fx_ev_unknown_type
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  localparam integer POS_W = 12;
  localparam integer DESC_AW = FEED_AW + AMB_DESC_AW;
  localparam integer VERDICT_DELAY = 3;
  localparam integer MALFORMED_W = 3;

  // Packed descriptor row
  localparam integer DR_EVAL = 0;
  localparam integer DR_BID_CODE = DR_EVAL + 1;
  localparam integer DR_ASK_CODE = DR_BID_CODE + AMB_SIDE_CODE_W;
  localparam integer DR_FIELD0 = DR_ASK_CODE + AMB_SIDE_CODE_W;
  localparam integer DR_OFF = 0;
  localparam integer DR_WM1 = DR_OFF + AMB_MOFF_W;
  localparam integer DR_LE = DR_WM1 + AMB_FIELD_WM1_W;
  localparam integer DR_SIGNED = DR_LE + 1;
  localparam integer DR_ROLE = DR_SIGNED + 1;
  localparam integer DR_FIELD_W = DR_ROLE + AMB_ROLE_W;
  localparam integer DR_W = DR_FIELD0 + AMB_FIELDS * DR_FIELD_W;

  input wire clk;
  input wire rst_n;

  input wire hp_valid;
  input wire [AMB_DATA_W-1:0] hp_data;
  input wire [AMB_BE_W-1:0] hp_be;
  input wire hp_sop;
  input wire hp_eop;
  input wire hp_cut;
  input wire hp_match;
  input wire [FEED_AW-1:0] hp_ctx_feed;
  input wire hp_ctx_bank;
  input wire hp_ctx_policy;
  input wire [AMB_TS_W-1:0] hp_ctx_ts;
  input wire [AMB_MULT_W-1:0] hp_ctx_mult;
  input wire [AMB_KEYSPACE_W-1:0] hp_ctx_keyspace;
  input wire [AMB_HDR_LEN_W-1:0] hp_ctx_hdr_len;
  input wire [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_len_off;
  input wire hp_ctx_len_w2;
  input wire hp_ctx_len_le;
  input wire [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_type_off;
  input wire hp_ctx_type_w2;
  input wire hp_ctx_type_le;
  input wire [AMB_LEN_ADJ_W-1:0] hp_ctx_len_adj;
  input wire [AMB_DESC_PER_FEED-1:0] hp_ctx_type_valid;
  input wire [AMB_FOFF_W-1:0] hp_ctx_plen;
  input wire hp_verdict_valid;
  input wire hp_verdict_pass;
  input wire hp_verdict_bank;

  output wire fx_key_valid;
  output wire [AMB_MSGNUM_W-1:0] fx_key_msg;
  output wire [AMB_KEY_W-1:0] fx_key_value;
  output wire [AMB_KEYSPACE_W-1:0] fx_key_space;
  output wire fx_key_bank;

  output wire fx_rec_valid;
  output wire [AMB_MSGNUM_W-1:0] fx_rec_msg;
  output wire [AMB_REC_KIND_W-1:0] fx_rec_kind;
  output wire fx_rec_eval;
  output wire [AMB_PRES_W-1:0] fx_rec_present;
  output wire [AMB_PX_W-1:0] fx_rec_bid_px;
  output wire [AMB_QTY_W-1:0] fx_rec_bid_qty;
  output wire [AMB_PX_W-1:0] fx_rec_ask_px;
  output wire [AMB_QTY_W-1:0] fx_rec_ask_qty;
  output wire [AMB_PX_W-1:0] fx_rec_trade_px;
  output wire [AMB_QTY_W-1:0] fx_rec_trade_qty;
  output wire [AMB_MULT_W-1:0] fx_rec_mult;
  output wire [FEED_AW-1:0] fx_rec_feed;
  output wire fx_rec_bank;
  output wire fx_rec_policy;
  output wire [AMB_TS_W-1:0] fx_rec_ts;

  output wire fx_verdict_valid;
  output wire fx_verdict_pass;
  output wire fx_verdict_bank;

  input wire ta_fx_req;
  input wire ta_we;
  input wire [AMB_TBL_ID_W-1:0] ta_table;
  // Only the low FEED_AW + AMB_DESC_AW index bits name a TYPES or DESC row
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg fx_ta_ack;
  output reg [AMB_TBL_DATA_W-1:0] fx_ta_rdata;

  output reg fx_ev_msg;
  output reg fx_ev_malformed;
  output reg fx_ev_unknown_type;

  // Stream window
  reg [AMB_DATA_W-1:0] fx_word_s1;
  reg [AMB_DATA_W-1:0] fx_word_s2;
  reg [AMB_DATA_W-1:0] fx_word_s3;
  reg [AMB_DATA_W-1:0] fx_word_s4;

  always @(posedge clk) begin
    fx_word_s1 <= hp_data;
    fx_word_s2 <= fx_word_s1;
    fx_word_s3 <= fx_word_s2;
    fx_word_s4 <= fx_word_s3;
  end

  // Framing and type match
  wire fx_hd_go_s0;
  wire [AMB_DESC_AW-1:0] fx_hd_desc_s0;
  wire [POS_W-1:0] fx_hd_pos_s0;
  wire [AMB_MSIZE_W-1:0] fx_hd_size_s0;
  wire fx_hd_msg_s0;
  wire fx_hd_unknown_s0;
  wire fx_hd_malformed_s0;
  wire fx_fr_ended;
  wire [POS_W-1:0] fx_fr_last;
  reg [AMB_TYPES_ENTRY_W-1:0] fx_type_codes;

  amb_fx_frame #(
      .POS_W(POS_W)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .hp_valid(hp_valid),
      .hp_data(hp_data),
      .hp_be(hp_be),
      .hp_sop(hp_sop),
      .hp_eop(hp_eop),
      .hp_cut(hp_cut),
      .hp_match(hp_match),
      .hp_ctx_hdr_len(hp_ctx_hdr_len),
      .hp_ctx_len_off(hp_ctx_len_off),
      .hp_ctx_len_w2(hp_ctx_len_w2),
      .hp_ctx_len_le(hp_ctx_len_le),
      .hp_ctx_type_off(hp_ctx_type_off),
      .hp_ctx_type_w2(hp_ctx_type_w2),
      .hp_ctx_type_le(hp_ctx_type_le),
      .hp_ctx_len_adj(hp_ctx_len_adj),
      .hp_ctx_type_valid(hp_ctx_type_valid),
      .hp_ctx_plen(hp_ctx_plen),
      .fx_word_s1(fx_word_s1),
      .fx_word_s2(fx_word_s2),
      .fx_word_s3(fx_word_s3),
      .fx_type_codes(fx_type_codes),
      .fx_hd_go_s0(fx_hd_go_s0),
      .fx_hd_desc_s0(fx_hd_desc_s0),
      .fx_hd_pos_s0(fx_hd_pos_s0),
      .fx_hd_size_s0(fx_hd_size_s0),
      .fx_hd_msg_s0(fx_hd_msg_s0),
      .fx_hd_unknown_s0(fx_hd_unknown_s0),
      .fx_hd_malformed_s0(fx_hd_malformed_s0),
      .fx_fr_ended(fx_fr_ended),
      .fx_fr_last(fx_fr_last)
  );

  // Host port, served in cycles the datapath leaves free
  wire host_open = ta_fx_req && !fx_ta_ack;
  wire host_types = host_open && (ta_table == AMB_TBL_TYPES) && !hp_match;
  wire host_desc = host_open && (ta_table == AMB_TBL_DESC) && !fx_hd_go_s0;
  wire host_other = host_open && (ta_table != AMB_TBL_TYPES) && (ta_table != AMB_TBL_DESC);
  reg [AMB_TBL_ID_W-1:0] fx_ack_table;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_ta_ack <= 1'b0;
      fx_ack_table <= {AMB_TBL_ID_W{1'b0}};
    end else begin
      fx_ta_ack <= host_types || host_desc || host_other;
      fx_ack_table <= ta_table;
    end
  end

  // Type codes, read once per packet
  wire [AMB_TYPES_ENTRY_W-1:0] types_rdata;
  reg fx_types_load_s1;

  amb_ram_sp #(
      .WIDTH(AMB_TYPES_ENTRY_W),
      .DEPTH(1 << FEED_AW),
      .AW(FEED_AW)
  ) u_types_ram (
      .clk(clk),
      .ram_en(hp_match || host_types),
      .ram_we(!hp_match && ta_we),
      .ram_addr(hp_match ? hp_ctx_feed : ta_index[FEED_AW-1:0]),
      .ram_wdata(ta_wdata[AMB_TYPES_ENTRY_W-1:0]),
      .ram_rdata(types_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_types_load_s1 <= 1'b0;
    end else begin
      fx_types_load_s1 <= hp_match;
    end
  end

  always @(posedge clk) begin
    if (fx_types_load_s1) begin
      fx_type_codes <= types_rdata;
    end
  end

  // Descriptors
  reg [DR_W-1:0] desc_pack;
  reg [AMB_DESC_ENTRY_W-1:0] desc_unpack;
  wire [DR_W-1:0] desc_rdata;
  integer f;
  integer field;

  always @* begin
    desc_pack = {DR_W{1'b0}};
    desc_pack[DR_EVAL] = ta_wdata[AMB_DESC_EVAL];
    desc_pack[DR_BID_CODE+:AMB_SIDE_CODE_W] = ta_wdata[AMB_DESC_BID_CODE_LSB+:AMB_SIDE_CODE_W];
    desc_pack[DR_ASK_CODE+:AMB_SIDE_CODE_W] = ta_wdata[AMB_DESC_ASK_CODE_LSB+:AMB_SIDE_CODE_W];
    for (f = 0; f < AMB_FIELDS; f = f + 1) begin
      desc_pack[DR_FIELD0+f*DR_FIELD_W+DR_OFF+:AMB_MOFF_W] =
          ta_wdata[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_OFF_LSB+:AMB_MOFF_W];
      desc_pack[DR_FIELD0+f*DR_FIELD_W+DR_WM1+:AMB_FIELD_WM1_W] =
          ta_wdata[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_WM1_LSB+:AMB_FIELD_WM1_W];
      desc_pack[DR_FIELD0+f*DR_FIELD_W+DR_LE] =
          ta_wdata[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_LE];
      desc_pack[DR_FIELD0+f*DR_FIELD_W+DR_SIGNED] =
          ta_wdata[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_SIGNED];
      desc_pack[DR_FIELD0+f*DR_FIELD_W+DR_ROLE+:AMB_ROLE_W] =
          ta_wdata[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_ROLE_LSB+:AMB_ROLE_W];
    end
  end

  always @* begin
    desc_unpack = {AMB_DESC_ENTRY_W{1'b0}};
    desc_unpack[AMB_DESC_EVAL] = desc_rdata[DR_EVAL];
    desc_unpack[AMB_DESC_BID_CODE_LSB+:AMB_SIDE_CODE_W] = desc_rdata[DR_BID_CODE+:AMB_SIDE_CODE_W];
    desc_unpack[AMB_DESC_ASK_CODE_LSB+:AMB_SIDE_CODE_W] = desc_rdata[DR_ASK_CODE+:AMB_SIDE_CODE_W];
    for (field = 0; field < AMB_FIELDS; field = field + 1) begin
      desc_unpack[AMB_DESC_FIELD0_LSB+field*AMB_DESC_FIELD_STRIDE+AMB_DFLD_OFF_LSB+:AMB_MOFF_W] =
          desc_rdata[DR_FIELD0+field*DR_FIELD_W+DR_OFF+:AMB_MOFF_W];
      desc_unpack[AMB_DESC_FIELD0_LSB+field*AMB_DESC_FIELD_STRIDE+AMB_DFLD_WM1_LSB+:AMB_FIELD_WM1_W] =
          desc_rdata[DR_FIELD0+field*DR_FIELD_W+DR_WM1+:AMB_FIELD_WM1_W];
      desc_unpack[AMB_DESC_FIELD0_LSB+field*AMB_DESC_FIELD_STRIDE+AMB_DFLD_LE] =
          desc_rdata[DR_FIELD0+field*DR_FIELD_W+DR_LE];
      desc_unpack[AMB_DESC_FIELD0_LSB+field*AMB_DESC_FIELD_STRIDE+AMB_DFLD_SIGNED] =
          desc_rdata[DR_FIELD0+field*DR_FIELD_W+DR_SIGNED];
      desc_unpack[AMB_DESC_FIELD0_LSB+field*AMB_DESC_FIELD_STRIDE+AMB_DFLD_ROLE_LSB+:AMB_ROLE_W] =
          desc_rdata[DR_FIELD0+field*DR_FIELD_W+DR_ROLE+:AMB_ROLE_W];
    end
  end

  amb_ram_sp #(
      .WIDTH(DR_W),
      .DEPTH(1 << DESC_AW),
      .AW(DESC_AW)
  ) u_desc_ram (
      .clk(clk),
      .ram_en(fx_hd_go_s0 || host_desc),
      .ram_we(!fx_hd_go_s0 && ta_we),
      .ram_addr(fx_hd_go_s0 ? {hp_ctx_feed, fx_hd_desc_s0} : ta_index[DESC_AW-1:0]),
      .ram_wdata(desc_pack),
      .ram_rdata(desc_rdata)
  );

  always @* begin
    fx_ta_rdata = {AMB_TBL_DATA_W{1'b0}};
    if (fx_ack_table == AMB_TBL_TYPES) begin
      fx_ta_rdata[AMB_TYPES_ENTRY_W-1:0] = types_rdata;
    end else if (fx_ack_table == AMB_TBL_DESC) begin
      fx_ta_rdata[AMB_DESC_ENTRY_W-1:0] = desc_unpack;
    end
  end

  // Fields, keys and records
  wire fx_fd_malformed_s1;
  // Context state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire fx_cx_on;
  wire fx_cx_load_s1;
  wire fx_cx_end_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_fx_fields #(
      .FEED_AW(FEED_AW),
      .POS_W  (POS_W)
  ) u_fields (
      .clk(clk),
      .rst_n(rst_n),
      .fx_hd_go_s0(fx_hd_go_s0),
      .fx_hd_pos_s0(fx_hd_pos_s0),
      .fx_hd_size_s0(fx_hd_size_s0),
      .fx_desc_s1(desc_unpack),
      .fx_fr_ended(fx_fr_ended),
      .fx_fr_last(fx_fr_last),
      .fx_cap_window({fx_word_s1, fx_word_s2, fx_word_s3, fx_word_s4}),
      .hp_ctx_feed(hp_ctx_feed),
      .hp_ctx_bank(hp_ctx_bank),
      .hp_ctx_policy(hp_ctx_policy),
      .hp_ctx_ts(hp_ctx_ts),
      .hp_ctx_mult(hp_ctx_mult),
      .hp_ctx_keyspace(hp_ctx_keyspace),
      .fx_fd_malformed_s1(fx_fd_malformed_s1),
      .fx_key_valid(fx_key_valid),
      .fx_key_msg(fx_key_msg),
      .fx_key_value(fx_key_value),
      .fx_key_space(fx_key_space),
      .fx_key_bank(fx_key_bank),
      .fx_rec_valid(fx_rec_valid),
      .fx_rec_msg(fx_rec_msg),
      .fx_rec_kind(fx_rec_kind),
      .fx_rec_eval(fx_rec_eval),
      .fx_rec_present(fx_rec_present),
      .fx_rec_bid_px(fx_rec_bid_px),
      .fx_rec_bid_qty(fx_rec_bid_qty),
      .fx_rec_ask_px(fx_rec_ask_px),
      .fx_rec_ask_qty(fx_rec_ask_qty),
      .fx_rec_trade_px(fx_rec_trade_px),
      .fx_rec_trade_qty(fx_rec_trade_qty),
      .fx_rec_mult(fx_rec_mult),
      .fx_rec_feed(fx_rec_feed),
      .fx_rec_bank(fx_rec_bank),
      .fx_rec_policy(fx_rec_policy),
      .fx_rec_ts(fx_rec_ts),
      .fx_cx_on(fx_cx_on),
      .fx_cx_load_s1(fx_cx_load_s1),
      .fx_cx_end_s2(fx_cx_end_s2)
  );

  // Events
  // Two malformed messages can be found in one cycle, so a count holds the extra one.
  reg [MALFORMED_W-1:0] fx_malformed_pend;
  wire [MALFORMED_W-1:0] malformed_total = fx_malformed_pend +
      {{(MALFORMED_W - 1) {1'b0}}, fx_hd_malformed_s0} +
      {{(MALFORMED_W - 1) {1'b0}}, fx_fd_malformed_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_ev_msg <= 1'b0;
      fx_ev_unknown_type <= 1'b0;
      fx_ev_malformed <= 1'b0;
      fx_malformed_pend <= {MALFORMED_W{1'b0}};
    end else begin
      fx_ev_msg <= fx_hd_msg_s0;
      fx_ev_unknown_type <= fx_hd_unknown_s0;
      fx_ev_malformed <= malformed_total != {MALFORMED_W{1'b0}};
      fx_malformed_pend <= (malformed_total != {MALFORMED_W{1'b0}}) ?
          malformed_total - 1'b1 : {MALFORMED_W{1'b0}};
    end
  end

  // Verdicts wait until the frame's last record is out
  reg [VERDICT_DELAY-1:0] fx_vd_valid;
  reg [VERDICT_DELAY-1:0] fx_vd_pass;
  reg [VERDICT_DELAY-1:0] fx_vd_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_vd_valid <= {VERDICT_DELAY{1'b0}};
      fx_vd_pass  <= {VERDICT_DELAY{1'b0}};
      fx_vd_bank  <= {VERDICT_DELAY{1'b0}};
    end else begin
      fx_vd_valid <= {fx_vd_valid[VERDICT_DELAY-2:0], hp_verdict_valid};
      fx_vd_pass  <= {fx_vd_pass[VERDICT_DELAY-2:0], hp_verdict_pass};
      fx_vd_bank  <= {fx_vd_bank[VERDICT_DELAY-2:0], hp_verdict_bank};
    end
  end

  assign fx_verdict_valid = fx_vd_valid[VERDICT_DELAY-1];
  assign fx_verdict_pass  = fx_vd_pass[VERDICT_DELAY-1];
  assign fx_verdict_bank  = fx_vd_bank[VERDICT_DELAY-1];

endmodule
