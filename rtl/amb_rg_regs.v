// Host registers of the risk gate: APB slave, control and status, counters, cycle counter,
// reject log and the table command sequencer. A write completes in its first access
// cycle. A read registers its data in the first access cycle and completes in the second,
// which keeps the wide counter and log muxes off the APB output path. A table command
// runs from the staging words to one owning unit, which acknowledges it once.
module amb_rg_regs #(
    parameter integer DELAY = 14
) (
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
    kill_sync,
    irq,
    rr_max_frame,
    rr_default_pass,
    rr_hash_seed0,
    rr_hash_seed1,
    rr_kill_active,
    rr_now,
    rr_init_done,
    lk_init_done,
    rx_init_done,
    rs_init_done,
    rr_tbl_we,
    rr_tbl_table,
    rr_tbl_index,
    rr_tbl_wdata,
    rr_lk_req,
    rr_rp_req,
    rr_rx_req,
    rr_rs_req,
    rr_rc_req,
    rr_rv_req,
    lk_ta_ack,
    lk_ta_rdata,
    rp_tbl_ack,
    rp_tbl_rdata,
    rx_tbl_ack,
    rx_tbl_rdata,
    rs_tbl_ack,
    rs_tbl_rdata,
    rc_tbl_ack,
    rv_tbl_ack,
    rv_tbl_rdata,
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
    rej_ts,
    rxm_ev_frame,
    rxm_ev_ok,
    rxm_ev_preamble_err,
    rxm_ev_abort,
    rxm_ev_runt,
    rxm_ev_oversize,
    rxm_ev_fcs_err,
    rxm_ev_init_drop,
    rx_ev_msg_new,
    rx_ev_msg_replace,
    rx_ev_msg_cancel,
    rx_ev_msg_pass,
    rx_ev_msg_block,
    rx_ev_msg_unknown,
    rc_ev_check_pass,
    rc_ev_check_fail,
    rv_ev_passed,
    rv_ev_default_pass,
    rv_ev_arp,
    rv_ev_retrans,
    rd_ev_poisoned,
    rd_ev_late,
    rs_ev_release_underflow
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  localparam integer DW = AMB_APB_DW;
  localparam integer CNT_W = 32;
  localparam integer CNT_INDEX_W = 6;
  localparam integer WORD_AW = 2;
  localparam integer LOW_BLOCK_AW = 7;
  localparam integer STAGE_BLOCK_AW = 6;
  localparam integer CNT_BLOCK_AW = 8;
  localparam integer STAGE_INDEX_W = 4;
  localparam integer LOG_AW = 5;
  localparam integer DELAY_W = 5;
  localparam integer TBL_INDEX_W = 13;
  localparam integer FRAME_LIMIT = 1 << AMB_RG_PL_OFF_W;
  localparam [AMB_FOFF_W-1:0] MAX_FRAME_TOP = FRAME_LIMIT[AMB_FOFF_W-1:0];
  localparam [CNT_INDEX_W-1:0] CNT_COUNT = AMB_RG_CNT_N[CNT_INDEX_W-1:0];
  localparam integer DESC_TOTAL = AMB_RG_SESSIONS * AMB_RG_DESC_PER_SESSION;
  localparam [TBL_INDEX_W:0] SESSION_ENTRIES = AMB_RG_SESSIONS[TBL_INDEX_W:0];
  localparam [TBL_INDEX_W:0] DESC_ENTRIES = DESC_TOTAL[TBL_INDEX_W:0];
  localparam [TBL_INDEX_W:0] INSTR_ENTRIES = AMB_RG_INSTRUMENTS[TBL_INDEX_W:0];
  localparam [AMB_RG_LOG_COUNT_W-1:0] LOG_FULL = AMB_RG_LOG_DEPTH[AMB_RG_LOG_COUNT_W-1:0];

  // Reject log entry. The timestamp is kept in its own array, so that neither array passes
  // the flow's 4,096-bit limit for an inferred memory.
  localparam integer LE_REASON = 0;
  localparam integer LE_CLASS = LE_REASON + AMB_RG_REASON_W;
  localparam integer LE_MSG_INDEX = LE_CLASS + AMB_RG_CLASS_W;
  localparam integer LE_SESSION = LE_MSG_INDEX + AMB_RG_MSG_INDEX_W;
  localparam integer LE_SESSION_VALID = LE_SESSION + AMB_RG_SESSION_AW;
  localparam integer LE_MSG_VALID = LE_SESSION_VALID + 1;
  localparam integer LE_INSTR_VALID = LE_MSG_VALID + 1;
  localparam integer LE_TCP = LE_INSTR_VALID + 1;
  localparam integer LE_INSTR = LE_TCP + 1;
  localparam integer LE_SEQ = LE_INSTR + AMB_RG_INSTR_AW;
  localparam integer LE_W = LE_SEQ + AMB_RG_TCP_SEQ_W;

  input wire clk;
  input wire rst_n;

  input wire psel;
  input wire penable;
  input wire pwrite;
  // Byte lanes are ignored, so paddr[1:0] is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_APB_AW-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] pwdata;
  output wire [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire kill_sync;
  output reg irq;

  output wire [AMB_FOFF_W-1:0] rr_max_frame;
  output wire rr_default_pass;
  output wire [AMB_HASH_SEED_W-1:0] rr_hash_seed0;
  output wire [AMB_HASH_SEED_W-1:0] rr_hash_seed1;
  output wire rr_kill_active;
  output wire [AMB_TS_W-1:0] rr_now;
  output reg rr_init_done;
  input wire lk_init_done;
  input wire rx_init_done;
  input wire rs_init_done;

  output wire rr_tbl_we;
  output wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  output wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  output wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  output wire rr_lk_req;
  output wire rr_rp_req;
  output wire rr_rx_req;
  output wire rr_rs_req;
  output wire rr_rc_req;
  output wire rr_rv_req;
  input wire lk_ta_ack;
  input wire [AMB_TBL_DATA_W-1:0] lk_ta_rdata;
  input wire rp_tbl_ack;
  input wire [AMB_TBL_DATA_W-1:0] rp_tbl_rdata;
  input wire rx_tbl_ack;
  input wire [AMB_TBL_DATA_W-1:0] rx_tbl_rdata;
  input wire rs_tbl_ack;
  input wire [AMB_TBL_DATA_W-1:0] rs_tbl_rdata;
  input wire rc_tbl_ack;
  input wire rv_tbl_ack;
  input wire [AMB_TBL_DATA_W-1:0] rv_tbl_rdata;

  input wire rej_valid;
  input wire [AMB_RG_REASON_W-1:0] rej_reason;
  input wire [AMB_RG_CLASS_W-1:0] rej_class;
  input wire [AMB_RG_MSG_INDEX_W-1:0] rej_msg_index;
  input wire rej_msg_valid;
  input wire [AMB_RG_SESSION_AW-1:0] rej_session;
  input wire rej_session_valid;
  input wire [AMB_RG_INSTR_AW-1:0] rej_instr;
  input wire rej_instr_valid;
  input wire rej_tcp;
  input wire [AMB_RG_TCP_SEQ_W-1:0] rej_seq;
  input wire [AMB_TS_W-1:0] rej_ts;

  input wire rxm_ev_frame;
  input wire rxm_ev_ok;
  input wire rxm_ev_preamble_err;
  input wire rxm_ev_abort;
  input wire rxm_ev_runt;
  input wire rxm_ev_oversize;
  input wire rxm_ev_fcs_err;
  input wire rxm_ev_init_drop;
  input wire [AMB_CNT_INC_W-1:0] rx_ev_msg_new;
  input wire [AMB_CNT_INC_W-1:0] rx_ev_msg_replace;
  input wire [AMB_CNT_INC_W-1:0] rx_ev_msg_cancel;
  input wire [AMB_CNT_INC_W-1:0] rx_ev_msg_pass;
  input wire [AMB_CNT_INC_W-1:0] rx_ev_msg_block;
  input wire [AMB_CNT_INC_W-1:0] rx_ev_msg_unknown;
  input wire rc_ev_check_pass;
  input wire rc_ev_check_fail;
  input wire rv_ev_passed;
  input wire rv_ev_default_pass;
  input wire rv_ev_arp;
  input wire rv_ev_retrans;
  input wire rd_ev_poisoned;
  input wire rd_ev_late;
  input wire rs_ev_release_underflow;

  // Register state
  reg rr_ctrl_kill_q;
  reg rr_kill_pin_q;
  reg [AMB_FOFF_W-1:0] rr_max_frame_q;
  reg rr_default_pass_q;
  reg rr_irq_mask_q;
  reg [AMB_HASH_SEED_W-1:0] rr_hash_seed0_q;
  reg [AMB_HASH_SEED_W-1:0] rr_hash_seed1_q;
  reg [AMB_TS_W-1:0] rr_cycle_q;
  reg [DW-1:0] rr_cycle_hi_q;
  reg [AMB_TBL_ID_W-1:0] rr_cmd_table_q;
  reg rr_cmd_we_q;
  reg [TBL_INDEX_W-1:0] rr_tbl_index_q;
  reg [AMB_RG_TBL_ERR_W-1:0] rr_tbl_err_q;
  reg [AMB_TBL_DATA_W-1:0] rr_stage_q;
  reg rr_lk_pend_q;
  reg rr_rp_pend_q;
  reg rr_rx_pend_q;
  reg rr_rs_pend_q;
  reg rr_rc_pend_q;
  reg rr_rv_pend_q;
  reg [CNT_W-1:0] rr_cnt_q[0:AMB_RG_CNT_N-1];
  reg [LE_W-1:0] rr_log_q[0:AMB_RG_LOG_DEPTH-1];
  reg [AMB_TS_W-1:0] rr_log_ts_q[0:AMB_RG_LOG_DEPTH-1];
  reg [LOG_AW-1:0] rr_log_rd_q;
  reg [LOG_AW-1:0] rr_log_wr_q;
  reg [AMB_RG_LOG_COUNT_W-1:0] rr_log_count_q;
  reg rr_rd_wait_q;
  reg [DW-1:0] rr_rdata_q;
  reg rr_rd_err_q;

  wire rr_tbl_busy = rr_lk_pend_q | rr_rp_pend_q | rr_rx_pend_q | rr_rs_pend_q |
      rr_rc_pend_q | rr_rv_pend_q;
  wire rr_log_empty = (rr_log_count_q == {AMB_RG_LOG_COUNT_W{1'b0}});

  // Access decode
  wire rr_access = psel && penable;
  wire rr_wr = rr_access && pwrite;
  wire rr_rd_first = rr_access && !pwrite && !rr_rd_wait_q;
  wire [AMB_APB_AW-1:0] rr_addr = {paddr[AMB_APB_AW-1:WORD_AW], {WORD_AW{1'b0}}};

  wire rr_in_low = (paddr[AMB_APB_AW-1:LOW_BLOCK_AW] == {(AMB_APB_AW - LOW_BLOCK_AW) {1'b0}});
  wire rr_sel_stage = (paddr[AMB_APB_AW-1:STAGE_BLOCK_AW] ==
      AMB_RG_REG_TBL_DATA0[AMB_APB_AW-1:STAGE_BLOCK_AW]);
  wire [STAGE_INDEX_W-1:0] rr_stage_index = paddr[STAGE_BLOCK_AW-1:WORD_AW];
  wire [CNT_INDEX_W-1:0] rr_cnt_index = paddr[CNT_BLOCK_AW-1:WORD_AW];
  wire rr_sel_cnt = (paddr[AMB_APB_AW-1:CNT_BLOCK_AW] ==
      AMB_RG_REG_CNT_BASE[AMB_APB_AW-1:CNT_BLOCK_AW]) && (rr_cnt_index < CNT_COUNT);

  wire rr_sel_ctrl = (rr_addr == AMB_RG_REG_CTRL);
  wire rr_sel_kill_clear = (rr_addr == AMB_RG_REG_KILL_CLEAR);
  wire rr_sel_max_frame = (rr_addr == AMB_RG_REG_MAX_FRAME);
  wire rr_sel_default = (rr_addr == AMB_RG_REG_DEFAULT_ACTION);
  wire rr_sel_irq_mask = (rr_addr == AMB_RG_REG_IRQ_MASK);
  wire rr_sel_seed0 = (rr_addr == AMB_RG_REG_HASH_SEED0);
  wire rr_sel_seed1 = (rr_addr == AMB_RG_REG_HASH_SEED1);
  wire rr_sel_cycle_lo = (rr_addr == AMB_RG_REG_CYCLE_LO);
  wire rr_sel_tbl_cmd = (rr_addr == AMB_RG_REG_TBL_CMD);
  wire rr_sel_tbl_index = (rr_addr == AMB_RG_REG_TBL_INDEX);
  wire rr_sel_log_pop = (rr_addr == AMB_RG_REG_LOG_POP);

  // Oldest log entry, zero when the log is empty
  wire [LE_W-1:0] rr_log_head = rr_log_empty ? {LE_W{1'b0}} : rr_log_q[rr_log_rd_q];
  wire [AMB_TS_W-1:0] rr_log_head_ts = rr_log_empty ? {AMB_TS_W{1'b0}} : rr_log_ts_q[rr_log_rd_q];

  // Read mux
  reg [DW-1:0] rr_rdata;
  reg rr_mapped;
  reg rr_read_only;

  always @(*) begin
    rr_rdata = {DW{1'b0}};
    rr_mapped = 1'b1;
    rr_read_only = 1'b0;
    if (rr_sel_stage) begin
      rr_rdata = rr_stage_q[rr_stage_index*DW+:DW];
    end else if (rr_sel_cnt) begin
      rr_rdata = rr_cnt_q[rr_cnt_index];
      rr_read_only = 1'b1;
    end else if (!rr_in_low) begin
      rr_mapped = 1'b0;
    end else begin
      case (rr_addr)
        AMB_RG_REG_ID: begin
          rr_rdata = AMB_RG_ID_VALUE;
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_VERSION: begin
          rr_rdata = AMB_RG_VERSION_VALUE;
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_CTRL: rr_rdata[AMB_RG_CTRL_KILL] = rr_ctrl_kill_q;
        AMB_RG_REG_STATUS: begin
          rr_rdata[AMB_RG_STATUS_INIT_DONE] = rr_init_done;
          rr_rdata[AMB_RG_STATUS_KILL_ACTIVE] = rr_kill_active;
          rr_rdata[AMB_RG_STATUS_KILL_PIN] = rr_kill_pin_q;
          rr_rdata[AMB_RG_STATUS_IRQ] = irq;
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_KILL_CLEAR: rr_rdata = {DW{1'b0}};
        AMB_RG_REG_MAX_FRAME: rr_rdata[AMB_FOFF_W-1:0] = rr_max_frame_q;
        AMB_RG_REG_DEFAULT_ACTION: rr_rdata[AMB_RG_DEFAULT_ACTION_PASS] = rr_default_pass_q;
        AMB_RG_REG_IRQ_MASK: rr_rdata[AMB_RG_IRQ_MASK_LOG] = rr_irq_mask_q;
        AMB_RG_REG_HASH_SEED0: rr_rdata = rr_hash_seed0_q;
        AMB_RG_REG_HASH_SEED1: rr_rdata = rr_hash_seed1_q;
        AMB_RG_REG_CYCLE_LO: begin
          rr_rdata = rr_cycle_q[DW-1:0];
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_CYCLE_HI: begin
          rr_rdata = rr_cycle_hi_q;
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_DELAY: begin
          rr_rdata[DELAY_W-1:0] = DELAY[DELAY_W-1:0];
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_TBL_CMD: begin
          rr_rdata[AMB_RG_TBL_CMD_TABLE_LSB+:AMB_TBL_ID_W] = rr_cmd_table_q;
          rr_rdata[AMB_RG_TBL_CMD_WRITE] = rr_cmd_we_q;
        end
        AMB_RG_REG_TBL_INDEX: rr_rdata[TBL_INDEX_W-1:0] = rr_tbl_index_q;
        AMB_RG_REG_TBL_STATUS: begin
          rr_rdata[AMB_RG_TBL_STATUS_BUSY] = rr_tbl_busy;
          rr_rdata[AMB_RG_TBL_STATUS_ERR_LSB+:AMB_RG_TBL_ERR_W] = rr_tbl_err_q;
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_LOG_STATUS: begin
          rr_rdata[AMB_RG_LOG_COUNT_W-1:0] = rr_log_count_q;
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_LOG_POP: rr_rdata = {DW{1'b0}};
        AMB_RG_REG_LOG_HEAD0: begin
          rr_rdata[AMB_RG_LOG_HEAD0_REASON_LSB+:AMB_RG_REASON_W] =
              rr_log_head[LE_REASON+:AMB_RG_REASON_W];
          rr_rdata[AMB_RG_LOG_HEAD0_CLASS_LSB+:AMB_RG_CLASS_W] =
              rr_log_head[LE_CLASS+:AMB_RG_CLASS_W];
          rr_rdata[AMB_RG_LOG_HEAD0_MSG_INDEX_LSB+:AMB_RG_MSG_INDEX_W] =
              rr_log_head[LE_MSG_INDEX+:AMB_RG_MSG_INDEX_W];
          rr_rdata[AMB_RG_LOG_HEAD0_SESSION_LSB+:AMB_RG_SESSION_AW] =
              rr_log_head[LE_SESSION+:AMB_RG_SESSION_AW];
          rr_rdata[AMB_RG_LOG_HEAD0_SESSION_VALID] = rr_log_head[LE_SESSION_VALID];
          rr_rdata[AMB_RG_LOG_HEAD0_MSG_VALID] = rr_log_head[LE_MSG_VALID];
          rr_rdata[AMB_RG_LOG_HEAD0_INSTR_VALID] = rr_log_head[LE_INSTR_VALID];
          rr_rdata[AMB_RG_LOG_HEAD0_TCP] = rr_log_head[LE_TCP];
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_LOG_HEAD1: begin
          rr_rdata[AMB_RG_LOG_HEAD1_INSTR_LSB+:AMB_RG_INSTR_AW] =
              rr_log_head[LE_INSTR+:AMB_RG_INSTR_AW];
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_LOG_SEQ: begin
          rr_rdata = rr_log_head[LE_SEQ+:AMB_RG_TCP_SEQ_W];
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_LOG_TS_LO: begin
          rr_rdata = rr_log_head_ts[DW-1:0];
          rr_read_only = 1'b1;
        end
        AMB_RG_REG_LOG_TS_HI: begin
          rr_rdata = rr_log_head_ts[AMB_TS_W-1:DW];
          rr_read_only = 1'b1;
        end
        default: rr_mapped = 1'b0;
      endcase
    end
  end

  // Refused writes
  wire rr_sel_tbl_reg = rr_sel_tbl_cmd || rr_sel_tbl_index || rr_sel_stage;
  wire rr_refuse = (rr_sel_tbl_reg && rr_tbl_busy) || (rr_sel_log_pop && rr_log_empty);
  wire rr_wr_err = !rr_mapped || rr_read_only || rr_refuse;
  wire rr_wr_ok = rr_wr && !rr_wr_err;

  // Write strobes
  wire rr_cnt_clear = rr_wr_ok && rr_sel_ctrl && pwdata[AMB_RG_CTRL_CNT_CLEAR];
  wire rr_kill_clear = rr_wr_ok && rr_sel_kill_clear && pwdata[0];
  wire rr_cmd_start = rr_wr_ok && rr_sel_tbl_cmd;
  wire rr_log_pop = rr_wr_ok && rr_sel_log_pop;

  // APB response. A write answers in its first access cycle. A read waits one cycle
  // and answers from registers, so pready and pslverr are only low-depth logic.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_rd_wait_q <= 1'b0;
      rr_rd_err_q  <= 1'b0;
      rr_rdata_q   <= {DW{1'b0}};
    end else begin
      rr_rd_wait_q <= rr_rd_first;
      if (rr_rd_first) begin
        rr_rdata_q  <= rr_mapped ? rr_rdata : {DW{1'b0}};
        rr_rd_err_q <= !rr_mapped;
      end
    end
  end

  // The synchronized reset is a flop, so it can gate pready directly
  assign pready  = rst_n && (pwrite || rr_rd_wait_q);
  assign pslverr = rst_n && (pwrite ? (rr_access && rr_wr_err) : (rr_rd_wait_q && rr_rd_err_q));
  assign prdata  = rr_rdata_q;

  // Payload offsets are 11 bits, so a longer MAX_FRAME is stored as 2,048
  wire [AMB_FOFF_W-1:0] rr_max_frame_field = pwdata[AMB_FOFF_W-1:0];
  wire [AMB_FOFF_W-1:0] rr_max_frame_wr = (rr_max_frame_field > MAX_FRAME_TOP) ? MAX_FRAME_TOP :
      rr_max_frame_field;

  // Control and configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ctrl_kill_q <= 1'b0;
      rr_max_frame_q <= AMB_RG_MAX_FRAME_RESET;
      rr_default_pass_q <= 1'b0;
      rr_irq_mask_q <= 1'b0;
      rr_hash_seed0_q <= {AMB_HASH_SEED_W{1'b0}};
      rr_hash_seed1_q <= {AMB_HASH_SEED_W{1'b0}};
      rr_init_done <= 1'b0;
    end else begin
      if (rr_wr_ok && rr_sel_ctrl) begin
        rr_ctrl_kill_q <= pwdata[AMB_RG_CTRL_KILL];
      end
      if (rr_wr_ok && rr_sel_max_frame) begin
        rr_max_frame_q <= rr_max_frame_wr;
      end
      if (rr_wr_ok && rr_sel_default) begin
        rr_default_pass_q <= pwdata[AMB_RG_DEFAULT_ACTION_PASS];
      end
      if (rr_wr_ok && rr_sel_irq_mask) begin
        rr_irq_mask_q <= pwdata[AMB_RG_IRQ_MASK_LOG];
      end
      if (rr_wr_ok && rr_sel_seed0) begin
        rr_hash_seed0_q <= pwdata;
      end
      if (rr_wr_ok && rr_sel_seed1) begin
        rr_hash_seed1_q <= pwdata;
      end
      rr_init_done <= lk_init_done && rx_init_done && rs_init_done;
    end
  end

  // Kill pin latch, set wins over clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_kill_pin_q <= 1'b0;
    end else if (kill_sync) begin
      rr_kill_pin_q <= 1'b1;
    end else if (rr_kill_clear) begin
      rr_kill_pin_q <= 1'b0;
    end
  end

  assign rr_kill_active = rr_ctrl_kill_q || rr_kill_pin_q;

  // Cycle counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_cycle_q <= {AMB_TS_W{1'b0}};
      rr_cycle_hi_q <= {DW{1'b0}};
    end else begin
      rr_cycle_q <= rr_cycle_q + 1'b1;
      if (rr_rd_first && rr_sel_cycle_lo) begin
        rr_cycle_hi_q <= rr_cycle_q[AMB_TS_W-1:DW];
      end
    end
  end

  // Table command checks
  wire [AMB_TBL_ID_W-1:0] rr_new_table = pwdata[AMB_RG_TBL_CMD_TABLE_LSB+:AMB_TBL_ID_W];
  wire rr_new_we = pwdata[AMB_RG_TBL_CMD_WRITE];
  reg [TBL_INDEX_W:0] rr_new_entries;
  reg [AMB_RG_TBL_ERR_W-1:0] rr_new_err;

  always @(*) begin
    case (rr_new_table)
      AMB_RG_TBL_SESSION, AMB_RG_TBL_TCP_SEQ: rr_new_entries = SESSION_ENTRIES;
      AMB_RG_TBL_DESC: rr_new_entries = DESC_ENTRIES;
      default: rr_new_entries = INSTR_ENTRIES;
    endcase
  end

  wire rr_new_no_table = (rr_new_table >= AMB_RG_TBL_COUNT[AMB_TBL_ID_W-1:0]);
  wire rr_new_bad_index = ({1'b0, rr_tbl_index_q} >= rr_new_entries);
  wire rr_new_write_only = ((rr_new_table == AMB_RG_TBL_RELEASE) ||
      (rr_new_table == AMB_RG_TBL_FILL)) && !rr_new_we;
  wire rr_new_bad_session = (rr_new_table == AMB_RG_TBL_SESSION) && rr_new_we &&
      rr_stage_q[AMB_RG_SESSION_TCP] && rr_stage_q[AMB_RG_SESSION_ANY_SRC_PORT];

  always @(*) begin
    if (rr_new_no_table) begin
      rr_new_err = AMB_RG_TBL_ERR_TABLE;
    end else if (rr_new_bad_index) begin
      rr_new_err = AMB_RG_TBL_ERR_INDEX;
    end else if (rr_new_write_only) begin
      rr_new_err = AMB_RG_TBL_ERR_REFUSED;
    end else if (rr_new_bad_session) begin
      rr_new_err = AMB_RG_TBL_ERR_ENTRY;
    end else begin
      rr_new_err = AMB_RG_TBL_ERR_NONE;
    end
  end

  // Owning units of the new command
  wire rr_new_go = rr_cmd_start && (rr_new_err == AMB_RG_TBL_ERR_NONE);
  wire rr_new_session = (rr_new_table == AMB_RG_TBL_SESSION);
  wire rr_new_key = (rr_new_table == AMB_RG_TBL_KEY0) || (rr_new_table == AMB_RG_TBL_KEY1);
  wire rr_new_state = (rr_new_table == AMB_RG_TBL_LIMIT) ||
      (rr_new_table == AMB_RG_TBL_EXPOSURE) || (rr_new_table == AMB_RG_TBL_RELEASE) ||
      (rr_new_table == AMB_RG_TBL_FILL);

  // Read data of the command's table, with zeros above the entry
  reg [AMB_TBL_DATA_W-1:0] rr_read_data;
  reg [AMB_TBL_DATA_W-1:0] rr_read_mask;

  always @(*) begin
    rr_read_mask = {AMB_TBL_DATA_W{1'b1}};
    case (rr_cmd_table_q)
      AMB_RG_TBL_SESSION: begin
        rr_read_data = rp_tbl_rdata;
        rr_read_mask = {AMB_TBL_DATA_W{1'b1}} >> (AMB_TBL_DATA_W - AMB_RG_SESSION_ENTRY_WIDTH);
      end
      AMB_RG_TBL_DESC: begin
        rr_read_data = rx_tbl_rdata;
        rr_read_mask = {AMB_TBL_DATA_W{1'b1}} >> (AMB_TBL_DATA_W - AMB_RG_DESC_ENTRY_WIDTH);
      end
      AMB_RG_TBL_KEY0, AMB_RG_TBL_KEY1: begin
        rr_read_data = lk_ta_rdata;
        rr_read_mask = {AMB_TBL_DATA_W{1'b1}} >> (AMB_TBL_DATA_W - AMB_RG_KEY_ENTRY_WIDTH);
      end
      AMB_RG_TBL_EXPOSURE: begin
        rr_read_data = rs_tbl_rdata;
        rr_read_mask = {AMB_TBL_DATA_W{1'b1}} >> (AMB_TBL_DATA_W - AMB_RG_EXPOSURE_ENTRY_WIDTH);
      end
      AMB_RG_TBL_TCP_SEQ: begin
        rr_read_data = rv_tbl_rdata;
        rr_read_mask = {AMB_TBL_DATA_W{1'b1}} >> (AMB_TBL_DATA_W - AMB_RG_TCP_SEQ_ENTRY_WIDTH);
      end
      default: rr_read_data = rs_tbl_rdata;
    endcase
  end

  wire rr_lk_ack = rr_lk_pend_q && lk_ta_ack;
  wire rr_rp_ack = rr_rp_pend_q && rp_tbl_ack;
  wire rr_rx_ack = rr_rx_pend_q && rx_tbl_ack;
  wire rr_rs_ack = rr_rs_pend_q && rs_tbl_ack;
  wire rr_rc_ack = rr_rc_pend_q && rc_tbl_ack;
  wire rr_rv_ack = rr_rv_pend_q && rv_tbl_ack;
  wire rr_read_done = !rr_cmd_we_q && (rr_lk_ack || rr_rp_ack || rr_rx_ack || rr_rs_ack ||
      rr_rv_ack);

  // Table command state. A request clears in the cycle after its ack, and TBL_CMD is
  // refused until every request has cleared, so each request stays low for at least one
  // cycle between commands. The state and check units rely on that gap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_cmd_table_q <= {AMB_TBL_ID_W{1'b0}};
      rr_cmd_we_q <= 1'b0;
      rr_tbl_index_q <= {TBL_INDEX_W{1'b0}};
      rr_tbl_err_q <= AMB_RG_TBL_ERR_NONE;
      rr_lk_pend_q <= 1'b0;
      rr_rp_pend_q <= 1'b0;
      rr_rx_pend_q <= 1'b0;
      rr_rs_pend_q <= 1'b0;
      rr_rc_pend_q <= 1'b0;
      rr_rv_pend_q <= 1'b0;
    end else begin
      if (rr_cmd_start) begin
        rr_cmd_table_q <= rr_new_table;
        rr_cmd_we_q <= rr_new_we;
        rr_tbl_err_q <= rr_new_err;
      end
      if (rr_wr_ok && rr_sel_tbl_index) begin
        rr_tbl_index_q <= pwdata[TBL_INDEX_W-1:0];
      end
      if (rr_new_go) begin
        rr_lk_pend_q <= rr_new_key;
        rr_rp_pend_q <= rr_new_session;
        rr_rx_pend_q <= (rr_new_table == AMB_RG_TBL_DESC);
        rr_rs_pend_q <= rr_new_state;
        rr_rc_pend_q <= rr_new_session && rr_new_we;
        rr_rv_pend_q <= (rr_new_table == AMB_RG_TBL_TCP_SEQ);
      end else begin
        rr_lk_pend_q <= rr_lk_pend_q && !rr_lk_ack;
        rr_rp_pend_q <= rr_rp_pend_q && !rr_rp_ack;
        rr_rx_pend_q <= rr_rx_pend_q && !rr_rx_ack;
        rr_rs_pend_q <= rr_rs_pend_q && !rr_rs_ack;
        rr_rc_pend_q <= rr_rc_pend_q && !rr_rc_ack;
        rr_rv_pend_q <= rr_rv_pend_q && !rr_rv_ack;
      end
    end
  end

  // Staging words, written by the host while idle and by read data at the end of a read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_stage_q <= {AMB_TBL_DATA_W{1'b0}};
    end else if (rr_read_done) begin
      rr_stage_q <= rr_read_data & rr_read_mask;
    end else if (rr_wr_ok && rr_sel_stage) begin
      rr_stage_q[rr_stage_index*DW+:DW] <= pwdata;
    end
  end

  // Requests wait for the initialization sweeps
  assign rr_lk_req = rr_lk_pend_q && rr_init_done;
  assign rr_rp_req = rr_rp_pend_q && rr_init_done;
  assign rr_rx_req = rr_rx_pend_q && rr_init_done;
  assign rr_rs_req = rr_rs_pend_q && rr_init_done;
  assign rr_rc_req = rr_rc_pend_q && rr_init_done;
  assign rr_rv_req = rr_rv_pend_q && rr_init_done;

  assign rr_tbl_we = rr_cmd_we_q;
  assign rr_tbl_table = rr_cmd_table_q;
  assign rr_tbl_index = rr_tbl_index_q;
  assign rr_tbl_wdata = rr_stage_q;

  // Reject log. An entry that meets a full log is dropped even when a pop is in the same
  // cycle, because the pop is only seen from the next cycle.
  wire rr_log_full = (rr_log_count_q == LOG_FULL);
  wire rr_log_push = rej_valid && !rr_log_full;
  wire rr_log_overflow = rej_valid && rr_log_full;
  wire [LE_W-1:0] rr_log_entry = {
    rej_seq,
    rej_instr,
    rej_tcp,
    rej_instr_valid,
    rej_msg_valid,
    rej_session_valid,
    rej_session,
    rej_msg_index,
    rej_class,
    rej_reason
  };

  always @(posedge clk) begin
    if (rr_log_push) begin
      rr_log_q[rr_log_wr_q] <= rr_log_entry;
      rr_log_ts_q[rr_log_wr_q] <= rej_ts;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_log_rd_q <= {LOG_AW{1'b0}};
      rr_log_wr_q <= {LOG_AW{1'b0}};
      rr_log_count_q <= {AMB_RG_LOG_COUNT_W{1'b0}};
      irq <= 1'b0;
    end else begin
      if (rr_log_push) begin
        rr_log_wr_q <= rr_log_wr_q + 1'b1;
      end
      if (rr_log_pop) begin
        rr_log_rd_q <= rr_log_rd_q + 1'b1;
      end
      if (rr_log_push && !rr_log_pop) begin
        rr_log_count_q <= rr_log_count_q + 1'b1;
      end else if (rr_log_pop && !rr_log_push) begin
        rr_log_count_q <= rr_log_count_q - 1'b1;
      end
      irq <= !rr_log_empty && !rr_irq_mask_q;
    end
  end

  // Counter increments by index
  wire [AMB_CNT_INC_W-1:0] rr_cnt_inc[0:AMB_RG_CNT_N-1];

  assign rr_cnt_inc[AMB_RG_CNT_RX_FRAMES] = {1'b0, rxm_ev_frame};
  assign rr_cnt_inc[AMB_RG_CNT_RX_OK] = {1'b0, rxm_ev_ok};
  assign rr_cnt_inc[AMB_RG_CNT_RX_PREAMBLE_ERR] = {1'b0, rxm_ev_preamble_err};
  assign rr_cnt_inc[AMB_RG_CNT_RX_ABORT] = {1'b0, rxm_ev_abort};
  assign rr_cnt_inc[AMB_RG_CNT_RX_RUNT] = {1'b0, rxm_ev_runt};
  assign rr_cnt_inc[AMB_RG_CNT_RX_OVERSIZE] = {1'b0, rxm_ev_oversize};
  assign rr_cnt_inc[AMB_RG_CNT_RX_FCS_ERR] = {1'b0, rxm_ev_fcs_err};
  assign rr_cnt_inc[AMB_RG_CNT_RX_INIT_DROP] = {1'b0, rxm_ev_init_drop};
  assign rr_cnt_inc[AMB_RG_CNT_FRAMES_PASSED] = {1'b0, rv_ev_passed};
  assign rr_cnt_inc[AMB_RG_CNT_FRAMES_REJECTED] = {1'b0, rej_valid};
  assign rr_cnt_inc[AMB_RG_CNT_FRAMES_DEFAULT_PASS] = {1'b0, rv_ev_default_pass};
  assign rr_cnt_inc[AMB_RG_CNT_FRAMES_ARP] = {1'b0, rv_ev_arp};
  assign rr_cnt_inc[AMB_RG_CNT_TCP_RETRANS] = {1'b0, rv_ev_retrans};
  assign rr_cnt_inc[AMB_RG_CNT_TX_POISONED] = {1'b0, rd_ev_poisoned};
  assign rr_cnt_inc[AMB_RG_CNT_LATE_VERDICT] = {1'b0, rd_ev_late};
  assign rr_cnt_inc[AMB_RG_CNT_RELEASE_UNDERFLOW] = {1'b0, rs_ev_release_underflow};
  assign rr_cnt_inc[AMB_RG_CNT_LOG_OVERFLOW] = {1'b0, rr_log_overflow};
  assign rr_cnt_inc[AMB_RG_CNT_MSG_NEW] = rx_ev_msg_new;
  assign rr_cnt_inc[AMB_RG_CNT_MSG_REPLACE] = rx_ev_msg_replace;
  assign rr_cnt_inc[AMB_RG_CNT_MSG_CANCEL] = rx_ev_msg_cancel;
  assign rr_cnt_inc[AMB_RG_CNT_MSG_PASS] = rx_ev_msg_pass;
  assign rr_cnt_inc[AMB_RG_CNT_MSG_BLOCK] = rx_ev_msg_block;
  assign rr_cnt_inc[AMB_RG_CNT_MSG_UNKNOWN] = rx_ev_msg_unknown;
  assign rr_cnt_inc[AMB_RG_CNT_MSG_CHECK_PASS] = {1'b0, rc_ev_check_pass};
  assign rr_cnt_inc[AMB_RG_CNT_MSG_CHECK_FAIL] = {1'b0, rc_ev_check_fail};

  genvar reason_g;
  generate
    for (reason_g = 1; reason_g < AMB_RG_REASONS; reason_g = reason_g + 1) begin : g_rej
      assign rr_cnt_inc[AMB_RG_CNT_REJ_BASE+reason_g-1] = {
        1'b0, rej_valid && (rej_reason == reason_g[AMB_RG_REASON_W-1:0])
      };
    end
  endgenerate

  // Counters, a clear wins over an event in the same cycle
  genvar cnt_g;
  generate
    for (cnt_g = 0; cnt_g < AMB_RG_CNT_N; cnt_g = cnt_g + 1) begin : g_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rr_cnt_q[cnt_g] <= {CNT_W{1'b0}};
        end else if (rr_cnt_clear) begin
          rr_cnt_q[cnt_g] <= {CNT_W{1'b0}};
        end else begin
          rr_cnt_q[cnt_g] <= rr_cnt_q[cnt_g] + {{(CNT_W - AMB_CNT_INC_W) {1'b0}}, rr_cnt_inc[cnt_g]};
        end
      end
    end
  endgenerate

  // Outputs
  assign rr_max_frame = rr_max_frame_q;
  assign rr_default_pass = rr_default_pass_q;
  assign rr_hash_seed0 = rr_hash_seed0_q;
  assign rr_hash_seed1 = rr_hash_seed1_q;
  assign rr_now = rr_cycle_q;

endmodule
