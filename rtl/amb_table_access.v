// Table command engine between the APB registers and the host port of every unit.
// A TBL_CMD write is checked in the next cycle for table, index and bank, and a bad
// command ends there with its error code. A good one waits for initialization, then
// holds the owning unit's request until its ack, which also loads the staging words on
// a read. The registers read the command, index, status and staging words from the
// outputs, and staging, index and command writes are ignored while a command is busy.
module amb_table_access #(
    parameter integer FEED_AW  = 6,
    parameter integer INSTR_AW = 12,
    parameter integer TMPL_AW  = 8
) (
    clk,
    rst_n,
    init_done,
    rg_tbl_wr,
    rg_tbl_addr,
    rg_tbl_wdata,
    rg_active_bank,
    rg_swap_pending,
    tx_htx_busy,
    ta_busy,
    ta_err,
    ta_we,
    ta_table,
    ta_bank,
    ta_index,
    ta_wdata,
    ta_hp_req,
    ta_fx_req,
    ta_lk_req,
    ta_st_req,
    ta_re_req,
    ta_ob_req,
    ta_tx_req,
    hp_ta_ack,
    fx_ta_ack,
    lk_ta_ack,
    st_ta_ack,
    re_ta_ack,
    ob_ta_ack,
    tx_ta_ack,
    hp_ta_rdata,
    fx_ta_rdata,
    lk_ta_rdata,
    st_ta_rdata,
    re_ta_rdata,
    ob_ta_rdata,
    tx_ta_rdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  // Command states
  localparam [1:0] TA_IDLE = 2'd0;
  localparam [1:0] TA_CHECK = 2'd1;
  localparam [1:0] TA_WAIT = 2'd2;
  localparam [1:0] TA_REQ = 2'd3;

  // Host port request bits
  localparam integer PORT_HP = 0;
  localparam integer PORT_FX = 1;
  localparam integer PORT_LK = 2;
  localparam integer PORT_ST = 3;
  localparam integer PORT_RE = 4;
  localparam integer PORT_OB = 5;
  localparam integer PORT_TX = 6;
  localparam integer PORTS = 7;

  // Table sizes
  localparam integer KEY_BUCKET_AW = 10;
  localparam integer ERR_W = 2;
  localparam integer STAGE_WORD_AW = 4;
  localparam integer STAGE_BLOCK_AW = 6;
  localparam integer WORD_AW = 2;
  localparam integer ENTRIES_W = AMB_TBL_IDX_W + 1;
  localparam [ENTRIES_W-1:0] FEED_ENTRIES = 1 << FEED_AW;
  localparam [ENTRIES_W-1:0] DESC_ENTRIES = 1 << (FEED_AW + AMB_DESC_AW);
  localparam [ENTRIES_W-1:0] KEY_ENTRIES = 1 << (KEY_BUCKET_AW + AMB_KEY_WAY_AW);
  localparam [ENTRIES_W-1:0] INSTR_ENTRIES = 1 << INSTR_AW;
  localparam [ENTRIES_W-1:0] TMPL_ENTRIES = 1 << (TMPL_AW + AMB_TMPL_WAW);
  localparam [ENTRIES_W-1:0] META_ENTRIES = 1 << TMPL_AW;
  localparam [ENTRIES_W-1:0] HTX_ENTRIES = 1 << AMB_HTX_AW;

  // Read data above each entry is cleared
  localparam [AMB_TBL_DATA_W-1:0] ALL_ONES = {AMB_TBL_DATA_W{1'b1}};
  localparam [AMB_TBL_DATA_W-1:0] FEED_MASK = ~(ALL_ONES << AMB_FEED_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] TYPES_MASK = ALL_ONES;
  localparam [AMB_TBL_DATA_W-1:0] DESC_MASK = ~(ALL_ONES << AMB_DESC_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] KEY_MASK = ~(ALL_ONES << AMB_KEYE_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] STATE_MASK = ~(ALL_ONES << AMB_STE_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] RULE_MASK = ~(ALL_ONES << AMB_RULE_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] TMPL_MASK = ~(ALL_ONES << AMB_TMPL_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] META_MASK = ~(ALL_ONES << AMB_META_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] SEQ_MASK = ~(ALL_ONES << AMB_SEQE_ENTRY_W);
  localparam [AMB_TBL_DATA_W-1:0] HTX_MASK = ~(ALL_ONES << AMB_HTXE_ENTRY_W);

  input wire clk;
  input wire rst_n;
  input wire init_done;

  input wire rg_tbl_wr;
  input wire [AMB_TBL_REG_AW-1:0] rg_tbl_addr;
  input wire [AMB_APB_DW-1:0] rg_tbl_wdata;
  input wire rg_active_bank;
  input wire rg_swap_pending;
  input wire tx_htx_busy;
  output wire ta_busy;
  output wire [ERR_W-1:0] ta_err;

  output wire ta_we;
  output wire [AMB_TBL_ID_W-1:0] ta_table;
  output wire ta_bank;
  output wire [AMB_TBL_IDX_W-1:0] ta_index;
  output wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  output wire ta_hp_req;
  output wire ta_fx_req;
  output wire ta_lk_req;
  output wire ta_st_req;
  output wire ta_re_req;
  output wire ta_ob_req;
  output wire ta_tx_req;
  input wire hp_ta_ack;
  input wire fx_ta_ack;
  input wire lk_ta_ack;
  input wire st_ta_ack;
  input wire re_ta_ack;
  input wire ob_ta_ack;
  input wire tx_ta_ack;
  input wire [AMB_TBL_DATA_W-1:0] hp_ta_rdata;
  input wire [AMB_TBL_DATA_W-1:0] fx_ta_rdata;
  input wire [AMB_TBL_DATA_W-1:0] lk_ta_rdata;
  input wire [AMB_TBL_DATA_W-1:0] st_ta_rdata;
  input wire [AMB_TBL_DATA_W-1:0] re_ta_rdata;
  input wire [AMB_TBL_DATA_W-1:0] ob_ta_rdata;
  input wire [AMB_TBL_DATA_W-1:0] tx_ta_rdata;

  reg [1:0] ta_state;
  reg [AMB_TBL_ID_W-1:0] ta_cmd_table;
  reg ta_cmd_write;
  reg ta_cmd_bank;
  reg [AMB_TBL_IDX_W-1:0] ta_cmd_index;
  reg [ERR_W-1:0] ta_err_q;
  reg [PORTS-1:0] ta_req_q;
  reg [AMB_TBL_DATA_W-1:0] ta_stage;

  assign ta_busy = (ta_state != TA_IDLE);

  // Register decode
  wire ta_sel_cmd = (rg_tbl_addr == AMB_REG_TBL_CMD[AMB_TBL_REG_AW-1:0]);
  wire ta_sel_index = (rg_tbl_addr == AMB_REG_TBL_INDEX[AMB_TBL_REG_AW-1:0]);
  wire ta_sel_stage = (rg_tbl_addr[AMB_TBL_REG_AW-1:STAGE_BLOCK_AW] ==
      AMB_REG_TBL_DATA0[AMB_TBL_REG_AW-1:STAGE_BLOCK_AW]);
  wire [STAGE_WORD_AW-1:0] ta_stage_word = rg_tbl_addr[STAGE_BLOCK_AW-1:WORD_AW];

  // The registers refuse these writes while busy, and the unit ignores them on its own too
  wire ta_wr_ok = rg_tbl_wr & ~ta_busy;
  wire ta_start = ta_wr_ok & ta_sel_cmd;

  // Command check
  reg [ENTRIES_W-1:0] ta_entries;
  reg [AMB_TBL_DATA_W-1:0] ta_entry_mask;
  reg [PORTS-1:0] ta_port;
  reg ta_banked;

  always @(*) begin
    ta_entries = {ENTRIES_W{1'b0}};
    ta_entry_mask = {AMB_TBL_DATA_W{1'b0}};
    ta_port = {PORTS{1'b0}};
    ta_banked = 1'b0;
    case (ta_cmd_table)
      AMB_TBL_FEED: begin
        ta_entry_mask = FEED_MASK;
        ta_entries = FEED_ENTRIES;
        ta_port[PORT_HP] = 1'b1;
      end
      AMB_TBL_TYPES: begin
        ta_entry_mask = TYPES_MASK;
        ta_entries = FEED_ENTRIES;
        ta_port[PORT_FX] = 1'b1;
      end
      AMB_TBL_DESC: begin
        ta_entry_mask = DESC_MASK;
        ta_entries = DESC_ENTRIES;
        ta_port[PORT_FX] = 1'b1;
      end
      AMB_TBL_KEY0, AMB_TBL_KEY1: begin
        ta_entry_mask = KEY_MASK;
        ta_entries = KEY_ENTRIES;
        ta_port[PORT_LK] = 1'b1;
      end
      AMB_TBL_STATE: begin
        ta_entry_mask = STATE_MASK;
        ta_entries = INSTR_ENTRIES;
        ta_port[PORT_ST] = 1'b1;
      end
      AMB_TBL_RULE: begin
        ta_entry_mask = RULE_MASK;
        ta_entries = INSTR_ENTRIES;
        ta_port[PORT_RE] = 1'b1;
        ta_banked = 1'b1;
      end
      AMB_TBL_TMPL: begin
        ta_entry_mask = TMPL_MASK;
        ta_entries = TMPL_ENTRIES;
        ta_port[PORT_OB] = 1'b1;
        ta_banked = 1'b1;
      end
      AMB_TBL_TMPL_META: begin
        ta_entry_mask = META_MASK;
        ta_entries = META_ENTRIES;
        ta_port[PORT_OB] = 1'b1;
        ta_banked = 1'b1;
      end
      AMB_TBL_SEQ: begin
        ta_entry_mask = SEQ_MASK;
        ta_entries = FEED_ENTRIES;
        ta_port[PORT_HP] = 1'b1;
      end
      AMB_TBL_HOST_TX: begin
        ta_entry_mask = HTX_MASK;
        ta_entries = HTX_ENTRIES;
        ta_port[PORT_TX] = 1'b1;
      end
      default: ;
    endcase
  end

  wire ta_bad_table = ~|ta_port;
  wire ta_bad_index = ({1'b0, ta_cmd_index} >= ta_entries);
  wire ta_refused = ta_cmd_write & (
      (ta_banked & ((ta_cmd_bank == rg_active_bank) | rg_swap_pending)) |
      (ta_cmd_table == AMB_TBL_SEQ) |
      ((ta_cmd_table == AMB_TBL_HOST_TX) & tx_htx_busy));

  reg [ERR_W-1:0] ta_check_err;

  always @(*) begin
    if (ta_bad_table) begin
      ta_check_err = AMB_TBL_ERR_TABLE;
    end else if (ta_bad_index) begin
      ta_check_err = AMB_TBL_ERR_INDEX;
    end else if (ta_refused) begin
      ta_check_err = AMB_TBL_ERR_REFUSED;
    end else begin
      ta_check_err = AMB_TBL_ERR_NONE;
    end
  end

  // Acks and read data
  wire [PORTS-1:0] ta_acks = {
    tx_ta_ack, ob_ta_ack, re_ta_ack, st_ta_ack, lk_ta_ack, fx_ta_ack, hp_ta_ack
  };
  wire ta_done = |(ta_acks & ta_req_q);

  reg [AMB_TBL_DATA_W-1:0] ta_rdata_sel;

  always @(*) begin
    ta_rdata_sel = {AMB_TBL_DATA_W{1'b0}};
    if (ta_req_q[PORT_HP]) ta_rdata_sel = ta_rdata_sel | hp_ta_rdata;
    if (ta_req_q[PORT_FX]) ta_rdata_sel = ta_rdata_sel | fx_ta_rdata;
    if (ta_req_q[PORT_LK]) ta_rdata_sel = ta_rdata_sel | lk_ta_rdata;
    if (ta_req_q[PORT_ST]) ta_rdata_sel = ta_rdata_sel | st_ta_rdata;
    if (ta_req_q[PORT_RE]) ta_rdata_sel = ta_rdata_sel | re_ta_rdata;
    if (ta_req_q[PORT_OB]) ta_rdata_sel = ta_rdata_sel | ob_ta_rdata;
    if (ta_req_q[PORT_TX]) ta_rdata_sel = ta_rdata_sel | tx_ta_rdata;
  end

  // Command registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_cmd_table <= {AMB_TBL_ID_W{1'b0}};
      ta_cmd_write <= 1'b0;
      ta_cmd_bank  <= 1'b0;
      ta_cmd_index <= {AMB_TBL_IDX_W{1'b0}};
    end else begin
      if (ta_start) begin
        ta_cmd_table <= rg_tbl_wdata[AMB_TBL_CMD_TABLE_LSB+:AMB_TBL_ID_W];
        ta_cmd_write <= rg_tbl_wdata[AMB_TBL_CMD_WRITE];
        ta_cmd_bank  <= rg_tbl_wdata[AMB_TBL_CMD_BANK];
      end
      if (ta_wr_ok & ta_sel_index) begin
        ta_cmd_index <= rg_tbl_wdata[AMB_TBL_IDX_W-1:0];
      end
    end
  end

  // Staging words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_stage <= {AMB_TBL_DATA_W{1'b0}};
    end else if (ta_wr_ok & ta_sel_stage) begin
      ta_stage[ta_stage_word*AMB_APB_DW+:AMB_APB_DW] <= rg_tbl_wdata;
    end else if (ta_done & ~ta_cmd_write) begin
      ta_stage <= ta_rdata_sel & ta_entry_mask;
    end
  end

  // Command sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_state <= TA_IDLE;
      ta_err_q <= AMB_TBL_ERR_NONE;
      ta_req_q <= {PORTS{1'b0}};
    end else begin
      case (ta_state)
        TA_IDLE: begin
          if (ta_start) begin
            ta_state <= TA_CHECK;
            ta_err_q <= AMB_TBL_ERR_NONE;
          end
        end
        TA_CHECK: begin
          if (ta_check_err != AMB_TBL_ERR_NONE) begin
            ta_state <= TA_IDLE;
            ta_err_q <= ta_check_err;
          end else if (init_done) begin
            ta_state <= TA_REQ;
            ta_req_q <= ta_port;
          end else begin
            ta_state <= TA_WAIT;
          end
        end
        TA_WAIT: begin
          if (init_done) begin
            ta_state <= TA_REQ;
            ta_req_q <= ta_port;
          end
        end
        default: begin
          if (ta_done) begin
            ta_state <= TA_IDLE;
            ta_req_q <= {PORTS{1'b0}};
          end
        end
      endcase
    end
  end

  // Host port
  assign ta_err = ta_err_q;
  assign ta_we = ta_cmd_write;
  assign ta_table = ta_cmd_table;
  assign ta_bank = ta_cmd_bank;
  assign ta_index = ta_cmd_index;
  assign ta_wdata = ta_stage;
  assign ta_hp_req = ta_req_q[PORT_HP];
  assign ta_fx_req = ta_req_q[PORT_FX];
  assign ta_lk_req = ta_req_q[PORT_LK];
  assign ta_st_req = ta_req_q[PORT_ST];
  assign ta_re_req = ta_req_q[PORT_RE];
  assign ta_ob_req = ta_req_q[PORT_OB];
  assign ta_tx_req = ta_req_q[PORT_TX];

endmodule
