// Amber order-entry engine top level.
// Messages are admitted into per-connection rings of the transmit buffer, the scheduler
// picks one frame at every frame boundary and the transmitter builds it on XGMII.
// Received frames are parsed, matched to a connection, committed into the receive buffer
// and delivered to the consumer. The connection unit holds every connection's TCP state
// and applies the events of both sides in one fixed order.
module amb_oe (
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
    msg_valid,
    msg_first,
    msg_ready,
    msg_data,
    msg_conn,
    msg_len,
    msg_tag,
    msg_spec,
    msg_group,
    msg_sum_valid,
    msg_sum,
    res_valid,
    res_group,
    res_commit,
    rep_valid,
    rep_ready,
    rep_conn,
    rep_tag,
    rep_reason,
    gate_rej_valid,
    gate_rej_session,
    gate_rej_tcp,
    gate_rej_seq,
    cons_valid,
    cons_ready,
    cons_conn,
    cons_data,
    cons_bytes,
    cons_last,
    cons_eos,
    irq
);

  `include "amb_defs.vh"
  `include "amb_oe_defs.vh"

  // Segment descriptor: first row, byte count and FIN flag
  localparam integer RSEG_DESC_W = AMB_OE_RXB_AW + AMB_OE_LEN_W + 1;
  localparam [AMB_FOFF_W-1:0] RX_MAX_FRAME = AMB_OE_MAX_FRAME_LIMIT[AMB_FOFF_W-1:0];

  input wire clk;
  input wire rst_n;

  // XGMII
  input wire [AMB_OE_DATA_W-1:0] xgmii_rxd;
  input wire [AMB_OE_BE_W-1:0] xgmii_rxc;
  output wire [AMB_OE_DATA_W-1:0] xgmii_txd;
  output wire [AMB_OE_BE_W-1:0] xgmii_txc;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AMB_OE_APB_AW-1:0] paddr;
  input wire [AMB_OE_APB_DW-1:0] pwdata;
  output wire [AMB_OE_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // Message, resolve and report ports
  input wire msg_valid;
  input wire msg_first;
  output wire msg_ready;
  input wire [AMB_OE_DATA_W-1:0] msg_data;
  input wire [AMB_OE_CONN_W-1:0] msg_conn;
  input wire [AMB_OE_LEN_W-1:0] msg_len;
  input wire [AMB_OE_TAG_W-1:0] msg_tag;
  input wire msg_spec;
  input wire [AMB_OE_GROUP_W-1:0] msg_group;
  input wire msg_sum_valid;
  input wire [AMB_OE_SUM_W-1:0] msg_sum;
  input wire res_valid;
  input wire [AMB_OE_GROUP_W-1:0] res_group;
  input wire res_commit;
  output wire rep_valid;
  input wire rep_ready;
  output wire [AMB_OE_CONN_W-1:0] rep_conn;
  output wire [AMB_OE_TAG_W-1:0] rep_tag;
  output wire [AMB_OE_REASON_W-1:0] rep_reason;

  // Risk gate rejects
  input wire gate_rej_valid;
  input wire [AMB_OE_GATE_SESSION_W-1:0] gate_rej_session;
  input wire gate_rej_tcp;
  input wire [AMB_OE_SEQ_W-1:0] gate_rej_seq;

  // Consumer port and interrupt
  output wire cons_valid;
  input wire cons_ready;
  output wire [AMB_OE_CONN_W-1:0] cons_conn;
  output wire [AMB_OE_DATA_W-1:0] cons_data;
  output wire [2:0] cons_bytes;
  output wire cons_last;
  output wire cons_eos;
  output wire irq;

  wire rst_n_sync;

  // Receive MAC
  wire rxm_valid;
  wire [AMB_OE_DATA_W-1:0] rxm_data;
  wire [AMB_OE_BE_W-1:0] rxm_be;
  wire rxm_sof;
  wire [AMB_FOFF_W-1:0] rxm_offset;
  wire rxm_verdict_valid;
  wire rxm_verdict_pass;
  wire rxm_ev_ok;
  wire rxm_ev_preamble_err;
  wire rxm_ev_abort;
  wire rxm_ev_runt;
  wire rxm_ev_oversize;
  wire rxm_ev_fcs_err;
  wire rxm_ev_init_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rxm_bank;
  wire [AMB_TS_W-1:0] rxm_ts;
  wire rxm_verdict_bank;
  wire rxm_frame_start;
  wire rxm_frame_bank;
  wire rxm_ev_frame;
  /* verilator lint_on UNUSEDSIGNAL */

  // Parser outputs
  wire prs_hdr_valid;
  wire [AMB_OE_CONN_W-1:0] prs_conn;
  wire [AMB_OE_SEQ_W-1:0] prs_seq;
  wire [AMB_OE_SEQ_W-1:0] prs_ack;
  wire [AMB_OE_FLAGS_W-1:0] prs_flags;
  wire [AMB_OE_WND_W-1:0] prs_wnd;
  wire prs_mss_valid;
  wire [AMB_OE_WND_W-1:0] prs_mss;
  wire [AMB_OE_LEN_W-1:0] prs_len;
  wire prs_pay_valid;
  wire [AMB_OE_DATA_W-1:0] prs_pay_data;
  wire prs_end_valid;
  wire prs_end_pass;
  wire prs_raw_valid;
  wire [AMB_OE_DATA_W-1:0] prs_raw_data;
  wire prs_raw_sof;
  wire prs_raw_end;
  wire prs_raw_keep;
  wire [1:0] prs_raw_kind;
  wire [AMB_OE_FLEN_W-1:0] prs_raw_len;
  wire prs_ev_ip_csum;
  wire prs_ev_tcp_csum;
  wire prs_ev_fragment;
  wire prs_ev_malformed;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMB_OE_BE_W-1:0] prs_pay_be;
  /* verilator lint_on UNUSEDSIGNAL */

  // Receive outputs
  wire rcv_ev_valid;
  wire [AMB_OE_CONN_W-1:0] rcv_ev_conn;
  wire [AMB_OE_SEQ_W-1:0] rcv_ev_seq;
  wire [AMB_OE_SEQ_W-1:0] rcv_ev_ack;
  wire [AMB_OE_FLAGS_W-1:0] rcv_ev_flags;
  wire [AMB_OE_WND_W-1:0] rcv_ev_wnd;
  wire rcv_ev_mss_valid;
  wire [AMB_OE_WND_W-1:0] rcv_ev_mss;
  wire [AMB_OE_LEN_W-1:0] rcv_ev_len;
  wire [AMB_OE_LEN_W-1:0] rcv_ev_taken;
  wire [1:0] rcv_ev_data;
  wire rcv_ev_fin;
  wire rcv_ev_drop;
  wire [AMB_OE_CONNS*AMB_OE_WND_W-1:0] rcv_wnd;
  wire rcv_wnd_open;
  wire [AMB_OE_CONN_W-1:0] rcv_wnd_open_conn;
  wire [AMB_OE_CONNS*(AMB_OE_RSEG_AW+1)-1:0] rcv_seg_tail;
  wire [AMB_OE_ROW_W-1:0] rcv_rxb_rdata;
  wire [RSEG_DESC_W-1:0] rcv_rseg_rdata;
  wire rcv_phase;
  wire rcv_ev_segments;
  wire rcv_ev_out_of_order;
  wire rcv_ev_duplicate;
  wire rcv_seg_busy;
  wire rcv_init_done;

  // Delivery outputs
  wire dlv_rxb_rd_en;
  wire [AMB_OE_RXB_AW-1:0] dlv_rxb_rd_row;
  wire dlv_rseg_rd_en;
  wire [AMB_OE_RSEG_AW-1:0] dlv_rseg_rd_idx;
  wire [AMB_OE_CONNS*(AMB_OE_RSEG_AW+1)-1:0] dlv_seg_head;
  wire [AMB_OE_CONNS*(AMB_OE_RXB_AW+1)-1:0] dlv_row_head;
  wire [AMB_OE_CONNS-1:0] dlv_conn_idle;

  // Admission outputs
  wire acc_hmsg_rd_en;
  wire [AMB_OE_HMSG_AW-1:0] acc_hmsg_rd_addr;
  wire acc_hmsg_taken;
  wire acc_hrep_valid;
  wire [AMB_OE_CONN_W-1:0] acc_hrep_conn;
  wire [AMB_OE_TAG_W-1:0] acc_hrep_tag;
  wire [AMB_OE_REASON_W-1:0] acc_hrep_reason;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] acc_snd_nxt;
  wire [AMB_OE_CONNS*AMB_OE_DPOS_W-1:0] acc_head;
  wire [AMB_OE_CONNS-1:0] acc_conn_idle;
  wire acc_adm_write;
  wire acc_adm_valid;
  wire [AMB_OE_CONN_W-1:0] acc_adm_conn;
  wire [AMB_OE_DPOS_W-1:0] acc_adm_desc;
  wire [AMB_OE_SEQ_W-1:0] acc_adm_seq;
  wire [AMB_OE_LEN_W-1:0] acc_adm_len;
  wire [AMB_OE_SUM_W-1:0] acc_adm_sum;
  wire [AMB_OE_TXB_AW-1:0] acc_adm_row;
  wire acc_adm_ready;
  wire acc_ready_valid;
  wire [AMB_OE_MDESC_AW-1:0] acc_ready_desc;
  wire acc_rewind_valid;
  wire [AMB_OE_CONN_W-1:0] acc_rewind_conn;
  wire [AMB_OE_SEQ_W-1:0] acc_rewind_seq;
  wire [AMB_OE_DPOS_W-1:0] acc_rewind_desc;
  wire [AMB_OE_CONNS-1:0] acc_rewind_wait;
  wire acc_reject_valid;
  wire [AMB_OE_CONN_W-1:0] acc_reject_conn;
  wire acc_look_valid;
  wire acc_look_found;
  wire [AMB_OE_DPOS_W-1:0] acc_look_desc;
  wire acc_find_valid;
  wire acc_find_found;
  wire [AMB_OE_DPOS_W-1:0] acc_find_desc;
  wire [AMB_OE_CONNS-1:0] acc_gate_hold;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] acc_gate_seq;
  wire [AMB_OE_CONNS-1:0] acc_group_open;
  wire acc_desc_valid;
  wire acc_desc_live;
  wire [AMB_OE_SEQ_W-1:0] acc_desc_seq;
  wire [AMB_OE_LEN_W-1:0] acc_desc_len;
  wire [AMB_OE_SUM_W-1:0] acc_desc_sum;
  wire [AMB_OE_TXB_AW-1:0] acc_desc_row;
  wire acc_desc_ready;
  wire acc_desc_sent;
  wire acc_txb_rvalid;
  wire [AMB_OE_ROW_W-1:0] acc_txb_rdata;
  wire acc_wire_hold;
  wire [AMB_OE_POISON_W-1:0] acc_wire_poison;
  wire acc_ev_drop_state;
  wire acc_ev_drop_length;
  wire acc_ev_drop_spec_busy;
  wire acc_ev_drop_desc;
  wire acc_ev_drop_buffer;
  wire acc_ev_cancelled;
  wire acc_ev_resolve_timeout;
  wire acc_ev_gate_reject;
  wire acc_ev_gate_ignored;
  wire acc_ev_underrun;
  wire acc_ev_sum_mismatch;

  // Connection outputs
  wire [AMB_OE_CONNS*AMB_OE_STATE_W-1:0] con_state;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] con_snd_una;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] con_snd_ptr;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] con_snd_max;
  wire [AMB_OE_CONNS*AMB_OE_WND_W-1:0] con_snd_wnd;
  wire [AMB_OE_CONNS*AMB_OE_DPOS_W-1:0] con_ptr_desc;
  wire con_look_valid;
  wire [AMB_OE_CONN_W-1:0] con_look_conn;
  wire [AMB_OE_DPOS_W-1:0] con_look_desc;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] con_rcv_nxt;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] con_irs;
  wire [AMB_OE_CONNS*AMB_OE_WND_W-1:0] con_peer_mss;
  wire [AMB_OE_CONNS*AMB_OE_LEN_W-1:0] con_send_limit;
  wire [AMB_OE_CONNS-1:0] con_due_syn;
  wire [AMB_OE_CONNS-1:0] con_due_fin;
  wire [AMB_OE_CONNS-1:0] con_due_rst;
  wire [AMB_OE_CONNS-1:0] con_due_ack;
  wire [AMB_OE_CONNS-1:0] con_due_dupack;
  wire [AMB_OE_CONNS-1:0] con_due_wupd;
  wire [AMB_OE_CONNS-1:0] con_due_probe;
  wire con_open_valid;
  wire [AMB_OE_CONN_W-1:0] con_open_conn;
  wire con_abort_valid;
  wire [AMB_OE_CONN_W-1:0] con_abort_conn;
  wire [AMB_OE_CONNS*AMB_OE_RETRY_W-1:0] con_retries;
  wire con_ev_rto;
  wire con_ev_fast_retransmit;
  wire con_ev_aborts;
  wire con_ev_rst_drop;
  wire con_ev_syn_drop;
  wire con_ev_ack_unsent;
  wire con_ev_dup_acks;
  wire con_irq_state;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] con_fin_seq;
  wire [AMB_OE_CONNS*AMB_OE_TIMER_W-1:0] con_timer;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AMB_OE_CONNS*AMB_OE_TIMER_W-1:0] con_rto;
  wire [AMB_OE_CONNS-1:0] con_persist;

  // Scheduler outputs
  wire sch_frm_valid;
  wire [AMB_OE_KIND_W-1:0] sch_frm_kind;
  wire [AMB_OE_CONN_W-1:0] sch_frm_conn;
  wire [AMB_OE_SEQ_W-1:0] sch_frm_seq;
  wire [AMB_OE_SEQ_W-1:0] sch_frm_ack;
  wire [AMB_OE_WND_W-1:0] sch_frm_wnd;
  wire [AMB_OE_FLAGS_W-1:0] sch_frm_flags;
  wire [AMB_OE_MDESC_AW-1:0] sch_frm_desc;
  wire [AMB_OE_LEN_W-1:0] sch_frm_len;
  wire [AMB_OE_SUM_W-1:0] sch_frm_sum;
  wire [AMB_OE_TXB_AW-1:0] sch_frm_row;
  wire sch_frm_first;
  wire sch_desc_rd;
  wire [AMB_OE_MDESC_AW-1:0] sch_desc_idx;
  wire sch_find_valid;
  wire [AMB_OE_CONN_W-1:0] sch_find_conn;
  wire [AMB_OE_DPOS_W-1:0] sch_find_desc;
  wire sch_ev_valid;
  wire [AMB_OE_CONN_W-1:0] sch_ev_conn;
  wire [AMB_OE_KIND_W-1:0] sch_ev_kind;
  wire [AMB_OE_SEQ_W-1:0] sch_ev_seq;
  wire [AMB_OE_LEN_W-1:0] sch_ev_len;
  wire [AMB_OE_DPOS_W-1:0] sch_ev_desc;
  wire sch_ev_skip;
  wire sch_ev_jump;
  wire [AMB_OE_DPOS_W-1:0] sch_ev_to;

  // Transmitter outputs
  wire otx_idle;
  wire otx_txb_rd;
  wire [AMB_OE_TXB_AW-1:0] otx_txb_row;
  wire otx_wire_valid;
  wire [AMB_OE_MDESC_AW-1:0] otx_wire_desc;
  wire otx_raw_pop;
  wire otx_end_valid;
  wire [AMB_OE_CONN_W-1:0] otx_end_conn;
  wire [AMB_OE_KIND_W-1:0] otx_end_kind;
  wire [AMB_OE_MDESC_AW-1:0] otx_end_desc;
  wire [AMB_OE_SEQ_W-1:0] otx_end_seq;
  wire [AMB_OE_POISON_W-1:0] otx_end_poison;
  wire otx_end_first;
  wire otx_timeout_valid;
  wire [AMB_OE_MDESC_AW-1:0] otx_timeout_desc;
  wire otx_ev_frames;
  wire otx_ev_data;
  wire otx_ev_resend;
  wire otx_ev_control;
  wire otx_ev_raw;
  wire otx_ev_poisoned;

  // Host register outputs
  wire or_init_done;
  wire or_gate_enable;
  wire [AMB_OE_LEN_W-1:0] or_max_frame;
  wire [AMB_OE_LEN_W-1:0] or_mss;
  wire or_tick;
  wire [AMB_OE_TIMER_W-1:0] or_rto_init;
  wire [AMB_OE_TIMER_W-1:0] or_rto_max;
  wire [AMB_OE_RETRY_W-1:0] or_retry_limit;
  wire [AMB_OE_TIMER_W-1:0] or_persist_time;
  wire [AMB_OE_TIMER_W-1:0] or_time_wait;
  wire [AMB_OE_GATE_WINDOW_W-1:0] or_gate_window;
  wire [AMB_OE_WAIT_W-1:0] or_wait_bound;
  wire [AMB_OE_MAC_W-1:0] or_local_mac;
  wire [AMB_OE_IP_W-1:0] or_local_ip;
  wire [AMB_OE_CONNS*AMB_OE_IP_W-1:0] or_peer_ip;
  wire [AMB_OE_CONNS*AMB_OE_PORT_W-1:0] or_peer_port;
  wire [AMB_OE_CONNS*AMB_OE_PORT_W-1:0] or_local_port;
  wire [AMB_OE_CONNS*AMB_OE_MAC_W-1:0] or_peer_mac;
  wire [AMB_OE_CONNS-1:0] or_vlan_en;
  wire [AMB_OE_CONNS*AMB_OE_TCI_W-1:0] or_tci;
  wire [AMB_OE_CONNS*AMB_OE_GATE_SESSION_W-1:0] or_session;
  wire [AMB_OE_CONNS*AMB_OE_SEQ_W-1:0] or_iss;
  wire [AMB_OE_CONNS*AMB_OE_TXB_AW-1:0] or_txb_base;
  wire [AMB_OE_CONNS*AMB_OE_LOG2_W-1:0] or_txb_log2;
  wire [AMB_OE_CONNS*AMB_OE_MDESC_AW-1:0] or_mdesc_base;
  wire [AMB_OE_CONNS*AMB_OE_LOG2_W-1:0] or_mdesc_log2;
  wire [AMB_OE_CONNS*AMB_OE_RXB_AW-1:0] or_rxb_base;
  wire [AMB_OE_CONNS*AMB_OE_LOG2_W-1:0] or_rxb_log2;
  wire [AMB_OE_CONNS*AMB_OE_RSEG_AW-1:0] or_rseg_base;
  wire [AMB_OE_CONNS*AMB_OE_LOG2_W-1:0] or_rseg_log2;
  wire or_cmd_valid;
  wire [AMB_OE_CMD_W-1:0] or_cmd;
  wire [AMB_OE_CONN_W-1:0] or_cmd_conn;
  wire or_hmsg_valid;
  wire [AMB_OE_CONN_W-1:0] or_hmsg_conn;
  wire [AMB_OE_LEN_W-1:0] or_hmsg_len;
  wire [AMB_OE_TAG_W-1:0] or_hmsg_tag;
  wire [AMB_OE_DATA_W-1:0] or_hmsg_rdata;
  wire or_raw_pending;
  wire [AMB_OE_FLEN_W-1:0] or_raw_len;
  wire [AMB_OE_DATA_W-1:0] or_raw_rdata;

  // Reset synchronizer
  amb_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // Receive MAC, reused. Frames up to the largest tagged frame are taken whatever the
  // transmit MAX_FRAME, and its timestamps are not used.
  amb_rx_mac u_rx_mac (
      .clk(clk),
      .rst_n(rst_n_sync),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .rg_max_frame(RX_MAX_FRAME),
      .rg_active_bank(1'b0),
      .rg_now({AMB_TS_W{1'b0}}),
      .init_done(or_init_done),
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
  amb_oe_parser u_parser (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rxm_valid(rxm_valid),
      .rxm_data(rxm_data),
      .rxm_be(rxm_be),
      .rxm_sof(rxm_sof),
      .rxm_offset(rxm_offset),
      .rxm_verdict_valid(rxm_verdict_valid),
      .rxm_verdict_pass(rxm_verdict_pass),
      .con_state(con_state),
      .or_peer_ip(or_peer_ip),
      .or_peer_port(or_peer_port),
      .or_local_port(or_local_port),
      .prs_hdr_valid(prs_hdr_valid),
      .prs_conn(prs_conn),
      .prs_seq(prs_seq),
      .prs_ack(prs_ack),
      .prs_flags(prs_flags),
      .prs_wnd(prs_wnd),
      .prs_mss_valid(prs_mss_valid),
      .prs_mss(prs_mss),
      .prs_len(prs_len),
      .prs_pay_valid(prs_pay_valid),
      .prs_pay_data(prs_pay_data),
      .prs_pay_be(prs_pay_be),
      .prs_end_valid(prs_end_valid),
      .prs_end_pass(prs_end_pass),
      .prs_raw_valid(prs_raw_valid),
      .prs_raw_data(prs_raw_data),
      .prs_raw_sof(prs_raw_sof),
      .prs_raw_end(prs_raw_end),
      .prs_raw_keep(prs_raw_keep),
      .prs_raw_kind(prs_raw_kind),
      .prs_raw_len(prs_raw_len),
      .prs_ev_ip_csum(prs_ev_ip_csum),
      .prs_ev_tcp_csum(prs_ev_tcp_csum),
      .prs_ev_fragment(prs_ev_fragment),
      .prs_ev_malformed(prs_ev_malformed)
  );

  // Receive
  amb_oe_receive u_receive (
      .clk(clk),
      .rst_n(rst_n_sync),
      .prs_hdr_valid(prs_hdr_valid),
      .prs_conn(prs_conn),
      .prs_seq(prs_seq),
      .prs_ack(prs_ack),
      .prs_flags(prs_flags),
      .prs_wnd(prs_wnd),
      .prs_mss_valid(prs_mss_valid),
      .prs_mss(prs_mss),
      .prs_len(prs_len),
      .prs_pay_valid(prs_pay_valid),
      .prs_pay_data(prs_pay_data),
      .prs_end_valid(prs_end_valid),
      .prs_end_pass(prs_end_pass),
      .con_state(con_state),
      .con_rcv_nxt(con_rcv_nxt),
      .con_snd_max(con_snd_max),
      .con_send_limit(con_send_limit),
      .or_rxb_base(or_rxb_base),
      .or_rxb_log2(or_rxb_log2),
      .or_rseg_base(or_rseg_base),
      .or_rseg_log2(or_rseg_log2),
      .dlv_row_head(dlv_row_head),
      .dlv_seg_head(dlv_seg_head),
      .dlv_rxb_rd_en(dlv_rxb_rd_en),
      .dlv_rxb_rd_row(dlv_rxb_rd_row),
      .dlv_rseg_rd_en(dlv_rseg_rd_en),
      .dlv_rseg_rd_idx(dlv_rseg_rd_idx),
      .rcv_ev_valid(rcv_ev_valid),
      .rcv_ev_conn(rcv_ev_conn),
      .rcv_ev_seq(rcv_ev_seq),
      .rcv_ev_ack(rcv_ev_ack),
      .rcv_ev_flags(rcv_ev_flags),
      .rcv_ev_wnd(rcv_ev_wnd),
      .rcv_ev_mss_valid(rcv_ev_mss_valid),
      .rcv_ev_mss(rcv_ev_mss),
      .rcv_ev_len(rcv_ev_len),
      .rcv_ev_taken(rcv_ev_taken),
      .rcv_ev_data(rcv_ev_data),
      .rcv_ev_fin(rcv_ev_fin),
      .rcv_ev_drop(rcv_ev_drop),
      .rcv_wnd(rcv_wnd),
      .rcv_wnd_open(rcv_wnd_open),
      .rcv_wnd_open_conn(rcv_wnd_open_conn),
      .rcv_seg_tail(rcv_seg_tail),
      .rcv_rxb_rdata(rcv_rxb_rdata),
      .rcv_rseg_rdata(rcv_rseg_rdata),
      .rcv_phase(rcv_phase),
      .rcv_ev_segments(rcv_ev_segments),
      .rcv_ev_out_of_order(rcv_ev_out_of_order),
      .rcv_ev_duplicate(rcv_ev_duplicate),
      .rcv_seg_busy(rcv_seg_busy),
      .rcv_init_done(rcv_init_done)
  );

  // Delivery to the consumer
  amb_oe_deliver u_deliver (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rcv_seg_tail(rcv_seg_tail),
      .rcv_rxb_rdata(rcv_rxb_rdata),
      .rcv_rseg_rdata(rcv_rseg_rdata),
      .rcv_phase(rcv_phase),
      .rcv_seg_busy(rcv_seg_busy),
      .rcv_ev_conn(rcv_ev_conn),
      .or_rxb_log2(or_rxb_log2),
      .or_rseg_base(or_rseg_base),
      .or_rseg_log2(or_rseg_log2),
      .cons_ready(cons_ready),
      .cons_valid(cons_valid),
      .cons_conn(cons_conn),
      .cons_data(cons_data),
      .cons_bytes(cons_bytes),
      .cons_last(cons_last),
      .cons_eos(cons_eos),
      .dlv_rxb_rd_en(dlv_rxb_rd_en),
      .dlv_rxb_rd_row(dlv_rxb_rd_row),
      .dlv_rseg_rd_en(dlv_rseg_rd_en),
      .dlv_rseg_rd_idx(dlv_rseg_rd_idx),
      .dlv_seg_head(dlv_seg_head),
      .dlv_row_head(dlv_row_head),
      .dlv_conn_idle(dlv_conn_idle)
  );

  // Message admission, descriptors and reports
  amb_oe_accept u_accept (
      .clk(clk),
      .rst_n(rst_n_sync),
      .msg_valid(msg_valid),
      .msg_first(msg_first),
      .msg_ready(msg_ready),
      .msg_data(msg_data),
      .msg_conn(msg_conn),
      .msg_len(msg_len),
      .msg_tag(msg_tag),
      .msg_spec(msg_spec),
      .msg_group(msg_group),
      .msg_sum_valid(msg_sum_valid),
      .msg_sum(msg_sum),
      .res_valid(res_valid),
      .res_group(res_group),
      .res_commit(res_commit),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_conn(rep_conn),
      .rep_tag(rep_tag),
      .rep_reason(rep_reason),
      .gate_rej_valid(gate_rej_valid),
      .gate_rej_session(gate_rej_session),
      .gate_rej_tcp(gate_rej_tcp),
      .gate_rej_seq(gate_rej_seq),
      .or_init_done(or_init_done),
      .or_gate_enable(or_gate_enable),
      .or_gate_window(or_gate_window),
      .or_session(or_session),
      .or_iss(or_iss),
      .or_txb_base(or_txb_base),
      .or_txb_log2(or_txb_log2),
      .or_mdesc_base(or_mdesc_base),
      .or_mdesc_log2(or_mdesc_log2),
      .or_hmsg_valid(or_hmsg_valid),
      .or_hmsg_conn(or_hmsg_conn),
      .or_hmsg_len(or_hmsg_len),
      .or_hmsg_tag(or_hmsg_tag),
      .or_hmsg_rdata(or_hmsg_rdata),
      .acc_hmsg_rd_en(acc_hmsg_rd_en),
      .acc_hmsg_rd_addr(acc_hmsg_rd_addr),
      .acc_hmsg_taken(acc_hmsg_taken),
      .acc_hrep_valid(acc_hrep_valid),
      .acc_hrep_conn(acc_hrep_conn),
      .acc_hrep_tag(acc_hrep_tag),
      .acc_hrep_reason(acc_hrep_reason),
      .con_state(con_state),
      .con_send_limit(con_send_limit),
      .con_snd_una(con_snd_una),
      .con_open_valid(con_open_valid),
      .con_open_conn(con_open_conn),
      .con_abort_valid(con_abort_valid),
      .con_abort_conn(con_abort_conn),
      .con_look_valid(con_look_valid),
      .con_look_conn(con_look_conn),
      .con_look_desc(con_look_desc),
      .acc_snd_nxt(acc_snd_nxt),
      .acc_head(acc_head),
      .acc_conn_idle(acc_conn_idle),
      .acc_adm_write(acc_adm_write),
      .acc_adm_valid(acc_adm_valid),
      .acc_adm_conn(acc_adm_conn),
      .acc_adm_desc(acc_adm_desc),
      .acc_adm_seq(acc_adm_seq),
      .acc_adm_len(acc_adm_len),
      .acc_adm_sum(acc_adm_sum),
      .acc_adm_row(acc_adm_row),
      .acc_adm_ready(acc_adm_ready),
      .acc_ready_valid(acc_ready_valid),
      .acc_ready_desc(acc_ready_desc),
      .acc_rewind_valid(acc_rewind_valid),
      .acc_rewind_conn(acc_rewind_conn),
      .acc_rewind_seq(acc_rewind_seq),
      .acc_rewind_desc(acc_rewind_desc),
      .acc_rewind_wait(acc_rewind_wait),
      .acc_reject_valid(acc_reject_valid),
      .acc_reject_conn(acc_reject_conn),
      .acc_look_valid(acc_look_valid),
      .acc_look_found(acc_look_found),
      .acc_look_desc(acc_look_desc),
      .sch_find_valid(sch_find_valid),
      .sch_find_conn(sch_find_conn),
      .sch_find_desc(sch_find_desc),
      .acc_find_valid(acc_find_valid),
      .acc_find_found(acc_find_found),
      .acc_find_desc(acc_find_desc),
      .acc_gate_hold(acc_gate_hold),
      .acc_gate_seq(acc_gate_seq),
      .acc_group_open(acc_group_open),
      .sch_desc_rd(sch_desc_rd),
      .sch_desc_idx(sch_desc_idx),
      .acc_desc_valid(acc_desc_valid),
      .acc_desc_live(acc_desc_live),
      .acc_desc_seq(acc_desc_seq),
      .acc_desc_len(acc_desc_len),
      .acc_desc_sum(acc_desc_sum),
      .acc_desc_row(acc_desc_row),
      .acc_desc_ready(acc_desc_ready),
      .acc_desc_sent(acc_desc_sent),
      .otx_txb_rd(otx_txb_rd),
      .otx_txb_row(otx_txb_row),
      .acc_txb_rvalid(acc_txb_rvalid),
      .acc_txb_rdata(acc_txb_rdata),
      .otx_wire_valid(otx_wire_valid),
      .otx_wire_desc(otx_wire_desc),
      .acc_wire_hold(acc_wire_hold),
      .acc_wire_poison(acc_wire_poison),
      .otx_end_valid(otx_end_valid),
      .otx_end_conn(otx_end_conn),
      .otx_end_kind(otx_end_kind),
      .otx_end_desc(otx_end_desc),
      .otx_end_seq(otx_end_seq),
      .otx_end_poison(otx_end_poison),
      .otx_end_first(otx_end_first),
      .otx_timeout_valid(otx_timeout_valid),
      .otx_timeout_desc(otx_timeout_desc),
      .acc_ev_drop_state(acc_ev_drop_state),
      .acc_ev_drop_length(acc_ev_drop_length),
      .acc_ev_drop_spec_busy(acc_ev_drop_spec_busy),
      .acc_ev_drop_desc(acc_ev_drop_desc),
      .acc_ev_drop_buffer(acc_ev_drop_buffer),
      .acc_ev_cancelled(acc_ev_cancelled),
      .acc_ev_resolve_timeout(acc_ev_resolve_timeout),
      .acc_ev_gate_reject(acc_ev_gate_reject),
      .acc_ev_gate_ignored(acc_ev_gate_ignored),
      .acc_ev_underrun(acc_ev_underrun),
      .acc_ev_sum_mismatch(acc_ev_sum_mismatch)
  );

  // Connection state
  amb_oe_conn u_conn (
      .clk(clk),
      .rst_n(rst_n_sync),
      .or_tick(or_tick),
      .or_rto_init(or_rto_init),
      .or_rto_max(or_rto_max),
      .or_retry_limit(or_retry_limit),
      .or_persist_time(or_persist_time),
      .or_time_wait(or_time_wait),
      .or_iss(or_iss),
      .or_mdesc_log2(or_mdesc_log2),
      .or_cmd_valid(or_cmd_valid),
      .or_cmd(or_cmd),
      .or_cmd_conn(or_cmd_conn),
      .acc_snd_nxt(acc_snd_nxt),
      .acc_head(acc_head),
      .acc_rewind_valid(acc_rewind_valid),
      .acc_rewind_conn(acc_rewind_conn),
      .acc_rewind_seq(acc_rewind_seq),
      .acc_rewind_desc(acc_rewind_desc),
      .acc_rewind_wait(acc_rewind_wait),
      .acc_reject_valid(acc_reject_valid),
      .acc_reject_conn(acc_reject_conn),
      .acc_adm_write(acc_adm_write),
      .acc_adm_conn(acc_adm_conn),
      .acc_adm_desc(acc_adm_desc),
      .acc_adm_seq(acc_adm_seq),
      .acc_adm_len(acc_adm_len),
      .acc_look_valid(acc_look_valid),
      .acc_look_found(acc_look_found),
      .acc_look_desc(acc_look_desc),
      .rcv_ev_valid(rcv_ev_valid),
      .rcv_ev_conn(rcv_ev_conn),
      .rcv_ev_seq(rcv_ev_seq),
      .rcv_ev_ack(rcv_ev_ack),
      .rcv_ev_flags(rcv_ev_flags),
      .rcv_ev_wnd(rcv_ev_wnd),
      .rcv_ev_mss_valid(rcv_ev_mss_valid),
      .rcv_ev_mss(rcv_ev_mss),
      .rcv_ev_len(rcv_ev_len),
      .rcv_ev_taken(rcv_ev_taken),
      .rcv_ev_data(rcv_ev_data),
      .rcv_ev_fin(rcv_ev_fin),
      .rcv_ev_drop(rcv_ev_drop),
      .rcv_wnd_open(rcv_wnd_open),
      .rcv_wnd_open_conn(rcv_wnd_open_conn),
      .sch_ev_valid(sch_ev_valid),
      .sch_ev_conn(sch_ev_conn),
      .sch_ev_kind(sch_ev_kind),
      .sch_ev_seq(sch_ev_seq),
      .sch_ev_len(sch_ev_len),
      .sch_ev_desc(sch_ev_desc),
      .sch_ev_skip(sch_ev_skip),
      .sch_ev_jump(sch_ev_jump),
      .sch_ev_to(sch_ev_to),
      .otx_end_valid(otx_end_valid),
      .otx_end_conn(otx_end_conn),
      .otx_end_kind(otx_end_kind),
      .otx_end_desc(otx_end_desc),
      .otx_end_seq(otx_end_seq),
      .otx_end_poison(otx_end_poison),
      .con_state(con_state),
      .con_snd_una(con_snd_una),
      .con_snd_ptr(con_snd_ptr),
      .con_snd_max(con_snd_max),
      .con_snd_wnd(con_snd_wnd),
      .con_ptr_desc(con_ptr_desc),
      .con_look_valid(con_look_valid),
      .con_look_conn(con_look_conn),
      .con_look_desc(con_look_desc),
      .con_rcv_nxt(con_rcv_nxt),
      .con_irs(con_irs),
      .con_peer_mss(con_peer_mss),
      .con_send_limit(con_send_limit),
      .con_fin_seq(con_fin_seq),
      .con_due_syn(con_due_syn),
      .con_due_fin(con_due_fin),
      .con_due_rst(con_due_rst),
      .con_due_ack(con_due_ack),
      .con_due_dupack(con_due_dupack),
      .con_due_wupd(con_due_wupd),
      .con_due_probe(con_due_probe),
      .con_open_valid(con_open_valid),
      .con_open_conn(con_open_conn),
      .con_abort_valid(con_abort_valid),
      .con_abort_conn(con_abort_conn),
      .con_timer(con_timer),
      .con_persist(con_persist),
      .con_retries(con_retries),
      .con_rto(con_rto),
      .con_ev_rto(con_ev_rto),
      .con_ev_fast_retransmit(con_ev_fast_retransmit),
      .con_ev_aborts(con_ev_aborts),
      .con_ev_rst_drop(con_ev_rst_drop),
      .con_ev_syn_drop(con_ev_syn_drop),
      .con_ev_ack_unsent(con_ev_ack_unsent),
      .con_ev_dup_acks(con_ev_dup_acks),
      .con_irq_state(con_irq_state)
  );

  // Frame choice
  amb_oe_sched u_sched (
      .clk(clk),
      .rst_n(rst_n_sync),
      .otx_idle(otx_idle),
      .or_wait_bound(or_wait_bound),
      .or_raw_pending(or_raw_pending),
      .or_raw_len(or_raw_len),
      .con_state(con_state),
      .con_snd_una(con_snd_una),
      .con_snd_ptr(con_snd_ptr),
      .con_snd_max(con_snd_max),
      .con_snd_wnd(con_snd_wnd),
      .con_ptr_desc(con_ptr_desc),
      .con_rcv_nxt(con_rcv_nxt),
      .con_due_syn(con_due_syn),
      .con_due_fin(con_due_fin),
      .con_due_rst(con_due_rst),
      .con_due_ack(con_due_ack),
      .con_due_dupack(con_due_dupack),
      .con_due_wupd(con_due_wupd),
      .con_due_probe(con_due_probe),
      .con_persist(con_persist),
      .acc_snd_nxt(acc_snd_nxt),
      .acc_group_open(acc_group_open),
      .rcv_wnd(rcv_wnd),
      .acc_adm_valid(acc_adm_valid),
      .acc_adm_conn(acc_adm_conn),
      .acc_adm_desc(acc_adm_desc),
      .acc_adm_seq(acc_adm_seq),
      .acc_adm_len(acc_adm_len),
      .acc_adm_sum(acc_adm_sum),
      .acc_adm_row(acc_adm_row),
      .acc_adm_ready(acc_adm_ready),
      .acc_ready_valid(acc_ready_valid),
      .acc_ready_desc(acc_ready_desc),
      .acc_rewind_valid(acc_rewind_valid),
      .acc_rewind_conn(acc_rewind_conn),
      .acc_rewind_wait(acc_rewind_wait),
      .acc_gate_hold(acc_gate_hold),
      .acc_gate_seq(acc_gate_seq),
      .acc_desc_valid(acc_desc_valid),
      .acc_desc_live(acc_desc_live),
      .acc_desc_seq(acc_desc_seq),
      .acc_desc_len(acc_desc_len),
      .acc_desc_sum(acc_desc_sum),
      .acc_desc_row(acc_desc_row),
      .acc_desc_ready(acc_desc_ready),
      .acc_desc_sent(acc_desc_sent),
      .acc_find_valid(acc_find_valid),
      .acc_find_found(acc_find_found),
      .acc_find_desc(acc_find_desc),
      .sch_frm_valid(sch_frm_valid),
      .sch_frm_kind(sch_frm_kind),
      .sch_frm_conn(sch_frm_conn),
      .sch_frm_seq(sch_frm_seq),
      .sch_frm_ack(sch_frm_ack),
      .sch_frm_wnd(sch_frm_wnd),
      .sch_frm_flags(sch_frm_flags),
      .sch_frm_desc(sch_frm_desc),
      .sch_frm_len(sch_frm_len),
      .sch_frm_sum(sch_frm_sum),
      .sch_frm_row(sch_frm_row),
      .sch_frm_first(sch_frm_first),
      .sch_desc_rd(sch_desc_rd),
      .sch_desc_idx(sch_desc_idx),
      .sch_find_valid(sch_find_valid),
      .sch_find_conn(sch_find_conn),
      .sch_find_desc(sch_find_desc),
      .sch_ev_valid(sch_ev_valid),
      .sch_ev_conn(sch_ev_conn),
      .sch_ev_kind(sch_ev_kind),
      .sch_ev_seq(sch_ev_seq),
      .sch_ev_len(sch_ev_len),
      .sch_ev_desc(sch_ev_desc),
      .sch_ev_skip(sch_ev_skip),
      .sch_ev_jump(sch_ev_jump),
      .sch_ev_to(sch_ev_to)
  );

  // Transmitter
  amb_oe_tx u_tx (
      .clk(clk),
      .rst_n(rst_n_sync),
      .or_max_frame(or_max_frame),
      .or_mss(or_mss),
      .or_local_mac(or_local_mac),
      .or_local_ip(or_local_ip),
      .or_peer_ip(or_peer_ip),
      .or_peer_port(or_peer_port),
      .or_local_port(or_local_port),
      .or_peer_mac(or_peer_mac),
      .or_vlan_en(or_vlan_en),
      .or_tci(or_tci),
      .or_txb_log2(or_txb_log2),
      .or_raw_len(or_raw_len),
      .or_raw_rdata(or_raw_rdata),
      .sch_frm_valid(sch_frm_valid),
      .sch_frm_kind(sch_frm_kind),
      .sch_frm_conn(sch_frm_conn),
      .sch_frm_seq(sch_frm_seq),
      .sch_frm_ack(sch_frm_ack),
      .sch_frm_wnd(sch_frm_wnd),
      .sch_frm_flags(sch_frm_flags),
      .sch_frm_desc(sch_frm_desc),
      .sch_frm_len(sch_frm_len),
      .sch_frm_sum(sch_frm_sum),
      .sch_frm_row(sch_frm_row),
      .sch_frm_first(sch_frm_first),
      .acc_txb_rvalid(acc_txb_rvalid),
      .acc_txb_rdata(acc_txb_rdata),
      .acc_wire_hold(acc_wire_hold),
      .acc_wire_poison(acc_wire_poison),
      .con_abort_valid(con_abort_valid),
      .con_abort_conn(con_abort_conn),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc),
      .otx_idle(otx_idle),
      .otx_txb_rd(otx_txb_rd),
      .otx_txb_row(otx_txb_row),
      .otx_wire_valid(otx_wire_valid),
      .otx_wire_desc(otx_wire_desc),
      .otx_raw_pop(otx_raw_pop),
      .otx_end_valid(otx_end_valid),
      .otx_end_conn(otx_end_conn),
      .otx_end_kind(otx_end_kind),
      .otx_end_desc(otx_end_desc),
      .otx_end_seq(otx_end_seq),
      .otx_end_poison(otx_end_poison),
      .otx_end_first(otx_end_first),
      .otx_timeout_valid(otx_timeout_valid),
      .otx_timeout_desc(otx_timeout_desc),
      .otx_ev_frames(otx_ev_frames),
      .otx_ev_data(otx_ev_data),
      .otx_ev_resend(otx_ev_resend),
      .otx_ev_control(otx_ev_control),
      .otx_ev_raw(otx_ev_raw),
      .otx_ev_poisoned(otx_ev_poisoned)
  );

  // Host registers
  amb_oe_regs u_regs (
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
      .irq(irq),
      // amb_oe_accept has nothing to wait for at start-up
      .acc_init_done(1'b1),
      .rcv_init_done(rcv_init_done),
      .or_init_done(or_init_done),
      .or_gate_enable(or_gate_enable),
      .or_max_frame(or_max_frame),
      .or_mss(or_mss),
      .or_tick(or_tick),
      .or_rto_init(or_rto_init),
      .or_rto_max(or_rto_max),
      .or_retry_limit(or_retry_limit),
      .or_persist_time(or_persist_time),
      .or_time_wait(or_time_wait),
      .or_gate_window(or_gate_window),
      .or_wait_bound(or_wait_bound),
      .or_local_mac(or_local_mac),
      .or_local_ip(or_local_ip),
      .or_peer_ip(or_peer_ip),
      .or_peer_port(or_peer_port),
      .or_local_port(or_local_port),
      .or_peer_mac(or_peer_mac),
      .or_vlan_en(or_vlan_en),
      .or_tci(or_tci),
      .or_session(or_session),
      .or_iss(or_iss),
      .or_txb_base(or_txb_base),
      .or_txb_log2(or_txb_log2),
      .or_mdesc_base(or_mdesc_base),
      .or_mdesc_log2(or_mdesc_log2),
      .or_rxb_base(or_rxb_base),
      .or_rxb_log2(or_rxb_log2),
      .or_rseg_base(or_rseg_base),
      .or_rseg_log2(or_rseg_log2),
      .or_cmd_valid(or_cmd_valid),
      .or_cmd(or_cmd),
      .or_cmd_conn(or_cmd_conn),
      .con_state(con_state),
      .acc_conn_idle(acc_conn_idle),
      .dlv_conn_idle(dlv_conn_idle),
      .con_snd_una(con_snd_una),
      .con_snd_ptr(con_snd_ptr),
      .con_snd_max(con_snd_max),
      .acc_snd_nxt(acc_snd_nxt),
      .con_snd_wnd(con_snd_wnd),
      .con_rcv_nxt(con_rcv_nxt),
      .rcv_wnd(rcv_wnd),
      .con_irs(con_irs),
      .con_peer_mss(con_peer_mss),
      // LIVE word 10 is the connection's timeout, not the running count
      .con_timer(con_rto),
      .con_retries(con_retries),
      .con_irq_state(con_irq_state),
      .con_abort_valid(con_abort_valid),
      .or_hmsg_valid(or_hmsg_valid),
      .or_hmsg_conn(or_hmsg_conn),
      .or_hmsg_len(or_hmsg_len),
      .or_hmsg_tag(or_hmsg_tag),
      .or_hmsg_rdata(or_hmsg_rdata),
      .acc_hmsg_rd_en(acc_hmsg_rd_en),
      .acc_hmsg_rd_addr(acc_hmsg_rd_addr),
      .acc_hmsg_taken(acc_hmsg_taken),
      .acc_hrep_valid(acc_hrep_valid),
      .acc_hrep_conn(acc_hrep_conn),
      .acc_hrep_tag(acc_hrep_tag),
      .acc_hrep_reason(acc_hrep_reason),
      .or_raw_pending(or_raw_pending),
      .or_raw_len(or_raw_len),
      .or_raw_rdata(or_raw_rdata),
      .otx_raw_pop(otx_raw_pop),
      .prs_raw_valid(prs_raw_valid),
      .prs_raw_data(prs_raw_data),
      .prs_raw_sof(prs_raw_sof),
      .prs_raw_end(prs_raw_end),
      .prs_raw_keep(prs_raw_keep),
      .prs_raw_kind(prs_raw_kind),
      .prs_raw_len(prs_raw_len),
      .otx_ev_frames(otx_ev_frames),
      .otx_ev_data(otx_ev_data),
      .otx_ev_resend(otx_ev_resend),
      .otx_ev_control(otx_ev_control),
      .otx_ev_raw(otx_ev_raw),
      .otx_ev_poisoned(otx_ev_poisoned),
      .con_ev_rto(con_ev_rto),
      .con_ev_fast_retransmit(con_ev_fast_retransmit),
      .acc_ev_cancelled(acc_ev_cancelled),
      .acc_ev_resolve_timeout(acc_ev_resolve_timeout),
      .acc_ev_gate_reject(acc_ev_gate_reject),
      .acc_ev_gate_ignored(acc_ev_gate_ignored),
      .acc_ev_underrun(acc_ev_underrun),
      .acc_ev_sum_mismatch(acc_ev_sum_mismatch),
      .rxm_ev_ok(rxm_ev_ok),
      .rxm_ev_preamble_err(rxm_ev_preamble_err),
      .rxm_ev_abort(rxm_ev_abort),
      .rxm_ev_runt(rxm_ev_runt),
      .rxm_ev_oversize(rxm_ev_oversize),
      .rxm_ev_fcs_err(rxm_ev_fcs_err),
      .rxm_ev_init_drop(rxm_ev_init_drop),
      .prs_ev_ip_csum(prs_ev_ip_csum),
      .prs_ev_tcp_csum(prs_ev_tcp_csum),
      .prs_ev_fragment(prs_ev_fragment),
      .prs_ev_malformed(prs_ev_malformed),
      .rcv_ev_segments(rcv_ev_segments),
      .rcv_ev_out_of_order(rcv_ev_out_of_order),
      .rcv_ev_duplicate(rcv_ev_duplicate),
      .con_ev_ack_unsent(con_ev_ack_unsent),
      .con_ev_rst_drop(con_ev_rst_drop),
      .con_ev_syn_drop(con_ev_syn_drop),
      .acc_ev_drop_state(acc_ev_drop_state),
      .acc_ev_drop_length(acc_ev_drop_length),
      .acc_ev_drop_buffer(acc_ev_drop_buffer),
      .acc_ev_drop_desc(acc_ev_drop_desc),
      .acc_ev_drop_spec_busy(acc_ev_drop_spec_busy),
      .con_ev_aborts(con_ev_aborts),
      .con_ev_dup_acks(con_ev_dup_acks)
  );

endmodule
