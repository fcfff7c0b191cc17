// Descriptor decode, field capture, keys and message records for the field extractor.
// The descriptor arrives the cycle after the type match and is decoded into each role field's
// last-byte position, which then moves down the capture window with the stream. A field is
// captured in the first cycle that its last byte sits in the window, either from history at
// once or live as it arrives, and the record follows the cycle after its last role field.
module amb_fx_fields #(
    parameter integer FEED_AW = 6,
    parameter integer POS_W   = 12
) (
    clk,
    rst_n,
    fx_hd_go_s0,
    fx_hd_pos_s0,
    fx_hd_size_s0,
    fx_desc_s1,
    fx_fr_ended,
    fx_fr_last,
    fx_cap_window,
    hp_ctx_feed,
    hp_ctx_bank,
    hp_ctx_policy,
    hp_ctx_ts,
    hp_ctx_mult,
    hp_ctx_keyspace,
    fx_fd_malformed_s1,
    fx_key_valid,
    fx_key_msg,
    fx_key_value,
    fx_key_space,
    fx_key_bank,
    fx_rec_valid,
    fx_rec_msg,
    fx_rec_kind,
    fx_rec_eval,
    fx_rec_present,
    fx_rec_bid_px,
    fx_rec_bid_qty,
    fx_rec_ask_px,
    fx_rec_ask_qty,
    fx_rec_trade_px,
    fx_rec_trade_qty,
    fx_rec_mult,
    fx_rec_feed,
    fx_rec_bank,
    fx_rec_policy,
    fx_rec_ts,
    fx_cx_on,
    fx_cx_load_s1,
    fx_cx_end_s2
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  localparam integer WINDOW_WORDS = 4;

  input wire clk;
  input wire rst_n;

  input wire fx_hd_go_s0;
  input wire [POS_W-1:0] fx_hd_pos_s0;
  input wire [AMB_MSIZE_W-1:0] fx_hd_size_s0;
  input wire [AMB_DESC_ENTRY_W-1:0] fx_desc_s1;
  input wire fx_fr_ended;
  input wire [POS_W-1:0] fx_fr_last;
  input wire [WINDOW_WORDS*AMB_DATA_W-1:0] fx_cap_window;

  input wire [FEED_AW-1:0] hp_ctx_feed;
  input wire hp_ctx_bank;
  input wire hp_ctx_policy;
  input wire [AMB_TS_W-1:0] hp_ctx_ts;
  input wire [AMB_MULT_W-1:0] hp_ctx_mult;
  input wire [AMB_KEYSPACE_W-1:0] hp_ctx_keyspace;

  output wire fx_fd_malformed_s1;

  output wire fx_key_valid;
  output wire [AMB_MSGNUM_W-1:0] fx_key_msg;
  output wire [AMB_KEY_W-1:0] fx_key_value;
  output wire [AMB_KEYSPACE_W-1:0] fx_key_space;
  output wire fx_key_bank;

  output reg fx_rec_valid;
  output reg [AMB_MSGNUM_W-1:0] fx_rec_msg;
  output reg [AMB_REC_KIND_W-1:0] fx_rec_kind;
  output reg fx_rec_eval;
  output reg [AMB_PRES_W-1:0] fx_rec_present;
  output reg [AMB_PX_W-1:0] fx_rec_bid_px;
  output reg [AMB_QTY_W-1:0] fx_rec_bid_qty;
  output reg [AMB_PX_W-1:0] fx_rec_ask_px;
  output reg [AMB_QTY_W-1:0] fx_rec_ask_qty;
  output reg [AMB_PX_W-1:0] fx_rec_trade_px;
  output reg [AMB_QTY_W-1:0] fx_rec_trade_qty;
  output reg [AMB_MULT_W-1:0] fx_rec_mult;
  output reg [FEED_AW-1:0] fx_rec_feed;
  output reg fx_rec_bank;
  output reg fx_rec_policy;
  output reg [AMB_TS_W-1:0] fx_rec_ts;

  output reg fx_cx_on;
  output wire fx_cx_load_s1;
  output wire fx_cx_end_s2;

  localparam integer NF = AMB_FIELDS;
  localparam integer NR = AMB_ROLES;
  localparam signed [POS_W-1:0] POS_STEP = AMB_BE_W[POS_W-1:0];

  // Byte position within the capture window
  localparam integer WIN_AW = 4;

  // Head stage to descriptor stage
  reg fx_fd_on_s1;
  reg signed [POS_W-1:0] fx_fd_pos_s1;
  reg [AMB_MSIZE_W-1:0] fx_fd_size_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_fd_on_s1 <= 1'b0;
    end else begin
      fx_fd_on_s1 <= fx_hd_go_s0;
    end
  end

  always @(posedge clk) begin
    fx_fd_pos_s1  <= $signed(fx_hd_pos_s0) - POS_STEP;
    fx_fd_size_s1 <= fx_hd_size_s0;
  end

  // Descriptor decode
  reg [AMB_MOFF_W-1:0] dsc_off[0:NF-1];
  reg [AMB_FIELD_WM1_W-1:0] dsc_wm1[0:NF-1];
  reg dsc_le[0:NF-1];
  reg dsc_signed[0:NF-1];
  reg [AMB_ROLE_W-1:0] dsc_role[0:NF-1];
  reg [NF-1:0] dsc_need;
  reg [NF-1:0] dsc_past;
  reg signed [POS_W-1:0] dsc_epos[0:NF-1];
  reg [AMB_MSIZE_W-1:0] rel_end;
  integer f;

  always @* begin
    dsc_need = {NF{1'b0}};
    dsc_past = {NF{1'b0}};
    for (f = 0; f < NF; f = f + 1) begin
      dsc_off[f] =
          fx_desc_s1[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_OFF_LSB+:AMB_MOFF_W];
      dsc_wm1[f] =
          fx_desc_s1[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_WM1_LSB+:AMB_FIELD_WM1_W];
      dsc_le[f] = fx_desc_s1[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_LE];
      dsc_signed[f] = fx_desc_s1[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_SIGNED];
      dsc_role[f] =
          fx_desc_s1[AMB_DESC_FIELD0_LSB+f*AMB_DESC_FIELD_STRIDE+AMB_DFLD_ROLE_LSB+:AMB_ROLE_W];
      rel_end = {{(AMB_MSIZE_W - AMB_MOFF_W) {1'b0}}, dsc_off[f]} +
          {{(AMB_MSIZE_W - AMB_FIELD_WM1_W) {1'b0}}, dsc_wm1[f]};
      dsc_need[f] = (dsc_role[f] >= AMB_ROLE_INSTR) && (dsc_role[f] <= AMB_ROLE_SIDE);
      dsc_past[f] = dsc_need[f] && (rel_end >= fx_fd_size_s1);
      dsc_epos[f] = fx_fd_pos_s1 + $signed({{(POS_W - AMB_MSIZE_W) {1'b0}}, rel_end}) - POS_STEP;
    end
  end

  // Highest-numbered field of each role
  reg [NR-1:0] dsc_has;
  reg [AMB_FIELD_AW-1:0] dsc_win[0:NR-1];
  integer r;
  integer field;

  always @* begin
    for (r = 0; r < NR; r = r + 1) begin
      dsc_has[r] = 1'b0;
      dsc_win[r] = {AMB_FIELD_AW{1'b0}};
      for (field = 0; field < NF; field = field + 1) begin
        if (dsc_role[field] == r[AMB_ROLE_W-1:0]) begin
          dsc_has[r] = 1'b1;
          dsc_win[r] = field[AMB_FIELD_AW-1:0];
        end
      end
    end
  end

  assign fx_fd_malformed_s1 = fx_fd_on_s1 && (dsc_past != {NF{1'b0}});
  assign fx_cx_load_s1 = fx_fd_on_s1 && (dsc_past == {NF{1'b0}});

  // Capture context
  reg [NF-1:0] fx_cx_need;
  reg [NF-1:0] fx_cx_done;
  reg signed [POS_W-1:0] fx_cx_epos[0:NF-1];
  reg [AMB_FIELD_WM1_W-1:0] fx_cx_wm1[0:NF-1];
  reg fx_cx_le[0:NF-1];
  reg fx_cx_signed[0:NF-1];
  reg [NR-1:0] fx_cx_has;
  reg [AMB_FIELD_AW-1:0] fx_cx_win[0:NR-1];
  reg fx_cx_eval;
  reg [AMB_SIDE_CODE_W-1:0] fx_cx_bid_code;
  reg [AMB_SIDE_CODE_W-1:0] fx_cx_ask_code;
  reg signed [POS_W-1:0] fx_cx_key_epos;
  reg [AMB_FIELD_WM1_W-1:0] fx_cx_key_wm1;
  reg fx_cx_key_le;
  reg fx_cx_key_signed;
  reg [AMB_KEYSPACE_W-1:0] fx_cx_key_space;
  reg fx_cx_key_bank;
  reg fx_cx_key_sent;
  reg [AMB_MSGNUM_W-1:0] fx_cx_num;
  reg [AMB_MSGNUM_W-1:0] fx_msg_next;
  reg [AMB_KEY_W-1:0] fx_cx_value[0:NF-1];

  // Field state in this cycle
  reg [NF-1:0] cap_in_s2;
  integer g;
  always @* begin
    for (g = 0; g < NF; g = g + 1) begin
      cap_in_s2[g] = fx_cx_epos[g] <= $signed(fx_fr_last);
    end
  end

  wire [NF-1:0] pending_s2 = fx_cx_need & ~fx_cx_done;
  wire cut_s2 = fx_fr_ended && ((pending_s2 & ~cap_in_s2) != {NF{1'b0}});
  wire [NF-1:0] cap_s2 = {NF{fx_cx_on}} & pending_s2 & cap_in_s2;
  wire [NF-1:0] key_sel = fx_cx_has[AMB_ROLE_INSTR] ?
      ({{(NF - 1) {1'b0}}, 1'b1} << fx_cx_win[AMB_ROLE_INSTR]) : {NF{1'b0}};
  wire key_cap_s2 = (cap_s2 & key_sel) != {NF{1'b0}};
  wire rec_go_s2 = fx_cx_on && !cut_s2 && ((pending_s2 & ~cap_in_s2) == {NF{1'b0}});
  wire abandon_s2 = fx_cx_on && cut_s2 && (fx_cx_key_sent || key_cap_s2);

  assign fx_cx_end_s2 = rec_go_s2 || (fx_cx_on && cut_s2);

  // Capture multiplexers
  wire [AMB_KEY_W-1:0] cap_value_s2 [0:NF-1];
  reg  [AMB_KEY_W-1:0] value_next_s2[0:NF-1];

  genvar gf;
  generate
    for (gf = 0; gf < NF; gf = gf + 1) begin : g_field
      amb_fx_capture u_capture (
          .cap_window(fx_cap_window),
          .cap_end(fx_cx_epos[gf][WIN_AW-1:0]),
          .cap_wm1(fx_cx_wm1[gf]),
          .cap_le(fx_cx_le[gf]),
          .cap_signed(fx_cx_signed[gf]),
          .cap_value(cap_value_s2[gf])
      );

      always @* begin
        value_next_s2[gf] = cap_s2[gf] ? cap_value_s2[gf] : fx_cx_value[gf];
      end
    end
  endgenerate

  // The key has its own multiplexer so that lookup sees a single capture delay
  amb_fx_capture u_key_capture (
      .cap_window(fx_cap_window),
      .cap_end(fx_cx_key_epos[WIN_AW-1:0]),
      .cap_wm1(fx_cx_key_wm1),
      .cap_le(fx_cx_key_le),
      .cap_signed(fx_cx_key_signed),
      .cap_value(fx_key_value)
  );

  assign fx_key_valid = key_cap_s2;
  assign fx_key_msg   = fx_msg_next;
  assign fx_key_space = fx_cx_key_space;
  assign fx_key_bank  = fx_cx_key_bank;

  // Role values
  function automatic [AMB_QTY_W-1:0] qty_saturate(input [AMB_KEY_W-1:0] raw, input is_signed);
    if (is_signed && raw[AMB_KEY_W-1]) begin
      qty_saturate = {AMB_QTY_W{1'b0}};
    end else if (raw[AMB_KEY_W-1:AMB_QTY_W] != {(AMB_KEY_W - AMB_QTY_W) {1'b0}}) begin
      qty_saturate = {AMB_QTY_W{1'b1}};
    end else begin
      qty_saturate = raw[AMB_QTY_W-1:0];
    end
  endfunction

  wire [AMB_KEY_W-1:0] bid_px_s2 = value_next_s2[fx_cx_win[AMB_ROLE_BID_PX]];
  wire [AMB_KEY_W-1:0] ask_px_s2 = value_next_s2[fx_cx_win[AMB_ROLE_ASK_PX]];
  wire [AMB_KEY_W-1:0] trade_px_s2 = value_next_s2[fx_cx_win[AMB_ROLE_TRADE_PX]];
  wire [AMB_KEY_W-1:0] side_px_s2 = value_next_s2[fx_cx_win[AMB_ROLE_SIDE_PX]];
  wire [AMB_KEY_W-1:0] side_s2 = value_next_s2[fx_cx_win[AMB_ROLE_SIDE]];
  wire [AMB_QTY_W-1:0] bid_qty_s2 = qty_saturate(
      value_next_s2[fx_cx_win[AMB_ROLE_BID_QTY]], fx_cx_signed[fx_cx_win[AMB_ROLE_BID_QTY]]
  );
  wire [AMB_QTY_W-1:0] ask_qty_s2 = qty_saturate(
      value_next_s2[fx_cx_win[AMB_ROLE_ASK_QTY]], fx_cx_signed[fx_cx_win[AMB_ROLE_ASK_QTY]]
  );
  wire [AMB_QTY_W-1:0] trade_qty_s2 = qty_saturate(
      value_next_s2[fx_cx_win[AMB_ROLE_TRADE_QTY]], fx_cx_signed[fx_cx_win[AMB_ROLE_TRADE_QTY]]
  );
  wire [AMB_QTY_W-1:0] side_qty_s2 = qty_saturate(
      value_next_s2[fx_cx_win[AMB_ROLE_SIDE_QTY]], fx_cx_signed[fx_cx_win[AMB_ROLE_SIDE_QTY]]
  );

  // Side resolution
  wire side_bid_s2 = fx_cx_has[AMB_ROLE_SIDE] &&
      (side_s2 == {{(AMB_KEY_W - AMB_SIDE_CODE_W) {1'b0}}, fx_cx_bid_code});
  wire side_ask_s2 = fx_cx_has[AMB_ROLE_SIDE] && !side_bid_s2 &&
      (side_s2 == {{(AMB_KEY_W - AMB_SIDE_CODE_W) {1'b0}}, fx_cx_ask_code});
  wire bid_px_side = side_bid_s2 && fx_cx_has[AMB_ROLE_SIDE_PX];
  wire bid_qty_side = side_bid_s2 && fx_cx_has[AMB_ROLE_SIDE_QTY];
  wire ask_px_side = side_ask_s2 && fx_cx_has[AMB_ROLE_SIDE_PX];
  wire ask_qty_side = side_ask_s2 && fx_cx_has[AMB_ROLE_SIDE_QTY];

  reg [AMB_PRES_W-1:0] present_s2;
  always @* begin
    present_s2 = {AMB_PRES_W{1'b0}};
    present_s2[AMB_PRES_BID_PX] = fx_cx_has[AMB_ROLE_BID_PX] || bid_px_side;
    present_s2[AMB_PRES_BID_QTY] = fx_cx_has[AMB_ROLE_BID_QTY] || bid_qty_side;
    present_s2[AMB_PRES_ASK_PX] = fx_cx_has[AMB_ROLE_ASK_PX] || ask_px_side;
    present_s2[AMB_PRES_ASK_QTY] = fx_cx_has[AMB_ROLE_ASK_QTY] || ask_qty_side;
    present_s2[AMB_PRES_TRADE_PX] = fx_cx_has[AMB_ROLE_TRADE_PX];
    present_s2[AMB_PRES_TRADE_QTY] = fx_cx_has[AMB_ROLE_TRADE_QTY];
  end

  // Context control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_cx_on <= 1'b0;
      fx_cx_done <= {NF{1'b0}};
      fx_cx_key_sent <= 1'b0;
      fx_msg_next <= {AMB_MSGNUM_W{1'b0}};
    end else begin
      if (fx_cx_load_s1) begin
        fx_cx_on <= 1'b1;
        fx_cx_done <= {NF{1'b0}};
        fx_cx_key_sent <= 1'b0;
      end else begin
        if (rec_go_s2 || cut_s2) begin
          fx_cx_on <= 1'b0;
        end
        fx_cx_done <= fx_cx_done | cap_s2;
        if (key_cap_s2) begin
          fx_cx_key_sent <= 1'b1;
        end
      end
      if (key_cap_s2 || (rec_go_s2 && !fx_cx_has[AMB_ROLE_INSTR])) begin
        fx_msg_next <= fx_msg_next + 1'b1;
      end
    end
  end

  // Role presence and field selects, reset because they gate the key and record valids
  integer role;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_cx_has <= {NR{1'b0}};
      for (role = 0; role < NR; role = role + 1) begin
        fx_cx_win[role] <= {AMB_FIELD_AW{1'b0}};
      end
    end else if (fx_cx_load_s1) begin
      fx_cx_has <= dsc_has;
      for (role = 0; role < NR; role = role + 1) begin
        fx_cx_win[role] <= dsc_win[role];
      end
    end
  end

  // Context contents
  integer h;
  always @(posedge clk) begin
    if (fx_cx_load_s1) begin
      fx_cx_need <= dsc_need;
      fx_cx_eval <= fx_desc_s1[AMB_DESC_EVAL];
      fx_cx_bid_code <= fx_desc_s1[AMB_DESC_BID_CODE_LSB+:AMB_SIDE_CODE_W];
      fx_cx_ask_code <= fx_desc_s1[AMB_DESC_ASK_CODE_LSB+:AMB_SIDE_CODE_W];
      fx_cx_key_epos <= dsc_epos[dsc_win[AMB_ROLE_INSTR]];
      fx_cx_key_wm1 <= dsc_wm1[dsc_win[AMB_ROLE_INSTR]];
      fx_cx_key_le <= dsc_le[dsc_win[AMB_ROLE_INSTR]];
      fx_cx_key_signed <= dsc_signed[dsc_win[AMB_ROLE_INSTR]];
      fx_cx_key_space <= hp_ctx_keyspace;
      fx_cx_key_bank <= hp_ctx_bank;
      for (h = 0; h < NF; h = h + 1) begin
        fx_cx_epos[h] <= dsc_epos[h];
        fx_cx_wm1[h] <= dsc_wm1[h];
        fx_cx_le[h] <= dsc_le[h];
        fx_cx_signed[h] <= dsc_signed[h];
      end
    end else begin
      fx_cx_key_epos <= fx_cx_key_epos - POS_STEP;
      for (h = 0; h < NF; h = h + 1) begin
        fx_cx_epos[h] <= fx_cx_epos[h] - POS_STEP;
      end
    end
    for (h = 0; h < NF; h = h + 1) begin
      fx_cx_value[h] <= value_next_s2[h];
    end
    if (key_cap_s2) begin
      fx_cx_num <= fx_msg_next;
    end
  end

  // Records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_rec_valid <= 1'b0;
    end else begin
      fx_rec_valid <= rec_go_s2 || abandon_s2;
    end
  end

  always @(posedge clk) begin
    if (rec_go_s2 || abandon_s2) begin
      fx_rec_msg <= fx_cx_key_sent ? fx_cx_num : fx_msg_next;
      fx_rec_kind <= abandon_s2 ? AMB_REC_ABANDON :
          fx_cx_has[AMB_ROLE_INSTR] ? AMB_REC_NORMAL : AMB_REC_NOKEY;
      fx_rec_eval <= fx_cx_eval;
      fx_rec_present <= abandon_s2 ? {AMB_PRES_W{1'b0}} : present_s2;
      fx_rec_bid_px <= bid_px_side ? side_px_s2 : bid_px_s2;
      fx_rec_bid_qty <= bid_qty_side ? side_qty_s2 : bid_qty_s2;
      fx_rec_ask_px <= ask_px_side ? side_px_s2 : ask_px_s2;
      fx_rec_ask_qty <= ask_qty_side ? side_qty_s2 : ask_qty_s2;
      fx_rec_trade_px <= trade_px_s2;
      fx_rec_trade_qty <= trade_qty_s2;
      fx_rec_mult <= hp_ctx_mult;
      fx_rec_feed <= hp_ctx_feed;
      fx_rec_bank <= hp_ctx_bank;
      fx_rec_policy <= hp_ctx_policy;
      fx_rec_ts <= hp_ctx_ts;
    end
  end

endmodule
