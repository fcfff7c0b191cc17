// Role field capture, keys and message records for the risk gate extract.
// The head path captures a new message's fields that already sit in the window in the
// cycle its header is matched, and the context takes over whatever is still to come.
// Its remaining fields are captured live as their last bytes arrive, so a key and a record
// leave in the cycle after the last byte they need. When two messages finish in one word,
// the younger one waits a cycle in a slip register.
module amb_rg_extract_fields #(
    parameter integer POS_W = 13
) (
    clk,
    rst_n,
    ex_window,
    ex_bytes_in,
    ex_last_q,
    ex_word,
    ex_end_now,
    ex_hd_go,
    ex_hd_start,
    ex_hd_size,
    ex_hd_index,
    ex_hd_class,
    ex_hd_side_mode,
    ex_hd_en,
    ex_hd_rel_end,
    ex_hd_wm1,
    ex_hd_le,
    ex_hd_signed,
    ex_frame_tag,
    rp_sess_index,
    ex_key_space,
    ex_mult,
    ex_buy_code,
    ex_sell_code,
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
    ex_key_new,
    ex_key_crowd,
    ex_rec_crowd,
    ex_ctx_clash
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"

  localparam integer NF = AMB_RG_ROLE_FIELDS;
  localparam integer REL_W = 10;
  localparam integer WIN_BYTES = 12;
  localparam integer WIN_W = 8 * WIN_BYTES;
  localparam integer F_INSTR = AMB_RG_FIELD_INSTR;
  localparam integer F_SIDE = AMB_RG_FIELD_SIDE;
  localparam integer F_PRICE = AMB_RG_FIELD_PRICE;
  localparam integer F_QTY = AMB_RG_FIELD_QTY;

  // Record word held in the slip register
  localparam integer RW_PRICE = 0;
  localparam integer RW_QTY = RW_PRICE + AMB_RG_PX_W;
  localparam integer RW_QTY_OK = RW_QTY + AMB_RG_QTY_W;
  localparam integer RW_BUY = RW_QTY_OK + 1;
  localparam integer RW_SIDE_OK = RW_BUY + 1;
  localparam integer RW_DESC_OK = RW_SIDE_OK + 1;
  localparam integer RW_CLASS = RW_DESC_OK + 1;
  localparam integer RW_INDEX = RW_CLASS + AMB_RG_CLASS_W;
  localparam integer RW_ABANDON = RW_INDEX + AMB_RG_MSG_INDEX_W;
  localparam integer REC_W = RW_ABANDON + 1;

  input wire clk;
  input wire rst_n;

  input wire [WIN_W-1:0] ex_window;
  input wire ex_bytes_in;
  input wire [POS_W-1:0] ex_last_q;
  input wire [1:0] ex_word;
  input wire ex_end_now;

  input wire ex_hd_go;
  input wire [POS_W-1:0] ex_hd_start;
  input wire [REL_W-1:0] ex_hd_size;
  input wire [AMB_RG_MSG_INDEX_W-1:0] ex_hd_index;
  input wire [AMB_RG_CLASS_W-1:0] ex_hd_class;
  input wire [AMB_RG_SIDE_MODE_W-1:0] ex_hd_side_mode;
  input wire [NF-1:0] ex_hd_en;
  input wire [NF*REL_W-1:0] ex_hd_rel_end;
  input wire [NF*3-1:0] ex_hd_wm1;
  input wire [NF-1:0] ex_hd_le;
  input wire [NF-1:0] ex_hd_signed;

  input wire [AMB_RG_FRAME_TAG_W-1:0] ex_frame_tag;
  input wire [AMB_RG_SESSION_AW-1:0] rp_sess_index;
  input wire [AMB_KEYSPACE_W-1:0] ex_key_space;
  input wire [AMB_MULT_W-1:0] ex_mult;
  input wire [15:0] ex_buy_code;
  input wire [15:0] ex_sell_code;

  output reg rx_key_valid;
  output reg [AMB_MSGNUM_W-1:0] rx_key_msg;
  output reg [AMB_KEY_W-1:0] rx_key_value;
  output reg [AMB_KEYSPACE_W-1:0] rx_key_space;

  output reg rx_rec_valid;
  output reg [AMB_MSGNUM_W-1:0] rx_rec_msg;
  output reg [AMB_RG_FRAME_TAG_W-1:0] rx_rec_frame;
  output reg rx_rec_abandon;
  output reg [AMB_RG_MSG_INDEX_W-1:0] rx_rec_msg_index;
  output reg [AMB_RG_CLASS_W-1:0] rx_rec_class;
  output reg [AMB_RG_SESSION_AW-1:0] rx_rec_session;
  output reg rx_rec_desc_ok;
  output reg rx_rec_side_ok;
  output reg rx_rec_buy;
  output reg [AMB_RG_QTY_W-1:0] rx_rec_qty;
  output reg rx_rec_qty_ok;
  output reg [AMB_RG_PX_W-1:0] rx_rec_price;
  output reg [AMB_MULT_W-1:0] rx_rec_mult;

  output wire [1:0] ex_key_new;
  output wire ex_key_crowd;
  output wire ex_rec_crowd;
  output wire ex_ctx_clash;

  // Window slot of a byte that is known to sit in the window
  function automatic [3:0] win_slot(input [3:0] pos, input [1:0] word);
    reg [1:0] slot_word;
    begin
      slot_word = pos[3:2] - word + 2'd2;
      win_slot  = {slot_word, pos[1:0]};
    end
  endfunction

  // Record fields from the four captured values
  function automatic [REC_W-1:0] make_record(
      input [AMB_KEY_W-1:0] side_raw, input [AMB_KEY_W-1:0] price_raw,
      input [AMB_KEY_W-1:0] qty_raw, input [NF-1:0] need, input desc_ok,
      input [AMB_RG_SIDE_MODE_W-1:0] side_mode, input [AMB_RG_CLASS_W-1:0] class_code,
      input [AMB_RG_MSG_INDEX_W-1:0] index, input [15:0] buy_code, input [15:0] sell_code);
    reg side_buy;
    reg side_sell;
    reg qty_ok;
    begin
      side_buy = need[F_SIDE] && (side_raw == {48'd0, buy_code});
      side_sell = need[F_SIDE] && (side_raw == {48'd0, sell_code});
      qty_ok = need[F_QTY] && (qty_raw[AMB_KEY_W-1:AMB_RG_QTY_W] == 32'd0) &&
          (qty_raw[AMB_RG_QTY_W-1:0] != 32'd0);

      make_record = {REC_W{1'b0}};
      make_record[RW_INDEX+:AMB_RG_MSG_INDEX_W] = index;
      make_record[RW_CLASS+:AMB_RG_CLASS_W] = class_code;
      make_record[RW_DESC_OK] = desc_ok;
      make_record[RW_QTY_OK] = qty_ok;
      make_record[RW_QTY+:AMB_RG_QTY_W] = qty_ok ? qty_raw[AMB_RG_QTY_W-1:0] : 32'd0;
      make_record[RW_PRICE+:AMB_RG_PX_W] = need[F_PRICE] ? price_raw : {AMB_RG_PX_W{1'b0}};
      case (side_mode)
        AMB_RG_SIDE_FIELD: begin
          make_record[RW_SIDE_OK] = side_buy || side_sell;
          make_record[RW_BUY] = side_buy;
        end
        AMB_RG_SIDE_BUY: begin
          make_record[RW_SIDE_OK] = 1'b1;
          make_record[RW_BUY] = 1'b1;
        end
        AMB_RG_SIDE_SELL: begin
          make_record[RW_SIDE_OK] = 1'b1;
          make_record[RW_BUY] = 1'b0;
        end
        default: begin
          make_record[RW_SIDE_OK] = 1'b0;
          make_record[RW_BUY] = 1'b0;
        end
      endcase
    end
  endfunction

  function automatic [REC_W-1:0] abandon_record(input [AMB_RG_CLASS_W-1:0] class_code,
                                                input [AMB_RG_MSG_INDEX_W-1:0] index);
    begin
      abandon_record = {REC_W{1'b0}};
      abandon_record[RW_ABANDON] = 1'b1;
      abandon_record[RW_INDEX+:AMB_RG_MSG_INDEX_W] = index;
      abandon_record[RW_CLASS+:AMB_RG_CLASS_W] = class_code;
    end
  endfunction

  // Head path, fields of the message whose header is matched this cycle
  wire [POS_W-1:0] avail = ex_last_q - ex_hd_start;
  wire [3:0] start_slot = win_slot(ex_hd_start[3:0], ex_word);

  // A side field under a fixed side is ignored, even when it runs past the end
  wire side_used = ex_hd_side_mode == AMB_RG_SIDE_FIELD;
  wire [NF-1:0] used = {{(NF - F_SIDE - 1) {1'b1}}, side_used, {F_SIDE{1'b1}}};

  reg [NF-1:0] hd_inside;
  reg [NF-1:0] hd_need;
  reg [NF-1:0] hd_arrived;
  reg [3:0] hd_slot[0:NF-1];
  reg [POS_W-1:0] hd_end_q[0:NF-1];
  reg [REL_W-1:0] rel_end;
  integer f;

  always @* begin
    for (f = 0; f < NF; f = f + 1) begin
      rel_end = ex_hd_rel_end[f*REL_W+:REL_W];
      hd_inside[f] = ex_hd_en[f] && (rel_end < ex_hd_size);
      hd_need[f] = hd_inside[f] && used[f];
      hd_arrived[f] = {{(POS_W - REL_W) {1'b0}}, rel_end} <= avail;
      hd_slot[f] = start_slot + rel_end[3:0];
      hd_end_q[f] = ex_hd_start + {{(POS_W - REL_W) {1'b0}}, rel_end};
    end
  end

  wire hd_desc_ok = ex_hd_en[F_INSTR] && ex_hd_en[F_PRICE] && ex_hd_en[F_QTY] &&
      (!side_used || ex_hd_en[F_SIDE]) && ((ex_hd_en & used & ~hd_inside) == {NF{1'b0}});

  wire [NF*AMB_KEY_W-1:0] hd_values;

  genvar gh;
  generate
    for (gh = 0; gh < NF; gh = gh + 1) begin : g_head
      amb_rg_extract_capture u_capture (
          .cap_window(ex_window),
          .cap_end(hd_slot[gh]),
          .cap_wm1(ex_hd_wm1[gh*3+:3]),
          .cap_le(ex_hd_le[gh]),
          .cap_signed(ex_hd_signed[gh]),
          .cap_value(hd_values[gh*AMB_KEY_W+:AMB_KEY_W])
      );
    end
  endgenerate

  wire hd_all_in = (hd_need & ~hd_arrived) == {NF{1'b0}};
  wire hd_key_go = ex_hd_go && (hd_need[F_INSTR] ? hd_arrived[F_INSTR] : hd_all_in);
  wire hd_rec_go = ex_hd_go && hd_all_in;
  wire hd_abandon = ex_hd_go && !hd_all_in && ex_end_now && hd_need[F_INSTR] &&
      hd_arrived[F_INSTR];
  wire hd_load = ex_hd_go && !hd_all_in && !ex_end_now;
  wire [AMB_KEY_W-1:0] hd_key_value = hd_need[F_INSTR] ?
      hd_values[F_INSTR*AMB_KEY_W+:AMB_KEY_W] : {AMB_KEY_W{1'b0}};
  wire [REC_W-1:0] hd_record = hd_abandon ? abandon_record(ex_hd_class, ex_hd_index) :
      make_record(
      hd_values[F_SIDE*AMB_KEY_W+:AMB_KEY_W], hd_values[F_PRICE*AMB_KEY_W+:AMB_KEY_W],
      hd_values[F_QTY*AMB_KEY_W+:AMB_KEY_W], hd_need, hd_desc_ok, ex_hd_side_mode, ex_hd_class, ex_hd_index,
                  ex_buy_code, ex_sell_code);

  // Context, the message whose later fields are still arriving
  reg rx_cx_on;
  reg rx_cx_key_sent;
  reg [NF-1:0] rx_cx_need;
  reg [NF-1:0] rx_cx_got;
  reg [POS_W-1:0] rx_cx_end_q[0:NF-1];
  reg [2:0] rx_cx_wm1[0:NF-1];
  reg [NF-1:0] rx_cx_le;
  reg [NF-1:0] rx_cx_signed;
  reg [AMB_KEY_W-1:0] rx_cx_value[0:NF-1];
  reg rx_cx_desc_ok;
  reg [AMB_RG_SIDE_MODE_W-1:0] rx_cx_side_mode;
  reg [AMB_RG_CLASS_W-1:0] rx_cx_class;
  reg [AMB_RG_MSG_INDEX_W-1:0] rx_cx_index;

  reg [NF-1:0] cx_cap;
  reg [3:0] cx_slot[0:NF-1];
  integer g;

  always @* begin
    for (g = 0; g < NF; g = g + 1) begin
      cx_cap[g] = rx_cx_on && ex_bytes_in && rx_cx_need[g] && !rx_cx_got[g] &&
          (rx_cx_end_q[g] <= ex_last_q);
      cx_slot[g] = win_slot(rx_cx_end_q[g][3:0], ex_word);
    end
  end

  wire [NF*AMB_KEY_W-1:0] cx_captured;
  wire [NF*AMB_KEY_W-1:0] cx_values;

  genvar gc;
  generate
    for (gc = 0; gc < NF; gc = gc + 1) begin : g_context
      amb_rg_extract_capture u_capture (
          .cap_window(ex_window),
          .cap_end(cx_slot[gc]),
          .cap_wm1(rx_cx_wm1[gc]),
          .cap_le(rx_cx_le[gc]),
          .cap_signed(rx_cx_signed[gc]),
          .cap_value(cx_captured[gc*AMB_KEY_W+:AMB_KEY_W])
      );

      assign cx_values[gc*AMB_KEY_W+:AMB_KEY_W] = cx_cap[gc] ?
          cx_captured[gc*AMB_KEY_W+:AMB_KEY_W] : rx_cx_value[gc];
    end
  endgenerate

  wire [NF-1:0] cx_left = rx_cx_need & ~rx_cx_got & ~cx_cap;
  wire cx_all_in = cx_left == {NF{1'b0}};
  wire cx_key_go = rx_cx_on && !rx_cx_key_sent &&
      (rx_cx_need[F_INSTR] ? cx_cap[F_INSTR] : cx_all_in);
  wire cx_rec_go = rx_cx_on && cx_all_in;
  wire cx_abandon = rx_cx_on && !cx_all_in && ex_end_now && (rx_cx_key_sent || cx_key_go);
  wire [AMB_KEY_W-1:0] cx_key_value = rx_cx_need[F_INSTR] ?
      cx_values[F_INSTR*AMB_KEY_W+:AMB_KEY_W] : {AMB_KEY_W{1'b0}};
  wire [REC_W-1:0] cx_record = cx_abandon ? abandon_record(rx_cx_class, rx_cx_index) :
      make_record(
      cx_values[F_SIDE*AMB_KEY_W+:AMB_KEY_W], cx_values[F_PRICE*AMB_KEY_W+:AMB_KEY_W],
      cx_values[F_QTY*AMB_KEY_W+:AMB_KEY_W], rx_cx_need, rx_cx_desc_ok, rx_cx_side_mode, rx_cx_class,
                  rx_cx_index, ex_buy_code, ex_sell_code);

  // A header is only matched once the last message's fields are all in
  assign ex_ctx_clash = hd_load && rx_cx_on && !cx_all_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_cx_on <= 1'b0;
      rx_cx_key_sent <= 1'b0;
      rx_cx_need <= {NF{1'b0}};
      rx_cx_got <= {NF{1'b0}};
    end else if (hd_load) begin
      rx_cx_on <= 1'b1;
      rx_cx_key_sent <= hd_key_go;
      rx_cx_need <= hd_need;
      rx_cx_got <= hd_need & hd_arrived;
    end else begin
      if (cx_rec_go || ex_end_now) begin
        rx_cx_on <= 1'b0;
      end
      if (cx_key_go) begin
        rx_cx_key_sent <= 1'b1;
      end
      rx_cx_got <= rx_cx_got | cx_cap;
    end
  end

  integer h;
  always @(posedge clk) begin
    if (hd_load) begin
      rx_cx_desc_ok <= hd_desc_ok;
      rx_cx_side_mode <= ex_hd_side_mode;
      rx_cx_class <= ex_hd_class;
      rx_cx_index <= ex_hd_index;
      rx_cx_le <= ex_hd_le;
      rx_cx_signed <= ex_hd_signed;
      for (h = 0; h < NF; h = h + 1) begin
        rx_cx_end_q[h] <= hd_end_q[h];
        rx_cx_wm1[h] <= ex_hd_wm1[h*3+:3];
        rx_cx_value[h] <= hd_values[h*AMB_KEY_W+:AMB_KEY_W];
      end
    end else begin
      for (h = 0; h < NF; h = h + 1) begin
        if (cx_cap[h]) begin
          rx_cx_value[h] <= cx_captured[h*AMB_KEY_W+:AMB_KEY_W];
        end
      end
    end
  end

  // Keys in message order, the context's message before the head's
  reg rx_key_slip;
  reg [AMB_KEY_W-1:0] rx_key_slip_value;

  wire key_any = rx_key_slip || cx_key_go || hd_key_go;
  wire [AMB_KEY_W-1:0] key_first = rx_key_slip ? rx_key_slip_value :
      cx_key_go ? cx_key_value : hd_key_value;
  wire key_second = (rx_key_slip && (cx_key_go || hd_key_go)) || (cx_key_go && hd_key_go);
  wire [AMB_KEY_W-1:0] key_later = (rx_key_slip && cx_key_go) ? cx_key_value : hd_key_value;

  assign ex_key_new = {1'b0, cx_key_go} + {1'b0, hd_key_go};
  assign ex_key_crowd = rx_key_slip && cx_key_go && hd_key_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_key_valid <= 1'b0;
      rx_key_msg <= {AMB_MSGNUM_W{1'b0}};
      rx_key_slip <= 1'b0;
    end else begin
      rx_key_valid <= key_any;
      if (rx_key_valid) begin
        rx_key_msg <= rx_key_msg + 1'b1;
      end
      rx_key_slip <= key_second;
    end
  end

  always @(posedge clk) begin
    if (key_any) begin
      rx_key_value <= key_first;
      rx_key_space <= ex_key_space;
    end
    if (key_second) begin
      rx_key_slip_value <= key_later;
    end
  end

  // Records in message order
  reg rx_rec_slip;
  reg [REC_W-1:0] rx_rec_slip_word;

  wire hd_rec_any = hd_rec_go || hd_abandon;
  wire cx_rec_any = cx_rec_go || cx_abandon;
  wire rec_any = rx_rec_slip || cx_rec_any || hd_rec_any;
  wire [REC_W-1:0] rec_first = rx_rec_slip ? rx_rec_slip_word :
      cx_rec_any ? cx_record : hd_record;
  wire rec_second = (rx_rec_slip && (cx_rec_any || hd_rec_any)) || (cx_rec_any && hd_rec_any);
  wire [REC_W-1:0] rec_later = (rx_rec_slip && cx_rec_any) ? cx_record : hd_record;

  assign ex_rec_crowd = rx_rec_slip && cx_rec_any && hd_rec_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_rec_valid <= 1'b0;
      rx_rec_msg <= {AMB_MSGNUM_W{1'b0}};
      rx_rec_slip <= 1'b0;
    end else begin
      rx_rec_valid <= rec_any;
      if (rx_rec_valid) begin
        rx_rec_msg <= rx_rec_msg + 1'b1;
      end
      rx_rec_slip <= rec_second;
    end
  end

  always @(posedge clk) begin
    if (rec_any) begin
      rx_rec_frame <= ex_frame_tag;
      rx_rec_abandon <= rec_first[RW_ABANDON];
      rx_rec_msg_index <= rec_first[RW_INDEX+:AMB_RG_MSG_INDEX_W];
      rx_rec_class <= rec_first[RW_CLASS+:AMB_RG_CLASS_W];
      rx_rec_session <= rp_sess_index;
      rx_rec_desc_ok <= rec_first[RW_DESC_OK];
      rx_rec_side_ok <= rec_first[RW_SIDE_OK];
      rx_rec_buy <= rec_first[RW_BUY];
      rx_rec_qty <= rec_first[RW_QTY+:AMB_RG_QTY_W];
      rx_rec_qty_ok <= rec_first[RW_QTY_OK];
      rx_rec_price <= rec_first[RW_PRICE+:AMB_RG_PX_W];
      rx_rec_mult <= ex_mult;
    end
    if (rec_second) begin
      rx_rec_slip_word <= rec_later;
    end
  end

endmodule
