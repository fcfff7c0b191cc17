// APB slave with control and status, counters, timestamps and the bank swap.
// A transfer is decoded in its setup cycle, and its read data, pslverr and write strobes
// are registered at the edge that ends that cycle. Writes take effect at the edge that ends
// the access cycle. Every output comes from a flop, and the table registers are read
// straight from table access's outputs, so the read path ends at prdata's flops.
module amb_regs (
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
    init_done,
    rg_max_frame,
    rg_active_bank,
    rg_now,
    rg_hash_seed0,
    rg_hash_seed1,
    rg_kill,
    rg_rate_refill,
    rg_rate_burst,
    rg_rate_load,
    rg_oid_load,
    rg_oid_value,
    rg_htx_send,
    rg_htx_len,
    cc_next_oid,
    tx_htx_busy,
    rxm_frame_start,
    rxm_frame_bank,
    cc_frame_retire,
    cc_frame_retire_bank,
    cc_bank_busy,
    tx_ts_valid,
    tx_ts_rx,
    cnt_inc,
    rg_tbl_wr,
    rg_tbl_addr,
    rg_tbl_wdata,
    rg_swap_pending,
    ta_busy,
    ta_err,
    ta_we,
    ta_table,
    ta_bank,
    ta_index,
    ta_wdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  localparam integer FRAME_CNT_W = 6;
  localparam integer CNT_W = 32;
  localparam integer CNT_INDEX_W = 6;
  localparam integer ERR_W = 2;
  localparam [AMB_HTX_LEN_W-1:0] HTX_LEN_MAX = AMB_HTX_BYTES[AMB_HTX_LEN_W-1:0];
  localparam [CNT_INDEX_W-1:0] CNT_COUNT = AMB_CNT_N[CNT_INDEX_W-1:0];

  // Address block sizes
  localparam integer LOW_BLOCK_AW = 7;
  localparam integer STAGE_BLOCK_AW = 6;
  localparam integer STAGE_WORD_AW = 4;
  localparam integer CNT_BLOCK_AW = 8;
  localparam integer WORD_AW = 2;
  localparam integer HALF_W = AMB_APB_DW;

  input wire clk;
  input wire rst_n;

  input wire psel;
  input wire penable;
  input wire pwrite;
  // Byte lanes are ignored, so paddr[1:0] is unused
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_APB_AW-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMB_APB_DW-1:0] pwdata;
  output wire [AMB_APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;

  input wire kill_sync;
  input wire init_done;

  output wire [AMB_FOFF_W-1:0] rg_max_frame;
  output wire rg_active_bank;
  output wire [AMB_TS_W-1:0] rg_now;
  output wire [AMB_HASH_SEED_W-1:0] rg_hash_seed0;
  output wire [AMB_HASH_SEED_W-1:0] rg_hash_seed1;
  output wire rg_kill;
  output wire [AMB_RATE_W-1:0] rg_rate_refill;
  output wire [AMB_RATE_W-1:0] rg_rate_burst;
  output reg rg_rate_load;
  output reg rg_oid_load;
  output reg [AMB_OID_W-1:0] rg_oid_value;
  output reg rg_htx_send;
  output wire [AMB_HTX_LEN_W-1:0] rg_htx_len;

  input wire [AMB_OID_W-1:0] cc_next_oid;
  input wire tx_htx_busy;
  input wire rxm_frame_start;
  input wire rxm_frame_bank;
  input wire cc_frame_retire;
  input wire cc_frame_retire_bank;
  input wire [AMB_BANKS-1:0] cc_bank_busy;
  input wire tx_ts_valid;
  input wire [AMB_TS_W-1:0] tx_ts_rx;
  input wire [AMB_CNT_N*AMB_CNT_INC_W-1:0] cnt_inc;

  output wire rg_tbl_wr;
  output wire [AMB_TBL_REG_AW-1:0] rg_tbl_addr;
  output wire [AMB_APB_DW-1:0] rg_tbl_wdata;
  output wire rg_swap_pending;
  input wire ta_busy;
  input wire [ERR_W-1:0] ta_err;
  input wire ta_we;
  input wire [AMB_TBL_ID_W-1:0] ta_table;
  input wire ta_bank;
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;

  // Register state
  reg rg_ctrl_kill;
  reg rg_kill_pin;
  reg [AMB_FOFF_W-1:0] rg_max_frame_q;
  reg [AMB_RATE_W-1:0] rg_rate_refill_q;
  reg [AMB_RATE_W-1:0] rg_rate_burst_q;
  reg [HALF_W-1:0] rg_oid_lo_hold;
  reg [HALF_W-1:0] rg_oid_hi_latch;
  wire [AMB_OID_W-1:0] rg_oid_now;
  reg [AMB_HASH_SEED_W-1:0] rg_hash_seed0_q;
  reg [AMB_HASH_SEED_W-1:0] rg_hash_seed1_q;
  reg [AMB_HTX_LEN_W-1:0] rg_htx_len_q;
  reg [AMB_TS_W-1:0] rg_cycle;
  reg [HALF_W-1:0] rg_cycle_hi_latch;
  reg [AMB_TS_W-1:0] rg_last_rx_ts;
  reg [AMB_TS_W-1:0] rg_last_tx_ts;
  reg [HALF_W-1:0] rg_rx_ts_hi_latch;
  reg [HALF_W-1:0] rg_tx_ts_hi_latch;
  reg rg_bank;
  reg rg_swap_pending_q;
  reg [FRAME_CNT_W-1:0] rg_frames_bank0;
  reg [FRAME_CNT_W-1:0] rg_frames_bank1;
  reg [CNT_W-1:0] rg_cnt[0:AMB_CNT_N-1];

  // Response and write strobes, registered in the setup cycle
  reg rg_ready_q;
  reg rg_err_q;
  reg [AMB_APB_DW-1:0] rg_rdata_q;
  reg [AMB_APB_DW-1:0] rg_wdata_q;
  reg [AMB_TBL_REG_AW-1:0] rg_tbl_addr_q;
  reg rg_tbl_wr_q;
  reg rg_wr_ctrl;
  reg rg_swap_accept;
  reg rg_kill_clear;
  reg rg_wr_max_frame;
  reg rg_wr_refill;
  reg rg_wr_burst;
  reg rg_wr_oid_lo;
  reg rg_wr_oid_hi;
  reg rg_wr_seed0;
  reg rg_wr_seed1;
  reg rg_wr_htx;

  // Capture cycle
  // This is the setup cycle, or the first access cycle of a transfer whose setup cycle
  // fell in reset. pready is low in that access cycle, so the transfer waits one cycle.
  wire rg_capture = psel & (~penable | ~rg_ready_q);
  wire rg_wr = rg_capture & pwrite;
  wire rg_rd = rg_capture & ~pwrite;
  wire [AMB_APB_AW-1:0] rg_addr = {paddr[AMB_APB_AW-1:WORD_AW], {WORD_AW{1'b0}}};

  // Address decode
  wire rg_in_low = (paddr[AMB_APB_AW-1:LOW_BLOCK_AW] == {(AMB_APB_AW - LOW_BLOCK_AW) {1'b0}});
  wire rg_sel_tbl_cmd = (rg_addr == AMB_REG_TBL_CMD);
  wire rg_sel_tbl_index = (rg_addr == AMB_REG_TBL_INDEX);
  wire rg_sel_stage = (paddr[AMB_APB_AW-1:STAGE_BLOCK_AW] ==
      AMB_REG_TBL_DATA0[AMB_APB_AW-1:STAGE_BLOCK_AW]);
  wire [STAGE_WORD_AW-1:0] rg_stage_word = paddr[STAGE_BLOCK_AW-1:WORD_AW];
  wire [CNT_INDEX_W-1:0] rg_cnt_index = paddr[CNT_BLOCK_AW-1:WORD_AW];
  wire rg_sel_cnt = (paddr[AMB_APB_AW-1:CNT_BLOCK_AW] ==
      AMB_REG_CNT_BASE[AMB_APB_AW-1:CNT_BLOCK_AW]) && (rg_cnt_index < CNT_COUNT);

  wire rg_sel_ctrl = (rg_addr == AMB_REG_CTRL);
  wire rg_sel_bank_swap = (rg_addr == AMB_REG_BANK_SWAP);
  wire rg_sel_kill_clear = (rg_addr == AMB_REG_KILL_CLEAR);
  wire rg_sel_max_frame = (rg_addr == AMB_REG_MAX_FRAME);
  wire rg_sel_rate_refill = (rg_addr == AMB_REG_RATE_REFILL);
  wire rg_sel_rate_burst = (rg_addr == AMB_REG_RATE_BURST);
  wire rg_sel_oid_lo = (rg_addr == AMB_REG_ORDER_ID_LO);
  wire rg_sel_oid_hi = (rg_addr == AMB_REG_ORDER_ID_HI);
  wire rg_sel_seed0 = (rg_addr == AMB_REG_HASH_SEED0);
  wire rg_sel_seed1 = (rg_addr == AMB_REG_HASH_SEED1);
  wire rg_sel_htx_ctrl = (rg_addr == AMB_REG_HOST_TX_CTRL);
  wire rg_sel_cycle_lo = (rg_addr == AMB_REG_CYCLE_LO);
  wire rg_sel_rx_ts_lo = (rg_addr == AMB_REG_LAST_RX_TS_LO);
  wire rg_sel_tx_ts_lo = (rg_addr == AMB_REG_LAST_TX_TS_LO);
  wire rg_sel_tbl_wr = rg_sel_tbl_cmd | rg_sel_tbl_index | rg_sel_stage;

  // Refused writes
  // Refusals use the state of the setup cycle. Only an earlier write can raise one of
  // their causes, so a write accepted there is still acceptable at its access edge.
  wire rg_htx_busy = tx_htx_busy | rg_htx_send;
  wire [AMB_HTX_LEN_W-1:0] rg_htx_wr_len = pwdata[AMB_HTX_LEN_W-1:0];
  wire rg_htx_wr_send = pwdata[AMB_HTX_CTRL_SEND];
  // A HOST_TX table write still waiting for its RAM port would land under the frame
  wire rg_htx_refuse = rg_htx_wr_send & (rg_htx_busy | ta_busy |
      (rg_htx_wr_len == {AMB_HTX_LEN_W{1'b0}}) | (rg_htx_wr_len > HTX_LEN_MAX));
  wire rg_swap_refuse = ta_busy | rg_swap_pending_q;

  // Read mux
  reg [AMB_APB_DW-1:0] rg_rdata;
  reg rg_mapped;
  reg rg_read_only;
  reg [CNT_W-1:0] rg_cnt_rdata;
  reg [AMB_APB_DW-1:0] rg_stage_rdata;
  integer cnt_i;
  integer word_i;

  always @(*) begin
    rg_cnt_rdata = {CNT_W{1'b0}};
    for (cnt_i = 0; cnt_i < AMB_CNT_N; cnt_i = cnt_i + 1) begin
      if (rg_cnt_index == cnt_i[5:0]) begin
        rg_cnt_rdata = rg_cnt[cnt_i];
      end
    end
  end

  always @(*) begin
    rg_stage_rdata = {AMB_APB_DW{1'b0}};
    for (word_i = 0; word_i < AMB_TBL_WORDS; word_i = word_i + 1) begin
      rg_stage_rdata = rg_stage_rdata | (ta_wdata[word_i*AMB_APB_DW+:AMB_APB_DW] &
          {AMB_APB_DW{rg_stage_word == word_i[STAGE_WORD_AW-1:0]}});
    end
  end

  always @(*) begin
    rg_rdata = {AMB_APB_DW{1'b0}};
    rg_mapped = 1'b1;
    rg_read_only = 1'b0;
    if (rg_sel_stage) begin
      rg_rdata = rg_stage_rdata;
    end else if (rg_sel_cnt) begin
      rg_rdata = rg_cnt_rdata;
      rg_read_only = 1'b1;
    end else if (!rg_in_low) begin
      rg_mapped = 1'b0;
    end else begin
      case (rg_addr)
        AMB_REG_ID: begin
          rg_rdata = AMB_ID_VALUE;
          rg_read_only = 1'b1;
        end
        AMB_REG_VERSION: begin
          rg_rdata = AMB_VERSION_VALUE;
          rg_read_only = 1'b1;
        end
        AMB_REG_CTRL: rg_rdata[AMB_CTRL_KILL] = rg_ctrl_kill;
        AMB_REG_STATUS: begin
          rg_rdata[AMB_STATUS_INIT_DONE] = init_done;
          rg_rdata[AMB_STATUS_ACTIVE_BANK] = rg_bank;
          rg_rdata[AMB_STATUS_SWAP_PENDING] = rg_swap_pending_q;
          rg_rdata[AMB_STATUS_KILL_ACTIVE] = rg_kill;
          rg_rdata[AMB_STATUS_KILL_PIN] = rg_kill_pin;
          rg_rdata[AMB_STATUS_HOST_TX_BUSY] = rg_htx_busy;
          rg_read_only = 1'b1;
        end
        AMB_REG_BANK_SWAP: rg_rdata = {AMB_APB_DW{1'b0}};
        AMB_REG_KILL_CLEAR: rg_rdata = {AMB_APB_DW{1'b0}};
        AMB_REG_MAX_FRAME: rg_rdata[AMB_FOFF_W-1:0] = rg_max_frame_q;
        AMB_REG_RATE_REFILL: rg_rdata[AMB_RATE_W-1:0] = rg_rate_refill_q;
        AMB_REG_RATE_BURST: rg_rdata[AMB_RATE_W-1:0] = rg_rate_burst_q;
        AMB_REG_ORDER_ID_LO: rg_rdata = rg_oid_now[HALF_W-1:0];
        AMB_REG_ORDER_ID_HI: rg_rdata = rg_oid_hi_latch;
        AMB_REG_HASH_SEED0: rg_rdata = rg_hash_seed0_q;
        AMB_REG_HASH_SEED1: rg_rdata = rg_hash_seed1_q;
        AMB_REG_HOST_TX_CTRL: rg_rdata[AMB_HTX_LEN_W-1:0] = rg_htx_len_q;
        AMB_REG_CYCLE_LO: begin
          rg_rdata = rg_cycle[HALF_W-1:0];
          rg_read_only = 1'b1;
        end
        AMB_REG_CYCLE_HI: begin
          rg_rdata = rg_cycle_hi_latch;
          rg_read_only = 1'b1;
        end
        AMB_REG_LAST_RX_TS_LO: begin
          rg_rdata = rg_last_rx_ts[HALF_W-1:0];
          rg_read_only = 1'b1;
        end
        AMB_REG_LAST_RX_TS_HI: begin
          rg_rdata = rg_rx_ts_hi_latch;
          rg_read_only = 1'b1;
        end
        AMB_REG_LAST_TX_TS_LO: begin
          rg_rdata = rg_last_tx_ts[HALF_W-1:0];
          rg_read_only = 1'b1;
        end
        AMB_REG_LAST_TX_TS_HI: begin
          rg_rdata = rg_tx_ts_hi_latch;
          rg_read_only = 1'b1;
        end
        AMB_REG_TBL_CMD: begin
          rg_rdata[AMB_TBL_CMD_TABLE_LSB+:AMB_TBL_ID_W] = ta_table;
          rg_rdata[AMB_TBL_CMD_WRITE] = ta_we;
          rg_rdata[AMB_TBL_CMD_BANK] = ta_bank;
        end
        AMB_REG_TBL_INDEX: rg_rdata[AMB_TBL_IDX_W-1:0] = ta_index;
        AMB_REG_TBL_STATUS: begin
          rg_rdata[AMB_TBL_STATUS_BUSY] = ta_busy;
          rg_rdata[AMB_TBL_STATUS_ERR_LSB+:ERR_W] = ta_err;
          rg_read_only = 1'b1;
        end
        default: rg_mapped = 1'b0;
      endcase
    end
  end

  // Response
  wire rg_refuse = (rg_sel_bank_swap & rg_swap_refuse) | (rg_sel_htx_ctrl & rg_htx_refuse) |
      (rg_sel_tbl_wr & ta_busy);

  // pready is low in reset and in the cycle after it, and high from then on
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ready_q <= 1'b0;
      rg_err_q   <= 1'b0;
      rg_rdata_q <= {AMB_APB_DW{1'b0}};
    end else begin
      rg_ready_q <= 1'b1;
      rg_err_q   <= rg_capture & (~rg_mapped | (pwrite & (rg_read_only | rg_refuse)));
      rg_rdata_q <= (rg_rd & rg_mapped) ? rg_rdata : {AMB_APB_DW{1'b0}};
    end
  end

  // Write strobes for the access cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_wr_ctrl <= 1'b0;
      rg_swap_accept <= 1'b0;
      rg_kill_clear <= 1'b0;
      rg_wr_max_frame <= 1'b0;
      rg_wr_refill <= 1'b0;
      rg_wr_burst <= 1'b0;
      rg_wr_oid_lo <= 1'b0;
      rg_wr_oid_hi <= 1'b0;
      rg_wr_seed0 <= 1'b0;
      rg_wr_seed1 <= 1'b0;
      rg_wr_htx <= 1'b0;
      rg_tbl_wr_q <= 1'b0;
    end else begin
      rg_wr_ctrl <= rg_wr & rg_sel_ctrl;
      rg_swap_accept <= rg_wr & rg_sel_bank_swap & ~rg_swap_refuse;
      rg_kill_clear <= rg_wr & rg_sel_kill_clear & pwdata[0];
      rg_wr_max_frame <= rg_wr & rg_sel_max_frame;
      rg_wr_refill <= rg_wr & rg_sel_rate_refill;
      rg_wr_burst <= rg_wr & rg_sel_rate_burst;
      rg_wr_oid_lo <= rg_wr & rg_sel_oid_lo;
      rg_wr_oid_hi <= rg_wr & rg_sel_oid_hi;
      rg_wr_seed0 <= rg_wr & rg_sel_seed0;
      rg_wr_seed1 <= rg_wr & rg_sel_seed1;
      rg_wr_htx <= rg_wr & rg_sel_htx_ctrl & ~rg_htx_refuse;
      rg_tbl_wr_q <= rg_wr & rg_sel_tbl_wr & ~ta_busy;
    end
  end

  // Write data and table register address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_wdata_q <= {AMB_APB_DW{1'b0}};
      rg_tbl_addr_q <= {AMB_TBL_REG_AW{1'b0}};
    end else if (rg_wr) begin
      rg_wdata_q <= pwdata;
      rg_tbl_addr_q <= rg_addr[AMB_TBL_REG_AW-1:0];
    end
  end

  wire rg_cnt_clear = rg_wr_ctrl & rg_wdata_q[AMB_CTRL_CNT_CLEAR];

  // Control and configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctrl_kill <= 1'b0;
      rg_max_frame_q <= AMB_MAX_FRAME_RESET;
      rg_rate_refill_q <= AMB_RATE_REFILL_RESET;
      rg_rate_burst_q <= AMB_RATE_BURST_RESET;
      rg_hash_seed0_q <= {AMB_HASH_SEED_W{1'b0}};
      rg_hash_seed1_q <= {AMB_HASH_SEED_W{1'b0}};
      rg_htx_len_q <= {AMB_HTX_LEN_W{1'b0}};
      rg_rate_load <= 1'b0;
      rg_htx_send <= 1'b0;
    end else begin
      if (rg_wr_ctrl) begin
        rg_ctrl_kill <= rg_wdata_q[AMB_CTRL_KILL];
      end
      if (rg_wr_max_frame) begin
        rg_max_frame_q <= rg_wdata_q[AMB_FOFF_W-1:0];
      end
      if (rg_wr_refill) begin
        rg_rate_refill_q <= rg_wdata_q[AMB_RATE_W-1:0];
      end
      if (rg_wr_burst) begin
        rg_rate_burst_q <= rg_wdata_q[AMB_RATE_W-1:0];
      end
      if (rg_wr_seed0) begin
        rg_hash_seed0_q <= rg_wdata_q;
      end
      if (rg_wr_seed1) begin
        rg_hash_seed1_q <= rg_wdata_q;
      end
      if (rg_wr_htx) begin
        rg_htx_len_q <= rg_wdata_q[AMB_HTX_LEN_W-1:0];
      end
      rg_rate_load <= rg_wr_refill | rg_wr_burst;
      rg_htx_send  <= rg_wr_htx & rg_wdata_q[AMB_HTX_CTRL_SEND];
    end
  end

  // Kill latch, set wins over clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_kill_pin <= 1'b0;
    end else if (kill_sync) begin
      rg_kill_pin <= 1'b1;
    end else if (rg_kill_clear) begin
      rg_kill_pin <= 1'b0;
    end
  end

  assign rg_kill = rg_ctrl_kill | rg_kill_pin;

  // Order ID load and readback
  // Commit control loads a written ID one edge after the write, so reads take the value
  // being loaded, as fires do.
  assign rg_oid_now = rg_oid_load ? rg_oid_value : cc_next_oid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_oid_lo_hold <= {HALF_W{1'b0}};
      rg_oid_hi_latch <= {HALF_W{1'b0}};
      rg_oid_load <= 1'b0;
      rg_oid_value <= {AMB_OID_W{1'b0}};
    end else begin
      if (rg_wr_oid_lo) begin
        rg_oid_lo_hold <= rg_wdata_q;
      end
      if (rg_rd & rg_sel_oid_lo) begin
        rg_oid_hi_latch <= rg_oid_now[AMB_OID_W-1:HALF_W];
      end
      rg_oid_load <= rg_wr_oid_hi;
      if (rg_wr_oid_hi) begin
        rg_oid_value <= {rg_wdata_q, rg_oid_lo_hold};
      end
    end
  end

  // Cycle counter and timestamps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_cycle <= {AMB_TS_W{1'b0}};
      rg_cycle_hi_latch <= {HALF_W{1'b0}};
      rg_last_rx_ts <= {AMB_TS_W{1'b0}};
      rg_last_tx_ts <= {AMB_TS_W{1'b0}};
      rg_rx_ts_hi_latch <= {HALF_W{1'b0}};
      rg_tx_ts_hi_latch <= {HALF_W{1'b0}};
    end else begin
      rg_cycle <= rg_cycle + 1'b1;
      if (tx_ts_valid) begin
        rg_last_rx_ts <= tx_ts_rx;
        rg_last_tx_ts <= rg_cycle;
      end
      if (rg_rd & rg_sel_cycle_lo) begin
        rg_cycle_hi_latch <= rg_cycle[AMB_TS_W-1:HALF_W];
      end
      if (rg_rd & rg_sel_rx_ts_lo) begin
        rg_rx_ts_hi_latch <= rg_last_rx_ts[AMB_TS_W-1:HALF_W];
      end
      if (rg_rd & rg_sel_tx_ts_lo) begin
        rg_tx_ts_hi_latch <= rg_last_tx_ts[AMB_TS_W-1:HALF_W];
      end
    end
  end

  // Event counters, clear wins over an event
  genvar cnt_g;
  generate
    for (cnt_g = 0; cnt_g < AMB_CNT_N; cnt_g = cnt_g + 1) begin : g_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rg_cnt[cnt_g] <= {CNT_W{1'b0}};
        end else if (rg_cnt_clear) begin
          rg_cnt[cnt_g] <= {CNT_W{1'b0}};
        end else begin
          rg_cnt[cnt_g] <= rg_cnt[cnt_g] +
              {{(CNT_W-AMB_CNT_INC_W){1'b0}}, cnt_inc[cnt_g*AMB_CNT_INC_W+:AMB_CNT_INC_W]};
        end
      end
    end
  endgenerate

  // Frames in flight per bank
  wire rg_start_bank0 = rxm_frame_start & ~rxm_frame_bank;
  wire rg_start_bank1 = rxm_frame_start & rxm_frame_bank;
  wire rg_retire_bank0 = cc_frame_retire & ~cc_frame_retire_bank;
  wire rg_retire_bank1 = cc_frame_retire & cc_frame_retire_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_frames_bank0 <= {FRAME_CNT_W{1'b0}};
      rg_frames_bank1 <= {FRAME_CNT_W{1'b0}};
    end else begin
      if (rg_start_bank0 != rg_retire_bank0) begin
        rg_frames_bank0 <= rg_start_bank0 ? rg_frames_bank0 + 1'b1 : rg_frames_bank0 - 1'b1;
      end
      if (rg_start_bank1 != rg_retire_bank1) begin
        rg_frames_bank1 <= rg_start_bank1 ? rg_frames_bank1 + 1'b1 : rg_frames_bank1 - 1'b1;
      end
    end
  end

  // Bank swap
  // A frame whose /S/ shared the swap's access cycle has its start pulse one cycle later,
  // so the old bank is only idle when no start pulse for it is in this cycle either.
  wire rg_old_bank = ~rg_bank;
  wire [FRAME_CNT_W-1:0] rg_old_frames = rg_old_bank ? rg_frames_bank1 : rg_frames_bank0;
  wire rg_old_start = rg_old_bank ? rg_start_bank1 : rg_start_bank0;
  wire rg_old_idle = (rg_old_frames == {FRAME_CNT_W{1'b0}}) & ~rg_old_start &
      ~cc_bank_busy[rg_old_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_bank <= 1'b0;
      rg_swap_pending_q <= 1'b0;
    end else if (rg_swap_accept) begin
      rg_bank <= ~rg_bank;
      rg_swap_pending_q <= 1'b1;
    end else if (rg_swap_pending_q && rg_old_idle) begin
      rg_swap_pending_q <= 1'b0;
    end
  end

  // Outputs
  assign prdata = rg_rdata_q;
  assign pready = rg_ready_q;
  assign pslverr = rg_err_q;
  assign rg_max_frame = rg_max_frame_q;
  assign rg_active_bank = rg_bank;
  assign rg_now = rg_cycle;
  assign rg_hash_seed0 = rg_hash_seed0_q;
  assign rg_hash_seed1 = rg_hash_seed1_q;
  assign rg_rate_refill = rg_rate_refill_q;
  assign rg_rate_burst = rg_rate_burst_q;
  assign rg_htx_len = rg_htx_len_q;
  assign rg_tbl_wr = rg_tbl_wr_q;
  assign rg_tbl_addr = rg_tbl_addr_q;
  assign rg_tbl_wdata = rg_wdata_q;
  assign rg_swap_pending = rg_swap_pending_q;

endmodule
