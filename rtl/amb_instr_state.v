// Instrument state.
// Every lookup reads the instrument's row in its compare cycle, and the row waits in a
// small FIFO until its message record arrives from the scaler, kept current against
// every later write. The merge updates the speculative copy chosen by the committed and
// dirty bits of that moment, and a frame's verdict flips or drops every dirty copy.
// Writes wait in a buffer for free port cycles, and host requests join the merge order.
module amb_instr_state #(
    parameter integer FEED_AW  = 6,
    parameter integer INSTR_AW = 12
) (
    clk,
    rst_n,
    lk_valid,
    lk_msg,
    lk_hit,
    lk_index,
    ps_rec_valid,
    ps_rec_msg,
    ps_rec_kind,
    ps_rec_eval,
    ps_rec_present,
    ps_rec_bid_px,
    ps_rec_bid_qty,
    ps_rec_ask_px,
    ps_rec_ask_qty,
    ps_rec_trade_px,
    ps_rec_trade_qty,
    ps_rec_feed,
    ps_rec_bank,
    ps_rec_policy,
    ps_rec_ts,
    ps_verdict_valid,
    ps_verdict_pass,
    ps_verdict_bank,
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
    st_init_done,
    ta_st_req,
    ta_we,
    ta_index,
    ta_wdata,
    st_ta_ack,
    st_ta_rdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  // A copy uses the STATE entry layout up to the valid bits
  localparam integer COPY_W = AMB_STE_TRADE_VALID + 1;
  localparam integer ROW_W = 2 * COPY_W;
  localparam integer ROWS = 1 << INSTR_AW;

  // Queue sizes
  localparam integer WAIT_DEPTH = 4;
  localparam integer WAIT_AW = 2;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_AW = 2;
  localparam integer WB_DEPTH = 4;
  localparam integer WB_AW = 2;

  // A host write waits for this much room in the write buffer
  localparam [WB_AW:0] WB_HOST_MAX = 1;

  input wire clk;
  input wire rst_n;

  input wire lk_valid;
  input wire [AMB_MSGNUM_W-1:0] lk_msg;
  input wire lk_hit;
  input wire [INSTR_AW-1:0] lk_index;

  input wire ps_rec_valid;
  input wire [AMB_MSGNUM_W-1:0] ps_rec_msg;
  input wire [AMB_REC_KIND_W-1:0] ps_rec_kind;
  input wire ps_rec_eval;
  input wire [AMB_PRES_W-1:0] ps_rec_present;
  input wire [AMB_PX_W-1:0] ps_rec_bid_px;
  input wire [AMB_QTY_W-1:0] ps_rec_bid_qty;
  input wire [AMB_PX_W-1:0] ps_rec_ask_px;
  input wire [AMB_QTY_W-1:0] ps_rec_ask_qty;
  input wire [AMB_PX_W-1:0] ps_rec_trade_px;
  input wire [AMB_QTY_W-1:0] ps_rec_trade_qty;
  input wire [FEED_AW-1:0] ps_rec_feed;
  input wire ps_rec_bank;
  input wire ps_rec_policy;
  input wire [AMB_TS_W-1:0] ps_rec_ts;
  input wire ps_verdict_valid;
  input wire ps_verdict_pass;
  input wire ps_verdict_bank;

  output reg st_valid;
  output reg [AMB_MSGNUM_W-1:0] st_msg;
  output reg st_hit;
  output reg st_eval;
  output reg [INSTR_AW-1:0] st_index;
  output reg [AMB_PX_W-1:0] st_bid_px;
  output reg [AMB_QTY_W-1:0] st_bid_qty;
  output reg st_bid_valid;
  output reg [AMB_PX_W-1:0] st_ask_px;
  output reg [AMB_QTY_W-1:0] st_ask_qty;
  output reg st_ask_valid;
  output reg [FEED_AW-1:0] st_feed;
  output reg st_bank;
  output reg st_policy;
  output reg [AMB_TS_W-1:0] st_ts;
  output reg st_verdict_valid;
  output reg st_verdict_pass;
  output reg st_verdict_bank;
  output reg st_init_done;

  input wire ta_st_req;
  input wire ta_we;
  // Table access checks the index range and the STATE layout ends at bit 290.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg st_ta_ack;
  output reg [AMB_TBL_DATA_W-1:0] st_ta_rdata;

  // Record fields carried by the operation queue
  localparam integer REC_W = AMB_MSGNUM_W + AMB_REC_KIND_W + 1 + AMB_PRES_W + 3 * AMB_PX_W +
      3 * AMB_QTY_W + FEED_AW + 1 + 1 + AMB_TS_W;

  // Committed and dirty bits
  reg [ROWS-1:0] st_committed;
  reg [ROWS-1:0] st_dirty;

  // Merge write register, the youngest write of all
  reg st_last_valid_s7;
  reg [INSTR_AW-1:0] st_last_idx_s7;
  reg [ROW_W-1:0] st_last_row_s7;

  // Write buffer
  reg [ROW_W-1:0] st_wb_row[0:WB_DEPTH-1];
  reg [INSTR_AW-1:0] st_wb_idx[0:WB_DEPTH-1];
  reg [WB_AW-1:0] st_wb_rd_ptr;
  reg [WB_AW-1:0] st_wb_wr_ptr;
  reg [WB_AW:0] st_wb_count;

  // Row FIFO
  reg [ROW_W-1:0] st_wait_row[0:WAIT_DEPTH-1];
  reg [INSTR_AW-1:0] st_wait_idx[0:WAIT_DEPTH-1];
  // Message numbers of waiting rows are only compared with records by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AMB_MSGNUM_W-1:0] st_wait_msg[0:WAIT_DEPTH-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [WAIT_DEPTH-1:0] st_wait_hit;
  reg [WAIT_AW-1:0] st_wait_rd_ptr;
  reg [WAIT_AW-1:0] st_wait_wr_ptr;
  reg [WAIT_AW:0] st_wait_count;

  // Operation queue of records and verdicts
  reg [REC_W-1:0] st_queue_rec[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] st_queue_verdict;
  reg [QUEUE_DEPTH-1:0] st_queue_pass;
  reg [QUEUE_DEPTH-1:0] st_queue_bank;
  reg [QUEUE_AW-1:0] st_queue_rd_ptr;
  reg [QUEUE_AW-1:0] st_queue_wr_ptr;
  reg [QUEUE_AW:0] st_queue_count;

  // Host request state
  reg st_host_busy;
  reg st_host_rd_s3;

  // Initialization sweep
  reg [INSTR_AW-1:0] st_sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_sweep_addr <= {INSTR_AW{1'b0}};
      st_init_done  <= 1'b0;
    end else if (!st_init_done) begin
      st_sweep_addr <= st_sweep_addr + 1'b1;
      if (st_sweep_addr == ROWS[INSTR_AW-1:0] - 1'b1) begin
        st_init_done <= 1'b1;
      end
    end
  end

  // RAM port
  // Every lookup takes the port, miss or hit, so that lk_hit stays off the port control.
  wire [INSTR_AW-1:0] st_host_idx = ta_index[INSTR_AW-1:0];
  wire st_wb_empty = (st_wb_count == {(WB_AW + 1) {1'b0}});
  wire st_host_rd_go_s2 = ta_st_req && !ta_we && st_init_done && !st_host_busy && !lk_valid &&
      st_wb_empty;
  wire st_port_free_s2 = st_init_done && !lk_valid && !st_host_rd_go_s2;
  wire st_drain_buf = st_port_free_s2 && !st_wb_empty;
  wire st_drain_mw = st_port_free_s2 && st_wb_empty && st_last_valid_s7;

  reg st_ram_en;
  reg st_ram_we;
  reg [INSTR_AW-1:0] st_ram_addr;
  reg [ROW_W-1:0] st_ram_wdata;
  wire [ROW_W-1:0] st_ram_rdata_s3;

  always @* begin
    st_ram_en = 1'b0;
    st_ram_we = 1'b0;
    st_ram_addr = lk_index;
    st_ram_wdata = st_wb_row[st_wb_rd_ptr];
    if (!st_init_done) begin
      st_ram_en = 1'b1;
      st_ram_we = 1'b1;
      st_ram_addr = st_sweep_addr;
      st_ram_wdata = {ROW_W{1'b0}};
    end else if (lk_valid) begin
      st_ram_en = 1'b1;
    end else if (st_host_rd_go_s2) begin
      st_ram_en   = 1'b1;
      st_ram_addr = st_host_idx;
    end else if (st_drain_buf) begin
      st_ram_en   = 1'b1;
      st_ram_we   = 1'b1;
      st_ram_addr = st_wb_idx[st_wb_rd_ptr];
    end else if (st_drain_mw) begin
      st_ram_en = 1'b1;
      st_ram_we = 1'b1;
      st_ram_addr = st_last_idx_s7;
      st_ram_wdata = st_last_row_s7;
    end
  end

  amb_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS),
      .AW(INSTR_AW)
  ) u_state_ram (
      .clk(clk),
      .ram_en(st_ram_en),
      .ram_we(st_ram_we),
      .ram_addr(st_ram_addr),
      .ram_wdata(st_ram_wdata),
      .ram_rdata(st_ram_rdata_s3)
  );

  // Row arrival
  reg st_lk_valid_s3;
  reg st_lk_hit_s3;
  reg [AMB_MSGNUM_W-1:0] st_lk_msg_s3;
  reg [INSTR_AW-1:0] st_rd_idx_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_lk_valid_s3 <= 1'b0;
      st_host_rd_s3  <= 1'b0;
    end else begin
      st_lk_valid_s3 <= lk_valid;
      st_host_rd_s3  <= st_host_rd_go_s2;
    end
  end

  always @(posedge clk) begin
    st_lk_hit_s3 <= lk_hit;
    st_lk_msg_s3 <= lk_msg;
    st_rd_idx_s3 <= st_ram_addr;
  end

  // The RAM is older than the write buffer, which is older than the merge write
  reg [ROW_W-1:0] st_arrive_row_s3;
  reg [WB_AW-1:0] st_wb_pos;
  integer wb_age;

  always @* begin
    st_arrive_row_s3 = st_ram_rdata_s3;
    for (wb_age = 0; wb_age < WB_DEPTH; wb_age = wb_age + 1) begin
      st_wb_pos = st_wb_rd_ptr + wb_age[WB_AW-1:0];
      if ((wb_age < st_wb_count) && (st_wb_idx[st_wb_pos] == st_rd_idx_s3)) begin
        st_arrive_row_s3 = st_wb_row[st_wb_pos];
      end
    end
    if (st_last_valid_s7 && (st_last_idx_s7 == st_rd_idx_s3)) begin
      st_arrive_row_s3 = st_last_row_s7;
    end
  end

  // Merge candidate: the queue head, or the incoming record or verdict
  wire st_in_rec = ps_rec_valid && ((ps_rec_kind == AMB_REC_NORMAL) ||
      (ps_rec_kind == AMB_REC_ABANDON));
  wire st_in_item = st_in_rec || ps_verdict_valid;
  wire [REC_W-1:0] st_in_fields = {
    ps_rec_msg,
    ps_rec_kind,
    ps_rec_eval,
    ps_rec_present,
    ps_rec_bid_px,
    ps_rec_bid_qty,
    ps_rec_ask_px,
    ps_rec_ask_qty,
    ps_rec_trade_px,
    ps_rec_trade_qty,
    ps_rec_feed,
    ps_rec_bank,
    ps_rec_policy,
    ps_rec_ts
  };
  wire st_queue_empty = (st_queue_count == {(QUEUE_AW + 1) {1'b0}});
  wire st_wait_empty = (st_wait_count == {(WAIT_AW + 1) {1'b0}});

  wire st_cand_valid_s6 = !st_queue_empty || st_in_item;
  wire st_cand_verdict_s6 = st_queue_empty ? ps_verdict_valid : st_queue_verdict[st_queue_rd_ptr];
  wire st_cand_pass_s6 = st_queue_empty ? ps_verdict_pass : st_queue_pass[st_queue_rd_ptr];
  wire st_cand_bank_s6 = st_queue_empty ? ps_verdict_bank : st_queue_bank[st_queue_rd_ptr];
  wire [REC_W-1:0] st_rec_fields_s6 = st_queue_empty ? st_in_fields : st_queue_rec[st_queue_rd_ptr];

  wire [AMB_MSGNUM_W-1:0] st_rec_msg_s6;
  wire [AMB_REC_KIND_W-1:0] st_rec_kind_s6;
  wire st_rec_eval_s6;
  wire [AMB_PRES_W-1:0] st_rec_present_s6;
  wire [AMB_PX_W-1:0] st_rec_bid_px_s6;
  wire [AMB_QTY_W-1:0] st_rec_bid_qty_s6;
  wire [AMB_PX_W-1:0] st_rec_ask_px_s6;
  wire [AMB_QTY_W-1:0] st_rec_ask_qty_s6;
  wire [AMB_PX_W-1:0] st_rec_trade_px_s6;
  wire [AMB_QTY_W-1:0] st_rec_trade_qty_s6;
  wire [FEED_AW-1:0] st_rec_feed_s6;
  wire st_rec_bank_s6;
  wire st_rec_policy_s6;
  wire [AMB_TS_W-1:0] st_rec_ts_s6;

  assign {
    st_rec_msg_s6,
    st_rec_kind_s6,
    st_rec_eval_s6,
    st_rec_present_s6,
    st_rec_bid_px_s6,
    st_rec_bid_qty_s6,
    st_rec_ask_px_s6,
    st_rec_ask_qty_s6,
    st_rec_trade_px_s6,
    st_rec_trade_qty_s6,
    st_rec_feed_s6,
    st_rec_bank_s6,
    st_rec_policy_s6,
    st_rec_ts_s6
  } = st_rec_fields_s6;

  // Merge stage operations, one per cycle
  wire st_rec_go_s6 = st_cand_valid_s6 && !st_cand_verdict_s6 && !st_wait_empty;
  wire st_verdict_go_s6 = st_cand_valid_s6 && st_cand_verdict_s6;
  wire st_host_wr_go_s6 = ta_st_req && ta_we && st_init_done && !st_host_busy && !st_rec_go_s6 &&
      !st_verdict_go_s6 && (st_wb_count <= WB_HOST_MAX);

  // Merge
  wire [ROW_W-1:0] st_head_row_s6 = st_wait_row[st_wait_rd_ptr];
  wire [INSTR_AW-1:0] st_head_idx_s6 = st_wait_idx[st_wait_rd_ptr];
  wire st_head_hit_s6 = st_wait_hit[st_wait_rd_ptr];
  wire st_apply_s6 = st_head_hit_s6 && (st_rec_kind_s6 == AMB_REC_NORMAL);
  wire st_last_fwd_s6 = st_last_valid_s7 && (st_last_idx_s7 == st_head_idx_s6);
  wire [ROW_W-1:0] st_src_row_s6 = st_last_fwd_s6 ? st_last_row_s7 : st_head_row_s6;
  wire st_cmt_s6 = st_committed[st_head_idx_s6];
  wire st_dirty_s6 = st_dirty[st_head_idx_s6];
  wire [COPY_W-1:0] st_src_copy0_s6 = st_src_row_s6[0+:COPY_W];
  wire [COPY_W-1:0] st_src_copy1_s6 = st_src_row_s6[COPY_W+:COPY_W];
  wire [COPY_W-1:0] st_cmt_copy_s6 = st_cmt_s6 ? st_src_copy1_s6 : st_src_copy0_s6;
  wire [COPY_W-1:0] st_spec_copy_s6 = st_cmt_s6 ? st_src_copy0_s6 : st_src_copy1_s6;
  wire [COPY_W-1:0] st_base_s6 = st_dirty_s6 ? st_spec_copy_s6 : st_cmt_copy_s6;
  wire [AMB_PRES_W-1:0] st_pres_s6 = st_apply_s6 ? st_rec_present_s6 : {AMB_PRES_W{1'b0}};
  reg [COPY_W-1:0] st_new_s6;

  always @* begin
    st_new_s6 = st_base_s6;
    if (st_pres_s6[AMB_PRES_BID_PX]) begin
      st_new_s6[AMB_STE_BID_PX_LSB+:AMB_PX_W] = st_rec_bid_px_s6;
      st_new_s6[AMB_STE_BID_VALID] = 1'b1;
    end
    if (st_pres_s6[AMB_PRES_BID_QTY]) begin
      st_new_s6[AMB_STE_BID_QTY_LSB+:AMB_QTY_W] = st_rec_bid_qty_s6;
    end
    if (st_pres_s6[AMB_PRES_ASK_PX]) begin
      st_new_s6[AMB_STE_ASK_PX_LSB+:AMB_PX_W] = st_rec_ask_px_s6;
      st_new_s6[AMB_STE_ASK_VALID] = 1'b1;
    end
    if (st_pres_s6[AMB_PRES_ASK_QTY]) begin
      st_new_s6[AMB_STE_ASK_QTY_LSB+:AMB_QTY_W] = st_rec_ask_qty_s6;
    end
    if (st_pres_s6[AMB_PRES_TRADE_PX]) begin
      st_new_s6[AMB_STE_TRADE_PX_LSB+:AMB_PX_W] = st_rec_trade_px_s6;
      st_new_s6[AMB_STE_TRADE_VALID] = 1'b1;
    end
    if (st_pres_s6[AMB_PRES_TRADE_QTY]) begin
      st_new_s6[AMB_STE_TRADE_QTY_LSB+:AMB_QTY_W] = st_rec_trade_qty_s6;
    end
  end

  // The update goes into the copy that is not committed
  wire [ROW_W-1:0] st_merged_row_s6 = st_cmt_s6 ? {st_cmt_copy_s6, st_new_s6} :
      {st_new_s6, st_cmt_copy_s6};
  wire [COPY_W-1:0] st_host_copy = ta_wdata[COPY_W-1:0];

  // Merge write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_last_valid_s7 <= 1'b0;
    end else begin
      st_last_valid_s7 <= (st_rec_go_s6 && st_apply_s6) || st_host_wr_go_s6;
    end
  end

  always @(posedge clk) begin
    if (st_host_wr_go_s6) begin
      st_last_idx_s7 <= st_host_idx;
      st_last_row_s7 <= {st_host_copy, st_host_copy};
    end else begin
      st_last_idx_s7 <= st_head_idx_s6;
      st_last_row_s7 <= st_merged_row_s6;
    end
  end

  // Committed and dirty bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_committed <= {ROWS{1'b0}};
      st_dirty <= {ROWS{1'b0}};
    end else if (st_verdict_go_s6) begin
      if (st_cand_pass_s6) begin
        st_committed <= st_committed ^ st_dirty;
      end
      st_dirty <= {ROWS{1'b0}};
    end else if (st_rec_go_s6 && st_apply_s6) begin
      st_dirty[st_head_idx_s6] <= 1'b1;
    end
  end

  // Results to the rule engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid <= 1'b0;
      st_verdict_valid <= 1'b0;
    end else begin
      st_valid <= st_rec_go_s6;
      st_verdict_valid <= st_verdict_go_s6;
    end
  end

  always @(posedge clk) begin
    st_msg <= st_rec_msg_s6;
    st_hit <= st_head_hit_s6;
    st_eval <= st_apply_s6 && st_rec_eval_s6;
    st_index <= st_head_idx_s6;
    st_bid_px <= st_new_s6[AMB_STE_BID_PX_LSB+:AMB_PX_W];
    st_bid_qty <= st_new_s6[AMB_STE_BID_QTY_LSB+:AMB_QTY_W];
    st_bid_valid <= st_new_s6[AMB_STE_BID_VALID];
    st_ask_px <= st_new_s6[AMB_STE_ASK_PX_LSB+:AMB_PX_W];
    st_ask_qty <= st_new_s6[AMB_STE_ASK_QTY_LSB+:AMB_QTY_W];
    st_ask_valid <= st_new_s6[AMB_STE_ASK_VALID];
    st_feed <= st_rec_feed_s6;
    st_bank <= st_rec_bank_s6;
    st_policy <= st_rec_policy_s6;
    st_ts <= st_rec_ts_s6;
    st_verdict_pass <= st_cand_pass_s6;
    st_verdict_bank <= st_cand_bank_s6;
  end

  // Operation queue
  wire st_queue_pop = !st_queue_empty && (st_rec_go_s6 || st_verdict_go_s6);
  wire st_queue_push = st_in_item && !(st_queue_empty && (st_rec_go_s6 || st_verdict_go_s6));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_queue_rd_ptr <= {QUEUE_AW{1'b0}};
      st_queue_wr_ptr <= {QUEUE_AW{1'b0}};
      st_queue_count  <= {(QUEUE_AW + 1) {1'b0}};
    end else begin
      if (st_queue_pop) begin
        st_queue_rd_ptr <= st_queue_rd_ptr + 1'b1;
      end
      if (st_queue_push) begin
        st_queue_wr_ptr <= st_queue_wr_ptr + 1'b1;
      end
      st_queue_count <= st_queue_count + {{QUEUE_AW{1'b0}}, st_queue_push} -
          {{QUEUE_AW{1'b0}}, st_queue_pop};
    end
  end

  always @(posedge clk) begin
    if (st_queue_push) begin
      st_queue_rec[st_queue_wr_ptr] <= st_in_fields;
      st_queue_verdict[st_queue_wr_ptr] <= ps_verdict_valid;
      st_queue_pass[st_queue_wr_ptr] <= ps_verdict_pass;
      st_queue_bank[st_queue_wr_ptr] <= ps_verdict_bank;
    end
  end

  // Row FIFO
  // Every waiting row takes the merge write of its instrument, however long it waits.
  wire st_wait_push = st_lk_valid_s3;
  wire st_wait_pop = st_rec_go_s6;
  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_wait_rd_ptr <= {WAIT_AW{1'b0}};
      st_wait_wr_ptr <= {WAIT_AW{1'b0}};
      st_wait_count  <= {(WAIT_AW + 1) {1'b0}};
    end else begin
      if (st_wait_pop) begin
        st_wait_rd_ptr <= st_wait_rd_ptr + 1'b1;
      end
      if (st_wait_push) begin
        st_wait_wr_ptr <= st_wait_wr_ptr + 1'b1;
      end
      st_wait_count <= st_wait_count + {{WAIT_AW{1'b0}}, st_wait_push} -
          {{WAIT_AW{1'b0}}, st_wait_pop};
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < WAIT_DEPTH; entry = entry + 1) begin
      if (st_last_valid_s7 && (st_wait_idx[entry] == st_last_idx_s7)) begin
        st_wait_row[entry] <= st_last_row_s7;
      end
    end
    if (st_wait_push) begin
      st_wait_row[st_wait_wr_ptr] <= st_arrive_row_s3;
      st_wait_idx[st_wait_wr_ptr] <= st_rd_idx_s3;
      st_wait_msg[st_wait_wr_ptr] <= st_lk_msg_s3;
      st_wait_hit[st_wait_wr_ptr] <= st_lk_hit_s3;
    end
  end

  // Write buffer
  wire st_wb_push = st_last_valid_s7 && !st_drain_mw;
  wire st_wb_pop = st_drain_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_wb_rd_ptr <= {WB_AW{1'b0}};
      st_wb_wr_ptr <= {WB_AW{1'b0}};
      st_wb_count  <= {(WB_AW + 1) {1'b0}};
    end else begin
      if (st_wb_pop) begin
        st_wb_rd_ptr <= st_wb_rd_ptr + 1'b1;
      end
      if (st_wb_push) begin
        st_wb_wr_ptr <= st_wb_wr_ptr + 1'b1;
      end
      st_wb_count <= st_wb_count + {{WB_AW{1'b0}}, st_wb_push} - {{WB_AW{1'b0}}, st_wb_pop};
    end
  end

  always @(posedge clk) begin
    if (st_wb_push) begin
      st_wb_row[st_wb_wr_ptr] <= st_last_row_s7;
      st_wb_idx[st_wb_wr_ptr] <= st_last_idx_s7;
    end
  end

  // Host requests
  // A read returns the committed copy of the arriving row, which at that point holds every
  // write up to the cycle before, so it needs no merge slot of its own.
  wire [COPY_W-1:0] st_host_rd_copy_s3 = st_committed[st_rd_idx_s3] ?
      st_arrive_row_s3[COPY_W+:COPY_W] : st_arrive_row_s3[0+:COPY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_host_busy <= 1'b0;
      st_ta_ack <= 1'b0;
    end else begin
      if (st_host_rd_go_s2 || st_host_wr_go_s6) begin
        st_host_busy <= 1'b1;
      end else if (st_ta_ack) begin
        st_host_busy <= 1'b0;
      end
      st_ta_ack <= st_host_rd_s3 || st_host_wr_go_s6;
    end
  end

  always @(posedge clk) begin
    if (st_host_rd_s3) begin
      st_ta_rdata <= {{(AMB_TBL_DATA_W - COPY_W) {1'b0}}, st_host_rd_copy_s3};
    end
  end

endmodule
