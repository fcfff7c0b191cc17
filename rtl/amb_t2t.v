// Amber-T2T top level.
// Market data enters on XGMII receive, runs through the parse, lookup, state and rule
// pipeline without backpressure, and a rule that fires sends a patched order template
// out of XGMII transmit. Every unit's tables are reached from APB through table access.
module amb_t2t #(
    parameter integer FEED_AW  = 6,
    parameter integer INSTR_AW = 12,
    parameter integer TMPL_AW  = 8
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
    kill
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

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
  wire [AMB_FOFF_W-1:0] rg_max_frame;
  wire rg_active_bank;
  wire [AMB_TS_W-1:0] rg_now;
  wire [AMB_HASH_SEED_W-1:0] rg_hash_seed0;
  wire [AMB_HASH_SEED_W-1:0] rg_hash_seed1;
  wire rg_kill;
  wire [AMB_RATE_W-1:0] rg_rate_refill;
  wire [AMB_RATE_W-1:0] rg_rate_burst;
  wire rg_rate_load;
  wire rg_oid_load;
  wire [AMB_OID_W-1:0] rg_oid_value;
  wire rg_htx_send;
  wire [AMB_HTX_LEN_W-1:0] rg_htx_len;
  wire init_done;

  // Registers to table access
  localparam integer TBL_ERR_W = 2;
  wire rg_tbl_wr;
  wire [AMB_TBL_REG_AW-1:0] rg_tbl_addr;
  wire [AMB_APB_DW-1:0] rg_tbl_wdata;
  wire rg_swap_pending;
  wire ta_busy;
  wire [TBL_ERR_W-1:0] ta_err;

  // Table access host ports
  wire ta_we;
  wire [AMB_TBL_ID_W-1:0] ta_table;
  wire ta_bank;
  wire [AMB_TBL_IDX_W-1:0] ta_index;
  wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  wire ta_hp_req;
  wire ta_fx_req;
  wire ta_lk_req;
  wire ta_st_req;
  wire ta_re_req;
  wire ta_ob_req;
  wire ta_tx_req;
  wire hp_ta_ack;
  wire fx_ta_ack;
  wire lk_ta_ack;
  wire st_ta_ack;
  wire re_ta_ack;
  wire ob_ta_ack;
  wire tx_ta_ack;
  wire [AMB_TBL_DATA_W-1:0] hp_ta_rdata;
  wire [AMB_TBL_DATA_W-1:0] fx_ta_rdata;
  wire [AMB_TBL_DATA_W-1:0] lk_ta_rdata;
  wire [AMB_TBL_DATA_W-1:0] st_ta_rdata;
  wire [AMB_TBL_DATA_W-1:0] re_ta_rdata;
  wire [AMB_TBL_DATA_W-1:0] ob_ta_rdata;
  wire [AMB_TBL_DATA_W-1:0] tx_ta_rdata;

  // Receive MAC to header parser
  wire rxm_valid;
  wire [AMB_DATA_W-1:0] rxm_data;
  wire [AMB_BE_W-1:0] rxm_be;
  wire rxm_sof;
  wire [AMB_FOFF_W-1:0] rxm_offset;
  wire rxm_bank;
  wire [AMB_TS_W-1:0] rxm_ts;
  wire rxm_verdict_valid;
  wire rxm_verdict_pass;
  wire rxm_verdict_bank;
  wire rxm_frame_start;
  wire rxm_frame_bank;
  wire rxm_ev_frame;
  wire rxm_ev_ok;
  wire rxm_ev_preamble_err;
  wire rxm_ev_abort;
  wire rxm_ev_runt;
  wire rxm_ev_oversize;
  wire rxm_ev_fcs_err;
  wire rxm_ev_init_drop;

  // Header parser to field extractor
  wire hp_valid;
  wire [AMB_DATA_W-1:0] hp_data;
  wire [AMB_BE_W-1:0] hp_be;
  wire hp_sop;
  wire hp_eop;
  wire hp_cut;
  wire hp_match;
  wire [FEED_AW-1:0] hp_ctx_feed;
  wire hp_ctx_bank;
  wire hp_ctx_policy;
  wire [AMB_TS_W-1:0] hp_ctx_ts;
  wire [AMB_MULT_W-1:0] hp_ctx_mult;
  wire [AMB_KEYSPACE_W-1:0] hp_ctx_keyspace;
  wire [AMB_HDR_LEN_W-1:0] hp_ctx_hdr_len;
  wire [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_len_off;
  wire hp_ctx_len_w2;
  wire hp_ctx_len_le;
  wire [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_type_off;
  wire hp_ctx_type_w2;
  wire hp_ctx_type_le;
  wire [AMB_LEN_ADJ_W-1:0] hp_ctx_len_adj;
  wire [AMB_DESC_PER_FEED-1:0] hp_ctx_type_valid;
  wire [AMB_FOFF_W-1:0] hp_ctx_plen;
  wire hp_verdict_valid;
  wire hp_verdict_pass;
  wire hp_verdict_bank;
  wire hp_ev_not_udp;
  wire hp_ev_ip_err;
  wire hp_ev_ip_csum_err;
  wire hp_ev_no_feed;
  wire hp_ev_truncated;
  wire hp_ev_packet;
  wire hp_ev_seq_gap;
  wire hp_ev_seq_repeat;

  // Field extractor keys and records
  wire fx_key_valid;
  wire [AMB_MSGNUM_W-1:0] fx_key_msg;
  wire [AMB_KEY_W-1:0] fx_key_value;
  wire [AMB_KEYSPACE_W-1:0] fx_key_space;
  wire fx_key_bank;
  wire fx_rec_valid;
  wire [AMB_MSGNUM_W-1:0] fx_rec_msg;
  wire [AMB_REC_KIND_W-1:0] fx_rec_kind;
  wire fx_rec_eval;
  wire [AMB_PRES_W-1:0] fx_rec_present;
  wire [AMB_PX_W-1:0] fx_rec_bid_px;
  wire [AMB_QTY_W-1:0] fx_rec_bid_qty;
  wire [AMB_PX_W-1:0] fx_rec_ask_px;
  wire [AMB_QTY_W-1:0] fx_rec_ask_qty;
  wire [AMB_PX_W-1:0] fx_rec_trade_px;
  wire [AMB_QTY_W-1:0] fx_rec_trade_qty;
  wire [AMB_MULT_W-1:0] fx_rec_mult;
  wire [FEED_AW-1:0] fx_rec_feed;
  wire fx_rec_bank;
  wire fx_rec_policy;
  wire [AMB_TS_W-1:0] fx_rec_ts;
  wire fx_verdict_valid;
  wire fx_verdict_pass;
  wire fx_verdict_bank;
  wire fx_ev_msg;
  wire fx_ev_malformed;
  wire fx_ev_unknown_type;

  // Price scaler to instrument state
  wire ps_rec_valid;
  wire [AMB_MSGNUM_W-1:0] ps_rec_msg;
  wire [AMB_REC_KIND_W-1:0] ps_rec_kind;
  wire ps_rec_eval;
  wire [AMB_PRES_W-1:0] ps_rec_present;
  wire [AMB_PX_W-1:0] ps_rec_bid_px;
  wire [AMB_QTY_W-1:0] ps_rec_bid_qty;
  wire [AMB_PX_W-1:0] ps_rec_ask_px;
  wire [AMB_QTY_W-1:0] ps_rec_ask_qty;
  wire [AMB_PX_W-1:0] ps_rec_trade_px;
  wire [AMB_QTY_W-1:0] ps_rec_trade_qty;
  wire [FEED_AW-1:0] ps_rec_feed;
  wire ps_rec_bank;
  wire ps_rec_policy;
  wire [AMB_TS_W-1:0] ps_rec_ts;
  wire ps_verdict_valid;
  wire ps_verdict_pass;
  wire ps_verdict_bank;

  // Instrument lookup results (compare stage, not registered)
  wire lk_valid;
  wire [AMB_MSGNUM_W-1:0] lk_msg;
  wire lk_hit;
  wire [INSTR_AW-1:0] lk_index;
  wire lk_bank;
  wire lk_init_done;
  wire lk_ev_no_instr;

  // Instrument state to rule engine
  wire st_valid;
  wire [AMB_MSGNUM_W-1:0] st_msg;
  wire st_hit;
  wire st_eval;
  wire [INSTR_AW-1:0] st_index;
  wire [AMB_PX_W-1:0] st_bid_px;
  wire [AMB_QTY_W-1:0] st_bid_qty;
  wire st_bid_valid;
  wire [AMB_PX_W-1:0] st_ask_px;
  wire [AMB_QTY_W-1:0] st_ask_qty;
  wire st_ask_valid;
  wire [FEED_AW-1:0] st_feed;
  wire st_bank;
  wire st_policy;
  wire [AMB_TS_W-1:0] st_ts;
  wire st_verdict_valid;
  wire st_verdict_pass;
  wire st_verdict_bank;
  wire st_init_done;

  // Rule engine to commit control
  wire re_fire_valid;
  wire re_fire_sell;
  wire [TMPL_AW-1:0] re_fire_tmpl;
  wire re_fire_bank;
  wire [AMB_PX_W-1:0] re_fire_price;
  wire [AMB_QTY_W-1:0] re_fire_qty;
  wire re_fire_policy;
  wire [AMB_TS_W-1:0] re_fire_ts;
  wire re_verdict_valid;
  wire re_verdict_pass;
  wire re_verdict_bank;
  wire re_init_done;

  // Commit control to order builder and transmit MAC
  wire cc_ord_valid;
  wire [TMPL_AW-1:0] cc_ord_tmpl;
  wire cc_ord_bank;
  wire [AMB_PX_W-1:0] cc_ord_price;
  wire [AMB_QTY_W-1:0] cc_ord_qty;
  wire [AMB_OID_W-1:0] cc_ord_oid;
  wire [AMB_TS_W-1:0] cc_ord_ts;
  wire cc_inflight_known;
  wire cc_inflight_pass;
  wire cc_frame_retire;
  wire cc_frame_retire_bank;
  wire [AMB_BANKS-1:0] cc_bank_busy;
  wire [AMB_OID_W-1:0] cc_next_oid;
  wire cc_ev_fire;
  wire cc_ev_queued;
  wire [AMB_CNT_INC_W-1:0] cc_ev_killed;
  wire cc_ev_rate_limited;
  wire cc_ev_queue_full;
  wire cc_ev_check_failed;
  wire cc_ev_poisoned;

  // Order builder to transmit MAC
  wire ob_valid;
  wire [AMB_DATA_W-1:0] ob_data;
  wire [AMB_BE_W-1:0] ob_be;
  wire ob_last;
  wire [AMB_TS_W-1:0] ob_ts;

  // Transmit MAC status
  wire tx_ord_ready;
  wire tx_ord_done;
  wire tx_htx_busy;
  wire tx_ts_valid;
  wire tx_ev_sent;
  wire tx_ev_poisoned;
  wire tx_ev_host;

  assign init_done = lk_init_done & st_init_done & re_init_done;

  // Counter increments
  localparam integer INC_W = AMB_CNT_INC_W;

  wire [AMB_CNT_N*INC_W-1:0] cnt_inc;

  assign cnt_inc[AMB_CNT_RX_FRAMES*INC_W+:INC_W] = {1'b0, rxm_ev_frame};
  assign cnt_inc[AMB_CNT_RX_OK*INC_W+:INC_W] = {1'b0, rxm_ev_ok};
  assign cnt_inc[AMB_CNT_RX_PREAMBLE_ERR*INC_W+:INC_W] = {1'b0, rxm_ev_preamble_err};
  assign cnt_inc[AMB_CNT_RX_ABORT*INC_W+:INC_W] = {1'b0, rxm_ev_abort};
  assign cnt_inc[AMB_CNT_RX_RUNT*INC_W+:INC_W] = {1'b0, rxm_ev_runt};
  assign cnt_inc[AMB_CNT_RX_OVERSIZE*INC_W+:INC_W] = {1'b0, rxm_ev_oversize};
  assign cnt_inc[AMB_CNT_RX_FCS_ERR*INC_W+:INC_W] = {1'b0, rxm_ev_fcs_err};
  assign cnt_inc[AMB_CNT_RX_INIT_DROP*INC_W+:INC_W] = {1'b0, rxm_ev_init_drop};
  assign cnt_inc[AMB_CNT_RX_NOT_UDP*INC_W+:INC_W] = {1'b0, hp_ev_not_udp};
  assign cnt_inc[AMB_CNT_RX_IP_ERR*INC_W+:INC_W] = {1'b0, hp_ev_ip_err};
  assign cnt_inc[AMB_CNT_RX_IP_CSUM_ERR*INC_W+:INC_W] = {1'b0, hp_ev_ip_csum_err};
  assign cnt_inc[AMB_CNT_RX_NO_FEED*INC_W+:INC_W] = {1'b0, hp_ev_no_feed};
  assign cnt_inc[AMB_CNT_RX_TRUNCATED*INC_W+:INC_W] = {1'b0, hp_ev_truncated};
  assign cnt_inc[AMB_CNT_RX_PACKETS*INC_W+:INC_W] = {1'b0, hp_ev_packet};
  assign cnt_inc[AMB_CNT_SEQ_GAP*INC_W+:INC_W] = {1'b0, hp_ev_seq_gap};
  assign cnt_inc[AMB_CNT_SEQ_REPEAT*INC_W+:INC_W] = {1'b0, hp_ev_seq_repeat};
  assign cnt_inc[AMB_CNT_MSG_COUNT*INC_W+:INC_W] = {1'b0, fx_ev_msg};
  assign cnt_inc[AMB_CNT_MSG_MALFORMED*INC_W+:INC_W] = {1'b0, fx_ev_malformed};
  assign cnt_inc[AMB_CNT_MSG_UNKNOWN_TYPE*INC_W+:INC_W] = {1'b0, fx_ev_unknown_type};
  assign cnt_inc[AMB_CNT_MSG_NO_INSTR*INC_W+:INC_W] = {1'b0, lk_ev_no_instr};
  assign cnt_inc[AMB_CNT_FIRES*INC_W+:INC_W] = {1'b0, cc_ev_fire};
  assign cnt_inc[AMB_CNT_ORD_QUEUED*INC_W+:INC_W] = {1'b0, cc_ev_queued};
  assign cnt_inc[AMB_CNT_ORD_SENT*INC_W+:INC_W] = {1'b0, tx_ev_sent};
  assign cnt_inc[AMB_CNT_ORD_POISONED*INC_W+:INC_W] = {1'b0, cc_ev_poisoned} + {1'b0, tx_ev_poisoned};
  assign cnt_inc[AMB_CNT_ORD_KILLED*INC_W+:INC_W] = cc_ev_killed;
  assign cnt_inc[AMB_CNT_ORD_RATE_LIMITED*INC_W+:INC_W] = {1'b0, cc_ev_rate_limited};
  assign cnt_inc[AMB_CNT_ORD_QUEUE_FULL*INC_W+:INC_W] = {1'b0, cc_ev_queue_full};
  assign cnt_inc[AMB_CNT_ORD_CHECK_FAILED*INC_W+:INC_W] = {1'b0, cc_ev_check_failed};
  assign cnt_inc[AMB_CNT_TX_HOST_FRAMES*INC_W+:INC_W] = {1'b0, tx_ev_host};

  // Registers, counters and timestamps
  amb_regs u_regs (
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
      .init_done(init_done),
      .rg_max_frame(rg_max_frame),
      .rg_active_bank(rg_active_bank),
      .rg_now(rg_now),
      .rg_hash_seed0(rg_hash_seed0),
      .rg_hash_seed1(rg_hash_seed1),
      .rg_kill(rg_kill),
      .rg_rate_refill(rg_rate_refill),
      .rg_rate_burst(rg_rate_burst),
      .rg_rate_load(rg_rate_load),
      .rg_oid_load(rg_oid_load),
      .rg_oid_value(rg_oid_value),
      .rg_htx_send(rg_htx_send),
      .rg_htx_len(rg_htx_len),
      .cc_next_oid(cc_next_oid),
      .tx_htx_busy(tx_htx_busy),
      .rxm_frame_start(rxm_frame_start),
      .rxm_frame_bank(rxm_frame_bank),
      .cc_frame_retire(cc_frame_retire),
      .cc_frame_retire_bank(cc_frame_retire_bank),
      .cc_bank_busy(cc_bank_busy),
      .tx_ts_valid(tx_ts_valid),
      // The builder holds the order's receive timestamp from its handover to the next
      .tx_ts_rx(ob_ts),
      .cnt_inc(cnt_inc),
      .rg_tbl_wr(rg_tbl_wr),
      .rg_tbl_addr(rg_tbl_addr),
      .rg_tbl_wdata(rg_tbl_wdata),
      .rg_swap_pending(rg_swap_pending),
      .ta_busy(ta_busy),
      .ta_err(ta_err),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata)
  );

  // Table access
  amb_table_access #(
      .FEED_AW (FEED_AW),
      .INSTR_AW(INSTR_AW),
      .TMPL_AW (TMPL_AW)
  ) u_table_access (
      .clk(clk),
      .rst_n(rst_n_sync),
      .init_done(init_done),
      .rg_tbl_wr(rg_tbl_wr),
      .rg_tbl_addr(rg_tbl_addr),
      .rg_tbl_wdata(rg_tbl_wdata),
      .rg_active_bank(rg_active_bank),
      .rg_swap_pending(rg_swap_pending),
      .tx_htx_busy(tx_htx_busy),
      .ta_busy(ta_busy),
      .ta_err(ta_err),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .ta_hp_req(ta_hp_req),
      .ta_fx_req(ta_fx_req),
      .ta_lk_req(ta_lk_req),
      .ta_st_req(ta_st_req),
      .ta_re_req(ta_re_req),
      .ta_ob_req(ta_ob_req),
      .ta_tx_req(ta_tx_req),
      .hp_ta_ack(hp_ta_ack),
      .fx_ta_ack(fx_ta_ack),
      .lk_ta_ack(lk_ta_ack),
      .st_ta_ack(st_ta_ack),
      .re_ta_ack(re_ta_ack),
      .ob_ta_ack(ob_ta_ack),
      .tx_ta_ack(tx_ta_ack),
      .hp_ta_rdata(hp_ta_rdata),
      .fx_ta_rdata(fx_ta_rdata),
      .lk_ta_rdata(lk_ta_rdata),
      .st_ta_rdata(st_ta_rdata),
      .re_ta_rdata(re_ta_rdata),
      .ob_ta_rdata(ob_ta_rdata),
      .tx_ta_rdata(tx_ta_rdata)
  );

  // Receive MAC
  amb_rx_mac u_rx_mac (
      .clk(clk),
      .rst_n(rst_n_sync),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .rg_max_frame(rg_max_frame),
      .rg_active_bank(rg_active_bank),
      .rg_now(rg_now),
      .init_done(init_done),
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

  // Header parser
  amb_hdr_parser #(
      .FEED_AW(FEED_AW)
  ) u_hdr_parser (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .hp_valid(hp_valid),
      .hp_data(hp_data),
      .hp_be(hp_be),
      .hp_sop(hp_sop),
      .hp_eop(hp_eop),
      .hp_cut(hp_cut),
      .hp_match(hp_match),
      .hp_ctx_feed(hp_ctx_feed),
      .hp_ctx_bank(hp_ctx_bank),
      .hp_ctx_policy(hp_ctx_policy),
      .hp_ctx_ts(hp_ctx_ts),
      .hp_ctx_mult(hp_ctx_mult),
      .hp_ctx_keyspace(hp_ctx_keyspace),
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
      .hp_verdict_valid(hp_verdict_valid),
      .hp_verdict_pass(hp_verdict_pass),
      .hp_verdict_bank(hp_verdict_bank),
      .ta_hp_req(ta_hp_req),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .hp_ta_ack(hp_ta_ack),
      .hp_ta_rdata(hp_ta_rdata),
      .hp_ev_not_udp(hp_ev_not_udp),
      .hp_ev_ip_err(hp_ev_ip_err),
      .hp_ev_ip_csum_err(hp_ev_ip_csum_err),
      .hp_ev_no_feed(hp_ev_no_feed),
      .hp_ev_truncated(hp_ev_truncated),
      .hp_ev_packet(hp_ev_packet),
      .hp_ev_seq_gap(hp_ev_seq_gap),
      .hp_ev_seq_repeat(hp_ev_seq_repeat)
  );

  // Message field extractor
  amb_field_extract #(
      .FEED_AW(FEED_AW)
  ) u_field_extract (
      .clk(clk),
      .rst_n(rst_n_sync),
      .hp_valid(hp_valid),
      .hp_data(hp_data),
      .hp_be(hp_be),
      .hp_sop(hp_sop),
      .hp_eop(hp_eop),
      .hp_cut(hp_cut),
      .hp_match(hp_match),
      .hp_ctx_feed(hp_ctx_feed),
      .hp_ctx_bank(hp_ctx_bank),
      .hp_ctx_policy(hp_ctx_policy),
      .hp_ctx_ts(hp_ctx_ts),
      .hp_ctx_mult(hp_ctx_mult),
      .hp_ctx_keyspace(hp_ctx_keyspace),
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
      .hp_verdict_valid(hp_verdict_valid),
      .hp_verdict_pass(hp_verdict_pass),
      .hp_verdict_bank(hp_verdict_bank),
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
      .fx_verdict_valid(fx_verdict_valid),
      .fx_verdict_pass(fx_verdict_pass),
      .fx_verdict_bank(fx_verdict_bank),
      .ta_fx_req(ta_fx_req),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .fx_ta_ack(fx_ta_ack),
      .fx_ta_rdata(fx_ta_rdata),
      .fx_ev_msg(fx_ev_msg),
      .fx_ev_malformed(fx_ev_malformed),
      .fx_ev_unknown_type(fx_ev_unknown_type)
  );

  // Price scaler
  amb_price_scale #(
      .FEED_AW(FEED_AW)
  ) u_price_scale (
      .clk(clk),
      .rst_n(rst_n_sync),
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
      .fx_verdict_valid(fx_verdict_valid),
      .fx_verdict_pass(fx_verdict_pass),
      .fx_verdict_bank(fx_verdict_bank),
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

  // Instrument lookup
  amb_instr_lookup #(
      .INSTR_AW(INSTR_AW)
  ) u_instr_lookup (
      .clk(clk),
      .rst_n(rst_n_sync),
      .fx_key_valid(fx_key_valid),
      .fx_key_msg(fx_key_msg),
      .fx_key_value(fx_key_value),
      .fx_key_space(fx_key_space),
      .fx_key_bank(fx_key_bank),
      .rg_hash_seed0(rg_hash_seed0),
      .rg_hash_seed1(rg_hash_seed1),
      .lk_valid(lk_valid),
      .lk_msg(lk_msg),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
      .lk_bank(lk_bank),
      .lk_init_done(lk_init_done),
      .ta_lk_req(ta_lk_req),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .lk_ta_ack(lk_ta_ack),
      .lk_ta_rdata(lk_ta_rdata),
      .lk_ev_no_instr(lk_ev_no_instr)
  );

  // Instrument state
  amb_instr_state #(
      .FEED_AW (FEED_AW),
      .INSTR_AW(INSTR_AW)
  ) u_instr_state (
      .clk(clk),
      .rst_n(rst_n_sync),
      .lk_valid(lk_valid),
      .lk_msg(lk_msg),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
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
      .ps_verdict_bank(ps_verdict_bank),
      .st_valid(st_valid),
      .st_msg(st_msg),
      .st_hit(st_hit),
      .st_eval(st_eval),
      .st_index(st_index),
      .st_bid_px(st_bid_px),
      .st_bid_qty(st_bid_qty),
      .st_bid_valid(st_bid_valid),
      .st_ask_px(st_ask_px),
      .st_ask_qty(st_ask_qty),
      .st_ask_valid(st_ask_valid),
      .st_feed(st_feed),
      .st_bank(st_bank),
      .st_policy(st_policy),
      .st_ts(st_ts),
      .st_verdict_valid(st_verdict_valid),
      .st_verdict_pass(st_verdict_pass),
      .st_verdict_bank(st_verdict_bank),
      .st_init_done(st_init_done),
      .ta_st_req(ta_st_req),
      .ta_we(ta_we),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .st_ta_ack(st_ta_ack),
      .st_ta_rdata(st_ta_rdata)
  );

  // Rule engine
  amb_rule_engine #(
      .FEED_AW (FEED_AW),
      .INSTR_AW(INSTR_AW),
      .TMPL_AW (TMPL_AW)
  ) u_rule_engine (
      .clk(clk),
      .rst_n(rst_n_sync),
      .lk_valid(lk_valid),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
      .lk_bank(lk_bank),
      .st_valid(st_valid),
      .st_msg(st_msg),
      .st_hit(st_hit),
      .st_eval(st_eval),
      .st_index(st_index),
      .st_bid_px(st_bid_px),
      .st_bid_qty(st_bid_qty),
      .st_bid_valid(st_bid_valid),
      .st_ask_px(st_ask_px),
      .st_ask_qty(st_ask_qty),
      .st_ask_valid(st_ask_valid),
      .st_feed(st_feed),
      .st_bank(st_bank),
      .st_policy(st_policy),
      .st_ts(st_ts),
      .st_verdict_valid(st_verdict_valid),
      .st_verdict_pass(st_verdict_pass),
      .st_verdict_bank(st_verdict_bank),
      .re_fire_valid(re_fire_valid),
      .re_fire_sell(re_fire_sell),
      .re_fire_tmpl(re_fire_tmpl),
      .re_fire_bank(re_fire_bank),
      .re_fire_price(re_fire_price),
      .re_fire_qty(re_fire_qty),
      .re_fire_policy(re_fire_policy),
      .re_fire_ts(re_fire_ts),
      .re_verdict_valid(re_verdict_valid),
      .re_verdict_pass(re_verdict_pass),
      .re_verdict_bank(re_verdict_bank),
      .re_init_done(re_init_done),
      .ta_re_req(ta_re_req),
      .ta_we(ta_we),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .re_ta_ack(re_ta_ack),
      .re_ta_rdata(re_ta_rdata)
  );

  // Commit control
  amb_commit_ctrl #(
      .TMPL_AW(TMPL_AW)
  ) u_commit_ctrl (
      .clk(clk),
      .rst_n(rst_n_sync),
      .re_fire_valid(re_fire_valid),
      .re_fire_sell(re_fire_sell),
      .re_fire_tmpl(re_fire_tmpl),
      .re_fire_bank(re_fire_bank),
      .re_fire_price(re_fire_price),
      .re_fire_qty(re_fire_qty),
      .re_fire_policy(re_fire_policy),
      .re_fire_ts(re_fire_ts),
      .re_verdict_valid(re_verdict_valid),
      .re_verdict_pass(re_verdict_pass),
      .re_verdict_bank(re_verdict_bank),
      .rg_kill(rg_kill),
      .rg_rate_refill(rg_rate_refill),
      .rg_rate_burst(rg_rate_burst),
      .rg_rate_load(rg_rate_load),
      .rg_oid_load(rg_oid_load),
      .rg_oid_value(rg_oid_value),
      .cc_next_oid(cc_next_oid),
      .cc_ord_valid(cc_ord_valid),
      .tx_ord_ready(tx_ord_ready),
      .cc_ord_tmpl(cc_ord_tmpl),
      .cc_ord_bank(cc_ord_bank),
      .cc_ord_price(cc_ord_price),
      .cc_ord_qty(cc_ord_qty),
      .cc_ord_oid(cc_ord_oid),
      .cc_ord_ts(cc_ord_ts),
      .cc_inflight_known(cc_inflight_known),
      .cc_inflight_pass(cc_inflight_pass),
      .tx_ord_done(tx_ord_done),
      .cc_frame_retire(cc_frame_retire),
      .cc_frame_retire_bank(cc_frame_retire_bank),
      .cc_bank_busy(cc_bank_busy),
      .cc_ev_fire(cc_ev_fire),
      .cc_ev_queued(cc_ev_queued),
      .cc_ev_killed(cc_ev_killed),
      .cc_ev_rate_limited(cc_ev_rate_limited),
      .cc_ev_queue_full(cc_ev_queue_full),
      .cc_ev_check_failed(cc_ev_check_failed),
      .cc_ev_poisoned(cc_ev_poisoned)
  );

  // Order builder
  amb_order_builder #(
      .TMPL_AW(TMPL_AW)
  ) u_order_builder (
      .clk(clk),
      .rst_n(rst_n_sync),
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

  // Transmit MAC
  amb_tx_mac u_tx_mac (
      .clk(clk),
      .rst_n(rst_n_sync),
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
