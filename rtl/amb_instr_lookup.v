// Instrument lookup.
// A key is hashed in its capture cycle with both seeded XOR matrices and both buckets
// are read from the eight slot RAMs (one per table and way) in that cycle. The next
// cycle compares all eight slots and drives the index to state and rules without a
// register. The host reads and writes single slots in cycles that keys leave free.
module amb_instr_lookup #(
    parameter integer INSTR_AW = 12
) (
    clk,
    rst_n,
    fx_key_valid,
    fx_key_msg,
    fx_key_value,
    fx_key_space,
    fx_key_bank,
    rg_hash_seed0,
    rg_hash_seed1,
    lk_valid,
    lk_msg,
    lk_hit,
    lk_index,
    lk_bank,
    lk_init_done,
    ta_lk_req,
    ta_we,
    ta_table,
    ta_index,
    ta_wdata,
    lk_ta_ack,
    lk_ta_rdata,
    lk_ev_no_instr
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  localparam integer TABLES = 2;
  localparam integer SLOTS = TABLES * AMB_KEY_WAYS;
  localparam integer KEY72_W = AMB_KEY_W + AMB_KEYSPACE_W;
  localparam integer HASH_W = 10;
  localparam integer BKT_W = INSTR_AW - AMB_KEY_WAY_AW;
  localparam integer BUCKETS = 1 << BKT_W;
  localparam [HASH_W-1:0] HASH_P0_T0 = 10'h2B7;
  localparam [HASH_W-1:0] HASH_P0_T1 = 10'h1C9;
  localparam integer HASH_TAP = 6;
  localparam integer SEED_STEP = 3;

  // Slot RAM row
  localparam integer SLOT_INDEX_LSB = 0;
  localparam integer SLOT_VALUE_LSB = SLOT_INDEX_LSB + INSTR_AW;
  localparam integer SLOT_SPACE_LSB = SLOT_VALUE_LSB + AMB_KEY_W;
  localparam integer SLOT_VALID = SLOT_SPACE_LSB + AMB_KEYSPACE_W;
  localparam integer SLOT_W = SLOT_VALID + 1;

  input wire clk;
  input wire rst_n;

  input wire fx_key_valid;
  input wire [AMB_MSGNUM_W-1:0] fx_key_msg;
  input wire [AMB_KEY_W-1:0] fx_key_value;
  input wire [AMB_KEYSPACE_W-1:0] fx_key_space;
  input wire fx_key_bank;
  input wire [AMB_HASH_SEED_W-1:0] rg_hash_seed0;
  input wire [AMB_HASH_SEED_W-1:0] rg_hash_seed1;

  output wire lk_valid;
  output wire [AMB_MSGNUM_W-1:0] lk_msg;
  output wire lk_hit;
  output reg [INSTR_AW-1:0] lk_index;
  output wire lk_bank;
  output reg lk_init_done;

  input wire ta_lk_req;
  input wire ta_we;
  input wire [AMB_TBL_ID_W-1:0] ta_table;
  // Table access checks the index range, so the bits above a slot index go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg lk_ta_ack;
  output wire [AMB_TBL_DATA_W-1:0] lk_ta_rdata;

  output reg lk_ev_no_instr;

  // Row i of the polynomial part of a table's hash matrix
  function [HASH_W-1:0] lk_poly_row;
    input integer table_sel;
    input integer bit_index;
    integer step;
    reg [HASH_W-1:0] p;
    begin
      p = (table_sel == 0) ? HASH_P0_T0 : HASH_P0_T1;
      for (step = 0; step < bit_index; step = step + 1) begin
        p = {p[HASH_W-2:0], p[HASH_W-1] ^ p[HASH_TAP]};
      end
      lk_poly_row = p;
    end
  endfunction

  // Hash matrices
  // Each row bit is one seed bit, inverted where the polynomial row has a one, so the
  // rows need no flops of their own and the capture cycle holds only AND and XOR.
  wire [KEY72_W*HASH_W-1:0] lk_row_t0;
  wire [KEY72_W*HASH_W-1:0] lk_row_t1;

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < KEY72_W; gi = gi + 1) begin : g_row
      localparam [HASH_W-1:0] POLY0 = lk_poly_row(0, gi);
      localparam [HASH_W-1:0] POLY1 = lk_poly_row(1, gi);
      for (gj = 0; gj < HASH_W; gj = gj + 1) begin : g_bit
        assign lk_row_t0[gi*HASH_W+gj] =
            POLY0[gj] ^ rg_hash_seed0[(gi+SEED_STEP*gj)%AMB_HASH_SEED_W];
        assign lk_row_t1[gi*HASH_W+gj] =
            POLY1[gj] ^ rg_hash_seed1[(gi+SEED_STEP*gj)%AMB_HASH_SEED_W];
      end
    end
  endgenerate

  // Hash in the capture cycle
  wire [KEY72_W-1:0] lk_key_s1 = {fx_key_space, fx_key_value};
  reg [HASH_W-1:0] lk_hash0_s1;
  reg [HASH_W-1:0] lk_hash1_s1;
  integer bit_i;

  always @* begin
    lk_hash0_s1 = {HASH_W{1'b0}};
    lk_hash1_s1 = {HASH_W{1'b0}};
    for (bit_i = 0; bit_i < KEY72_W; bit_i = bit_i + 1) begin
      lk_hash0_s1 = lk_hash0_s1 ^ ({HASH_W{lk_key_s1[bit_i]}} & lk_row_t0[bit_i*HASH_W+:HASH_W]);
      lk_hash1_s1 = lk_hash1_s1 ^ ({HASH_W{lk_key_s1[bit_i]}} & lk_row_t1[bit_i*HASH_W+:HASH_W]);
    end
  end

  wire [BKT_W-1:0] lk_bucket0_s1 = lk_hash0_s1[BKT_W-1:0];
  wire [BKT_W-1:0] lk_bucket1_s1 = lk_hash1_s1[BKT_W-1:0];

  // Initialization sweep
  reg  [BKT_W-1:0] lk_sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_sweep_addr <= {BKT_W{1'b0}};
      lk_init_done  <= 1'b0;
    end else if (!lk_init_done) begin
      lk_sweep_addr <= lk_sweep_addr + 1'b1;
      if (lk_sweep_addr == BUCKETS[BKT_W-1:0] - 1'b1) begin
        lk_init_done <= 1'b1;
      end
    end
  end

  // Host slot access
  wire lk_host_table = (ta_table == AMB_TBL_KEY1);
  wire [AMB_KEY_WAY_AW-1:0] lk_host_way = ta_index[AMB_KEY_WAY_AW-1:0];
  wire [BKT_W-1:0] lk_host_bucket = ta_index[INSTR_AW-1:AMB_KEY_WAY_AW];
  wire lk_host_go = ta_lk_req && lk_init_done && !fx_key_valid && !lk_ta_ack;
  wire [SLOT_W-1:0] lk_host_entry;

  assign lk_host_entry[SLOT_VALID] = ta_wdata[AMB_KEYE_VALID];
  assign lk_host_entry[SLOT_SPACE_LSB+:AMB_KEYSPACE_W] =
      ta_wdata[AMB_KEYE_SPACE_LSB+:AMB_KEYSPACE_W];
  assign lk_host_entry[SLOT_VALUE_LSB+:AMB_KEY_W] = ta_wdata[AMB_KEYE_VALUE_LSB+:AMB_KEY_W];
  assign lk_host_entry[SLOT_INDEX_LSB+:INSTR_AW] = ta_wdata[AMB_KEYE_INDEX_LSB+:INSTR_AW];

  reg [SLOTS-1:0] lk_host_sel_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_ta_ack <= 1'b0;
    end else begin
      lk_ta_ack <= lk_host_go;
    end
  end

  // Slot RAMs, table 0 ways 0 to 3 then table 1 ways 0 to 3
  wire [SLOTS*SLOT_W-1:0] lk_slot_s2;

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      localparam integer TABLE = gs / AMB_KEY_WAYS;
      localparam integer WAY = gs % AMB_KEY_WAYS;
      wire host_hit = lk_host_go && (lk_host_table == TABLE[0]) &&
          (lk_host_way == WAY[AMB_KEY_WAY_AW-1:0]);
      wire [BKT_W-1:0] key_bucket = (TABLE == 0) ? lk_bucket0_s1 : lk_bucket1_s1;
      reg ram_en;
      reg ram_we;
      reg [BKT_W-1:0] ram_addr;
      reg [SLOT_W-1:0] ram_wdata;

      always @* begin
        ram_en = 1'b0;
        ram_we = 1'b0;
        ram_addr = key_bucket;
        ram_wdata = lk_host_entry;
        if (!lk_init_done) begin
          ram_en = 1'b1;
          ram_we = 1'b1;
          ram_addr = lk_sweep_addr;
          ram_wdata = {SLOT_W{1'b0}};
        end else if (fx_key_valid) begin
          ram_en = 1'b1;
        end else if (host_hit) begin
          ram_en   = 1'b1;
          ram_we   = ta_we;
          ram_addr = lk_host_bucket;
        end
      end

      always @(posedge clk) begin
        lk_host_sel_s2[gs] <= host_hit;
      end

      amb_ram_sp #(
          .WIDTH(SLOT_W),
          .DEPTH(BUCKETS),
          .AW(BKT_W)
      ) u_ram (
          .clk(clk),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(ram_wdata),
          .ram_rdata(lk_slot_s2[gs*SLOT_W+:SLOT_W])
      );
    end
  endgenerate

  // Host read data
  reg [SLOT_W-1:0] lk_host_read_s2;
  integer slot_h;

  always @* begin
    lk_host_read_s2 = {SLOT_W{1'b0}};
    for (slot_h = 0; slot_h < SLOTS; slot_h = slot_h + 1) begin
      if (lk_host_sel_s2[slot_h]) begin
        lk_host_read_s2 = lk_slot_s2[slot_h*SLOT_W+:SLOT_W];
      end
    end
  end

  assign lk_ta_rdata = {
    {(AMB_TBL_DATA_W - AMB_KEYE_ENTRY_W) {1'b0}},
    lk_host_read_s2[SLOT_VALID],
    {(AMB_KEYE_VALID - AMB_KEYE_INDEX_LSB - INSTR_AW) {1'b0}},
    lk_host_read_s2[SLOT_INDEX_LSB+:INSTR_AW],
    {(AMB_KEYE_INDEX_LSB - AMB_KEYE_SPACE_LSB - AMB_KEYSPACE_W) {1'b0}},
    lk_host_read_s2[SLOT_SPACE_LSB+:AMB_KEYSPACE_W],
    lk_host_read_s2[SLOT_VALUE_LSB+:AMB_KEY_W]
  };

  // Compare cycle
  reg lk_key_valid_s2;
  reg [AMB_MSGNUM_W-1:0] lk_msg_s2;
  reg lk_bank_s2;
  reg [KEY72_W-1:0] lk_key_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_key_valid_s2 <= 1'b0;
    end else begin
      lk_key_valid_s2 <= fx_key_valid && lk_init_done;
    end
  end

  always @(posedge clk) begin
    lk_msg_s2  <= fx_key_msg;
    lk_bank_s2 <= fx_key_bank;
    lk_key_s2  <= lk_key_s1;
  end

  wire [SLOTS-1:0] lk_match_s2;

  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_cmp
      wire [SLOT_W-1:0] slot = lk_slot_s2[gs*SLOT_W+:SLOT_W];
      assign lk_match_s2[gs] = slot[SLOT_VALID] &&
          (slot[SLOT_SPACE_LSB+:AMB_KEYSPACE_W] == lk_key_s2[AMB_KEY_W+:AMB_KEYSPACE_W]) &&
          (slot[SLOT_VALUE_LSB+:AMB_KEY_W] == lk_key_s2[0+:AMB_KEY_W]);
    end
  endgenerate

  // Table 0 before table 1 and lower ways first, so the loop runs from the top down
  integer slot_c;

  always @* begin
    lk_index = {INSTR_AW{1'b0}};
    for (slot_c = SLOTS - 1; slot_c >= 0; slot_c = slot_c - 1) begin
      if (lk_match_s2[slot_c]) begin
        lk_index = lk_slot_s2[slot_c*SLOT_W+SLOT_INDEX_LSB+:INSTR_AW];
      end
    end
  end

  assign lk_valid = lk_key_valid_s2;
  assign lk_msg   = lk_msg_s2;
  assign lk_hit   = |lk_match_s2;
  assign lk_bank  = lk_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_ev_no_instr <= 1'b0;
    end else begin
      lk_ev_no_instr <= lk_valid && !lk_hit;
    end
  end

endmodule
