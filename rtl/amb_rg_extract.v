// Message extract for the risk gate.
// We frame messages on the payload stream by the session's length field, and match each
// header against the frame's 16 descriptors, which are read as one RAM row at the session
// match and then held on the RAM output. The fields unit captures the role fields of
// NEW and REPLACE messages, and every parser fact gets a frame record one cycle later.
module amb_rg_extract (
    clk,
    rst_n,
    rp_pl_valid,
    rp_pl_data,
    rp_pl_be,
    rp_pl_offset,
    rp_pl_last,
    rp_pl_trunc,
    rp_sess_valid,
    rp_sess_index,
    rp_sess_entry,
    rp_sess_pl_len,
    rp_fact_valid,
    rp_fact_inbound,
    rp_fact_reason,
    rp_fact_checked,
    rp_fact_arp,
    rp_fact_session,
    rp_fact_tcp,
    rp_fact_syn,
    rp_fact_rst,
    rp_fact_fin,
    rp_fact_seq,
    rp_fact_pl_len,
    rx_key_valid,
    rx_key_msg,
    rx_key_value,
    rx_key_space,
    rx_rec_valid,
    rx_rec_msg,
    rx_rec_frame,
    rx_rec_abandon,
    rx_rec_msg_index,
    rx_rec_class,
    rx_rec_session,
    rx_rec_desc_ok,
    rx_rec_side_ok,
    rx_rec_buy,
    rx_rec_qty,
    rx_rec_qty_ok,
    rx_rec_price,
    rx_rec_mult,
    rx_fr_valid,
    rx_fr_frame,
    rx_fr_inbound,
    rx_fr_reason,
    rx_fr_msg_index,
    rx_fr_msg_valid,
    rx_fr_class,
    rx_fr_checked,
    rx_fr_checked_frame,
    rx_fr_arp,
    rx_fr_session,
    rx_fr_tcp,
    rx_fr_syn,
    rx_fr_rst,
    rx_fr_fin,
    rx_fr_seq,
    rx_fr_pl_len,
    rx_ev_msg_new,
    rx_ev_msg_replace,
    rx_ev_msg_cancel,
    rx_ev_msg_pass,
    rx_ev_msg_block,
    rx_ev_msg_unknown,
    rx_init_done,
    rr_rx_req,
    rr_tbl_we,
    rr_tbl_table,
    rr_tbl_index,
    rr_tbl_wdata,
    rx_tbl_ack,
    rx_tbl_rdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  // Stream positions count bytes from lane 0 of the first payload word
  localparam integer POS_W = 13;
  localparam integer WORD_W = POS_W - 2;
  // The payload starts in lane 2, because the Ethernet header is 14 bytes and every header
  // after it is a whole number of 4-byte words.
  localparam [POS_W-1:0] PL_PHASE = 2;
  localparam integer WIN_W = 3 * AMB_DATA_W;
  localparam integer REL_W = 10;
  localparam integer LEN_W = 16;
  localparam integer ADJ_W = AMB_RG_SESSION_LEN_ADJUST_WIDTH;
  localparam integer SIZE_W = LEN_W + 2;
  localparam integer NF = AMB_RG_ROLE_FIELDS;
  localparam integer ND = AMB_RG_DESC_PER_SESSION;
  localparam integer SESS_ROWS = AMB_RG_SESSIONS;

  // Descriptor RAM row, the DESC entry without its unused bits
  localparam integer DR_CODE = 0;
  localparam integer DR_VALID = 16;
  localparam integer DR_CLASS = 17;
  localparam integer DR_SIDE_MODE = 20;
  localparam integer DR_FIELD0 = 22;
  localparam integer DR_FIELD_W = 15;
  localparam integer DR_W = DR_FIELD0 + NF * DR_FIELD_W;
  localparam integer ROW_W = ND * DR_W;
  localparam integer DF_OFF = AMB_RG_DESC_FIELD_OFFSET_LSB;
  localparam integer DF_WM1 = AMB_RG_DESC_FIELD_WIDTH_LSB;
  localparam integer DF_LE = AMB_RG_DESC_FIELD_LE;
  localparam integer DF_SIGNED = AMB_RG_DESC_FIELD_SIGNED;
  localparam integer DF_EN = AMB_RG_DESC_FIELD_EN;
  localparam integer DF_OFF_W = AMB_RG_DESC_FIELD_OFFSET_WIDTH;

  localparam [SIZE_W-1:0] SIZE_MIN = AMB_RG_MSG_MIN[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_MAX = AMB_RG_MSG_MAX[SIZE_W-1:0];
  localparam [AMB_RG_CHECKED_W-1:0] CAP_FULL = AMB_RG_CHECKED_MAX[AMB_RG_CHECKED_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire rp_pl_valid;
  input wire [AMB_DATA_W-1:0] rp_pl_data;
  input wire [AMB_BE_W-1:0] rp_pl_be;
  // The word counter places every byte, so the offset is left to the checker. A cut is
  // told from the L4 length and the bytes delivered, and only part of the entry is used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_RG_PL_OFF_W-1:0] rp_pl_offset;
  input wire rp_pl_trunc;
  input wire [AMB_RG_SESSION_ENTRY_WIDTH-1:0] rp_sess_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rp_pl_last;
  input wire rp_sess_valid;
  input wire [AMB_RG_SESSION_AW-1:0] rp_sess_index;
  input wire [AMB_RG_PL_OFF_W-1:0] rp_sess_pl_len;
  input wire rp_fact_valid;
  input wire [AMB_RG_INB_W-1:0] rp_fact_inbound;
  input wire [AMB_RG_REASON_W-1:0] rp_fact_reason;
  input wire rp_fact_checked;
  input wire rp_fact_arp;
  input wire [AMB_RG_SESSION_AW-1:0] rp_fact_session;
  input wire rp_fact_tcp;
  input wire rp_fact_syn;
  input wire rp_fact_rst;
  input wire rp_fact_fin;
  input wire [AMB_RG_TCP_SEQ_W-1:0] rp_fact_seq;
  input wire [AMB_RG_PL_OFF_W-1:0] rp_fact_pl_len;

  output wire rx_key_valid;
  output wire [AMB_MSGNUM_W-1:0] rx_key_msg;
  output wire [AMB_KEY_W-1:0] rx_key_value;
  output wire [AMB_KEYSPACE_W-1:0] rx_key_space;

  output wire rx_rec_valid;
  output wire [AMB_MSGNUM_W-1:0] rx_rec_msg;
  output wire [AMB_RG_FRAME_TAG_W-1:0] rx_rec_frame;
  output wire rx_rec_abandon;
  output wire [AMB_RG_MSG_INDEX_W-1:0] rx_rec_msg_index;
  output wire [AMB_RG_CLASS_W-1:0] rx_rec_class;
  output wire [AMB_RG_SESSION_AW-1:0] rx_rec_session;
  output wire rx_rec_desc_ok;
  output wire rx_rec_side_ok;
  output wire rx_rec_buy;
  output wire [AMB_RG_QTY_W-1:0] rx_rec_qty;
  output wire rx_rec_qty_ok;
  output wire [AMB_RG_PX_W-1:0] rx_rec_price;
  output wire [AMB_MULT_W-1:0] rx_rec_mult;

  output reg rx_fr_valid;
  output reg [AMB_RG_FRAME_TAG_W-1:0] rx_fr_frame;
  output reg [AMB_RG_INB_W-1:0] rx_fr_inbound;
  output reg [AMB_RG_REASON_W-1:0] rx_fr_reason;
  output reg [AMB_RG_MSG_INDEX_W-1:0] rx_fr_msg_index;
  output reg rx_fr_msg_valid;
  output reg [AMB_RG_CLASS_W-1:0] rx_fr_class;
  output reg [AMB_RG_CHECKED_W-1:0] rx_fr_checked;
  output reg rx_fr_checked_frame;
  output reg rx_fr_arp;
  output reg [AMB_RG_SESSION_AW-1:0] rx_fr_session;
  output reg rx_fr_tcp;
  output reg rx_fr_syn;
  output reg rx_fr_rst;
  output reg rx_fr_fin;
  output reg [AMB_RG_TCP_SEQ_W-1:0] rx_fr_seq;
  output reg [AMB_RG_PL_OFF_W-1:0] rx_fr_pl_len;

  output reg [AMB_CNT_INC_W-1:0] rx_ev_msg_new;
  output reg [AMB_CNT_INC_W-1:0] rx_ev_msg_replace;
  output reg [AMB_CNT_INC_W-1:0] rx_ev_msg_cancel;
  output reg [AMB_CNT_INC_W-1:0] rx_ev_msg_pass;
  output reg [AMB_CNT_INC_W-1:0] rx_ev_msg_block;
  output reg [AMB_CNT_INC_W-1:0] rx_ev_msg_unknown;

  output reg rx_init_done;

  input wire rr_rx_req;
  input wire rr_tbl_we;
  // The registers unit routes only DESC commands here, with the index range checked
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  input wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  input wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg rx_tbl_ack;
  output reg [AMB_TBL_DATA_W-1:0] rx_tbl_rdata;

  // Session fields
  wire [AMB_RG_FIRST_OFF_W-1:0] first_offset =
      rp_sess_entry[AMB_RG_SESSION_FIRST_OFFSET_LSB+:AMB_RG_FIRST_OFF_W];
  wire [2:0] len_offset = rp_sess_entry[AMB_RG_SESSION_LEN_OFFSET_LSB+:3];
  wire len_w2 = rp_sess_entry[AMB_RG_SESSION_LEN_W2];
  wire len_le = rp_sess_entry[AMB_RG_SESSION_LEN_LE];
  wire [2:0] type_offset = rp_sess_entry[AMB_RG_SESSION_TYPE_OFFSET_LSB+:3];
  wire type_w2 = rp_sess_entry[AMB_RG_SESSION_TYPE_W2];
  wire type_le = rp_sess_entry[AMB_RG_SESSION_TYPE_LE];
  wire [ADJ_W-1:0] len_adjust = rp_sess_entry[AMB_RG_SESSION_LEN_ADJUST_LSB+:ADJ_W];
  wire unknown_pass = rp_sess_entry[AMB_RG_SESSION_UNKNOWN_PASS];
  wire sess_tcp = rp_sess_entry[AMB_RG_SESSION_TCP];
  wire [AMB_KEYSPACE_W-1:0] key_space = rp_sess_entry[AMB_RG_SESSION_KEY_SPACE_LSB+:AMB_KEYSPACE_W];
  wire [AMB_MULT_W-1:0] multiplier = rp_sess_entry[AMB_RG_SESSION_MULTIPLIER_LSB+:AMB_MULT_W];
  wire [15:0] buy_code = rp_sess_entry[AMB_RG_SESSION_BUY_CODE_LSB+:16];
  wire [15:0] sell_code = rp_sess_entry[AMB_RG_SESSION_SELL_CODE_LSB+:16];

  wire [3:0] len_last = {1'b0, len_offset} + {3'd0, len_w2};
  wire [3:0] type_last = {1'b0, type_offset} + {3'd0, type_w2};
  wire [3:0] head_last = (len_last > type_last) ? len_last : type_last;

  // Initialization sweep, one whole descriptor row per cycle
  reg rx_sweep_on;
  reg [AMB_RG_SESSION_AW-1:0] rx_sweep_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_sweep_on <= 1'b1;
      rx_sweep_row <= {AMB_RG_SESSION_AW{1'b0}};
      rx_init_done <= 1'b0;
    end else if (rx_sweep_on) begin
      rx_sweep_row <= rx_sweep_row + 1'b1;
      if (rx_sweep_row == SESS_ROWS[AMB_RG_SESSION_AW-1:0] - 1'b1) begin
        rx_sweep_on  <= 1'b0;
        rx_init_done <= 1'b1;
      end
    end
  end

  // Frame state
  reg rx_open;
  reg rx_framing;

  // Host port, served only between frames so that the descriptor row stays put. Every
  // command reads its session row, and a write merges its descriptor into that row and
  // writes the row back in the next cycle, because the RAM has no write mask.
  reg rx_merge;
  wire host_go = rr_rx_req && !rx_tbl_ack && !rx_merge && !rx_sweep_on && !rx_open &&
      !rp_sess_valid;
  // A match in the merge cycle takes the port. The write is dropped and the command runs
  // again after that frame, since the row on the RAM output now belongs to the frame.
  wire merge_write = rx_merge && !rp_sess_valid;
  wire [AMB_RG_DESC_AW-1:0] host_desc = rr_tbl_index[AMB_RG_DESC_AW-1:0];
  wire [AMB_RG_SESSION_AW-1:0] host_row = rr_tbl_index[AMB_RG_DESC_AW+:AMB_RG_SESSION_AW];
  reg [AMB_RG_DESC_AW-1:0] rx_host_desc;
  reg [DR_W-1:0] host_pack;
  integer pf;

  always @* begin
    host_pack = {DR_W{1'b0}};
    host_pack[DR_FIELD0-1:0] = rr_tbl_wdata[DR_FIELD0-1:0];
    for (pf = 0; pf < NF; pf = pf + 1) begin
      host_pack[DR_FIELD0+pf*DR_FIELD_W+:DR_FIELD_W] =
          rr_tbl_wdata[AMB_RG_DESC_FIELD_BASE+pf*AMB_RG_DESC_FIELD_STRIDE+:DR_FIELD_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_tbl_ack <= 1'b0;
      rx_merge <= 1'b0;
      rx_host_desc <= {AMB_RG_DESC_AW{1'b0}};
    end else begin
      rx_tbl_ack <= (host_go && !rr_tbl_we) || merge_write;
      rx_merge   <= host_go && rr_tbl_we;
      if (host_go) begin
        rx_host_desc <= host_desc;
      end
    end
  end

  // Descriptor RAM, the 16 descriptors of a session in one row, read at the session match
  wire [ROW_W-1:0] row_rdata;
  wire [ROW_W-1:0] merge_row;
  wire [ DR_W-1:0] desc_row  [0:ND-1];

  genvar gd;
  generate
    for (gd = 0; gd < ND; gd = gd + 1) begin : g_desc
      assign desc_row[gd] = row_rdata[gd*DR_W+:DR_W];
      assign merge_row[gd*DR_W+:DR_W] =
          (rx_host_desc == gd[AMB_RG_DESC_AW-1:0]) ? host_pack : desc_row[gd];
    end
  endgenerate

  wire row_en = rx_sweep_on || rp_sess_valid || host_go || merge_write;
  wire row_we = rx_sweep_on || merge_write;
  wire [AMB_RG_SESSION_AW-1:0] row_addr =
      rx_sweep_on ? rx_sweep_row : rp_sess_valid ? rp_sess_index : host_row;
  wire [ROW_W-1:0] row_wdata = rx_sweep_on ? {ROW_W{1'b0}} : merge_row;

  amb_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(SESS_ROWS),
      .AW(AMB_RG_SESSION_AW)
  ) u_desc_ram (
      .clk(clk),
      .ram_en(row_en),
      .ram_we(row_we),
      .ram_addr(row_addr),
      .ram_wdata(row_wdata),
      .ram_rdata(row_rdata)
  );

  integer uf;
  always @* begin
    rx_tbl_rdata = {AMB_TBL_DATA_W{1'b0}};
    rx_tbl_rdata[DR_FIELD0-1:0] = desc_row[rx_host_desc][DR_FIELD0-1:0];
    for (uf = 0; uf < NF; uf = uf + 1) begin
      rx_tbl_rdata[AMB_RG_DESC_FIELD_BASE+uf*AMB_RG_DESC_FIELD_STRIDE+:DR_FIELD_W] =
          desc_row[rx_host_desc][DR_FIELD0+uf*DR_FIELD_W+:DR_FIELD_W];
    end
  end

  // Payload window, words n-2, n-1 and the live word n
  reg [AMB_DATA_W-1:0] rx_win_prev1;
  reg [AMB_DATA_W-1:0] rx_win_prev2;
  reg [WORD_W-1:0] rx_word;
  reg [POS_W-1:0] rx_last_q;

  wire bytes_in = rp_pl_valid && (rp_pl_be != {AMB_BE_W{1'b0}});
  wire [WIN_W-1:0] window = {rp_pl_data, rx_win_prev1, rx_win_prev2};
  reg [1:0] top_lane;

  always @* begin
    casez (rp_pl_be)
      4'b1???: top_lane = 2'd3;
      4'b01??: top_lane = 2'd2;
      4'b001?: top_lane = 2'd1;
      default: top_lane = 2'd0;
    endcase
  end

  wire [POS_W-1:0] last_q = bytes_in ? {rx_word, top_lane} : rx_last_q;

  always @(posedge clk) begin
    if (bytes_in) begin
      rx_win_prev1 <= rp_pl_data;
      rx_win_prev2 <= rx_win_prev1;
    end
  end

  function automatic [3:0] win_slot(input [3:0] pos, input [1:0] word);
    reg [1:0] slot_word;
    begin
      slot_word = pos[3:2] - word + 2'd2;
      win_slot  = {slot_word, pos[1:0]};
    end
  endfunction

  function automatic [7:0] win_byte(input [WIN_W-1:0] win, input [3:0] slot);
    begin
      win_byte = win[{slot, 3'b000}+:8];
    end
  endfunction

  // End of the payload by its L4 length
  reg [POS_W-1:0] rx_pl_end;
  reg rx_pl_empty;

  always @(posedge clk) begin
    if (rp_sess_valid) begin
      rx_pl_end <= PL_PHASE + {{(POS_W - AMB_RG_PL_OFF_W) {1'b0}}, rp_sess_pl_len};
      rx_pl_empty <= rp_sess_pl_len == {AMB_RG_PL_OFF_W{1'b0}};
    end
  end

  // Header of the next message
  reg [POS_W-1:0] rx_pos_start;
  // Only the low bits of the length and type positions pick their window slots
  reg [3:0] rx_pos_len;
  reg [3:0] rx_pos_type;
  reg [POS_W-1:0] rx_pos_head;
  reg [AMB_RG_MSG_INDEX_W-1:0] rx_msg_index;
  reg [AMB_RG_CHECKED_W-1:0] rx_cap_count;
  reg [AMB_RG_CLASS_W-1:0] rx_last_class;

  wire head_in = rx_framing && bytes_in && (rx_pos_head <= last_q);
  wire [3:0] len_slot = win_slot(rx_pos_len, rx_word[1:0]);
  wire [3:0] type_slot = win_slot(rx_pos_type, rx_word[1:0]);
  wire [7:0] len_byte0 = win_byte(window, len_slot);
  wire [7:0] len_byte1 = win_byte(window, len_slot + 4'd1);
  wire [7:0] type_byte0 = win_byte(window, type_slot);
  wire [7:0] type_byte1 = win_byte(window, type_slot + 4'd1);
  wire [LEN_W-1:0] len_value = !len_w2 ? {8'd0, len_byte0} :
      len_le ? {len_byte1, len_byte0} : {len_byte0, len_byte1};
  wire [LEN_W-1:0] type_value = !type_w2 ? {8'd0, type_byte0} :
      type_le ? {type_byte1, type_byte0} : {type_byte0, type_byte1};

  // Size
  wire [SIZE_W-1:0] size_full = {2'b00, len_value} +
      {{(SIZE_W - ADJ_W) {len_adjust[ADJ_W-1]}}, len_adjust};
  wire size_bad = size_full[SIZE_W-1] || (size_full < SIZE_MIN) || (size_full > SIZE_MAX);
  wire [REL_W-1:0] size = size_full[REL_W-1:0];
  wire [POS_W-1:0] next_start = rx_pos_start + {{(POS_W - REL_W) {1'b0}}, size};
  wire [POS_W-1:0] room = rx_pl_end - rx_pos_start;
  wire size_past = {{(POS_W - REL_W) {1'b0}}, size} > room;

  // Type match, the lowest valid descriptor wins
  reg [ND-1:0] code_hit;
  integer d;

  always @* begin
    for (d = 0; d < ND; d = d + 1) begin
      code_hit[d] = desc_row[d][DR_VALID] && (desc_row[d][DR_CODE+:16] == type_value);
    end
  end

  wire [ND-1:0] desc_pick = code_hit & ~(code_hit - 1'b1);
  wire type_known = code_hit != {ND{1'b0}};

  // Selected descriptor, with each field's last byte relative to the message start
  reg [AMB_RG_CLASS_W-1:0] pick_class;
  reg [AMB_RG_SIDE_MODE_W-1:0] pick_side_mode;
  reg [NF-1:0] pick_en;
  reg [NF-1:0] pick_le;
  reg [NF-1:0] pick_signed;
  reg [NF*3-1:0] pick_wm1;
  reg [NF*REL_W-1:0] pick_rel_end;
  reg [DR_FIELD_W-1:0] field;
  integer s;
  integer sf;

  always @* begin
    pick_class = {AMB_RG_CLASS_W{1'b0}};
    pick_side_mode = {AMB_RG_SIDE_MODE_W{1'b0}};
    pick_en = {NF{1'b0}};
    pick_le = {NF{1'b0}};
    pick_signed = {NF{1'b0}};
    pick_wm1 = {NF * 3{1'b0}};
    pick_rel_end = {NF * REL_W{1'b0}};
    field = {DR_FIELD_W{1'b0}};
    for (s = 0; s < ND; s = s + 1) begin
      if (desc_pick[s]) begin
        pick_class = pick_class | desc_row[s][DR_CLASS+:AMB_RG_CLASS_W];
        pick_side_mode = pick_side_mode | desc_row[s][DR_SIDE_MODE+:AMB_RG_SIDE_MODE_W];
        for (sf = 0; sf < NF; sf = sf + 1) begin
          field = desc_row[s][DR_FIELD0+sf*DR_FIELD_W+:DR_FIELD_W];
          pick_en[sf] = pick_en[sf] | field[DF_EN];
          pick_le[sf] = pick_le[sf] | field[DF_LE];
          pick_signed[sf] = pick_signed[sf] | field[DF_SIGNED];
          pick_wm1[sf*3+:3] = pick_wm1[sf*3+:3] | field[DF_WM1+:3];
          pick_rel_end[sf*REL_W+:REL_W] = pick_rel_end[sf*REL_W+:REL_W] |
              ({1'b0, field[DF_OFF+:DF_OFF_W]} + {7'd0, field[DF_WM1+:3]});
        end
      end
    end
  end

  // Class and message reason
  wire class_block = pick_class >= AMB_RG_CLASS_BLOCK;
  wire [AMB_RG_CLASS_W-1:0] msg_class = type_known ? pick_class : AMB_RG_CLASS_PASS;
  wire order_class = type_known &&
      ((pick_class == AMB_RG_CLASS_NEW) || (pick_class == AMB_RG_CLASS_REPLACE));
  wire head_bad = size_bad || size_past;
  wire head_good = head_in && !head_bad;
  wire head_checked = head_good && order_class && (rx_cap_count != CAP_FULL);

  reg [AMB_RG_REASON_W-1:0] head_reason;
  always @* begin
    if (head_bad) begin
      head_reason = AMB_RG_RSN_FRAMING;
    end else if (order_class && (rx_cap_count == CAP_FULL)) begin
      head_reason = AMB_RG_RSN_CAP;
    end else if (type_known && class_block) begin
      head_reason = AMB_RG_RSN_BLOCK;
    end else if (!type_known && !unknown_pass) begin
      head_reason = AMB_RG_RSN_UNKNOWN_TYPE;
    end else begin
      head_reason = AMB_RG_RSN_NONE;
    end
  end

  // End of the payload, by its last word or at the latest by the fact
  wire end_now = rx_open && ((rp_pl_valid && rp_pl_last) || rp_fact_valid);
  // A message the frame's end cut short fails at its own index, and missing bytes of the
  // next header or a payload shorter than the first offset at the next index.
  wire still_framing = rx_framing && !(head_in && head_bad);
  wire [POS_W-1:0] start_after = head_good ? next_start : rx_pos_start;
  wire [AMB_RG_MSG_INDEX_W-1:0] index_after = head_good ? rx_msg_index + 1'b1 : rx_msg_index;
  wire [AMB_RG_CLASS_W-1:0] class_after = head_good ? msg_class : rx_last_class;
  wire [POS_W-1:0] got_end = last_q + 1'b1;
  wire cut_last = start_after > got_end;
  wire end_framing = end_now && still_framing && (cut_last || (start_after != rx_pl_end)) &&
      !(sess_tcp && rx_pl_empty);
  wire end_on_last = cut_last && (index_after != {AMB_RG_MSG_INDEX_W{1'b0}});
  wire [AMB_RG_MSG_INDEX_W-1:0] end_index = end_on_last ? index_after - 1'b1 : index_after;
  wire [AMB_RG_CLASS_W-1:0] end_class = end_on_last ? class_after : AMB_RG_CLASS_PASS;

  // First message reason of the frame, lowest index then lowest code
  reg rx_rsn_valid;
  reg [AMB_RG_REASON_W-1:0] rx_rsn_code;
  reg [AMB_RG_MSG_INDEX_W-1:0] rx_rsn_index;
  reg [AMB_RG_CLASS_W-1:0] rx_rsn_class;

  reg rsn_valid;
  reg [AMB_RG_REASON_W-1:0] rsn_code;
  reg [AMB_RG_MSG_INDEX_W-1:0] rsn_index;
  reg [AMB_RG_CLASS_W-1:0] rsn_class;

  always @* begin
    rsn_valid = rx_rsn_valid;
    rsn_code  = rx_rsn_code;
    rsn_index = rx_rsn_index;
    rsn_class = rx_rsn_class;
    if (head_in && (head_reason != AMB_RG_RSN_NONE) && (!rsn_valid ||
        (rx_msg_index < rsn_index) || ((rx_msg_index == rsn_index) && (head_reason < rsn_code))))
    begin
      rsn_valid = 1'b1;
      rsn_code  = head_reason;
      rsn_index = rx_msg_index;
      rsn_class = msg_class;
    end
    if (end_framing && (!rsn_valid || (end_index < rsn_index) ||
        ((end_index == rsn_index) && (AMB_RG_RSN_FRAMING < rsn_code)))) begin
      rsn_valid = 1'b1;
      rsn_code  = AMB_RG_RSN_FRAMING;
      rsn_index = end_index;
      rsn_class = end_class;
    end
  end

  // Framing state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open <= 1'b0;
      rx_framing <= 1'b0;
      rx_word <= {WORD_W{1'b0}};
      rx_last_q <= PL_PHASE - 1'b1;
      rx_msg_index <= {AMB_RG_MSG_INDEX_W{1'b0}};
      rx_cap_count <= {AMB_RG_CHECKED_W{1'b0}};
      rx_rsn_valid <= 1'b0;
      rx_rsn_code <= AMB_RG_RSN_NONE;
      rx_rsn_index <= {AMB_RG_MSG_INDEX_W{1'b0}};
      rx_rsn_class <= {AMB_RG_CLASS_W{1'b0}};
    end else if (rp_sess_valid) begin
      rx_open <= 1'b1;
      rx_framing <= 1'b1;
      rx_word <= {WORD_W{1'b0}};
      rx_last_q <= PL_PHASE - 1'b1;
      rx_msg_index <= {AMB_RG_MSG_INDEX_W{1'b0}};
      rx_cap_count <= {AMB_RG_CHECKED_W{1'b0}};
    end else begin
      if (end_now) begin
        rx_open <= 1'b0;
        rx_framing <= 1'b0;
      end else if (head_in && head_bad) begin
        rx_framing <= 1'b0;
      end
      if (bytes_in) begin
        rx_word <= rx_word + 1'b1;
      end
      rx_last_q <= last_q;
      if (head_good) begin
        rx_msg_index <= rx_msg_index + 1'b1;
      end
      if (head_good && order_class && (rx_cap_count != CAP_FULL)) begin
        rx_cap_count <= rx_cap_count + 1'b1;
      end
      if (rp_fact_valid) begin
        rx_rsn_valid <= 1'b0;
        rx_rsn_code <= AMB_RG_RSN_NONE;
      end else begin
        rx_rsn_valid <= rsn_valid;
        rx_rsn_code <= rsn_code;
        rx_rsn_index <= rsn_index;
        rx_rsn_class <= rsn_class;
      end
    end
  end

  wire [POS_W-1:0] first_start = PL_PHASE + {{(POS_W - AMB_RG_FIRST_OFF_W) {1'b0}}, first_offset};
  wire [POS_W-1:0] start_load = rp_sess_valid ? first_start : next_start;

  always @(posedge clk) begin
    if (rp_sess_valid || head_good) begin
      rx_pos_start <= start_load;
      rx_pos_len <= start_load[3:0] + {1'b0, len_offset};
      rx_pos_type <= start_load[3:0] + {1'b0, type_offset};
      rx_pos_head <= start_load + {{(POS_W - 4) {1'b0}}, head_last};
    end
    if (head_good) begin
      rx_last_class <= msg_class;
    end
  end

  // Fields, keys and message records
  reg [AMB_RG_FRAME_TAG_W-1:0] rx_fr_tag;
  wire [1:0] key_new;
  // Slip and context overlap flags for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire key_crowd;
  wire rec_crowd;
  wire ctx_clash;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_rg_extract_fields #(
      .POS_W(POS_W)
  ) u_fields (
      .clk(clk),
      .rst_n(rst_n),
      .ex_window(window),
      .ex_bytes_in(bytes_in),
      .ex_last_q(last_q),
      .ex_word(rx_word[1:0]),
      .ex_end_now(end_now),
      .ex_hd_go(head_checked),
      .ex_hd_start(rx_pos_start),
      .ex_hd_size(size),
      .ex_hd_index(rx_msg_index),
      .ex_hd_class(pick_class),
      .ex_hd_side_mode(pick_side_mode),
      .ex_hd_en(pick_en),
      .ex_hd_rel_end(pick_rel_end),
      .ex_hd_wm1(pick_wm1),
      .ex_hd_le(pick_le),
      .ex_hd_signed(pick_signed),
      .ex_frame_tag(rx_fr_tag),
      .rp_sess_index(rp_sess_index),
      .ex_key_space(key_space),
      .ex_mult(multiplier),
      .ex_buy_code(buy_code),
      .ex_sell_code(sell_code),
      .rx_key_valid(rx_key_valid),
      .rx_key_msg(rx_key_msg),
      .rx_key_value(rx_key_value),
      .rx_key_space(rx_key_space),
      .rx_rec_valid(rx_rec_valid),
      .rx_rec_msg(rx_rec_msg),
      .rx_rec_frame(rx_rec_frame),
      .rx_rec_abandon(rx_rec_abandon),
      .rx_rec_msg_index(rx_rec_msg_index),
      .rx_rec_class(rx_rec_class),
      .rx_rec_session(rx_rec_session),
      .rx_rec_desc_ok(rx_rec_desc_ok),
      .rx_rec_side_ok(rx_rec_side_ok),
      .rx_rec_buy(rx_rec_buy),
      .rx_rec_qty(rx_rec_qty),
      .rx_rec_qty_ok(rx_rec_qty_ok),
      .rx_rec_price(rx_rec_price),
      .rx_rec_mult(rx_rec_mult),
      .ex_key_new(key_new),
      .ex_key_crowd(key_crowd),
      .ex_rec_crowd(rec_crowd),
      .ex_ctx_clash(ctx_clash)
  );

  // Frame records
  reg [AMB_RG_CHECKED_W-1:0] rx_key_count;
  wire [AMB_RG_CHECKED_W-1:0] key_total = rx_key_count + {{(AMB_RG_CHECKED_W - 2) {1'b0}}, key_new};
  wire parser_reason = rp_fact_reason != AMB_RG_RSN_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_fr_valid <= 1'b0;
      rx_fr_tag <= {AMB_RG_FRAME_TAG_W{1'b0}};
      rx_key_count <= {AMB_RG_CHECKED_W{1'b0}};
    end else begin
      rx_fr_valid <= rp_fact_valid;
      if (rp_fact_valid) begin
        rx_fr_tag <= rx_fr_tag + 1'b1;
        rx_key_count <= {AMB_RG_CHECKED_W{1'b0}};
      end else begin
        rx_key_count <= key_total;
      end
    end
  end

  always @(posedge clk) begin
    if (rp_fact_valid) begin
      rx_fr_frame <= rx_fr_tag;
      rx_fr_inbound <= rp_fact_inbound;
      rx_fr_reason <= parser_reason ? rp_fact_reason : rsn_valid ? rsn_code : AMB_RG_RSN_NONE;
      rx_fr_msg_valid <= !parser_reason && rsn_valid;
      rx_fr_msg_index <= (!parser_reason && rsn_valid) ? rsn_index : {AMB_RG_MSG_INDEX_W{1'b0}};
      rx_fr_class <= (!parser_reason && rsn_valid) ? rsn_class : {AMB_RG_CLASS_W{1'b0}};
      rx_fr_checked <= key_total;
      rx_fr_checked_frame <= rp_fact_checked;
      rx_fr_arp <= rp_fact_arp;
      rx_fr_session <= rp_fact_session;
      rx_fr_tcp <= rp_fact_tcp;
      rx_fr_syn <= rp_fact_syn;
      rx_fr_rst <= rp_fact_rst;
      rx_fr_fin <= rp_fact_fin;
      rx_fr_seq <= rp_fact_seq;
      rx_fr_pl_len <= rp_fact_pl_len;
    end
  end

  // Message counter events
  wire count_msg = head_good;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ev_msg_new <= {AMB_CNT_INC_W{1'b0}};
      rx_ev_msg_replace <= {AMB_CNT_INC_W{1'b0}};
      rx_ev_msg_cancel <= {AMB_CNT_INC_W{1'b0}};
      rx_ev_msg_pass <= {AMB_CNT_INC_W{1'b0}};
      rx_ev_msg_block <= {AMB_CNT_INC_W{1'b0}};
      rx_ev_msg_unknown <= {AMB_CNT_INC_W{1'b0}};
    end else begin
      rx_ev_msg_new <= {1'b0, count_msg && type_known && (pick_class == AMB_RG_CLASS_NEW)};
      rx_ev_msg_replace <= {1'b0, count_msg && type_known && (pick_class == AMB_RG_CLASS_REPLACE)};
      rx_ev_msg_cancel <= {1'b0, count_msg && type_known && (pick_class == AMB_RG_CLASS_CANCEL)};
      rx_ev_msg_pass <= {1'b0, count_msg && type_known && (pick_class == AMB_RG_CLASS_PASS)};
      rx_ev_msg_block <= {1'b0, count_msg && type_known && class_block};
      rx_ev_msg_unknown <= {1'b0, count_msg && !type_known};
    end
  end

endmodule
