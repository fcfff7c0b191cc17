// Order builder.
// On a handover we read the template's metadata and its first word in the same cycle and
// then stream one template word per cycle to the transmit MAC, with the price, quantity,
// order ID and IPv4 identification bytes patched in. The ones'-complement sums of the
// patched bytes are built in a short pipeline beside the stream and folded into the
// stored IPv4 and UDP checksums as those words pass.
module amb_order_builder #(
    parameter integer TMPL_AW = 8
) (
    clk,
    rst_n,
    cc_ord_valid,
    tx_ord_ready,
    cc_ord_tmpl,
    cc_ord_bank,
    cc_ord_price,
    cc_ord_qty,
    cc_ord_oid,
    cc_ord_ts,
    ob_valid,
    ob_data,
    ob_be,
    ob_last,
    ob_ts,
    ta_ob_req,
    ta_we,
    ta_table,
    ta_bank,
    ta_index,
    ta_wdata,
    ob_ta_ack,
    ob_ta_rdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  input wire clk;
  input wire rst_n;

  input wire cc_ord_valid;
  input wire tx_ord_ready;
  input wire [TMPL_AW-1:0] cc_ord_tmpl;
  input wire cc_ord_bank;
  input wire [AMB_PX_W-1:0] cc_ord_price;
  input wire [AMB_QTY_W-1:0] cc_ord_qty;
  input wire [AMB_OID_W-1:0] cc_ord_oid;
  input wire [AMB_TS_W-1:0] cc_ord_ts;

  output reg ob_valid;
  output reg [AMB_DATA_W-1:0] ob_data;
  output reg [AMB_BE_W-1:0] ob_be;
  output reg ob_last;
  output reg [AMB_TS_W-1:0] ob_ts;

  input wire ta_ob_req;
  input wire ta_we;
  input wire [AMB_TBL_ID_W-1:0] ta_table;
  input wire ta_bank;
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  output reg ob_ta_ack;
  output wire [AMB_TBL_DATA_W-1:0] ob_ta_rdata;

  localparam integer TMPL_RAM_AW = TMPL_AW + AMB_TMPL_WAW;
  localparam integer LANE_AW = 2;
  localparam integer TMPL_BYTE_AW = AMB_TMPL_WAW + LANE_AW;
  localparam integer PATCH_W = 13;
  localparam integer PATCH_WM1_W = 3;
  localparam integer PATCH_VALUE_W = 64;
  localparam integer CSUM_W = 16;

  // Packed metadata row
  localparam integer PK_LEN = 0;
  localparam integer PK_IPID_OFF = 8;
  localparam integer PK_IPID_EN = 16;
  localparam integer PK_IPCSUM_OFF = 17;
  localparam integer PK_IPCSUM_EN = 25;
  localparam integer PK_UDPCSUM_OFF = 26;
  localparam integer PK_UDPCSUM_EN = 34;
  localparam integer PK_PRICE = 35;
  localparam integer PK_QTY = PK_PRICE + PATCH_W;
  localparam integer PK_OID = PK_QTY + PATCH_W;
  localparam integer META_W = PK_OID + PATCH_W;

  // Patch numbers
  localparam integer P_PRICE = 0;
  localparam integer P_QTY = 1;
  localparam integer P_OID = 2;
  localparam integer P_IPID = 3;
  localparam integer PATCHES = 4;
  localparam integer UDP_PATCHES = 3;
  localparam [PATCH_WM1_W-1:0] IPID_WM1 = 3'd1;

  // Ones'-complement helpers
  function automatic [CSUM_W-1:0] csum_fold18;
    input [CSUM_W+1:0] sum;
    reg [CSUM_W:0] once;
    begin
      once = {1'b0, sum[CSUM_W-1:0]} + {{(CSUM_W - 1) {1'b0}}, sum[CSUM_W+1:CSUM_W]};
      csum_fold18 = once[CSUM_W-1:0] + {{(CSUM_W - 1) {1'b0}}, once[CSUM_W]};
    end
  endfunction

  function automatic [CSUM_W-1:0] csum_swap;
    input [CSUM_W-1:0] word;
    begin
      csum_swap = {word[7:0], word[15:8]};
    end
  endfunction

  // Transmit-order bytes of a patch, byte 0 in bits 63:56 and zeros past the width
  function automatic [PATCH_VALUE_W-1:0] patch_seq;
    input [PATCH_VALUE_W-1:0] value;
    input [PATCH_WM1_W-1:0] wm1;
    input le;
    integer j;
    reg [PATCH_WM1_W-1:0] src;
    begin
      patch_seq = {PATCH_VALUE_W{1'b0}};
      for (j = 0; j < PATCH_VALUE_W / 8; j = j + 1) begin
        src = le ? j[PATCH_WM1_W-1:0] : wm1 - j[PATCH_WM1_W-1:0];
        if (j[PATCH_WM1_W-1:0] <= wm1) patch_seq[PATCH_VALUE_W-1-8*j-:8] = value[8*src+:8];
      end
    end
  endfunction

  // New checksum from the stored one and the patch sum
  function automatic [CSUM_W-1:0] csum_update;
    input [CSUM_W-1:0] stored;
    input [CSUM_W-1:0] psum;
    reg [  CSUM_W:0] sum;
    reg [CSUM_W-1:0] folded;
    begin
      sum = {1'b0, ~stored} + {1'b0, psum};
      folded = sum[CSUM_W-1:0] + {{(CSUM_W - 1) {1'b0}}, sum[CSUM_W]};
      csum_update = ~folded;
    end
  endfunction

  // Handover
  reg ob_rd_active;
  reg [AMB_TMPL_WAW-1:0] ob_rd_word;
  reg [TMPL_AW-1:0] ob_tmpl_q;
  reg ob_bank_q;

  reg ob_valid_s1;
  reg ob_first_s1;
  reg [AMB_TMPL_WAW-1:0] ob_word_s1;
  wire ob_last_s1;
  wire ob_rd_go;

  // The MAC stays busy until it has taken the last word, so a handover never meets an active read
  wire ob_start = cc_ord_valid && tx_ord_ready;
  assign ob_rd_go = ob_start || (ob_rd_active && !(ob_valid_s1 && ob_last_s1));

  wire ob_rd_bank = ob_start ? cc_ord_bank : ob_bank_q;
  wire [TMPL_RAM_AW-1:0] ob_rd_addr = ob_start ? {cc_ord_tmpl, {AMB_TMPL_WAW{1'b0}}} :
      {ob_tmpl_q, ob_rd_word};

  // Host port, served only in cycles without a datapath read
  wire ob_ta_go = ta_ob_req && !ob_ta_ack && !ob_rd_go;
  wire ob_ta_meta = ta_table == AMB_TBL_TMPL_META;
  reg ob_ta_meta_q;
  reg ob_ta_bank_q;

  wire [META_W-1:0] ob_ta_meta_wdata;
  assign ob_ta_meta_wdata[PK_LEN+:AMB_TMPL_LEN_W] = ta_wdata[AMB_META_LEN_LSB+:AMB_TMPL_LEN_W];
  assign ob_ta_meta_wdata[PK_IPID_OFF+:AMB_TMPL_LEN_W] = ta_wdata[AMB_META_IPID_OFF_LSB+:AMB_TMPL_LEN_W];
  assign ob_ta_meta_wdata[PK_IPID_EN] = ta_wdata[AMB_META_IPID_EN];
  assign ob_ta_meta_wdata[PK_IPCSUM_OFF+:AMB_TMPL_LEN_W] = ta_wdata[AMB_META_IPCSUM_OFF_LSB+:AMB_TMPL_LEN_W];
  assign ob_ta_meta_wdata[PK_IPCSUM_EN] = ta_wdata[AMB_META_IPCSUM_EN];
  assign ob_ta_meta_wdata[PK_UDPCSUM_OFF+:AMB_TMPL_LEN_W] = ta_wdata[AMB_META_UDPCSUM_OFF_LSB+:AMB_TMPL_LEN_W];
  assign ob_ta_meta_wdata[PK_UDPCSUM_EN] = ta_wdata[AMB_META_UDPCSUM_EN];
  assign ob_ta_meta_wdata[PK_PRICE+:PATCH_W] = ta_wdata[AMB_META_PRICE_LSB+:PATCH_W];
  assign ob_ta_meta_wdata[PK_QTY+:PATCH_W] = ta_wdata[AMB_META_QTY_LSB+:PATCH_W];
  assign ob_ta_meta_wdata[PK_OID+:PATCH_W] = ta_wdata[AMB_META_OID_LSB+:PATCH_W];

  // Template and metadata RAMs, one pair per bank
  wire [AMB_TMPL_ENTRY_W-1:0] ob_tmpl_rdata[0:AMB_BANKS-1];
  wire [META_W-1:0] ob_meta_rdata[0:AMB_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < AMB_BANKS; bank = bank + 1) begin : g_bank
      wire dp_tmpl = ob_rd_go && (ob_rd_bank == bank);
      wire dp_meta = ob_start && (cc_ord_bank == bank);
      wire host = ob_ta_go && (ta_bank == bank);

      amb_ram_sp #(
          .WIDTH(AMB_TMPL_ENTRY_W),
          .DEPTH(1 << TMPL_RAM_AW),
          .AW(TMPL_RAM_AW)
      ) u_tmpl_ram (
          .clk(clk),
          .ram_en(dp_tmpl || (host && !ob_ta_meta)),
          .ram_we(!dp_tmpl && ta_we),
          .ram_addr(dp_tmpl ? ob_rd_addr : ta_index[TMPL_RAM_AW-1:0]),
          .ram_wdata(ta_wdata[AMB_TMPL_ENTRY_W-1:0]),
          .ram_rdata(ob_tmpl_rdata[bank])
      );

      amb_ram_sp #(
          .WIDTH(META_W),
          .DEPTH(1 << TMPL_AW),
          .AW(TMPL_AW)
      ) u_meta_ram (
          .clk(clk),
          .ram_en(dp_meta || (host && ob_ta_meta)),
          .ram_we(!dp_meta && ta_we),
          .ram_addr(dp_meta ? cc_ord_tmpl : ta_index[TMPL_AW-1:0]),
          .ram_wdata(ob_ta_meta_wdata),
          .ram_rdata(ob_meta_rdata[bank])
      );
    end
  endgenerate

  // Host read data
  wire [META_W-1:0] ob_ta_meta_rd = ob_meta_rdata[ob_ta_bank_q];
  reg [AMB_TBL_DATA_W-1:0] ob_ta_rdata_mux;

  always @* begin
    ob_ta_rdata_mux = {AMB_TBL_DATA_W{1'b0}};
    if (ob_ta_meta_q) begin
      ob_ta_rdata_mux[AMB_META_LEN_LSB+:AMB_TMPL_LEN_W] = ob_ta_meta_rd[PK_LEN+:AMB_TMPL_LEN_W];
      ob_ta_rdata_mux[AMB_META_IPID_OFF_LSB+:AMB_TMPL_LEN_W] =
          ob_ta_meta_rd[PK_IPID_OFF+:AMB_TMPL_LEN_W];
      ob_ta_rdata_mux[AMB_META_IPID_EN] = ob_ta_meta_rd[PK_IPID_EN];
      ob_ta_rdata_mux[AMB_META_IPCSUM_OFF_LSB+:AMB_TMPL_LEN_W] =
          ob_ta_meta_rd[PK_IPCSUM_OFF+:AMB_TMPL_LEN_W];
      ob_ta_rdata_mux[AMB_META_IPCSUM_EN] = ob_ta_meta_rd[PK_IPCSUM_EN];
      ob_ta_rdata_mux[AMB_META_UDPCSUM_OFF_LSB+:AMB_TMPL_LEN_W] =
          ob_ta_meta_rd[PK_UDPCSUM_OFF+:AMB_TMPL_LEN_W];
      ob_ta_rdata_mux[AMB_META_UDPCSUM_EN] = ob_ta_meta_rd[PK_UDPCSUM_EN];
      ob_ta_rdata_mux[AMB_META_PRICE_LSB+:PATCH_W] = ob_ta_meta_rd[PK_PRICE+:PATCH_W];
      ob_ta_rdata_mux[AMB_META_QTY_LSB+:PATCH_W] = ob_ta_meta_rd[PK_QTY+:PATCH_W];
      ob_ta_rdata_mux[AMB_META_OID_LSB+:PATCH_W] = ob_ta_meta_rd[PK_OID+:PATCH_W];
    end else begin
      ob_ta_rdata_mux[AMB_TMPL_ENTRY_W-1:0] = ob_tmpl_rdata[ob_ta_bank_q];
    end
  end

  assign ob_ta_rdata = ob_ta_rdata_mux;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_ta_ack <= 1'b0;
      ob_ta_meta_q <= 1'b0;
      ob_ta_bank_q <= 1'b0;
    end else begin
      ob_ta_ack <= ob_ta_go;
      if (ob_ta_go) begin
        ob_ta_meta_q <= ob_ta_meta;
        ob_ta_bank_q <= ta_bank;
      end
    end
  end

  // Read sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_rd_active <= 1'b0;
      ob_rd_word <= {AMB_TMPL_WAW{1'b0}};
      ob_tmpl_q <= {TMPL_AW{1'b0}};
      ob_bank_q <= 1'b0;
      ob_valid_s1 <= 1'b0;
      ob_first_s1 <= 1'b0;
      ob_word_s1 <= {AMB_TMPL_WAW{1'b0}};
    end else begin
      if (ob_start) begin
        ob_rd_active <= 1'b1;
        ob_tmpl_q <= cc_ord_tmpl;
        ob_bank_q <= cc_ord_bank;
      end else if (ob_valid_s1 && ob_last_s1) begin
        ob_rd_active <= 1'b0;
      end

      if (ob_rd_go) begin
        ob_rd_word <= (ob_start ? {AMB_TMPL_WAW{1'b0}} : ob_rd_word) + 1'b1;
        ob_word_s1 <= ob_start ? {AMB_TMPL_WAW{1'b0}} : ob_rd_word;
      end
      ob_valid_s1 <= ob_rd_go;
      ob_first_s1 <= ob_start;
    end
  end

  // Order values, held for the whole order
  reg [PATCH_VALUE_W-1:0] ob_price_q;
  reg [PATCH_VALUE_W-1:0] ob_qty_q;
  reg [PATCH_VALUE_W-1:0] ob_oid_q;

  always @(posedge clk) begin
    if (ob_start) begin
      ob_price_q <= cc_ord_price;
      ob_qty_q   <= {{(PATCH_VALUE_W - AMB_QTY_W) {1'b0}}, cc_ord_qty};
      ob_oid_q   <= cc_ord_oid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_ts <= {AMB_TS_W{1'b0}};
    end else if (ob_start) begin
      ob_ts <= cc_ord_ts;
    end
  end

  // Metadata, straight from the RAM for word 0 and held after that
  reg  [META_W-1:0] ob_meta_q;
  wire [META_W-1:0] ob_meta_ram = ob_meta_rdata[ob_bank_q];
  wire [META_W-1:0] ob_meta_s1 = ob_first_s1 ? ob_meta_ram : ob_meta_q;

  always @(posedge clk) begin
    if (ob_first_s1) ob_meta_q <= ob_meta_ram;
  end

  wire [AMB_TMPL_LEN_W-1:0] ob_len_raw = ob_meta_s1[PK_LEN+:AMB_TMPL_LEN_W];
  wire [AMB_TMPL_LEN_W-1:0] ob_len_dec = ob_len_raw - 1'b1;

  // A length of 0 is sent as 1 byte and one past the template as the whole template
  wire [TMPL_BYTE_AW-1:0] ob_len_m1_s1 = (ob_len_raw == {AMB_TMPL_LEN_W{1'b0}}) ? {TMPL_BYTE_AW{1'b0}} :
      ob_len_dec[TMPL_BYTE_AW] ? (AMB_TMPL_BYTES[TMPL_BYTE_AW-1:0] - 1'b1) :
      ob_len_dec[TMPL_BYTE_AW-1:0];
  assign ob_last_s1 = ob_word_s1 == ob_len_m1_s1[TMPL_BYTE_AW-1:LANE_AW];

  // Patch descriptors
  wire [AMB_TMPL_LEN_W-1:0] ob_patch_off[0:PATCHES-1];
  wire [PATCH_WM1_W-1:0] ob_patch_wm1[0:PATCHES-1];
  wire ob_patch_le[0:PATCHES-1];
  wire ob_patch_en[0:PATCHES-1];
  wire [PATCH_VALUE_W-1:0] ob_patch_seq[0:PATCHES-1];

  assign ob_patch_off[P_PRICE] = ob_meta_s1[PK_PRICE+AMB_MPATCH_OFF_LSB+:AMB_TMPL_LEN_W];
  assign ob_patch_wm1[P_PRICE] = ob_meta_s1[PK_PRICE+AMB_MPATCH_WM1_LSB+:PATCH_WM1_W];
  assign ob_patch_le[P_PRICE] = ob_meta_s1[PK_PRICE+AMB_MPATCH_LE];
  assign ob_patch_en[P_PRICE] = ob_meta_s1[PK_PRICE+AMB_MPATCH_EN];
  assign ob_patch_off[P_QTY] = ob_meta_s1[PK_QTY+AMB_MPATCH_OFF_LSB+:AMB_TMPL_LEN_W];
  assign ob_patch_wm1[P_QTY] = ob_meta_s1[PK_QTY+AMB_MPATCH_WM1_LSB+:PATCH_WM1_W];
  assign ob_patch_le[P_QTY] = ob_meta_s1[PK_QTY+AMB_MPATCH_LE];
  assign ob_patch_en[P_QTY] = ob_meta_s1[PK_QTY+AMB_MPATCH_EN];
  assign ob_patch_off[P_OID] = ob_meta_s1[PK_OID+AMB_MPATCH_OFF_LSB+:AMB_TMPL_LEN_W];
  assign ob_patch_wm1[P_OID] = ob_meta_s1[PK_OID+AMB_MPATCH_WM1_LSB+:PATCH_WM1_W];
  assign ob_patch_le[P_OID] = ob_meta_s1[PK_OID+AMB_MPATCH_LE];
  assign ob_patch_en[P_OID] = ob_meta_s1[PK_OID+AMB_MPATCH_EN];
  // IPv4 identification, two bytes big-endian
  assign ob_patch_off[P_IPID] = ob_meta_s1[PK_IPID_OFF+:AMB_TMPL_LEN_W];
  assign ob_patch_wm1[P_IPID] = IPID_WM1;
  assign ob_patch_le[P_IPID] = 1'b0;
  assign ob_patch_en[P_IPID] = ob_meta_s1[PK_IPID_EN];

  assign ob_patch_seq[P_PRICE] = patch_seq(ob_price_q, ob_patch_wm1[P_PRICE], ob_patch_le[P_PRICE]);
  assign ob_patch_seq[P_QTY] = patch_seq(ob_qty_q, ob_patch_wm1[P_QTY], ob_patch_le[P_QTY]);
  assign ob_patch_seq[P_OID] = patch_seq(ob_oid_q, ob_patch_wm1[P_OID], ob_patch_le[P_OID]);
  assign ob_patch_seq[P_IPID] = {ob_oid_q[CSUM_W-1:0], {(PATCH_VALUE_W - CSUM_W) {1'b0}}};

  // Patched word
  wire [AMB_DATA_W-1:0] ob_tmpl_s1 = ob_tmpl_rdata[ob_bank_q];
  reg [AMB_DATA_W-1:0] ob_patched_s1;
  reg [AMB_TMPL_LEN_W-1:0] ob_frame_off;
  reg [AMB_TMPL_LEN_W-1:0] ob_patch_pos;
  integer lane;
  integer patch;

  always @* begin
    ob_patched_s1 = ob_tmpl_s1;
    for (lane = 0; lane < AMB_BE_W; lane = lane + 1) begin
      ob_frame_off = {1'b0, ob_word_s1, lane[LANE_AW-1:0]};
      for (patch = 0; patch < PATCHES; patch = patch + 1) begin
        ob_patch_pos = ob_frame_off - ob_patch_off[patch];
        if (ob_patch_en[patch] && ob_frame_off >= ob_patch_off[patch] &&
            ob_patch_pos <= {{(AMB_TMPL_LEN_W - PATCH_WM1_W) {1'b0}}, ob_patch_wm1[patch]}) begin
          ob_patched_s1[8*lane+:8] =
              ob_patch_seq[patch][PATCH_VALUE_W-1-8*ob_patch_pos[PATCH_WM1_W-1:0]-:8];
        end
      end
    end
  end

  // Patch sums, three stages behind the metadata
  reg [PATCH_VALUE_W-1:0] ob_seq_c1[0:UDP_PATCHES-1];
  reg [UDP_PATCHES-1:0] ob_odd_c1;
  reg [CSUM_W-1:0] ob_ip_p_c1;
  reg [CSUM_W-1:0] ob_psum_c2[0:UDP_PATCHES-1];
  reg [CSUM_W-1:0] ob_udp_p_c3;
  reg [CSUM_W-1:0] ob_ip_p_c3;
  wire [CSUM_W-1:0] ob_psum_c1[0:UDP_PATCHES-1];

  genvar sum_idx;
  generate
    for (sum_idx = 0; sum_idx < UDP_PATCHES; sum_idx = sum_idx + 1) begin : g_psum
      wire [CSUM_W+1:0] sum4 = {2'd0, ob_seq_c1[sum_idx][63:48]} +
          {2'd0, ob_seq_c1[sum_idx][47:32]} + {2'd0, ob_seq_c1[sum_idx][31:16]} +
          {2'd0, ob_seq_c1[sum_idx][15:0]};
      wire [CSUM_W-1:0] folded = csum_fold18(sum4);
      assign ob_psum_c1[sum_idx] = ob_odd_c1[sum_idx] ? csum_swap(folded) : folded;

      always @(posedge clk) begin
        ob_seq_c1[sum_idx]  <= ob_patch_en[sum_idx] ? ob_patch_seq[sum_idx] : {PATCH_VALUE_W{1'b0}};
        ob_odd_c1[sum_idx]  <= ob_patch_off[sum_idx][0];
        ob_psum_c2[sum_idx] <= ob_psum_c1[sum_idx];
      end
    end
  endgenerate

  wire [CSUM_W+1:0] ob_sum3_c2 = {2'd0, ob_psum_c2[P_PRICE]} + {2'd0, ob_psum_c2[P_QTY]} +
      {2'd0, ob_psum_c2[P_OID]};

  always @(posedge clk) begin
    ob_ip_p_c1 <= !ob_patch_en[P_IPID] ? {CSUM_W{1'b0}} : ob_patch_off[P_IPID][0] ? csum_swap(
        ob_oid_q[CSUM_W-1:0]
    ) : ob_oid_q[CSUM_W-1:0];
    ob_udp_p_c3 <= csum_fold18(ob_sum3_c2);
    ob_ip_p_c3 <= ob_ip_p_c1;
  end

  // Checksum fields
  wire [AMB_TMPL_LEN_W-1:0] ob_ipcsum_off = ob_meta_s1[PK_IPCSUM_OFF+:AMB_TMPL_LEN_W];
  wire [AMB_TMPL_LEN_W-1:0] ob_udpcsum_off = ob_meta_s1[PK_UDPCSUM_OFF+:AMB_TMPL_LEN_W];
  wire ob_ipcsum_hit = ob_meta_s1[PK_IPCSUM_EN] && !ob_ipcsum_off[TMPL_BYTE_AW] &&
      !ob_ipcsum_off[0] && ob_ipcsum_off[TMPL_BYTE_AW-1:LANE_AW] == ob_word_s1;
  wire ob_udpcsum_hit = ob_meta_s1[PK_UDPCSUM_EN] && !ob_udpcsum_off[TMPL_BYTE_AW] &&
      !ob_udpcsum_off[0] && ob_udpcsum_off[TMPL_BYTE_AW-1:LANE_AW] == ob_word_s1;
  wire [CSUM_W-1:0] ob_ipcsum_old = ob_ipcsum_off[1] ? {ob_tmpl_s1[23:16], ob_tmpl_s1[31:24]} :
      {ob_tmpl_s1[7:0], ob_tmpl_s1[15:8]};
  wire [CSUM_W-1:0] ob_udpcsum_old = ob_udpcsum_off[1] ? {ob_tmpl_s1[23:16], ob_tmpl_s1[31:24]} :
      {ob_tmpl_s1[7:0], ob_tmpl_s1[15:8]};
  wire [CSUM_W-1:0] ob_ipcsum_new = csum_update(ob_ipcsum_old, ob_ip_p_c3);
  wire [CSUM_W-1:0] ob_udpcsum_calc = csum_update(ob_udpcsum_old, ob_udp_p_c3);

  // A computed UDP checksum of zero would read as no checksum, so it goes out as 0xFFFF
  wire [CSUM_W-1:0] ob_udpcsum_new = (ob_udpcsum_calc == {CSUM_W{1'b0}}) ? {CSUM_W{1'b1}} :
      ob_udpcsum_calc;

  reg [AMB_DATA_W-1:0] ob_word_out_s1;

  always @* begin
    ob_word_out_s1 = ob_patched_s1;
    if (ob_ipcsum_hit) begin
      if (ob_ipcsum_off[1]) ob_word_out_s1[31:16] = {ob_ipcsum_new[7:0], ob_ipcsum_new[15:8]};
      else ob_word_out_s1[15:0] = {ob_ipcsum_new[7:0], ob_ipcsum_new[15:8]};
    end
    if (ob_udpcsum_hit) begin
      if (ob_udpcsum_off[1]) ob_word_out_s1[31:16] = {ob_udpcsum_new[7:0], ob_udpcsum_new[15:8]};
      else ob_word_out_s1[15:0] = {ob_udpcsum_new[7:0], ob_udpcsum_new[15:8]};
    end
  end

  // Last word byte enables
  reg [AMB_BE_W-1:0] ob_be_s1;

  always @* begin
    case (ob_len_m1_s1[1:0])
      2'd0: ob_be_s1 = 4'b0001;
      2'd1: ob_be_s1 = 4'b0011;
      2'd2: ob_be_s1 = 4'b0111;
      default: ob_be_s1 = 4'b1111;
    endcase
  end

  // Output stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ob_valid <= 1'b0;
      ob_last <= 1'b0;
      ob_be <= {AMB_BE_W{1'b0}};
    end else begin
      ob_valid <= ob_valid_s1;
      ob_last <= ob_valid_s1 && ob_last_s1;
      ob_be <= !ob_valid_s1 ? {AMB_BE_W{1'b0}} : ob_last_s1 ? ob_be_s1 : {AMB_BE_W{1'b1}};
    end
  end

  always @(posedge clk) begin
    ob_data <= ob_word_out_s1;
  end

endmodule
