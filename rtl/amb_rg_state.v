// Instrument limits and exposure, with the charges of messages still in flight.
// Each checked message reads its limit and exposure rows in its read cycle, takes the
// sum of the pending charges on its instrument from a table of flops, and leaves its own
// charge there. Commits and host exposure commands go through one ordered
// read-modify-write pipeline that uses the exposure port only when no check reads it.
module amb_rg_state (
    clk,
    rst_n,
    lk_valid,
    lk_msg,
    lk_hit,
    lk_index,
    rx_rec_valid,
    rx_rec_msg,
    rx_rec_frame,
    rx_rec_abandon,
    rx_rec_desc_ok,
    rx_rec_side_ok,
    rx_rec_buy,
    rx_rec_qty,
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
    rv_commit_valid,
    rv_commit_pass,
    rv_commit_frame,
    rs_ev_release_underflow,
    rs_init_done,
    rr_rs_req,
    rr_tbl_we,
    rr_tbl_table,
    rr_tbl_index,
    rr_tbl_wdata,
    rs_tbl_ack,
    rs_tbl_rdata
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  localparam integer PENDING = AMB_RG_PENDING_ENTRIES;
  localparam integer PENDING_AW = 5;
  localparam integer GROUPS = 4;
  localparam integer GROUP_SIZE = PENDING / GROUPS;
  localparam integer GROUP_SUM_W = AMB_RG_QTY_W + 3;
  localparam integer LKQ_DEPTH = 2;
  localparam integer LKQ_CW = 2;
  localparam integer ORDER_DEPTH = 8;
  localparam integer ORDER_AW = 3;
  localparam integer WB_DEPTH = 2;
  localparam integer WB_CW = 2;
  localparam integer EXP_W = AMB_RG_EXP_W;
  localparam integer LIM_W = AMB_RG_LIMIT_ROW_W;
  localparam integer ROW_W = AMB_RG_EXP_ROW_W;
  localparam integer IAW = AMB_RG_INSTR_AW;
  localparam integer QTY_W = AMB_RG_QTY_W;
  localparam integer TAG_W = AMB_RG_FRAME_TAG_W;
  localparam [IAW-1:0] LAST_ROW = {IAW{1'b1}};
  localparam [WB_CW:0] WB_ROOM_MAX = 1;

  input wire clk;
  input wire rst_n;

  input wire lk_valid;
  input wire [AMB_MSGNUM_W-1:0] lk_msg;
  input wire lk_hit;
  input wire [IAW-1:0] lk_index;

  input wire rx_rec_valid;
  input wire [AMB_MSGNUM_W-1:0] rx_rec_msg;
  input wire [TAG_W-1:0] rx_rec_frame;
  input wire rx_rec_abandon;
  input wire rx_rec_desc_ok;
  input wire rx_rec_side_ok;
  input wire rx_rec_buy;
  input wire [QTY_W-1:0] rx_rec_qty;

  output reg rs_valid;
  output reg [AMB_MSGNUM_W-1:0] rs_msg;
  output reg rs_hit;
  output reg [IAW-1:0] rs_index;
  output reg rs_lim_enable;
  output reg rs_lim_ref_valid;
  output reg [QTY_W-1:0] rs_lim_max_qty;
  output reg [AMB_RG_PX_W-1:0] rs_lim_ref_price;
  output reg [AMB_RG_PX_W-1:0] rs_lim_buy_band;
  output reg [AMB_RG_PX_W-1:0] rs_lim_sell_band;
  output reg [AMB_RG_NOTIONAL_W-1:0] rs_lim_max_notional;
  output reg [EXP_W-1:0] rs_lim_max_open_buy;
  output reg [EXP_W-1:0] rs_lim_max_open_sell;
  output reg [EXP_W-1:0] rs_lim_max_long;
  output reg [EXP_W-1:0] rs_lim_max_short;
  output reg [AMB_RG_OPEN_SUM_W-1:0] rs_open_buy;
  output reg [AMB_RG_OPEN_SUM_W-1:0] rs_open_sell;
  output reg [EXP_W-1:0] rs_position;

  input wire rv_commit_valid;
  input wire rv_commit_pass;
  input wire [TAG_W-1:0] rv_commit_frame;

  output reg rs_ev_release_underflow;
  output reg rs_init_done;

  input wire rr_rs_req;
  input wire rr_tbl_we;
  input wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  // Only LIMIT, EXPOSURE, RELEASE and FILL come here, all 4,096 entries and at most 512 bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  input wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg rs_tbl_ack;
  output reg [AMB_TBL_DATA_W-1:0] rs_tbl_rdata;

  // Limit entry and row conversion
  function [LIM_W-1:0] limit_row;
    input [AMB_TBL_DATA_W-1:0] entry;
    begin
      limit_row = {
        entry[AMB_RG_LIMIT_MAX_SHORT_LSB+:EXP_W],
        entry[AMB_RG_LIMIT_MAX_LONG_LSB+:EXP_W],
        entry[AMB_RG_LIMIT_MAX_OPEN_SELL_LSB+:EXP_W],
        entry[AMB_RG_LIMIT_MAX_OPEN_BUY_LSB+:EXP_W],
        entry[AMB_RG_LIMIT_MAX_NOTIONAL_LSB+:AMB_RG_NOTIONAL_W],
        entry[AMB_RG_LIMIT_SELL_BAND_LSB+:AMB_RG_PX_W],
        entry[AMB_RG_LIMIT_BUY_BAND_LSB+:AMB_RG_PX_W],
        entry[AMB_RG_LIMIT_REF_PRICE_LSB+:AMB_RG_PX_W],
        entry[AMB_RG_LIMIT_MAX_QTY_LSB+:QTY_W],
        entry[AMB_RG_LIMIT_REF_VALID],
        entry[AMB_RG_LIMIT_ENABLE]
      };
    end
  endfunction

  function [AMB_TBL_DATA_W-1:0] limit_entry;
    input [LIM_W-1:0] row;
    begin
      limit_entry = {AMB_TBL_DATA_W{1'b0}};
      limit_entry[AMB_RG_LIMIT_ENABLE] = row[AMB_RG_LR_ENABLE];
      limit_entry[AMB_RG_LIMIT_REF_VALID] = row[AMB_RG_LR_REF_VALID];
      limit_entry[AMB_RG_LIMIT_MAX_QTY_LSB+:QTY_W] = row[AMB_RG_LR_MAX_QTY_LSB+:QTY_W];
      limit_entry[AMB_RG_LIMIT_REF_PRICE_LSB+:AMB_RG_PX_W] =
          row[AMB_RG_LR_REF_PRICE_LSB+:AMB_RG_PX_W];
      limit_entry[AMB_RG_LIMIT_BUY_BAND_LSB+:AMB_RG_PX_W] =
          row[AMB_RG_LR_BUY_BAND_LSB+:AMB_RG_PX_W];
      limit_entry[AMB_RG_LIMIT_SELL_BAND_LSB+:AMB_RG_PX_W] =
          row[AMB_RG_LR_SELL_BAND_LSB+:AMB_RG_PX_W];
      limit_entry[AMB_RG_LIMIT_MAX_NOTIONAL_LSB+:AMB_RG_NOTIONAL_W] =
          row[AMB_RG_LR_MAX_NOTIONAL_LSB+:AMB_RG_NOTIONAL_W];
      limit_entry[AMB_RG_LIMIT_MAX_OPEN_BUY_LSB+:EXP_W] = row[AMB_RG_LR_MAX_OPEN_BUY_LSB+:EXP_W];
      limit_entry[AMB_RG_LIMIT_MAX_OPEN_SELL_LSB+:EXP_W] = row[AMB_RG_LR_MAX_OPEN_SELL_LSB+:EXP_W];
      limit_entry[AMB_RG_LIMIT_MAX_LONG_LSB+:EXP_W] = row[AMB_RG_LR_MAX_LONG_LSB+:EXP_W];
      limit_entry[AMB_RG_LIMIT_MAX_SHORT_LSB+:EXP_W] = row[AMB_RG_LR_MAX_SHORT_LSB+:EXP_W];
    end
  endfunction

  // Exposure entry and row conversion
  /* verilator lint_off UNUSEDSIGNAL */
  function [ROW_W-1:0] exposure_row;
    input [AMB_TBL_DATA_W-1:0] entry;
    begin
      exposure_row = {
        entry[AMB_RG_EXPOSURE_POSITION_LSB+:EXP_W],
        entry[AMB_RG_EXPOSURE_OPEN_SELL_LSB+:EXP_W],
        entry[AMB_RG_EXPOSURE_OPEN_BUY_LSB+:EXP_W]
      };
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [AMB_TBL_DATA_W-1:0] exposure_entry;
    input [ROW_W-1:0] row;
    begin
      exposure_entry = {AMB_TBL_DATA_W{1'b0}};
      exposure_entry[AMB_RG_EXPOSURE_OPEN_BUY_LSB+:EXP_W] = row[AMB_RG_ER_OPEN_BUY_LSB+:EXP_W];
      exposure_entry[AMB_RG_EXPOSURE_OPEN_SELL_LSB+:EXP_W] = row[AMB_RG_ER_OPEN_SELL_LSB+:EXP_W];
      exposure_entry[AMB_RG_EXPOSURE_POSITION_LSB+:EXP_W] = row[AMB_RG_ER_POSITION_LSB+:EXP_W];
    end
  endfunction

  // Initialization sweep
  reg [IAW-1:0] rs_sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_sweep_addr <= {IAW{1'b0}};
      rs_init_done  <= 1'b0;
    end else if (!rs_init_done) begin
      rs_sweep_addr <= rs_sweep_addr + 1'b1;
      if (rs_sweep_addr == LAST_ROW) begin
        rs_init_done <= 1'b1;
      end
    end
  end

  // Records registered for the join
  reg rs_rec_valid_s5;
  reg [AMB_MSGNUM_W-1:0] rs_rec_msg_s5;
  reg [TAG_W-1:0] rs_rec_frame_s5;
  reg rs_rec_abandon_s5;
  reg rs_rec_desc_ok_s5;
  reg rs_rec_side_ok_s5;
  reg rs_rec_buy_s5;
  reg [QTY_W-1:0] rs_rec_qty_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_rec_valid_s5 <= 1'b0;
    end else begin
      rs_rec_valid_s5 <= rx_rec_valid;
    end
  end

  always @(posedge clk) begin
    rs_rec_msg_s5 <= rx_rec_msg;
    rs_rec_frame_s5 <= rx_rec_frame;
    rs_rec_abandon_s5 <= rx_rec_abandon;
    rs_rec_desc_ok_s5 <= rx_rec_desc_ok;
    rs_rec_side_ok_s5 <= rx_rec_side_ok;
    rs_rec_buy_s5 <= rx_rec_buy;
    rs_rec_qty_s5 <= rx_rec_qty;
  end

  // Lookup results that arrived before their records
  reg [LKQ_CW-1:0] rs_lkq_count;
  reg [AMB_MSGNUM_W-1:0] rs_lkq_msg[0:LKQ_DEPTH-1];
  reg rs_lkq_hit[0:LKQ_DEPTH-1];
  reg [IAW-1:0] rs_lkq_index[0:LKQ_DEPTH-1];

  wire rs_lkq_empty = (rs_lkq_count == {LKQ_CW{1'b0}});
  wire rs_lkq_pop = rs_rec_valid_s5 && !rs_lkq_empty;
  wire rs_lkq_push = lk_valid && !(rs_rec_valid_s5 && rs_lkq_empty);
  // The slot is below the depth, so only its low bit selects an entry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LKQ_CW-1:0] rs_lkq_slot = rs_lkq_count - {{(LKQ_CW - 1) {1'b0}}, rs_lkq_pop};
  /* verilator lint_on UNUSEDSIGNAL */

  wire rs_join_hit_s5 = rs_lkq_empty ? lk_hit : rs_lkq_hit[0];
  wire [IAW-1:0] rs_join_index_s5 = rs_lkq_empty ? lk_index : rs_lkq_index[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_lkq_count <= {LKQ_CW{1'b0}};
    end else begin
      rs_lkq_count <= rs_lkq_count + {{(LKQ_CW - 1) {1'b0}}, rs_lkq_push} -
          {{(LKQ_CW - 1) {1'b0}}, rs_lkq_pop};
    end
  end

  always @(posedge clk) begin
    if (rs_lkq_pop) begin
      rs_lkq_msg[0]   <= rs_lkq_msg[1];
      rs_lkq_hit[0]   <= rs_lkq_hit[1];
      rs_lkq_index[0] <= rs_lkq_index[1];
    end
    if (rs_lkq_push) begin
      rs_lkq_msg[rs_lkq_slot[0]]   <= lk_msg;
      rs_lkq_hit[rs_lkq_slot[0]]   <= lk_hit;
      rs_lkq_index[rs_lkq_slot[0]] <= lk_index;
    end
  end

  // Joined record, read cycle R
  reg rs_valid_s6;
  reg [AMB_MSGNUM_W-1:0] rs_msg_s6;
  reg [TAG_W-1:0] rs_frame_s6;
  reg rs_hit_s6;
  reg [IAW-1:0] rs_index_s6;
  reg rs_charge_s6;
  reg rs_buy_s6;
  reg [QTY_W-1:0] rs_qty_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_s6  <= 1'b0;
      rs_charge_s6 <= 1'b0;
    end else begin
      rs_valid_s6 <= rs_rec_valid_s5;
      rs_charge_s6 <= rs_rec_valid_s5 && !rs_rec_abandon_s5 && rs_rec_desc_ok_s5 &&
          rs_join_hit_s5 && rs_rec_side_ok_s5 && (rs_rec_qty_s5 != {QTY_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    rs_msg_s6   <= rs_rec_msg_s5;
    rs_frame_s6 <= rs_rec_frame_s5;
    rs_hit_s6   <= rs_join_hit_s5 && rs_rec_valid_s5;
    rs_index_s6 <= rs_join_index_s5;
    rs_buy_s6   <= rs_rec_buy_s5;
    rs_qty_s6   <= rs_rec_qty_s5;
  end

  wire rs_check_rd_s6 = rs_valid_s6 && rs_hit_s6;

  // Pending charge table
  reg [PENDING-1:0] rs_pend_valid;
  reg [PENDING-1:0] rs_pend_issued;
  reg [PENDING-1:0] rs_pend_buy;
  reg [TAG_W-1:0] rs_pend_tag[0:PENDING-1];
  reg [IAW-1:0] rs_pend_index[0:PENDING-1];
  reg [QTY_W-1:0] rs_pend_qty[0:PENDING-1];

  // Match and free entry in R
  reg [PENDING-1:0] rs_match_buy_s6;
  reg [PENDING-1:0] rs_match_sell_s6;
  reg [PENDING_AW-1:0] rs_free_slot_s6;
  reg rs_free_any_s6;
  integer match_entry;

  always @* begin
    rs_match_buy_s6  = {PENDING{1'b0}};
    rs_match_sell_s6 = {PENDING{1'b0}};
    rs_free_slot_s6  = {PENDING_AW{1'b0}};
    rs_free_any_s6   = 1'b0;
    for (match_entry = 0; match_entry < PENDING; match_entry = match_entry + 1) begin
      if (rs_pend_valid[match_entry] && rs_pend_index[match_entry] == rs_index_s6 && rs_check_rd_s6) begin
        rs_match_buy_s6[match_entry]  = rs_pend_buy[match_entry];
        rs_match_sell_s6[match_entry] = !rs_pend_buy[match_entry];
      end
    end
    for (match_entry = PENDING - 1; match_entry >= 0; match_entry = match_entry - 1) begin
      if (!rs_pend_valid[match_entry]) begin
        rs_free_slot_s6 = match_entry[PENDING_AW-1:0];
        rs_free_any_s6  = 1'b1;
      end
    end
  end

  wire rs_insert_s6 = rs_charge_s6 && rs_free_any_s6;

  // Ordered commits and host exposure commands
  reg [ORDER_DEPTH-1:0] rs_order_host;
  reg [TAG_W*ORDER_DEPTH-1:0] rs_order_tag;
  reg [ORDER_AW-1:0] rs_order_rd_ptr;
  reg [ORDER_AW-1:0] rs_order_wr_ptr;
  reg [ORDER_AW:0] rs_order_count;

  wire rs_order_empty = (rs_order_count == {(ORDER_AW + 1) {1'b0}});
  wire rs_head_host = rs_order_host[rs_order_rd_ptr];
  wire [TAG_W-1:0] rs_head_tag = rs_order_tag[rs_order_rd_ptr*TAG_W+:TAG_W];
  wire rs_push_commit = rv_commit_valid && rv_commit_pass;
  wire rs_discard = rv_commit_valid && !rv_commit_pass;

  // Host command handshake. The request stays up through the ack cycle, so a finished
  // command is not taken again until the request has dropped.
  reg rs_host_busy;
  reg rs_host_done;
  reg rs_lim_wait;
  reg rs_lim_rd_s1;

  wire rs_tbl_limit = (rr_tbl_table == AMB_RG_TBL_LIMIT);
  wire rs_tbl_exposure = (rr_tbl_table == AMB_RG_TBL_EXPOSURE);
  wire rs_tbl_release = (rr_tbl_table == AMB_RG_TBL_RELEASE);
  wire rs_tbl_fill = (rr_tbl_table == AMB_RG_TBL_FILL);
  wire rs_host_accept = rr_rs_req && rs_init_done && !rs_host_busy && !rs_host_done;
  wire rs_push_host = rs_host_accept && !rs_tbl_limit;
  wire [ORDER_AW-1:0] rs_host_slot = rs_order_wr_ptr + {{(ORDER_AW - 1) {1'b0}}, rs_push_commit};

  // Drain candidates of the commit at the head
  reg [PENDING-1:0] rs_cand;
  reg [PENDING_AW-1:0] rs_cand_slot;
  reg rs_cand_any;

  integer cand_entry;

  always @* begin
    rs_cand = {PENDING{1'b0}};
    rs_cand_slot = {PENDING_AW{1'b0}};
    rs_cand_any = 1'b0;
    for (cand_entry = 0; cand_entry < PENDING; cand_entry = cand_entry + 1) begin
      rs_cand[cand_entry] = rs_pend_valid[cand_entry] && !rs_pend_issued[cand_entry] &&
          rs_pend_tag[cand_entry] == rs_head_tag;
    end
    for (cand_entry = PENDING - 1; cand_entry >= 0; cand_entry = cand_entry - 1) begin
      if (rs_cand[cand_entry]) begin
        rs_cand_slot = cand_entry[PENDING_AW-1:0];
        rs_cand_any  = 1'b1;
      end
    end
  end

  // Read-modify-write pipeline with a write buffer of two rows
  reg rs_dr_valid_s1;
  reg rs_dr_host_s1;
  reg [PENDING_AW-1:0] rs_dr_slot_s1;
  reg [IAW-1:0] rs_dr_index_s1;
  reg rs_dr_buy_s1;
  reg [QTY_W-1:0] rs_dr_qty_s1;

  reg [WB_CW-1:0] rs_wb_count;
  reg rs_wb_charge[0:WB_DEPTH-1];
  reg rs_wb_host[0:WB_DEPTH-1];
  reg [PENDING_AW-1:0] rs_wb_slot[0:WB_DEPTH-1];
  reg [IAW-1:0] rs_wb_index[0:WB_DEPTH-1];
  reg [ROW_W-1:0] rs_wb_row[0:WB_DEPTH-1];

  wire rs_exp_port_free = rs_init_done && !rs_check_rd_s6;
  wire [WB_CW:0] rs_wb_fill = {1'b0, rs_wb_count} + {{WB_CW{1'b0}}, rs_dr_valid_s1};
  wire rs_wb_room = (rs_wb_fill <= WB_ROOM_MAX);
  wire rs_issue_charge = rs_exp_port_free && rs_wb_room && !rs_order_empty && !rs_head_host &&
      rs_cand_any;
  wire rs_issue_host = rs_exp_port_free && rs_wb_room && !rs_order_empty && rs_head_host;
  wire rs_order_pop = !rs_order_empty && (rs_head_host ? rs_issue_host : !rs_cand_any);
  wire rs_dr_read = rs_issue_charge || rs_issue_host;
  wire rs_wb_write = rs_exp_port_free && (rs_wb_count != {WB_CW{1'b0}}) && !rs_dr_read;
  wire [IAW-1:0] rs_dr_index = rs_issue_host ? rr_tbl_index[IAW-1:0] : rs_pend_index[rs_cand_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_order_rd_ptr <= {ORDER_AW{1'b0}};
      rs_order_wr_ptr <= {ORDER_AW{1'b0}};
      rs_order_count  <= {(ORDER_AW + 1) {1'b0}};
      rs_order_host   <= {ORDER_DEPTH{1'b0}};
    end else begin
      if (rs_push_commit) begin
        rs_order_host[rs_order_wr_ptr] <= 1'b0;
      end
      if (rs_push_host) begin
        rs_order_host[rs_host_slot] <= 1'b1;
      end
      rs_order_wr_ptr <= rs_order_wr_ptr + {{(ORDER_AW - 1) {1'b0}}, rs_push_commit} +
          {{(ORDER_AW - 1) {1'b0}}, rs_push_host};
      rs_order_rd_ptr <= rs_order_rd_ptr + {{(ORDER_AW - 1) {1'b0}}, rs_order_pop};
      rs_order_count <= rs_order_count + {{ORDER_AW{1'b0}}, rs_push_commit} +
          {{ORDER_AW{1'b0}}, rs_push_host} - {{ORDER_AW{1'b0}}, rs_order_pop};
    end
  end

  always @(posedge clk) begin
    if (rs_push_commit) begin
      rs_order_tag[rs_order_wr_ptr*TAG_W+:TAG_W] <= rv_commit_frame;
    end
  end

  // Table entries: insert in R, clear on discard or when the commit write is issued
  integer table_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_pend_valid  <= {PENDING{1'b0}};
      rs_pend_issued <= {PENDING{1'b0}};
    end else begin
      for (table_entry = 0; table_entry < PENDING; table_entry = table_entry + 1) begin
        // Issued entries belong to a committed frame, so a discard leaves them alone
        if (rs_discard && rs_pend_valid[table_entry] && !rs_pend_issued[table_entry] &&
            rs_pend_tag[table_entry] == rv_commit_frame) begin
          rs_pend_valid[table_entry] <= 1'b0;
        end
        if (rs_wb_write && rs_wb_charge[0] && rs_wb_slot[0] == table_entry[PENDING_AW-1:0]) begin
          rs_pend_valid[table_entry]  <= 1'b0;
          rs_pend_issued[table_entry] <= 1'b0;
        end
        if (rs_issue_charge && rs_cand_slot == table_entry[PENDING_AW-1:0]) begin
          rs_pend_issued[table_entry] <= 1'b1;
        end
        if (rs_insert_s6 && rs_free_slot_s6 == table_entry[PENDING_AW-1:0]) begin
          rs_pend_valid[table_entry]  <= 1'b1;
          rs_pend_issued[table_entry] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rs_insert_s6) begin
      rs_pend_tag[rs_free_slot_s6]   <= rs_frame_s6;
      rs_pend_index[rs_free_slot_s6] <= rs_index_s6;
      rs_pend_qty[rs_free_slot_s6]   <= rs_qty_s6;
      rs_pend_buy[rs_free_slot_s6]   <= rs_buy_s6;
    end
  end

  // Issue stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_dr_valid_s1 <= 1'b0;
    end else begin
      rs_dr_valid_s1 <= rs_dr_read;
    end
  end

  always @(posedge clk) begin
    if (rs_dr_read) begin
      rs_dr_host_s1  <= rs_issue_host;
      rs_dr_slot_s1  <= rs_cand_slot;
      rs_dr_index_s1 <= rs_dr_index;
      rs_dr_buy_s1   <= rs_pend_buy[rs_cand_slot];
      rs_dr_qty_s1   <= rs_pend_qty[rs_cand_slot];
    end
  end

  // Exposure RAM
  reg rs_exp_en;
  reg rs_exp_we;
  reg [IAW-1:0] rs_exp_addr;
  reg [ROW_W-1:0] rs_exp_wdata;
  wire [ROW_W-1:0] rs_exp_rdata;

  always @* begin
    rs_exp_en = 1'b0;
    rs_exp_we = 1'b0;
    rs_exp_addr = rs_index_s6;
    rs_exp_wdata = rs_wb_row[0];
    if (!rs_init_done) begin
      rs_exp_en = 1'b1;
      rs_exp_we = 1'b1;
      rs_exp_addr = rs_sweep_addr;
      rs_exp_wdata = {ROW_W{1'b0}};
    end else if (rs_check_rd_s6) begin
      rs_exp_en = 1'b1;
    end else if (rs_dr_read) begin
      rs_exp_en   = 1'b1;
      rs_exp_addr = rs_dr_index;
    end else if (rs_wb_write) begin
      rs_exp_en   = 1'b1;
      rs_exp_we   = 1'b1;
      rs_exp_addr = rs_wb_index[0];
    end
  end

  amb_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(AMB_RG_INSTRUMENTS),
      .AW(IAW)
  ) u_exposure_ram (
      .clk(clk),
      .ram_en(rs_exp_en),
      .ram_we(rs_exp_we),
      .ram_addr(rs_exp_addr),
      .ram_wdata(rs_exp_wdata),
      .ram_rdata(rs_exp_rdata)
  );

  // Merge stage, newest buffered row of the same instrument first
  reg [ROW_W-1:0] rs_old_row_s1;

  always @* begin
    rs_old_row_s1 = rs_exp_rdata;
    if (rs_wb_count != {WB_CW{1'b0}} && rs_wb_index[0] == rs_dr_index_s1) begin
      rs_old_row_s1 = rs_wb_row[0];
    end
    if (rs_wb_count == WB_DEPTH[WB_CW-1:0] && rs_wb_index[1] == rs_dr_index_s1) begin
      rs_old_row_s1 = rs_wb_row[1];
    end
  end

  wire rs_host_s1 = rs_dr_valid_s1 && rs_dr_host_s1;
  wire rs_host_read_s1 = rs_host_s1 && rs_tbl_exposure && !rr_tbl_we;
  wire rs_host_write_s1 = rs_host_s1 && rs_tbl_exposure && rr_tbl_we;
  wire rs_host_fill_s1 = rs_host_s1 && rs_tbl_fill;
  wire rs_host_release_s1 = rs_host_s1 && (rs_tbl_release || rs_tbl_fill);
  wire rs_side_buy_s1 = rs_dr_host_s1 ? !rr_tbl_wdata[AMB_RG_CMD_SIDE] : rs_dr_buy_s1;
  wire [QTY_W-1:0] rs_side_qty_s1 = rs_dr_host_s1 ? rr_tbl_wdata[AMB_RG_CMD_QTY_LSB+:QTY_W] :
      rs_dr_qty_s1;

  wire [ROW_W-1:0] rs_host_row_s1 = exposure_row(rr_tbl_wdata);
  wire [ROW_W-1:0] rs_new_row_s1;
  wire rs_underflow_s1;

  amb_rg_state_update u_update (
      .rs_old_row(rs_old_row_s1),
      .rs_host_row(rs_host_row_s1),
      .rs_write(rs_host_write_s1),
      .rs_release(rs_host_release_s1),
      .rs_fill(rs_host_fill_s1),
      .rs_buy(rs_side_buy_s1),
      .rs_qty(rs_side_qty_s1),
      .rs_new_row(rs_new_row_s1),
      .rs_underflow(rs_underflow_s1)
  );

  // Write buffer
  wire rs_wb_push = rs_dr_valid_s1 && !rs_host_read_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WB_CW-1:0] rs_wb_slot_in = rs_wb_count - {{(WB_CW - 1) {1'b0}}, rs_wb_write};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_wb_count <= {WB_CW{1'b0}};
    end else begin
      rs_wb_count <= rs_wb_count + {{(WB_CW - 1) {1'b0}}, rs_wb_push} -
          {{(WB_CW - 1) {1'b0}}, rs_wb_write};
    end
  end

  always @(posedge clk) begin
    if (rs_wb_write) begin
      rs_wb_charge[0] <= rs_wb_charge[1];
      rs_wb_host[0] <= rs_wb_host[1];
      rs_wb_slot[0] <= rs_wb_slot[1];
      rs_wb_index[0] <= rs_wb_index[1];
      rs_wb_row[0] <= rs_wb_row[1];
    end
    if (rs_wb_push) begin
      rs_wb_charge[rs_wb_slot_in[0]] <= !rs_dr_host_s1;
      rs_wb_host[rs_wb_slot_in[0]] <= rs_dr_host_s1;
      rs_wb_slot[rs_wb_slot_in[0]] <= rs_dr_slot_s1;
      rs_wb_index[rs_wb_slot_in[0]] <= rs_dr_index_s1;
      rs_wb_row[rs_wb_slot_in[0]] <= rs_new_row_s1;
    end
  end

  // Limit RAM
  wire rs_lim_issue = (rs_lim_wait || (rs_host_accept && rs_tbl_limit)) && !rs_check_rd_s6;
  reg rs_lim_en;
  reg rs_lim_we;
  reg [IAW-1:0] rs_lim_addr;
  reg [LIM_W-1:0] rs_lim_wdata;
  wire [LIM_W-1:0] rs_lim_rdata;

  always @* begin
    rs_lim_en = 1'b0;
    rs_lim_we = 1'b0;
    rs_lim_addr = rs_index_s6;
    rs_lim_wdata = limit_row(rr_tbl_wdata);
    if (!rs_init_done) begin
      rs_lim_en = 1'b1;
      rs_lim_we = 1'b1;
      rs_lim_addr = rs_sweep_addr;
      rs_lim_wdata = {LIM_W{1'b0}};
    end else if (rs_check_rd_s6) begin
      rs_lim_en = 1'b1;
    end else if (rs_lim_issue) begin
      rs_lim_en   = 1'b1;
      rs_lim_we   = rr_tbl_we;
      rs_lim_addr = rr_tbl_index[IAW-1:0];
    end
  end

  amb_ram_sp #(
      .WIDTH(LIM_W),
      .DEPTH(AMB_RG_INSTRUMENTS),
      .AW(IAW)
  ) u_limit_ram (
      .clk(clk),
      .ram_en(rs_lim_en),
      .ram_we(rs_lim_we),
      .ram_addr(rs_lim_addr),
      .ram_wdata(rs_lim_wdata),
      .ram_rdata(rs_lim_rdata)
  );

  // Host answers, registered
  wire rs_exp_ack = rs_host_read_s1 || (rs_wb_write && rs_wb_host[0]);
  wire rs_lim_ack = (rs_lim_issue && rr_tbl_we) || rs_lim_rd_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_host_busy <= 1'b0;
      rs_host_done <= 1'b0;
      rs_lim_wait <= 1'b0;
      rs_lim_rd_s1 <= 1'b0;
      rs_tbl_ack <= 1'b0;
      rs_ev_release_underflow <= 1'b0;
    end else begin
      rs_tbl_ack <= rs_exp_ack || rs_lim_ack;
      rs_lim_rd_s1 <= rs_lim_issue && !rr_tbl_we;
      rs_ev_release_underflow <= rs_host_release_s1 && rs_underflow_s1;
      if (rs_host_accept) begin
        rs_host_busy <= 1'b1;
      end else if (rs_tbl_ack) begin
        rs_host_busy <= 1'b0;
      end
      if (rs_tbl_ack) begin
        rs_host_done <= 1'b1;
      end else if (!rr_rs_req) begin
        rs_host_done <= 1'b0;
      end
      rs_lim_wait <= (rs_lim_wait || (rs_host_accept && rs_tbl_limit)) && !rs_lim_issue;
    end
  end

  always @(posedge clk) begin
    if (rs_host_read_s1) begin
      rs_tbl_rdata <= exposure_entry(rs_old_row_s1);
    end else if (rs_lim_rd_s1) begin
      rs_tbl_rdata <= limit_entry(rs_lim_rdata);
    end
  end

  // Check path: RAM data and partial pending sums
  reg rs_valid_s7;
  reg [AMB_MSGNUM_W-1:0] rs_msg_s7;
  reg rs_hit_s7;
  reg [IAW-1:0] rs_index_s7;
  reg [PENDING-1:0] rs_match_buy_s7;
  reg [PENDING-1:0] rs_match_sell_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_s7 <= 1'b0;
    end else begin
      rs_valid_s7 <= rs_valid_s6;
    end
  end

  always @(posedge clk) begin
    rs_msg_s7 <= rs_msg_s6;
    rs_hit_s7 <= rs_hit_s6;
    rs_index_s7 <= rs_index_s6;
    rs_match_buy_s7 <= rs_match_buy_s6;
    rs_match_sell_s7 <= rs_match_sell_s6;
  end

  // An entry matched in R can be freed at its end, but its quantity holds until another
  // charge is written into it, which is at the end of R + 1 at the earliest.
  reg [GROUP_SUM_W-1:0] rs_group_buy_s7[0:GROUPS-1];
  reg [GROUP_SUM_W-1:0] rs_group_sell_s7[0:GROUPS-1];
  integer group;
  integer sum_entry;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      rs_group_buy_s7[group]  = {GROUP_SUM_W{1'b0}};
      rs_group_sell_s7[group] = {GROUP_SUM_W{1'b0}};
      for (
          sum_entry = group * GROUP_SIZE;
          sum_entry < (group + 1) * GROUP_SIZE;
          sum_entry = sum_entry + 1
      ) begin
        if (rs_match_buy_s7[sum_entry]) begin
          rs_group_buy_s7[group] = rs_group_buy_s7[group] +
              {{(GROUP_SUM_W - QTY_W) {1'b0}}, rs_pend_qty[sum_entry]};
        end
        if (rs_match_sell_s7[sum_entry]) begin
          rs_group_sell_s7[group] = rs_group_sell_s7[group] +
              {{(GROUP_SUM_W - QTY_W) {1'b0}}, rs_pend_qty[sum_entry]};
        end
      end
    end
  end

  reg rs_valid_s8;
  reg [AMB_MSGNUM_W-1:0] rs_msg_s8;
  reg rs_hit_s8;
  reg [IAW-1:0] rs_index_s8;
  reg [LIM_W-1:0] rs_lim_row_s8;
  reg [ROW_W-1:0] rs_exp_row_s8;
  reg [GROUP_SUM_W-1:0] rs_group_buy_s8[0:GROUPS-1];
  reg [GROUP_SUM_W-1:0] rs_group_sell_s8[0:GROUPS-1];
  integer reg_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_s8 <= 1'b0;
    end else begin
      rs_valid_s8 <= rs_valid_s7;
    end
  end

  always @(posedge clk) begin
    rs_msg_s8 <= rs_msg_s7;
    rs_hit_s8 <= rs_hit_s7;
    rs_index_s8 <= rs_index_s7;
    rs_lim_row_s8 <= rs_lim_rdata;
    rs_exp_row_s8 <= rs_exp_rdata;
    for (reg_group = 0; reg_group < GROUPS; reg_group = reg_group + 1) begin
      rs_group_buy_s8[reg_group]  <= rs_group_buy_s7[reg_group];
      rs_group_sell_s8[reg_group] <= rs_group_sell_s7[reg_group];
    end
  end

  // Committed plus pending
  wire [AMB_RG_OPEN_SUM_W-1:0] rs_open_buy_s8 =
      {{(AMB_RG_OPEN_SUM_W - EXP_W) {1'b0}}, rs_exp_row_s8[AMB_RG_ER_OPEN_BUY_LSB+:EXP_W]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_buy_s8[0]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_buy_s8[1]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_buy_s8[2]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_buy_s8[3]};
  wire [AMB_RG_OPEN_SUM_W-1:0] rs_open_sell_s8 =
      {{(AMB_RG_OPEN_SUM_W - EXP_W) {1'b0}}, rs_exp_row_s8[AMB_RG_ER_OPEN_SELL_LSB+:EXP_W]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_sell_s8[0]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_sell_s8[1]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_sell_s8[2]} +
      {{(AMB_RG_OPEN_SUM_W - GROUP_SUM_W) {1'b0}}, rs_group_sell_s8[3]};

  // Record to the check unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid <= 1'b0;
    end else begin
      rs_valid <= rs_valid_s8;
    end
  end

  always @(posedge clk) begin
    rs_msg <= rs_msg_s8;
    rs_hit <= rs_hit_s8;
    if (rs_hit_s8) begin
      rs_index <= rs_index_s8;
      rs_lim_enable <= rs_lim_row_s8[AMB_RG_LR_ENABLE];
      rs_lim_ref_valid <= rs_lim_row_s8[AMB_RG_LR_REF_VALID];
      rs_lim_max_qty <= rs_lim_row_s8[AMB_RG_LR_MAX_QTY_LSB+:QTY_W];
      rs_lim_ref_price <= rs_lim_row_s8[AMB_RG_LR_REF_PRICE_LSB+:AMB_RG_PX_W];
      rs_lim_buy_band <= rs_lim_row_s8[AMB_RG_LR_BUY_BAND_LSB+:AMB_RG_PX_W];
      rs_lim_sell_band <= rs_lim_row_s8[AMB_RG_LR_SELL_BAND_LSB+:AMB_RG_PX_W];
      rs_lim_max_notional <= rs_lim_row_s8[AMB_RG_LR_MAX_NOTIONAL_LSB+:AMB_RG_NOTIONAL_W];
      rs_lim_max_open_buy <= rs_lim_row_s8[AMB_RG_LR_MAX_OPEN_BUY_LSB+:EXP_W];
      rs_lim_max_open_sell <= rs_lim_row_s8[AMB_RG_LR_MAX_OPEN_SELL_LSB+:EXP_W];
      rs_lim_max_long <= rs_lim_row_s8[AMB_RG_LR_MAX_LONG_LSB+:EXP_W];
      rs_lim_max_short <= rs_lim_row_s8[AMB_RG_LR_MAX_SHORT_LSB+:EXP_W];
      rs_open_buy <= rs_open_buy_s8;
      rs_open_sell <= rs_open_sell_s8;
      rs_position <= rs_exp_row_s8[AMB_RG_ER_POSITION_LSB+:EXP_W];
    end else begin
      rs_index <= {IAW{1'b0}};
      rs_lim_enable <= 1'b0;
      rs_lim_ref_valid <= 1'b0;
      rs_lim_max_qty <= {QTY_W{1'b0}};
      rs_lim_ref_price <= {AMB_RG_PX_W{1'b0}};
      rs_lim_buy_band <= {AMB_RG_PX_W{1'b0}};
      rs_lim_sell_band <= {AMB_RG_PX_W{1'b0}};
      rs_lim_max_notional <= {AMB_RG_NOTIONAL_W{1'b0}};
      rs_lim_max_open_buy <= {EXP_W{1'b0}};
      rs_lim_max_open_sell <= {EXP_W{1'b0}};
      rs_lim_max_long <= {EXP_W{1'b0}};
      rs_lim_max_short <= {EXP_W{1'b0}};
      rs_open_buy <= {AMB_RG_OPEN_SUM_W{1'b0}};
      rs_open_sell <= {AMB_RG_OPEN_SUM_W{1'b0}};
      rs_position <= {EXP_W{1'b0}};
    end
  end

endmodule
