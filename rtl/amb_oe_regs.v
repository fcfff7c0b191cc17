// Host registers of the order-entry engine: APB slave, configuration, connection entries
// and commands, live state, host message staging and reports, raw frame FIFOs, counters
// and interrupt. Every APB response comes from flops. A write is checked in its setup
// cycle and completes in its first access cycle, and a read registers its data in the
// first access cycle and completes in the second, so no input reaches an output in the
// same cycle.
module amb_oe_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    acc_init_done,
    rcv_init_done,
    or_init_done,
    or_gate_enable,
    or_max_frame,
    or_mss,
    or_tick,
    or_rto_init,
    or_rto_max,
    or_retry_limit,
    or_persist_time,
    or_time_wait,
    or_gate_window,
    or_wait_bound,
    or_local_mac,
    or_local_ip,
    or_peer_ip,
    or_peer_port,
    or_local_port,
    or_peer_mac,
    or_vlan_en,
    or_tci,
    or_session,
    or_iss,
    or_txb_base,
    or_txb_log2,
    or_mdesc_base,
    or_mdesc_log2,
    or_rxb_base,
    or_rxb_log2,
    or_rseg_base,
    or_rseg_log2,
    or_cmd_valid,
    or_cmd,
    or_cmd_conn,
    con_state,
    acc_conn_idle,
    dlv_conn_idle,
    con_snd_una,
    con_snd_ptr,
    con_snd_max,
    acc_snd_nxt,
    con_snd_wnd,
    con_rcv_nxt,
    rcv_wnd,
    con_irs,
    con_peer_mss,
    con_timer,
    con_retries,
    con_irq_state,
    con_abort_valid,
    or_hmsg_valid,
    or_hmsg_conn,
    or_hmsg_len,
    or_hmsg_tag,
    or_hmsg_rdata,
    acc_hmsg_rd_en,
    acc_hmsg_rd_addr,
    acc_hmsg_taken,
    acc_hrep_valid,
    acc_hrep_conn,
    acc_hrep_tag,
    acc_hrep_reason,
    or_raw_pending,
    or_raw_len,
    or_raw_rdata,
    otx_raw_pop,
    prs_raw_valid,
    prs_raw_data,
    prs_raw_sof,
    prs_raw_end,
    prs_raw_keep,
    prs_raw_kind,
    prs_raw_len,
    otx_ev_frames,
    otx_ev_data,
    otx_ev_resend,
    otx_ev_control,
    otx_ev_raw,
    otx_ev_poisoned,
    con_ev_rto,
    con_ev_fast_retransmit,
    acc_ev_cancelled,
    acc_ev_resolve_timeout,
    acc_ev_gate_reject,
    acc_ev_gate_ignored,
    acc_ev_underrun,
    acc_ev_sum_mismatch,
    rxm_ev_ok,
    rxm_ev_preamble_err,
    rxm_ev_abort,
    rxm_ev_runt,
    rxm_ev_oversize,
    rxm_ev_fcs_err,
    rxm_ev_init_drop,
    prs_ev_ip_csum,
    prs_ev_tcp_csum,
    prs_ev_fragment,
    prs_ev_malformed,
    rcv_ev_segments,
    rcv_ev_out_of_order,
    rcv_ev_duplicate,
    con_ev_ack_unsent,
    con_ev_rst_drop,
    con_ev_syn_drop,
    acc_ev_drop_state,
    acc_ev_drop_length,
    acc_ev_drop_buffer,
    acc_ev_drop_desc,
    acc_ev_drop_spec_busy,
    con_ev_aborts,
    con_ev_dup_acks
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_regmap.vh"

  localparam integer DW = AMB_OE_APB_DW;
  localparam integer AW = AMB_OE_APB_AW;
  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer CW = AMB_OE_CONN_W;
  localparam integer WORD_AW = 2;
  localparam integer LOW_BLOCK_AW = 8;
  localparam integer HMSG_TAKING_BIT = 16;
  localparam integer HREP_OUT_LSB = 8;
  localparam integer RAW_PENDING_BIT = 16;
  localparam integer STAGE_INDEX_W = 4;
  localparam integer LIVE_INDEX_W = 4;
  localparam integer CNT_INDEX_W = 6;
  localparam integer CNT_BLOCK_AW = CNT_INDEX_W + WORD_AW;
  localparam integer PW = AMB_OE_RAW_AW + 1;
  localparam integer HCOUNT_W = AMB_OE_HREP_AW + 1;
  localparam integer HREP_W = AMB_OE_TAG_W + CW + AMB_OE_REASON_W;
  localparam integer CMD_HOLD_W = 3;
  localparam [CMD_HOLD_W-1:0] CMD_HOLD = 3'd4;
  localparam [AMB_OE_LEN_W-1:0] MIN_FRAME = 11'd64;
  localparam [AMB_OE_LEN_W-1:0] MIN_MSS = 11'd64;
  localparam [AMB_OE_LEN_W-1:0] MAX_MSS = AMB_OE_MSS_MAX[AMB_OE_LEN_W-1:0];
  localparam [AMB_OE_LEN_W-1:0] MAX_FRAME = AMB_OE_MAX_FRAME_LIMIT[AMB_OE_LEN_W-1:0];
  localparam [AMB_OE_LEN_W-1:0] RAW_MIN = 11'd14;
  localparam [AMB_OE_LEN_W-1:0] RAW_MAX = 11'd1518;
  localparam [HCOUNT_W-1:0] HREP_LIMIT = AMB_OE_HREP_DEPTH[HCOUNT_W-1:0];
  localparam [PW-1:0] HMSG_FULL = AMB_OE_HMSG_WORDS[PW-1:0];
  localparam [STAGE_INDEX_W-1:0] STAGE_COUNT = AMB_OE_STAGE_WORDS[STAGE_INDEX_W-1:0];
  localparam [LIVE_INDEX_W-1:0] LIVE_COUNT = AMB_OE_LIVE_WORDS[LIVE_INDEX_W-1:0];
  localparam [CNT_INDEX_W-1:0] CNT_COUNT = AMB_OE_COUNTERS[CNT_INDEX_W-1:0];

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  // Byte lanes are ignored, so paddr[1:0] is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] pwdata;
  output wire [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output reg irq;

  // Units ready after reset
  input wire acc_init_done;
  input wire rcv_init_done;
  output reg or_init_done;

  // Configuration
  output wire or_gate_enable;
  output wire [AMB_OE_LEN_W-1:0] or_max_frame;
  output wire [AMB_OE_LEN_W-1:0] or_mss;
  output reg or_tick;
  output wire [AMB_OE_TIMER_W-1:0] or_rto_init;
  output wire [AMB_OE_TIMER_W-1:0] or_rto_max;
  output wire [AMB_OE_RETRY_W-1:0] or_retry_limit;
  output wire [AMB_OE_TIMER_W-1:0] or_persist_time;
  output wire [AMB_OE_TIMER_W-1:0] or_time_wait;
  output wire [AMB_OE_GATE_WINDOW_W-1:0] or_gate_window;
  output wire [AMB_OE_WAIT_W-1:0] or_wait_bound;
  output wire [AMB_OE_MAC_W-1:0] or_local_mac;
  output wire [AMB_OE_IP_W-1:0] or_local_ip;

  // Connection entries
  output wire [CONNS*AMB_OE_IP_W-1:0] or_peer_ip;
  output wire [CONNS*AMB_OE_PORT_W-1:0] or_peer_port;
  output wire [CONNS*AMB_OE_PORT_W-1:0] or_local_port;
  output wire [CONNS*AMB_OE_MAC_W-1:0] or_peer_mac;
  output wire [CONNS-1:0] or_vlan_en;
  output wire [CONNS*AMB_OE_TCI_W-1:0] or_tci;
  output wire [CONNS*AMB_OE_GATE_SESSION_W-1:0] or_session;
  output wire [CONNS*AMB_OE_SEQ_W-1:0] or_iss;
  output wire [CONNS*AMB_OE_TXB_AW-1:0] or_txb_base;
  output wire [CONNS*AMB_OE_LOG2_W-1:0] or_txb_log2;
  output wire [CONNS*AMB_OE_MDESC_AW-1:0] or_mdesc_base;
  output wire [CONNS*AMB_OE_LOG2_W-1:0] or_mdesc_log2;
  output wire [CONNS*AMB_OE_RXB_AW-1:0] or_rxb_base;
  output wire [CONNS*AMB_OE_LOG2_W-1:0] or_rxb_log2;
  output wire [CONNS*AMB_OE_RSEG_AW-1:0] or_rseg_base;
  output wire [CONNS*AMB_OE_LOG2_W-1:0] or_rseg_log2;

  // Commands
  output reg or_cmd_valid;
  output reg [AMB_OE_CMD_W-1:0] or_cmd;
  output reg [CW-1:0] or_cmd_conn;
  input wire [CONNS*AMB_OE_STATE_W-1:0] con_state;
  input wire [CONNS-1:0] acc_conn_idle;
  input wire [CONNS-1:0] dlv_conn_idle;

  // Live state
  input wire [CONNS*AMB_OE_SEQ_W-1:0] con_snd_una;
  input wire [CONNS*AMB_OE_SEQ_W-1:0] con_snd_ptr;
  input wire [CONNS*AMB_OE_SEQ_W-1:0] con_snd_max;
  input wire [CONNS*AMB_OE_SEQ_W-1:0] acc_snd_nxt;
  input wire [CONNS*AMB_OE_WND_W-1:0] con_snd_wnd;
  input wire [CONNS*AMB_OE_SEQ_W-1:0] con_rcv_nxt;
  input wire [CONNS*AMB_OE_WND_W-1:0] rcv_wnd;
  input wire [CONNS*AMB_OE_SEQ_W-1:0] con_irs;
  input wire [CONNS*AMB_OE_WND_W-1:0] con_peer_mss;
  input wire [CONNS*AMB_OE_TIMER_W-1:0] con_timer;
  input wire [CONNS*AMB_OE_RETRY_W-1:0] con_retries;
  input wire con_irq_state;
  input wire con_abort_valid;

  // Host messages and reports
  output reg or_hmsg_valid;
  output reg [CW-1:0] or_hmsg_conn;
  output reg [AMB_OE_LEN_W-1:0] or_hmsg_len;
  output reg [AMB_OE_TAG_W-1:0] or_hmsg_tag;
  output wire [DW-1:0] or_hmsg_rdata;
  input wire acc_hmsg_rd_en;
  input wire [AMB_OE_HMSG_AW-1:0] acc_hmsg_rd_addr;
  input wire acc_hmsg_taken;
  input wire acc_hrep_valid;
  input wire [CW-1:0] acc_hrep_conn;
  input wire [AMB_OE_TAG_W-1:0] acc_hrep_tag;
  input wire [AMB_OE_REASON_W-1:0] acc_hrep_reason;

  // Raw frames
  output wire or_raw_pending;
  output wire [AMB_OE_FLEN_W-1:0] or_raw_len;
  output wire [DW-1:0] or_raw_rdata;
  input wire otx_raw_pop;
  input wire prs_raw_valid;
  input wire [DW-1:0] prs_raw_data;
  input wire prs_raw_sof;
  input wire prs_raw_end;
  input wire prs_raw_keep;
  input wire [1:0] prs_raw_kind;
  input wire [AMB_OE_FLEN_W-1:0] prs_raw_len;

  // Counter events
  input wire otx_ev_frames;
  input wire otx_ev_data;
  input wire otx_ev_resend;
  input wire otx_ev_control;
  input wire otx_ev_raw;
  input wire otx_ev_poisoned;
  input wire con_ev_rto;
  input wire con_ev_fast_retransmit;
  input wire acc_ev_cancelled;
  input wire acc_ev_resolve_timeout;
  input wire acc_ev_gate_reject;
  input wire acc_ev_gate_ignored;
  input wire acc_ev_underrun;
  input wire acc_ev_sum_mismatch;
  input wire rxm_ev_ok;
  input wire rxm_ev_preamble_err;
  input wire rxm_ev_abort;
  input wire rxm_ev_runt;
  input wire rxm_ev_oversize;
  input wire rxm_ev_fcs_err;
  input wire rxm_ev_init_drop;
  input wire prs_ev_ip_csum;
  input wire prs_ev_tcp_csum;
  input wire prs_ev_fragment;
  input wire prs_ev_malformed;
  input wire rcv_ev_segments;
  input wire rcv_ev_out_of_order;
  input wire rcv_ev_duplicate;
  input wire con_ev_ack_unsent;
  input wire con_ev_rst_drop;
  input wire con_ev_syn_drop;
  input wire acc_ev_drop_state;
  input wire acc_ev_drop_length;
  input wire acc_ev_drop_buffer;
  input wire acc_ev_drop_desc;
  input wire acc_ev_drop_spec_busy;
  input wire con_ev_aborts;
  input wire con_ev_dup_acks;

  // Register state
  reg or_gate_enable_q;
  reg [AMB_OE_IRQ_W-1:0] or_irq_mask_q;
  reg or_irq_state_q;
  reg or_irq_abort_q;
  reg [AMB_OE_LEN_W-1:0] or_max_frame_q;
  reg [AMB_OE_LEN_W-1:0] or_mss_q;
  reg [AMB_OE_TICK_W-1:0] or_tick_period_q;
  reg [AMB_OE_TICK_W-1:0] or_tick_count_q;
  reg [AMB_OE_TIMER_W-1:0] or_rto_init_q;
  reg [AMB_OE_TIMER_W-1:0] or_rto_max_q;
  reg [AMB_OE_RETRY_W-1:0] or_retry_limit_q;
  reg [AMB_OE_TIMER_W-1:0] or_persist_time_q;
  reg [AMB_OE_TIMER_W-1:0] or_time_wait_q;
  reg [AMB_OE_GATE_WINDOW_W-1:0] or_gate_window_q;
  reg [AMB_OE_WAIT_W-1:0] or_wait_bound_q;
  reg [DW-1:0] or_local_mac_lo_q;
  reg [AMB_OE_PORT_W-1:0] or_local_mac_hi_q;
  reg [DW-1:0] or_local_ip_q;
  reg [CW-1:0] or_conn_sel_q;
  reg [CMD_HOLD_W-1:0] or_cmd_hold_q;
  reg [PW-1:0] or_hmsg_words_q;
  reg [HCOUNT_W-1:0] or_hmsg_out_q;

  // APB response
  reg or_ready_q;
  reg or_err_q;
  reg [DW-1:0] or_rdata_q;

  wire or_cmd_busy = (or_cmd_hold_q != {CMD_HOLD_W{1'b0}});

  // Access decode. A transfer is decided in its setup cycle for a write and in its first
  // access cycle for a read, with the address held stable over both by APB.
  wire or_setup = psel && !penable;
  wire or_wr_setup = or_setup && pwrite;
  wire or_rd_first = psel && penable && !pwrite && !or_ready_q;
  wire or_wr_go = psel && penable && pwrite && or_ready_q && !or_err_q;
  wire [AW-1:0] or_addr = {paddr[AW-1:WORD_AW], {WORD_AW{1'b0}}};

  wire or_sel_stage = (paddr[AW-1:LOW_BLOCK_AW-2] == AMB_OE_REG_CONN_STAGE[AW-1:LOW_BLOCK_AW-2])
      && (paddr[LOW_BLOCK_AW-3:WORD_AW] < STAGE_COUNT);
  wire [STAGE_INDEX_W-1:0] or_stage_index = paddr[WORD_AW+STAGE_INDEX_W-1:WORD_AW];
  wire or_sel_live = (paddr[AW-1:LOW_BLOCK_AW-2] == AMB_OE_REG_LIVE[AW-1:LOW_BLOCK_AW-2]) &&
      (paddr[LOW_BLOCK_AW-3:WORD_AW] < LIVE_COUNT);
  wire [LIVE_INDEX_W-1:0] or_live_index = paddr[WORD_AW+LIVE_INDEX_W-1:WORD_AW];
  wire [CNT_INDEX_W-1:0] or_cnt_index = paddr[CNT_BLOCK_AW-1:WORD_AW];
  wire or_sel_cnt = (paddr[AW-1:CNT_BLOCK_AW] == AMB_OE_REG_CNT_BASE[AW-1:CNT_BLOCK_AW]) &&
      (or_cnt_index < CNT_COUNT);

  wire or_sel_ctrl = (or_addr == AMB_OE_REG_CTRL);
  wire or_sel_irq_status = (or_addr == AMB_OE_REG_IRQ_STATUS);
  wire or_sel_irq_mask = (or_addr == AMB_OE_REG_IRQ_MASK);
  wire or_sel_max_frame = (or_addr == AMB_OE_REG_MAX_FRAME);
  wire or_sel_mss = (or_addr == AMB_OE_REG_MSS);
  wire or_sel_tick_period = (or_addr == AMB_OE_REG_TICK_PERIOD);
  wire or_sel_rto_init = (or_addr == AMB_OE_REG_RTO_INIT);
  wire or_sel_rto_max = (or_addr == AMB_OE_REG_RTO_MAX);
  wire or_sel_retry_limit = (or_addr == AMB_OE_REG_RETRY_LIMIT);
  wire or_sel_persist_time = (or_addr == AMB_OE_REG_PERSIST_TIME);
  wire or_sel_time_wait = (or_addr == AMB_OE_REG_TIME_WAIT);
  wire or_sel_gate_window = (or_addr == AMB_OE_REG_GATE_WINDOW);
  wire or_sel_wait_bound = (or_addr == AMB_OE_REG_WAIT_BOUND);
  wire or_sel_mac_lo = (or_addr == AMB_OE_REG_LOCAL_MAC_LO);
  wire or_sel_mac_hi = (or_addr == AMB_OE_REG_LOCAL_MAC_HI);
  wire or_sel_local_ip = (or_addr == AMB_OE_REG_LOCAL_IP);
  wire or_sel_cnt_clear = (or_addr == AMB_OE_REG_CNT_CLEAR);
  wire or_sel_conn_cmd = (or_addr == AMB_OE_REG_CONN_CMD);
  wire or_sel_conn_sel = (or_addr == AMB_OE_REG_CONN_SEL);
  wire or_sel_hmsg_data = (or_addr == AMB_OE_REG_HMSG_DATA);
  wire or_sel_hmsg_send = (or_addr == AMB_OE_REG_HMSG_SEND);
  wire or_sel_hrep_pop = (or_addr == AMB_OE_REG_HREP_POP);
  wire or_sel_raw_tx_data = (or_addr == AMB_OE_REG_RAW_TX_DATA);
  wire or_sel_raw_tx_send = (or_addr == AMB_OE_REG_RAW_TX_SEND);
  wire or_sel_raw_rx_data = (or_addr == AMB_OE_REG_RAW_RX_DATA);
  wire or_sel_raw_rx_drop = (or_addr == AMB_OE_REG_RAW_RX_DROP);

  // Host report queue
  wire [HREP_W-1:0] or_hrep_head;
  wire or_hrep_empty;
  wire [HCOUNT_W-1:0] or_hrep_count;

  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire or_hrep_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Raw frame FIFOs
  wire [PW-1:0] or_raw_tx_used;
  wire or_raw_tx_full;
  wire [DW-1:0] or_raw_rx_head;
  wire or_raw_info_empty;
  wire or_raw_rx_ready;
  wire [AMB_OE_FLEN_W-1:0] or_raw_info_len;
  wire [1:0] or_raw_info_kind;

  // Counters
  wire [DW-1:0] or_cnt_value;
  wire or_raw_rx_kept;
  wire or_raw_rx_lost;

  // Connection entries
  wire [DW-1:0] or_stage_rdata;
  wire or_regions_ok;

  // Live state of the selected connection
  reg [DW-1:0] or_live_word;

  always @(*) begin
    or_live_word = {DW{1'b0}};
    case (or_live_index)
      AMB_OE_LIVE_STATE[LIVE_INDEX_W-1:0]:
      or_live_word[AMB_OE_STATE_W-1:0] = con_state[or_conn_sel_q*AMB_OE_STATE_W+:AMB_OE_STATE_W];
      AMB_OE_LIVE_SND_UNA[LIVE_INDEX_W-1:0]:
      or_live_word = con_snd_una[or_conn_sel_q*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
      AMB_OE_LIVE_SND_PTR[LIVE_INDEX_W-1:0]:
      or_live_word = con_snd_ptr[or_conn_sel_q*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
      AMB_OE_LIVE_SND_NXT[LIVE_INDEX_W-1:0]:
      or_live_word = acc_snd_nxt[or_conn_sel_q*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
      AMB_OE_LIVE_SND_MAX[LIVE_INDEX_W-1:0]:
      or_live_word = con_snd_max[or_conn_sel_q*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
      AMB_OE_LIVE_SND_WND[LIVE_INDEX_W-1:0]:
      or_live_word[AMB_OE_WND_W-1:0] = con_snd_wnd[or_conn_sel_q*AMB_OE_WND_W+:AMB_OE_WND_W];
      AMB_OE_LIVE_RCV_NXT[LIVE_INDEX_W-1:0]:
      or_live_word = con_rcv_nxt[or_conn_sel_q*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
      AMB_OE_LIVE_RCV_WND[LIVE_INDEX_W-1:0]:
      or_live_word[AMB_OE_WND_W-1:0] = rcv_wnd[or_conn_sel_q*AMB_OE_WND_W+:AMB_OE_WND_W];
      AMB_OE_LIVE_IRS[LIVE_INDEX_W-1:0]:
      or_live_word = con_irs[or_conn_sel_q*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
      AMB_OE_LIVE_PEER_MSS[LIVE_INDEX_W-1:0]:
      or_live_word[AMB_OE_WND_W-1:0] = con_peer_mss[or_conn_sel_q*AMB_OE_WND_W+:AMB_OE_WND_W];
      AMB_OE_LIVE_TIMER[LIVE_INDEX_W-1:0]:
      or_live_word[AMB_OE_TIMER_W-1:0] = con_timer[or_conn_sel_q*AMB_OE_TIMER_W+:AMB_OE_TIMER_W];
      AMB_OE_LIVE_RETRIES[LIVE_INDEX_W-1:0]:
      or_live_word[AMB_OE_RETRY_W-1:0] = con_retries[or_conn_sel_q*AMB_OE_RETRY_W+:AMB_OE_RETRY_W];
      default: or_live_word = {DW{1'b0}};
    endcase
  end

  // Read mux
  reg [DW-1:0] or_rdata;
  reg or_mapped;
  reg or_readable;
  reg or_writable;

  always @(*) begin
    or_rdata = {DW{1'b0}};
    or_mapped = 1'b1;
    or_readable = 1'b1;
    or_writable = 1'b1;
    if (or_sel_stage) begin
      or_rdata = or_stage_rdata;
    end else if (or_sel_live) begin
      or_rdata = or_live_word;
      or_writable = 1'b0;
    end else if (or_sel_cnt) begin
      or_rdata = or_cnt_value;
      or_writable = 1'b0;
    end else begin
      case (or_addr)
        AMB_OE_REG_ID: begin
          or_rdata = AMB_OE_ID_VALUE;
          or_writable = 1'b0;
        end
        AMB_OE_REG_VERSION: begin
          or_rdata = AMB_OE_VERSION_VALUE;
          or_writable = 1'b0;
        end
        AMB_OE_REG_CTRL: or_rdata[AMB_OE_CTRL_GATE_ENABLE] = or_gate_enable_q;
        AMB_OE_REG_STATUS: begin
          or_rdata[AMB_OE_STATUS_INIT_DONE] = or_init_done;
          or_rdata[AMB_OE_STATUS_CMD_BUSY] = or_cmd_busy;
          or_writable = 1'b0;
        end
        AMB_OE_REG_IRQ_STATUS: begin
          or_rdata[AMB_OE_IRQ_STATE] = or_irq_state_q;
          or_rdata[AMB_OE_IRQ_ABORT] = or_irq_abort_q;
          or_rdata[AMB_OE_IRQ_RAW_RX] = !or_raw_info_empty;
          or_rdata[AMB_OE_IRQ_HOST_REPORT] = !or_hrep_empty;
        end
        AMB_OE_REG_IRQ_MASK: or_rdata[AMB_OE_IRQ_W-1:0] = or_irq_mask_q;
        AMB_OE_REG_MAX_FRAME: or_rdata[AMB_OE_LEN_W-1:0] = or_max_frame_q;
        AMB_OE_REG_MSS: or_rdata[AMB_OE_LEN_W-1:0] = or_mss_q;
        AMB_OE_REG_TICK_PERIOD: or_rdata[AMB_OE_TICK_W-1:0] = or_tick_period_q;
        AMB_OE_REG_RTO_INIT: or_rdata[AMB_OE_TIMER_W-1:0] = or_rto_init_q;
        AMB_OE_REG_RTO_MAX: or_rdata[AMB_OE_TIMER_W-1:0] = or_rto_max_q;
        AMB_OE_REG_RETRY_LIMIT: or_rdata[AMB_OE_RETRY_W-1:0] = or_retry_limit_q;
        AMB_OE_REG_PERSIST_TIME: or_rdata[AMB_OE_TIMER_W-1:0] = or_persist_time_q;
        AMB_OE_REG_TIME_WAIT: or_rdata[AMB_OE_TIMER_W-1:0] = or_time_wait_q;
        AMB_OE_REG_GATE_WINDOW: or_rdata[AMB_OE_GATE_WINDOW_W-1:0] = or_gate_window_q;
        AMB_OE_REG_WAIT_BOUND: or_rdata[AMB_OE_WAIT_W-1:0] = or_wait_bound_q;
        AMB_OE_REG_LOCAL_MAC_LO: or_rdata = or_local_mac_lo_q;
        AMB_OE_REG_LOCAL_MAC_HI: or_rdata[AMB_OE_PORT_W-1:0] = or_local_mac_hi_q;
        AMB_OE_REG_LOCAL_IP: or_rdata = or_local_ip_q;
        AMB_OE_REG_CNT_CLEAR: or_readable = 1'b0;
        AMB_OE_REG_CONN_CMD: or_readable = 1'b0;
        AMB_OE_REG_CONN_SEL: or_rdata[CW-1:0] = or_conn_sel_q;
        AMB_OE_REG_HMSG_DATA: or_readable = 1'b0;
        AMB_OE_REG_HMSG_SEND: or_readable = 1'b0;
        AMB_OE_REG_HMSG_STATUS: begin
          or_rdata[PW-1:0] = or_hmsg_words_q;
          or_rdata[HMSG_TAKING_BIT] = or_hmsg_valid;
          or_writable = 1'b0;
        end
        AMB_OE_REG_HREP_POP: begin
          or_rdata[AMB_OE_HREP_TAG_LSB+:AMB_OE_TAG_W] = or_hrep_head[0+:AMB_OE_TAG_W];
          or_rdata[AMB_OE_HREP_CONN_LSB+:CW] = or_hrep_head[AMB_OE_TAG_W+:CW];
          or_rdata[AMB_OE_HREP_REASON_LSB+:AMB_OE_REASON_W] =
              or_hrep_head[AMB_OE_TAG_W+CW+:AMB_OE_REASON_W];
          or_rdata[AMB_OE_HREP_VALID] = 1'b1;
          if (or_hrep_empty) begin
            or_rdata = {DW{1'b0}};
          end
          or_writable = 1'b0;
        end
        AMB_OE_REG_HREP_STATUS: begin
          or_rdata[HCOUNT_W-1:0] = or_hrep_count;
          or_rdata[HREP_OUT_LSB+:HCOUNT_W] = or_hmsg_out_q;
          or_writable = 1'b0;
        end
        AMB_OE_REG_RAW_TX_DATA: or_readable = 1'b0;
        AMB_OE_REG_RAW_TX_SEND: or_readable = 1'b0;
        AMB_OE_REG_RAW_TX_STATUS: begin
          or_rdata[PW-1:0] = or_raw_tx_used;
          or_rdata[RAW_PENDING_BIT] = or_raw_pending;
          or_writable = 1'b0;
        end
        AMB_OE_REG_RAW_RX_DATA: begin
          or_rdata = or_raw_rx_ready ? or_raw_rx_head : {DW{1'b0}};
          or_writable = 1'b0;
        end
        AMB_OE_REG_RAW_RX_INFO: begin
          or_rdata[AMB_OE_RAW_LEN_LSB+:AMB_OE_FLEN_W] = or_raw_info_len;
          or_rdata[AMB_OE_RAW_KIND_LSB+:2] = or_raw_info_kind;
          or_rdata[AMB_OE_RAW_VALID] = 1'b1;
          if (!or_raw_rx_ready) begin
            or_rdata = {DW{1'b0}};
          end
          or_writable = 1'b0;
        end
        AMB_OE_REG_RAW_RX_DROP: or_readable = 1'b0;
        default: or_mapped = 1'b0;
      endcase
    end
  end

  // Field checks of writes
  wire [AMB_OE_LEN_W-1:0] or_wr_len = pwdata[AMB_OE_LEN_W-1:0];
  wire or_bad_max_frame = or_sel_max_frame && ((or_wr_len < MIN_FRAME) || (or_wr_len > MAX_FRAME));
  wire or_bad_mss = or_sel_mss && ((or_wr_len < MIN_MSS) || (or_wr_len > MAX_MSS));
  wire or_zero_timer = (pwdata[AMB_OE_TIMER_W-1:0] == {AMB_OE_TIMER_W{1'b0}});
  wire or_bad_timer = (or_sel_tick_period || or_sel_rto_init || or_sel_persist_time ||
      or_sel_time_wait) && or_zero_timer;
  wire or_bad_retry = or_sel_retry_limit && (pwdata[AMB_OE_RETRY_W-1:0] == {AMB_OE_RETRY_W{1'b0}});

  // Connection commands, checked against the state seen in the setup cycle
  wire [CW-1:0] or_new_conn = pwdata[AMB_OE_CONN_CMD_CONN_LSB+:CW];
  wire [AMB_OE_CMD_W-1:0] or_new_cmd = pwdata[AMB_OE_CONN_CMD_CMD_LSB+:AMB_OE_CMD_W];
  wire [AMB_OE_STATE_W-1:0] or_new_state = con_state[or_new_conn*AMB_OE_STATE_W+:AMB_OE_STATE_W];
  wire or_new_closed = (or_new_state == AMB_OE_ST_CLOSED);
  wire or_new_closable = (or_new_state == AMB_OE_ST_ESTABLISHED) ||
      (or_new_state == AMB_OE_ST_CLOSE_WAIT);
  wire or_new_idle = acc_conn_idle[or_new_conn] && dlv_conn_idle[or_new_conn];

  reg or_cmd_refused;

  always @(*) begin
    case (or_new_cmd)
      AMB_OE_CMD_WRITE: or_cmd_refused = !(or_new_closed && or_new_idle && or_regions_ok);
      AMB_OE_CMD_READ: or_cmd_refused = 1'b0;
      AMB_OE_CMD_OPEN: or_cmd_refused = !or_new_closed;
      AMB_OE_CMD_CLOSE: or_cmd_refused = !or_new_closable;
      AMB_OE_CMD_ABORT: or_cmd_refused = or_new_closed;
      default: or_cmd_refused = 1'b1;
    endcase
  end

  wire or_bad_cmd = or_sel_conn_cmd && (or_cmd_busy || or_cmd_refused);

  // Host sends: the staging buffer must hold the whole payload, and every report of the
  // host messages outstanding must still fit the queue
  wire [AMB_OE_LEN_W-1:0] or_send_len = pwdata[AMB_OE_HMSG_LEN_LSB+:AMB_OE_LEN_W];
  wire [AMB_OE_LEN_W-2:0] or_send_words = or_send_len[AMB_OE_LEN_W-1:2] +
      {{(AMB_OE_LEN_W - 3) {1'b0}}, |or_send_len[1:0]};
  wire [HCOUNT_W:0] or_hrep_claims = {1'b0, or_hmsg_out_q} + {1'b0, or_hrep_count} +
      {{HCOUNT_W{1'b0}}, 1'b1};
  wire or_bad_hmsg_send = or_sel_hmsg_send && (or_hmsg_valid ||
      (or_send_words > or_hmsg_words_q) || (or_hrep_claims >= {1'b0, HREP_LIMIT}));
  wire or_bad_hmsg_data = or_sel_hmsg_data && (or_hmsg_valid || (or_hmsg_words_q == HMSG_FULL));

  // Raw sends
  wire [AMB_OE_LEN_W-1:0] or_raw_send_len = pwdata[AMB_OE_LEN_W-1:0];
  wire [AMB_OE_LEN_W-2:0] or_raw_send_words = or_raw_send_len[AMB_OE_LEN_W-1:2] +
      {{(AMB_OE_LEN_W - 3) {1'b0}}, |or_raw_send_len[1:0]};
  wire or_bad_raw_send = or_sel_raw_tx_send && (or_raw_pending ||
      (or_raw_send_len < RAW_MIN) || (or_raw_send_len > RAW_MAX) ||
      (or_raw_send_words > or_raw_tx_used));
  wire or_bad_raw_data = or_sel_raw_tx_data && or_raw_tx_full;

  wire or_wr_err = !or_mapped || !or_writable || or_bad_max_frame || or_bad_mss ||
      or_bad_timer || or_bad_retry || or_bad_cmd || or_bad_hmsg_send || or_bad_hmsg_data ||
      or_bad_raw_send || or_bad_raw_data;
  wire or_rd_err = !or_mapped || !or_readable;

  // APB response flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_ready_q <= 1'b0;
      or_err_q   <= 1'b0;
      or_rdata_q <= {DW{1'b0}};
    end else begin
      or_ready_q <= or_wr_setup || or_rd_first;
      if (or_wr_setup) begin
        or_err_q <= or_wr_err;
      end else if (or_rd_first) begin
        or_err_q <= or_rd_err;
      end else begin
        or_err_q <= 1'b0;
      end
      if (or_rd_first) begin
        or_rdata_q <= or_rd_err ? {DW{1'b0}} : or_rdata;
      end
    end
  end

  assign pready  = or_ready_q;
  assign pslverr = or_ready_q && or_err_q;
  assign prdata  = or_rdata_q;

  // Write and read strobes
  wire or_rd_ok = or_rd_first && !or_rd_err;
  wire or_cnt_clear = or_wr_go && or_sel_cnt_clear;
  wire or_cmd_go = or_wr_go && or_sel_conn_cmd;
  wire or_hmsg_push = or_wr_go && or_sel_hmsg_data;
  wire or_hmsg_send = or_wr_go && or_sel_hmsg_send;
  wire or_hrep_pop = or_rd_ok && or_sel_hrep_pop && !or_hrep_empty;
  wire or_raw_tx_push = or_wr_go && or_sel_raw_tx_data;
  wire or_raw_tx_send = or_wr_go && or_sel_raw_tx_send;
  wire or_raw_rx_pop = or_rd_ok && or_sel_raw_rx_data && or_raw_rx_ready;
  wire or_raw_rx_drop = or_wr_go && or_sel_raw_rx_drop && or_raw_rx_ready;

  // Configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_gate_enable_q <= 1'b0;
      or_irq_mask_q <= {AMB_OE_IRQ_W{1'b0}};
      or_max_frame_q <= AMB_OE_MAX_FRAME_RESET;
      or_mss_q <= AMB_OE_MSS_RESET;
      or_tick_period_q <= AMB_OE_TICK_PERIOD_RESET;
      or_rto_init_q <= AMB_OE_RTO_INIT_RESET;
      or_rto_max_q <= AMB_OE_RTO_MAX_RESET;
      or_retry_limit_q <= AMB_OE_RETRY_LIMIT_RESET;
      or_persist_time_q <= AMB_OE_PERSIST_TIME_RESET;
      or_time_wait_q <= AMB_OE_TIME_WAIT_RESET;
      or_gate_window_q <= AMB_OE_GATE_WINDOW_RESET;
      or_wait_bound_q <= AMB_OE_WAIT_BOUND_RESET;
      or_local_mac_lo_q <= {DW{1'b0}};
      or_local_mac_hi_q <= {AMB_OE_PORT_W{1'b0}};
      or_local_ip_q <= {DW{1'b0}};
      or_conn_sel_q <= {CW{1'b0}};
    end else if (or_wr_go) begin
      if (or_sel_ctrl) begin
        or_gate_enable_q <= pwdata[AMB_OE_CTRL_GATE_ENABLE];
      end
      if (or_sel_irq_mask) begin
        or_irq_mask_q <= pwdata[AMB_OE_IRQ_W-1:0];
      end
      if (or_sel_max_frame) begin
        or_max_frame_q <= or_wr_len;
      end
      if (or_sel_mss) begin
        or_mss_q <= or_wr_len;
      end
      if (or_sel_tick_period) begin
        or_tick_period_q <= pwdata[AMB_OE_TICK_W-1:0];
      end
      if (or_sel_rto_init) begin
        or_rto_init_q <= pwdata[AMB_OE_TIMER_W-1:0];
      end
      if (or_sel_rto_max) begin
        or_rto_max_q <= pwdata[AMB_OE_TIMER_W-1:0];
      end
      if (or_sel_retry_limit) begin
        or_retry_limit_q <= pwdata[AMB_OE_RETRY_W-1:0];
      end
      if (or_sel_persist_time) begin
        or_persist_time_q <= pwdata[AMB_OE_TIMER_W-1:0];
      end
      if (or_sel_time_wait) begin
        or_time_wait_q <= pwdata[AMB_OE_TIMER_W-1:0];
      end
      if (or_sel_gate_window) begin
        or_gate_window_q <= pwdata[AMB_OE_GATE_WINDOW_W-1:0];
      end
      if (or_sel_wait_bound) begin
        or_wait_bound_q <= pwdata[AMB_OE_WAIT_W-1:0];
      end
      if (or_sel_mac_lo) begin
        or_local_mac_lo_q <= pwdata;
      end
      if (or_sel_mac_hi) begin
        or_local_mac_hi_q <= pwdata[AMB_OE_PORT_W-1:0];
      end
      if (or_sel_local_ip) begin
        or_local_ip_q <= pwdata;
      end
      if (or_sel_conn_sel) begin
        or_conn_sel_q <= pwdata[CW-1:0];
      end
    end
  end

  // Tick generator, restarted by a TICK_PERIOD write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_tick_count_q <= {AMB_OE_TICK_W{1'b0}};
      or_tick <= 1'b0;
    end else begin
      or_tick <= (or_tick_count_q == {AMB_OE_TICK_W{1'b0}});
      if (or_wr_go && or_sel_tick_period) begin
        or_tick_count_q <= pwdata[AMB_OE_TICK_W-1:0] - 1'b1;
      end else if (or_tick_count_q == {AMB_OE_TICK_W{1'b0}}) begin
        or_tick_count_q <= or_tick_period_q - 1'b1;
      end else begin
        or_tick_count_q <= or_tick_count_q - 1'b1;
      end
    end
  end

  // Sweeps done, and the interrupt
  wire [AMB_OE_IRQ_W-1:0] or_irq_pending = {
    !or_hrep_empty, !or_raw_info_empty, or_irq_abort_q, or_irq_state_q
  };
  wire or_irq_clear_state = or_wr_go && or_sel_irq_status && pwdata[AMB_OE_IRQ_STATE];
  wire or_irq_clear_abort = or_wr_go && or_sel_irq_status && pwdata[AMB_OE_IRQ_ABORT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_init_done <= 1'b0;
      or_irq_state_q <= 1'b0;
      or_irq_abort_q <= 1'b0;
      irq <= 1'b0;
    end else begin
      or_init_done <= acc_init_done && rcv_init_done;
      or_irq_state_q <= con_irq_state || (or_irq_state_q && !or_irq_clear_state);
      or_irq_abort_q <= con_abort_valid || (or_irq_abort_q && !or_irq_clear_abort);
      irq <= |(or_irq_pending & or_irq_mask_q);
    end
  end

  // Connection entries and their staging words
  wire or_cmd_read = or_cmd_go && (or_new_cmd == AMB_OE_CMD_READ);
  wire or_cmd_write = or_cmd_go && (or_new_cmd == AMB_OE_CMD_WRITE);

  amb_oe_regs_entries u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .ent_stage_we(or_wr_go && or_sel_stage),
      .ent_stage_index(or_stage_index),
      .ent_wdata(pwdata),
      .ent_read(or_cmd_read),
      .ent_write(or_cmd_write),
      .ent_conn(or_new_conn),
      .ent_stage_rdata(or_stage_rdata),
      .ent_regions_ok(or_regions_ok),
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
      .or_rseg_log2(or_rseg_log2)
  );

  // Commands to the connection unit, and the busy window that covers their application
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_cmd_valid <= 1'b0;
      or_cmd <= AMB_OE_CMD_NONE;
      or_cmd_conn <= {CW{1'b0}};
      or_cmd_hold_q <= {CMD_HOLD_W{1'b0}};
    end else begin
      or_cmd_valid <= or_cmd_go && (or_new_cmd != AMB_OE_CMD_WRITE) &&
          (or_new_cmd != AMB_OE_CMD_READ);
      if (or_cmd_go) begin
        or_cmd <= or_new_cmd;
        or_cmd_conn <= or_new_conn;
      end
      if (or_cmd_go) begin
        or_cmd_hold_q <= CMD_HOLD;
      end else if (or_cmd_busy) begin
        or_cmd_hold_q <= or_cmd_hold_q - 1'b1;
      end
    end
  end

  // Host message staging buffer, written by the host and read by the accept unit while a
  // send is taken, never both at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_hmsg_valid <= 1'b0;
      or_hmsg_conn <= {CW{1'b0}};
      or_hmsg_len <= {AMB_OE_LEN_W{1'b0}};
      or_hmsg_tag <= {AMB_OE_TAG_W{1'b0}};
      or_hmsg_words_q <= {PW{1'b0}};
      or_hmsg_out_q <= {HCOUNT_W{1'b0}};
    end else begin
      if (or_hmsg_send) begin
        or_hmsg_valid <= 1'b1;
        or_hmsg_conn  <= pwdata[AMB_OE_HMSG_CONN_LSB+:CW];
        or_hmsg_len   <= or_send_len;
        or_hmsg_tag   <= pwdata[AMB_OE_HMSG_TAG_LSB+:AMB_OE_TAG_W];
      end else if (acc_hmsg_taken) begin
        or_hmsg_valid <= 1'b0;
      end
      if (or_hmsg_send) begin
        or_hmsg_words_q <= {PW{1'b0}};
      end else if (or_hmsg_push) begin
        or_hmsg_words_q <= or_hmsg_words_q + 1'b1;
      end
      if (or_hmsg_send && !acc_hrep_valid) begin
        or_hmsg_out_q <= or_hmsg_out_q + 1'b1;
      end else if (acc_hrep_valid && !or_hmsg_send) begin
        or_hmsg_out_q <= or_hmsg_out_q - 1'b1;
      end
    end
  end

  amb_ram_sp #(
      .WIDTH(DW),
      .DEPTH(AMB_OE_HMSG_WORDS),
      .AW(AMB_OE_HMSG_AW)
  ) u_hmsg_ram (
      .clk(clk),
      .ram_en(or_hmsg_push || acc_hmsg_rd_en),
      .ram_we(or_hmsg_push),
      .ram_addr(or_hmsg_push ? or_hmsg_words_q[AMB_OE_HMSG_AW-1:0] : acc_hmsg_rd_addr),
      .ram_wdata(pwdata),
      .ram_rdata(or_hmsg_rdata)
  );

  // Host report queue
  amb_fifo #(
      .WIDTH(HREP_W),
      .DEPTH(AMB_OE_HREP_DEPTH),
      .AW(AMB_OE_HREP_AW)
  ) u_hrep (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(acc_hrep_valid),
      .fifo_wdata({acc_hrep_reason, acc_hrep_conn, acc_hrep_tag}),
      .fifo_pop(or_hrep_pop),
      .fifo_rdata(or_hrep_head),
      .fifo_empty(or_hrep_empty),
      .fifo_full(or_hrep_full),
      .fifo_count(or_hrep_count)
  );

  // Raw frame FIFOs
  amb_oe_regs_raw u_raw (
      .clk(clk),
      .rst_n(rst_n),
      .raw_tx_push(or_raw_tx_push),
      .raw_tx_send(or_raw_tx_send),
      .raw_tx_data(pwdata),
      .raw_tx_send_len(or_raw_send_len),
      .raw_tx_send_words(or_raw_send_words),
      .raw_tx_used(or_raw_tx_used),
      .raw_tx_full(or_raw_tx_full),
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
      .raw_rx_pop(or_raw_rx_pop),
      .raw_rx_drop(or_raw_rx_drop),
      .raw_rx_ready(or_raw_rx_ready),
      .raw_rx_head(or_raw_rx_head),
      .raw_info_len(or_raw_info_len),
      .raw_info_kind(or_raw_info_kind),
      .raw_info_empty(or_raw_info_empty),
      .raw_rx_kept(or_raw_rx_kept),
      .raw_rx_lost(or_raw_rx_lost)
  );

  // Counters
  amb_oe_regs_counters u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_clear(or_cnt_clear),
      .cnt_index(or_cnt_index),
      .cnt_value(or_cnt_value),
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
      .or_ev_raw(or_raw_rx_kept),
      .or_ev_raw_drop(or_raw_rx_lost),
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

  assign or_gate_enable = or_gate_enable_q;
  assign or_max_frame = or_max_frame_q;
  assign or_mss = or_mss_q;
  assign or_rto_init = or_rto_init_q;
  assign or_rto_max = or_rto_max_q;
  assign or_retry_limit = or_retry_limit_q;
  assign or_persist_time = or_persist_time_q;
  assign or_time_wait = or_time_wait_q;
  assign or_gate_window = or_gate_window_q;
  assign or_wait_bound = or_wait_bound_q;
  assign or_local_mac = {or_local_mac_hi_q, or_local_mac_lo_q};
  assign or_local_ip = or_local_ip_q;

endmodule
