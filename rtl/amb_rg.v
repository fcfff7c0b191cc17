// Amber risk gate top level.
// Every XGMII word goes straight into a constant delay line and leaves DELAY cycles later.
// In parallel the frame is decoded, parsed and its order messages checked against the
// per-instrument limits and the open exposure, and the frame's verdict reaches the delay
// line before the frame check sequence leaves, so a rejected frame goes out poisoned.
module amb_rg #(
    parameter integer DELAY = 14
) (
    clk,
    rst_n,
    xgmii_rxd,
    xgmii_rxc,
    xgmii_txd,
    xgmii_txc,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    kill,
    irq,
    rej_valid,
    rej_reason,
    rej_class,
    rej_msg_index,
    rej_msg_valid,
    rej_session,
    rej_session_valid,
    rej_instr,
    rej_instr_valid,
    rej_tcp,
    rej_seq,
    rej_ts
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  input wire clk;
  input wire rst_n;

  input wire [AMB_DATA_W-1:0] xgmii_rxd;
  input wire [AMB_BE_W-1:0] xgmii_rxc;
  output wire [AMB_DATA_W-1:0] xgmii_txd;
  output wire [AMB_BE_W-1:0] xgmii_txc;

  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AMB_APB_AW-1:0] paddr;
  input wire [AMB_APB_DW-1:0] pwdata;
  output wire [AMB_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire kill;
  output wire irq;

  output wire rej_valid;
  output wire [AMB_RG_REASON_W-1:0] rej_reason;
  output wire [AMB_RG_CLASS_W-1:0] rej_class;
  output wire [AMB_RG_MSG_INDEX_W-1:0] rej_msg_index;
  output wire rej_msg_valid;
  output wire [AMB_RG_SESSION_AW-1:0] rej_session;
  output wire rej_session_valid;
  output wire [AMB_RG_INSTR_AW-1:0] rej_instr;
  output wire rej_instr_valid;
  output wire rej_tcp;
  output wire [AMB_RG_TCP_SEQ_W-1:0] rej_seq;
  output wire [AMB_TS_W-1:0] rej_ts;

  // Reset and kill synchronizers
  wire rst_n_sync;
  wire kill_sync;

  amb_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  amb_sync #(
      .WIDTH(1)
  ) u_kill_sync (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sync_in(kill),
      .sync_out(kill_sync)
  );

  // Register outputs
  wire [AMB_FOFF_W-1:0] rr_max_frame;
  wire rr_default_pass;
  wire [AMB_HASH_SEED_W-1:0] rr_hash_seed0;
  wire [AMB_HASH_SEED_W-1:0] rr_hash_seed1;
  wire rr_kill_active;
  wire [AMB_TS_W-1:0] rr_now;
  wire rr_init_done;

  // Host table port
  wire rr_tbl_we;
  wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  wire rr_lk_req;
  wire rr_rp_req;
  wire rr_rx_req;
  wire rr_rs_req;
  wire rr_rc_req;
  wire rr_rv_req;
  wire lk_ta_ack;
  wire [AMB_TBL_DATA_W-1:0] lk_ta_rdata;
  wire rp_tbl_ack;
  wire [AMB_TBL_DATA_W-1:0] rp_tbl_rdata;
  wire rx_tbl_ack;
  wire [AMB_TBL_DATA_W-1:0] rx_tbl_rdata;
  wire rs_tbl_ack;
  wire [AMB_TBL_DATA_W-1:0] rs_tbl_rdata;
  wire rc_tbl_ack;
  wire rv_tbl_ack;
  wire [AMB_TBL_DATA_W-1:0] rv_tbl_rdata;

  // Initialization sweeps
  wire lk_init_done;
  wire rx_init_done;
  wire rs_init_done;

  // Receive MAC to parser
  wire rxm_valid;
  wire [AMB_DATA_W-1:0] rxm_data;
  wire [AMB_BE_W-1:0] rxm_be;
  wire rxm_sof;
  wire [AMB_FOFF_W-1:0] rxm_offset;
  wire rxm_verdict_valid;
  wire rxm_verdict_pass;
  wire rxm_frame_start;
  wire rxm_ev_frame;
  wire rxm_ev_ok;
  wire rxm_ev_preamble_err;
  wire rxm_ev_abort;
  wire rxm_ev_runt;
  wire rxm_ev_oversize;
  wire rxm_ev_fcs_err;
  wire rxm_ev_init_drop;

  // Parser to extract
  wire rp_pl_valid;
  wire [AMB_DATA_W-1:0] rp_pl_data;
  wire [AMB_BE_W-1:0] rp_pl_be;
  wire [AMB_RG_PL_OFF_W-1:0] rp_pl_offset;
  wire rp_pl_last;
  wire rp_pl_trunc;
  wire rp_sess_valid;
  wire [AMB_RG_SESSION_AW-1:0] rp_sess_index;
  wire [AMB_RG_SESSION_ENTRY_WIDTH-1:0] rp_sess_entry;
  wire [AMB_RG_PL_OFF_W-1:0] rp_sess_pl_len;
  wire rp_fact_valid;
  wire [AMB_RG_INB_W-1:0] rp_fact_inbound;
  wire [AMB_RG_REASON_W-1:0] rp_fact_reason;
  wire rp_fact_checked;
  wire rp_fact_arp;
  wire [AMB_RG_SESSION_AW-1:0] rp_fact_session;
  wire rp_fact_tcp;
  wire rp_fact_syn;
  wire rp_fact_rst;
  wire rp_fact_fin;
  wire [AMB_RG_TCP_SEQ_W-1:0] rp_fact_seq;
  wire [AMB_RG_PL_OFF_W-1:0] rp_fact_pl_len;

  // Extract to lookup
  wire rx_key_valid;
  wire [AMB_MSGNUM_W-1:0] rx_key_msg;
  wire [AMB_KEY_W-1:0] rx_key_value;
  wire [AMB_KEYSPACE_W-1:0] rx_key_space;

  // Extract records to price scaler, state and check
  wire rx_rec_valid;
  wire [AMB_MSGNUM_W-1:0] rx_rec_msg;
  wire [AMB_RG_FRAME_TAG_W-1:0] rx_rec_frame;
  wire rx_rec_abandon;
  wire [AMB_RG_MSG_INDEX_W-1:0] rx_rec_msg_index;
  wire [AMB_RG_CLASS_W-1:0] rx_rec_class;
  wire [AMB_RG_SESSION_AW-1:0] rx_rec_session;
  wire rx_rec_desc_ok;
  wire rx_rec_side_ok;
  wire rx_rec_buy;
  wire [AMB_RG_QTY_W-1:0] rx_rec_qty;
  wire rx_rec_qty_ok;
  wire [AMB_RG_PX_W-1:0] rx_rec_price;
  wire [AMB_MULT_W-1:0] rx_rec_mult;

  // Extract frame records to verdict
  wire rx_fr_valid;
  wire [AMB_RG_FRAME_TAG_W-1:0] rx_fr_frame;
  wire [AMB_RG_INB_W-1:0] rx_fr_inbound;
  wire [AMB_RG_REASON_W-1:0] rx_fr_reason;
  wire [AMB_RG_MSG_INDEX_W-1:0] rx_fr_msg_index;
  wire rx_fr_msg_valid;
  wire [AMB_RG_CLASS_W-1:0] rx_fr_class;
  wire [AMB_RG_CHECKED_W-1:0] rx_fr_checked;
  wire rx_fr_checked_frame;
  wire rx_fr_arp;
  wire [AMB_RG_SESSION_AW-1:0] rx_fr_session;
  wire rx_fr_tcp;
  wire rx_fr_syn;
  wire rx_fr_rst;
  wire rx_fr_fin;
  wire [AMB_RG_TCP_SEQ_W-1:0] rx_fr_seq;
  wire [AMB_RG_PL_OFF_W-1:0] rx_fr_pl_len;

  // Extract message events
  wire [AMB_CNT_INC_W-1:0] rx_ev_msg_new;
  wire [AMB_CNT_INC_W-1:0] rx_ev_msg_replace;
  wire [AMB_CNT_INC_W-1:0] rx_ev_msg_cancel;
  wire [AMB_CNT_INC_W-1:0] rx_ev_msg_pass;
  wire [AMB_CNT_INC_W-1:0] rx_ev_msg_block;
  wire [AMB_CNT_INC_W-1:0] rx_ev_msg_unknown;

  // Lookup to state
  wire lk_valid;
  wire [AMB_MSGNUM_W-1:0] lk_msg;
  wire lk_hit;
  wire [AMB_RG_INSTR_AW-1:0] lk_index;

  // Price scaler to check
  wire ps_rec_valid;
  wire [AMB_MSGNUM_W-1:0] ps_rec_msg;
  wire [AMB_PX_W-1:0] ps_rec_bid_px;

  // State to check
  wire rs_valid;
  wire [AMB_MSGNUM_W-1:0] rs_msg;
  wire rs_hit;
  wire [AMB_RG_INSTR_AW-1:0] rs_index;
  wire rs_lim_enable;
  wire rs_lim_ref_valid;
  wire [AMB_RG_QTY_W-1:0] rs_lim_max_qty;
  wire [AMB_RG_PX_W-1:0] rs_lim_ref_price;
  wire [AMB_RG_PX_W-1:0] rs_lim_buy_band;
  wire [AMB_RG_PX_W-1:0] rs_lim_sell_band;
  wire [AMB_RG_NOTIONAL_W-1:0] rs_lim_max_notional;
  wire [AMB_RG_EXP_W-1:0] rs_lim_max_open_buy;
  wire [AMB_RG_EXP_W-1:0] rs_lim_max_open_sell;
  wire [AMB_RG_EXP_W-1:0] rs_lim_max_long;
  wire [AMB_RG_EXP_W-1:0] rs_lim_max_short;
  wire [AMB_RG_OPEN_SUM_W-1:0] rs_open_buy;
  wire [AMB_RG_OPEN_SUM_W-1:0] rs_open_sell;
  wire [AMB_RG_EXP_W-1:0] rs_position;
  wire rs_ev_release_underflow;

  // Check to verdict
  wire rc_res_valid;
  wire [AMB_MSGNUM_W-1:0] rc_res_msg;
  wire [AMB_RG_FRAME_TAG_W-1:0] rc_res_frame;
  wire [AMB_RG_MSG_INDEX_W-1:0] rc_res_msg_index;
  wire [AMB_RG_CLASS_W-1:0] rc_res_class;
  wire rc_res_hit;
  wire [AMB_RG_INSTR_AW-1:0] rc_res_index;
  wire [AMB_RG_REASON_W-1:0] rc_res_order_reason;
  wire [AMB_RG_REASON_W-1:0] rc_res_cumul_reason;
  wire rc_ev_check_pass;
  wire rc_ev_check_fail;

  // Verdict to delay line, state and check
  wire rv_dl_valid;
  wire [AMB_RG_ACT_W-1:0] rv_dl_action;
  wire rv_commit_valid;
  wire rv_commit_pass;
  wire [AMB_RG_FRAME_TAG_W-1:0] rv_commit_frame;
  wire rv_tok_valid;
  wire rv_tok_commit;
  wire [AMB_RG_SESSION_AW-1:0] rv_tok_session;
  wire [AMB_RG_CHECKED_W-1:0] rv_tok_count;
  wire rv_ev_passed;
  wire rv_ev_default_pass;
  wire rv_ev_arp;
  wire rv_ev_retrans;

  // Delay line
  wire rd_late;
  wire rd_ev_poisoned;
  wire rd_ev_late;

  // Unused outputs of reused units
  // The gate has no banks, timestamps on data words or lookup miss counter of its own,
  // and uses one of the scaler's three prices, so these outputs are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rxm_bank;
  wire [AMB_TS_W-1:0] rxm_ts;
  wire rxm_verdict_bank;
  wire rxm_frame_bank;
  wire lk_bank;
  wire lk_ev_no_instr;
  wire [AMB_REC_KIND_W-1:0] ps_rec_kind;
  wire ps_rec_eval;
  wire [AMB_PRES_W-1:0] ps_rec_present;
  wire [AMB_QTY_W-1:0] ps_rec_bid_qty;
  wire [AMB_PX_W-1:0] ps_rec_ask_px;
  wire [AMB_QTY_W-1:0] ps_rec_ask_qty;
  wire [AMB_PX_W-1:0] ps_rec_trade_px;
  wire [AMB_QTY_W-1:0] ps_rec_trade_qty;
  wire [AMB_RG_SESSION_AW-1:0] ps_rec_feed;
  wire ps_rec_bank;
  wire ps_rec_policy;
  wire [AMB_TS_W-1:0] ps_rec_ts;
  wire ps_verdict_valid;
  wire ps_verdict_pass;
  wire ps_verdict_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // Delay line
  amb_rg_delay #(
      .DELAY(DELAY)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n_sync),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc),
      .rv_dl_valid(rv_dl_valid),
      .rv_dl_action(rv_dl_action),
      .rd_late(rd_late),
      .rd_ev_poisoned(rd_ev_poisoned),
      .rd_ev_late(rd_ev_late)
  );

  // Receive MAC
  amb_rx_mac u_rx_mac (
      .clk(clk),
      .rst_n(rst_n_sync),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .rg_max_frame(rr_max_frame),
      .rg_active_bank(1'b0),
      .rg_now(rr_now),
      .init_done(rr_init_done),
      .rxm_valid(rxm_valid),
      .rxm_data(rxm_data),
      .rxm_be(rxm_be),
      .rxm_sof(rxm_sof),
      .rxm_offset(rxm_offset),
      .rxm_bank(rxm_bank),
      .rxm_ts(rxm_ts),
      .rxm_verdict_valid(rxm_verdict_valid),
      .rxm_verdict_pass(rxm_verdict_pass),
      .rxm_verdict_bank(rxm_verdict_bank),
      .rxm_frame_start(rxm_frame_start),
      .rxm_frame_bank(rxm_frame_bank),
      .rxm_ev_frame(rxm_ev_frame),
      .rxm_ev_ok(rxm_ev_ok),
      .rxm_ev_preamble_err(rxm_ev_preamble_err),
      .rxm_ev_abort(rxm_ev_abort),
      .rxm_ev_runt(rxm_ev_runt),
      .rxm_ev_oversize(rxm_ev_oversize),
      .rxm_ev_fcs_err(rxm_ev_fcs_err),
      .rxm_ev_init_drop(rxm_ev_init_drop)
  );

  // Parser
  amb_rg_parser u_parser (
      .clk(clk),
      .rst_n(rst_n_sync),
      .xgmii_rxc(xgmii_rxc),
      .rxm_valid(rxm_valid),
      .rxm_data(rxm_data),
      .rxm_be(rxm_be),
      .rxm_sof(rxm_sof),
      .rxm_offset(rxm_offset),
      .rxm_verdict_valid(rxm_verdict_valid),
      .rxm_verdict_pass(rxm_verdict_pass),
      .rxm_ev_preamble_err(rxm_ev_preamble_err),
      .rxm_ev_init_drop(rxm_ev_init_drop),
      .rxm_ev_abort(rxm_ev_abort),
      .rxm_ev_runt(rxm_ev_runt),
      .rxm_ev_oversize(rxm_ev_oversize),
      .rxm_ev_fcs_err(rxm_ev_fcs_err),
      .rp_pl_valid(rp_pl_valid),
      .rp_pl_data(rp_pl_data),
      .rp_pl_be(rp_pl_be),
      .rp_pl_offset(rp_pl_offset),
      .rp_pl_last(rp_pl_last),
      .rp_pl_trunc(rp_pl_trunc),
      .rp_sess_valid(rp_sess_valid),
      .rp_sess_index(rp_sess_index),
      .rp_sess_entry(rp_sess_entry),
      .rp_sess_pl_len(rp_sess_pl_len),
      .rp_fact_valid(rp_fact_valid),
      .rp_fact_inbound(rp_fact_inbound),
      .rp_fact_reason(rp_fact_reason),
      .rp_fact_checked(rp_fact_checked),
      .rp_fact_arp(rp_fact_arp),
      .rp_fact_session(rp_fact_session),
      .rp_fact_tcp(rp_fact_tcp),
      .rp_fact_syn(rp_fact_syn),
      .rp_fact_rst(rp_fact_rst),
      .rp_fact_fin(rp_fact_fin),
      .rp_fact_seq(rp_fact_seq),
      .rp_fact_pl_len(rp_fact_pl_len),
      .rr_rp_req(rr_rp_req),
      .rr_tbl_we(rr_tbl_we),
      .rr_tbl_table(rr_tbl_table),
      .rr_tbl_index(rr_tbl_index),
      .rr_tbl_wdata(rr_tbl_wdata),
      .rp_tbl_ack(rp_tbl_ack),
      .rp_tbl_rdata(rp_tbl_rdata)
  );

  // Message extract
  amb_rg_extract u_extract (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rp_pl_valid(rp_pl_valid),
      .rp_pl_data(rp_pl_data),
      .rp_pl_be(rp_pl_be),
      .rp_pl_offset(rp_pl_offset),
      .rp_pl_last(rp_pl_last),
      .rp_pl_trunc(rp_pl_trunc),
      .rp_sess_valid(rp_sess_valid),
      .rp_sess_index(rp_sess_index),
      .rp_sess_entry(rp_sess_entry),
      .rp_sess_pl_len(rp_sess_pl_len),
      .rp_fact_valid(rp_fact_valid),
      .rp_fact_inbound(rp_fact_inbound),
      .rp_fact_reason(rp_fact_reason),
      .rp_fact_checked(rp_fact_checked),
      .rp_fact_arp(rp_fact_arp),
      .rp_fact_session(rp_fact_session),
      .rp_fact_tcp(rp_fact_tcp),
      .rp_fact_syn(rp_fact_syn),
      .rp_fact_rst(rp_fact_rst),
      .rp_fact_fin(rp_fact_fin),
      .rp_fact_seq(rp_fact_seq),
      .rp_fact_pl_len(rp_fact_pl_len),
      .rx_key_valid(rx_key_valid),
      .rx_key_msg(rx_key_msg),
      .rx_key_value(rx_key_value),
      .rx_key_space(rx_key_space),
      .rx_rec_valid(rx_rec_valid),
      .rx_rec_msg(rx_rec_msg),
      .rx_rec_frame(rx_rec_frame),
      .rx_rec_abandon(rx_rec_abandon),
      .rx_rec_msg_index(rx_rec_msg_index),
      .rx_rec_class(rx_rec_class),
      .rx_rec_session(rx_rec_session),
      .rx_rec_desc_ok(rx_rec_desc_ok),
      .rx_rec_side_ok(rx_rec_side_ok),
      .rx_rec_buy(rx_rec_buy),
      .rx_rec_qty(rx_rec_qty),
      .rx_rec_qty_ok(rx_rec_qty_ok),
      .rx_rec_price(rx_rec_price),
      .rx_rec_mult(rx_rec_mult),
      .rx_fr_valid(rx_fr_valid),
      .rx_fr_frame(rx_fr_frame),
      .rx_fr_inbound(rx_fr_inbound),
      .rx_fr_reason(rx_fr_reason),
      .rx_fr_msg_index(rx_fr_msg_index),
      .rx_fr_msg_valid(rx_fr_msg_valid),
      .rx_fr_class(rx_fr_class),
      .rx_fr_checked(rx_fr_checked),
      .rx_fr_checked_frame(rx_fr_checked_frame),
      .rx_fr_arp(rx_fr_arp),
      .rx_fr_session(rx_fr_session),
      .rx_fr_tcp(rx_fr_tcp),
      .rx_fr_syn(rx_fr_syn),
      .rx_fr_rst(rx_fr_rst),
      .rx_fr_fin(rx_fr_fin),
      .rx_fr_seq(rx_fr_seq),
      .rx_fr_pl_len(rx_fr_pl_len),
      .rx_ev_msg_new(rx_ev_msg_new),
      .rx_ev_msg_replace(rx_ev_msg_replace),
      .rx_ev_msg_cancel(rx_ev_msg_cancel),
      .rx_ev_msg_pass(rx_ev_msg_pass),
      .rx_ev_msg_block(rx_ev_msg_block),
      .rx_ev_msg_unknown(rx_ev_msg_unknown),
      .rx_init_done(rx_init_done),
      .rr_rx_req(rr_rx_req),
      .rr_tbl_we(rr_tbl_we),
      .rr_tbl_table(rr_tbl_table),
      .rr_tbl_index(rr_tbl_index),
      .rr_tbl_wdata(rr_tbl_wdata),
      .rx_tbl_ack(rx_tbl_ack),
      .rx_tbl_rdata(rx_tbl_rdata)
  );

  // Instrument lookup, reused unchanged without banks
  amb_instr_lookup #(
      .INSTR_AW(AMB_RG_INSTR_AW)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fx_key_valid(rx_key_valid),
      .fx_key_msg(rx_key_msg),
      .fx_key_value(rx_key_value),
      .fx_key_space(rx_key_space),
      .fx_key_bank(1'b0),
      .rg_hash_seed0(rr_hash_seed0),
      .rg_hash_seed1(rr_hash_seed1),
      .lk_valid(lk_valid),
      .lk_msg(lk_msg),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
      .lk_bank(lk_bank),
      .lk_init_done(lk_init_done),
      .ta_lk_req(rr_lk_req),
      .ta_we(rr_tbl_we),
      .ta_table(rr_tbl_table),
      .ta_index(rr_tbl_index),
      .ta_wdata(rr_tbl_wdata),
      .lk_ta_ack(lk_ta_ack),
      .lk_ta_rdata(lk_ta_rdata),
      .lk_ev_no_instr(lk_ev_no_instr)
  );

  // Price scaler, reused unchanged, with the order price on the bid lane only
  amb_price_scale #(
      .FEED_AW(AMB_RG_SESSION_AW)
  ) u_price_scale (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fx_rec_valid(rx_rec_valid),
      .fx_rec_msg(rx_rec_msg),
      .fx_rec_kind(AMB_REC_NORMAL),
      .fx_rec_eval(1'b0),
      .fx_rec_present({AMB_PRES_W{1'b0}}),
      .fx_rec_bid_px(rx_rec_price),
      .fx_rec_bid_qty({AMB_QTY_W{1'b0}}),
      .fx_rec_ask_px({AMB_PX_W{1'b0}}),
      .fx_rec_ask_qty({AMB_QTY_W{1'b0}}),
      .fx_rec_trade_px({AMB_PX_W{1'b0}}),
      .fx_rec_trade_qty({AMB_QTY_W{1'b0}}),
      .fx_rec_mult(rx_rec_mult),
      .fx_rec_feed(rx_rec_session),
      .fx_rec_bank(1'b0),
      .fx_rec_policy(1'b0),
      .fx_rec_ts({AMB_TS_W{1'b0}}),
      .fx_verdict_valid(1'b0),
      .fx_verdict_pass(1'b0),
      .fx_verdict_bank(1'b0),
      .ps_rec_valid(ps_rec_valid),
      .ps_rec_msg(ps_rec_msg),
      .ps_rec_kind(ps_rec_kind),
      .ps_rec_eval(ps_rec_eval),
      .ps_rec_present(ps_rec_present),
      .ps_rec_bid_px(ps_rec_bid_px),
      .ps_rec_bid_qty(ps_rec_bid_qty),
      .ps_rec_ask_px(ps_rec_ask_px),
      .ps_rec_ask_qty(ps_rec_ask_qty),
      .ps_rec_trade_px(ps_rec_trade_px),
      .ps_rec_trade_qty(ps_rec_trade_qty),
      .ps_rec_feed(ps_rec_feed),
      .ps_rec_bank(ps_rec_bank),
      .ps_rec_policy(ps_rec_policy),
      .ps_rec_ts(ps_rec_ts),
      .ps_verdict_valid(ps_verdict_valid),
      .ps_verdict_pass(ps_verdict_pass),
      .ps_verdict_bank(ps_verdict_bank)
  );

  // Limits, exposure and pending charges
  amb_rg_state u_state (
      .clk(clk),
      .rst_n(rst_n_sync),
      .lk_valid(lk_valid),
      .lk_msg(lk_msg),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
      .rx_rec_valid(rx_rec_valid),
      .rx_rec_msg(rx_rec_msg),
      .rx_rec_frame(rx_rec_frame),
      .rx_rec_abandon(rx_rec_abandon),
      .rx_rec_desc_ok(rx_rec_desc_ok),
      .rx_rec_side_ok(rx_rec_side_ok),
      .rx_rec_buy(rx_rec_buy),
      .rx_rec_qty(rx_rec_qty),
      .rs_valid(rs_valid),
      .rs_msg(rs_msg),
      .rs_hit(rs_hit),
      .rs_index(rs_index),
      .rs_lim_enable(rs_lim_enable),
      .rs_lim_ref_valid(rs_lim_ref_valid),
      .rs_lim_max_qty(rs_lim_max_qty),
      .rs_lim_ref_price(rs_lim_ref_price),
      .rs_lim_buy_band(rs_lim_buy_band),
      .rs_lim_sell_band(rs_lim_sell_band),
      .rs_lim_max_notional(rs_lim_max_notional),
      .rs_lim_max_open_buy(rs_lim_max_open_buy),
      .rs_lim_max_open_sell(rs_lim_max_open_sell),
      .rs_lim_max_long(rs_lim_max_long),
      .rs_lim_max_short(rs_lim_max_short),
      .rs_open_buy(rs_open_buy),
      .rs_open_sell(rs_open_sell),
      .rs_position(rs_position),
      .rv_commit_valid(rv_commit_valid),
      .rv_commit_pass(rv_commit_pass),
      .rv_commit_frame(rv_commit_frame),
      .rs_ev_release_underflow(rs_ev_release_underflow),
      .rs_init_done(rs_init_done),
      .rr_rs_req(rr_rs_req),
      .rr_tbl_we(rr_tbl_we),
      .rr_tbl_table(rr_tbl_table),
      .rr_tbl_index(rr_tbl_index),
      .rr_tbl_wdata(rr_tbl_wdata),
      .rs_tbl_ack(rs_tbl_ack),
      .rs_tbl_rdata(rs_tbl_rdata)
  );

  // Per-message checks
  amb_rg_check u_check (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rx_rec_valid(rx_rec_valid),
      .rx_rec_msg(rx_rec_msg),
      .rx_rec_frame(rx_rec_frame),
      .rx_rec_abandon(rx_rec_abandon),
      .rx_rec_msg_index(rx_rec_msg_index),
      .rx_rec_class(rx_rec_class),
      .rx_rec_session(rx_rec_session),
      .rx_rec_desc_ok(rx_rec_desc_ok),
      .rx_rec_side_ok(rx_rec_side_ok),
      .rx_rec_buy(rx_rec_buy),
      .rx_rec_qty(rx_rec_qty),
      .rx_rec_qty_ok(rx_rec_qty_ok),
      .ps_rec_valid(ps_rec_valid),
      .ps_rec_msg(ps_rec_msg),
      .ps_rec_price(ps_rec_bid_px),
      .rs_valid(rs_valid),
      .rs_msg(rs_msg),
      .rs_hit(rs_hit),
      .rs_index(rs_index),
      .rs_lim_enable(rs_lim_enable),
      .rs_lim_ref_valid(rs_lim_ref_valid),
      .rs_lim_max_qty(rs_lim_max_qty),
      .rs_lim_ref_price(rs_lim_ref_price),
      .rs_lim_buy_band(rs_lim_buy_band),
      .rs_lim_sell_band(rs_lim_sell_band),
      .rs_lim_max_notional(rs_lim_max_notional),
      .rs_lim_max_open_buy(rs_lim_max_open_buy),
      .rs_lim_max_open_sell(rs_lim_max_open_sell),
      .rs_lim_max_long(rs_lim_max_long),
      .rs_lim_max_short(rs_lim_max_short),
      .rs_open_buy(rs_open_buy),
      .rs_open_sell(rs_open_sell),
      .rs_position(rs_position),
      .rr_kill_active(rr_kill_active),
      .rv_tok_valid(rv_tok_valid),
      .rv_tok_commit(rv_tok_commit),
      .rv_tok_session(rv_tok_session),
      .rv_tok_count(rv_tok_count),
      .rc_res_valid(rc_res_valid),
      .rc_res_msg(rc_res_msg),
      .rc_res_frame(rc_res_frame),
      .rc_res_msg_index(rc_res_msg_index),
      .rc_res_class(rc_res_class),
      .rc_res_hit(rc_res_hit),
      .rc_res_index(rc_res_index),
      .rc_res_order_reason(rc_res_order_reason),
      .rc_res_cumul_reason(rc_res_cumul_reason),
      .rc_ev_check_pass(rc_ev_check_pass),
      .rc_ev_check_fail(rc_ev_check_fail),
      .rr_rc_req(rr_rc_req),
      .rr_tbl_we(rr_tbl_we),
      .rr_tbl_table(rr_tbl_table),
      .rr_tbl_index(rr_tbl_index),
      .rr_tbl_wdata(rr_tbl_wdata),
      .rc_tbl_ack(rc_tbl_ack)
  );

  // Frame verdicts
  amb_rg_verdict u_verdict (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxm_frame_start(rxm_frame_start),
      .rr_now(rr_now),
      .rr_default_pass(rr_default_pass),
      .rx_fr_valid(rx_fr_valid),
      .rx_fr_frame(rx_fr_frame),
      .rx_fr_inbound(rx_fr_inbound),
      .rx_fr_reason(rx_fr_reason),
      .rx_fr_msg_index(rx_fr_msg_index),
      .rx_fr_msg_valid(rx_fr_msg_valid),
      .rx_fr_class(rx_fr_class),
      .rx_fr_checked(rx_fr_checked),
      .rx_fr_checked_frame(rx_fr_checked_frame),
      .rx_fr_arp(rx_fr_arp),
      .rx_fr_session(rx_fr_session),
      .rx_fr_tcp(rx_fr_tcp),
      .rx_fr_syn(rx_fr_syn),
      .rx_fr_rst(rx_fr_rst),
      .rx_fr_fin(rx_fr_fin),
      .rx_fr_seq(rx_fr_seq),
      .rx_fr_pl_len(rx_fr_pl_len),
      .rc_res_valid(rc_res_valid),
      .rc_res_msg(rc_res_msg),
      .rc_res_frame(rc_res_frame),
      .rc_res_msg_index(rc_res_msg_index),
      .rc_res_class(rc_res_class),
      .rc_res_hit(rc_res_hit),
      .rc_res_index(rc_res_index),
      .rc_res_order_reason(rc_res_order_reason),
      .rc_res_cumul_reason(rc_res_cumul_reason),
      .rd_late(rd_late),
      .rv_dl_valid(rv_dl_valid),
      .rv_dl_action(rv_dl_action),
      .rv_commit_valid(rv_commit_valid),
      .rv_commit_pass(rv_commit_pass),
      .rv_commit_frame(rv_commit_frame),
      .rv_tok_valid(rv_tok_valid),
      .rv_tok_commit(rv_tok_commit),
      .rv_tok_session(rv_tok_session),
      .rv_tok_count(rv_tok_count),
      .rej_valid(rej_valid),
      .rej_reason(rej_reason),
      .rej_class(rej_class),
      .rej_msg_index(rej_msg_index),
      .rej_msg_valid(rej_msg_valid),
      .rej_session(rej_session),
      .rej_session_valid(rej_session_valid),
      .rej_instr(rej_instr),
      .rej_instr_valid(rej_instr_valid),
      .rej_tcp(rej_tcp),
      .rej_seq(rej_seq),
      .rej_ts(rej_ts),
      .rv_ev_passed(rv_ev_passed),
      .rv_ev_default_pass(rv_ev_default_pass),
      .rv_ev_arp(rv_ev_arp),
      .rv_ev_retrans(rv_ev_retrans),
      .rr_rv_req(rr_rv_req),
      .rr_tbl_we(rr_tbl_we),
      .rr_tbl_table(rr_tbl_table),
      .rr_tbl_index(rr_tbl_index),
      .rr_tbl_wdata(rr_tbl_wdata),
      .rv_tbl_ack(rv_tbl_ack),
      .rv_tbl_rdata(rv_tbl_rdata)
  );

  // Registers, counters, reject log and table access
  amb_rg_regs #(
      .DELAY(DELAY)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n_sync),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .kill_sync(kill_sync),
      .irq(irq),
      .rr_max_frame(rr_max_frame),
      .rr_default_pass(rr_default_pass),
      .rr_hash_seed0(rr_hash_seed0),
      .rr_hash_seed1(rr_hash_seed1),
      .rr_kill_active(rr_kill_active),
      .rr_now(rr_now),
      .rr_init_done(rr_init_done),
      .lk_init_done(lk_init_done),
      .rx_init_done(rx_init_done),
      .rs_init_done(rs_init_done),
      .rr_tbl_we(rr_tbl_we),
      .rr_tbl_table(rr_tbl_table),
      .rr_tbl_index(rr_tbl_index),
      .rr_tbl_wdata(rr_tbl_wdata),
      .rr_lk_req(rr_lk_req),
      .rr_rp_req(rr_rp_req),
      .rr_rx_req(rr_rx_req),
      .rr_rs_req(rr_rs_req),
      .rr_rc_req(rr_rc_req),
      .rr_rv_req(rr_rv_req),
      .lk_ta_ack(lk_ta_ack),
      .lk_ta_rdata(lk_ta_rdata),
      .rp_tbl_ack(rp_tbl_ack),
      .rp_tbl_rdata(rp_tbl_rdata),
      .rx_tbl_ack(rx_tbl_ack),
      .rx_tbl_rdata(rx_tbl_rdata),
      .rs_tbl_ack(rs_tbl_ack),
      .rs_tbl_rdata(rs_tbl_rdata),
      .rc_tbl_ack(rc_tbl_ack),
      .rv_tbl_ack(rv_tbl_ack),
      .rv_tbl_rdata(rv_tbl_rdata),
      .rej_valid(rej_valid),
      .rej_reason(rej_reason),
      .rej_class(rej_class),
      .rej_msg_index(rej_msg_index),
      .rej_msg_valid(rej_msg_valid),
      .rej_session(rej_session),
      .rej_session_valid(rej_session_valid),
      .rej_instr(rej_instr),
      .rej_instr_valid(rej_instr_valid),
      .rej_tcp(rej_tcp),
      .rej_seq(rej_seq),
      .rej_ts(rej_ts),
      .rxm_ev_frame(rxm_ev_frame),
      .rxm_ev_ok(rxm_ev_ok),
      .rxm_ev_preamble_err(rxm_ev_preamble_err),
      .rxm_ev_abort(rxm_ev_abort),
      .rxm_ev_runt(rxm_ev_runt),
      .rxm_ev_oversize(rxm_ev_oversize),
      .rxm_ev_fcs_err(rxm_ev_fcs_err),
      .rxm_ev_init_drop(rxm_ev_init_drop),
      .rx_ev_msg_new(rx_ev_msg_new),
      .rx_ev_msg_replace(rx_ev_msg_replace),
      .rx_ev_msg_cancel(rx_ev_msg_cancel),
      .rx_ev_msg_pass(rx_ev_msg_pass),
      .rx_ev_msg_block(rx_ev_msg_block),
      .rx_ev_msg_unknown(rx_ev_msg_unknown),
      .rc_ev_check_pass(rc_ev_check_pass),
      .rc_ev_check_fail(rc_ev_check_fail),
      .rv_ev_passed(rv_ev_passed),
      .rv_ev_default_pass(rv_ev_default_pass),
      .rv_ev_arp(rv_ev_arp),
      .rv_ev_retrans(rv_ev_retrans),
      .rd_ev_poisoned(rd_ev_poisoned),
      .rd_ev_late(rd_ev_late),
      .rs_ev_release_underflow(rs_ev_release_underflow)
  );

endmodule
