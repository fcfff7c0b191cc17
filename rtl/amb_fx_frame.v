// Message framing and type match for the field extractor.
// We keep the start of the message being framed as a byte position in a window that moves
// by one word a cycle, with lane 0 of hp_data at position 16. Once the later of the length
// and type fields has been delivered, its size is checked, the next start is set, and the
// type value is compared with the frame's 32 codes to give the descriptor index.
module amb_fx_frame #(
    parameter integer POS_W = 12
) (
    clk,
    rst_n,
    hp_valid,
    hp_data,
    hp_be,
    hp_sop,
    hp_eop,
    hp_cut,
    hp_match,
    hp_ctx_hdr_len,
    hp_ctx_len_off,
    hp_ctx_len_w2,
    hp_ctx_len_le,
    hp_ctx_type_off,
    hp_ctx_type_w2,
    hp_ctx_type_le,
    hp_ctx_len_adj,
    hp_ctx_type_valid,
    hp_ctx_plen,
    fx_word_s1,
    fx_word_s2,
    fx_word_s3,
    fx_type_codes,
    fx_hd_go_s0,
    fx_hd_desc_s0,
    fx_hd_pos_s0,
    fx_hd_size_s0,
    fx_hd_msg_s0,
    fx_hd_unknown_s0,
    fx_hd_malformed_s0,
    fx_fr_ended,
    fx_fr_last
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  input wire clk;
  input wire rst_n;

  input wire hp_valid;
  input wire [AMB_DATA_W-1:0] hp_data;
  input wire [AMB_BE_W-1:0] hp_be;
  input wire hp_sop;
  input wire hp_eop;
  input wire hp_cut;
  input wire hp_match;
  input wire [AMB_HDR_LEN_W-1:0] hp_ctx_hdr_len;
  input wire [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_len_off;
  input wire hp_ctx_len_w2;
  input wire hp_ctx_len_le;
  input wire [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_type_off;
  input wire hp_ctx_type_w2;
  input wire hp_ctx_type_le;
  input wire [AMB_LEN_ADJ_W-1:0] hp_ctx_len_adj;
  input wire [AMB_DESC_PER_FEED-1:0] hp_ctx_type_valid;
  input wire [AMB_FOFF_W-1:0] hp_ctx_plen;

  input wire [AMB_DATA_W-1:0] fx_word_s1;
  input wire [AMB_DATA_W-1:0] fx_word_s2;
  input wire [AMB_DATA_W-1:0] fx_word_s3;
  input wire [AMB_TYPES_ENTRY_W-1:0] fx_type_codes;

  output wire fx_hd_go_s0;
  output reg [AMB_DESC_AW-1:0] fx_hd_desc_s0;
  output wire [POS_W-1:0] fx_hd_pos_s0;
  output wire [AMB_MSIZE_W-1:0] fx_hd_size_s0;
  output wire fx_hd_msg_s0;
  output wire fx_hd_unknown_s0;
  output wire fx_hd_malformed_s0;

  output reg fx_fr_ended;
  output reg [POS_W-1:0] fx_fr_last;

  localparam signed [POS_W-1:0] POS_HP0 = 16;
  localparam signed [POS_W-1:0] POS_NEXT_HP0 = 12;
  localparam signed [POS_W-1:0] POS_STEP = 4;
  // The last delivered position stops here in idle time, far below any position still in use
  localparam signed [POS_W-1:0] POS_FLOOR = -1024;
  localparam integer SIZE_W = AMB_TYPE_W + 2;
  localparam [SIZE_W-1:0] SIZE_MIN = AMB_MSG_MIN[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_MAX = AMB_MSG_MAX[SIZE_W-1:0];
  localparam [AMB_FOFF_W-1:0] REM_MIN = 8;

  // Framing state
  reg fx_fr_armed;
  reg fx_fr_on;
  reg signed [POS_W-1:0] fx_fr_pos;
  reg [AMB_FOFF_W-1:0] fx_fr_rem;
  reg [AMB_FOFF_W-1:0] fx_fr_first_rem;
  reg fx_fr_hdr_bad;
  reg fx_fr_trail;
  reg fx_fr_first_trail;
  reg fx_fr_len_seen;
  reg fx_fr_len_good;

  // Delivered bytes
  wire [3:0] be_s0 = hp_valid ? hp_be : 4'd0;
  reg [2:0] top_lane_s0;
  reg [2:0] first_lane_s0;

  always @* begin
    casez (be_s0)
      4'b1???: top_lane_s0 = 3'd3;
      4'b01??: top_lane_s0 = 3'd2;
      4'b001?: top_lane_s0 = 3'd1;
      default: top_lane_s0 = 3'd0;
    endcase
    casez (be_s0)
      4'b???1: first_lane_s0 = 3'd0;
      4'b??10: first_lane_s0 = 3'd1;
      4'b?100: first_lane_s0 = 3'd2;
      4'b1000: first_lane_s0 = 3'd3;
      default: first_lane_s0 = 3'd4;
    endcase
  end

  wire signed [POS_W-1:0] last_s0 = (be_s0 != 4'd0) ? POS_HP0 + $signed(
      {{(POS_W - 3) {1'b0}}, top_lane_s0}
  ) : fx_fr_last;
  wire ended_s0 = fx_fr_ended || (hp_valid && hp_eop);

  // Head of the current message
  wire [3:0] len_end = {1'b0, hp_ctx_len_off} + {3'd0, hp_ctx_len_w2};
  wire [3:0] type_end = {1'b0, hp_ctx_type_off} + {3'd0, hp_ctx_type_w2};
  wire [3:0] head_end = fx_fr_trail ? 4'd0 : (len_end > type_end) ? len_end : type_end;
  wire signed [POS_W-1:0] head_pos_s0 = fx_fr_pos + $signed({{(POS_W - 4) {1'b0}}, head_end});
  wire signed [POS_W-1:0] len_pos_s0 = fx_fr_pos + $signed({{(POS_W - 4) {1'b0}}, len_end});
  wire head_in_s0 = head_pos_s0 <= last_s0;
  wire len_in_s0 = len_pos_s0 <= last_s0;
  wire resolve_s0 = fx_fr_on && head_in_s0;
  wire stuck_s0 = fx_fr_on && ended_s0 && !head_in_s0;

  // A trailing piece too short for a message is flagged once its first byte has arrived
  wire trail_s0 = resolve_s0 && fx_fr_trail;
  wire msg_s0 = resolve_s0 && !fx_fr_trail;

  // In a cut packet, a length that arrived without its type still counts the message
  wire len_early_s0 = fx_fr_on && !fx_fr_trail && !fx_fr_len_seen && len_in_s0 && !head_in_s0;
  wire part_s0 = stuck_s0 && !fx_fr_trail && (fx_fr_len_seen || len_in_s0);

  // Head window, positions 4 to 19
  wire [4*AMB_DATA_W-1:0] head_window = {hp_data, fx_word_s1, fx_word_s2, fx_word_s3};

  function automatic [7:0] window_byte(input [4*AMB_DATA_W-1:0] window, input [3:0] index);
    window_byte = window[{index, 3'b000}+:8];
  endfunction

  wire [3:0] len_index = fx_fr_pos[3:0] + {1'b0, hp_ctx_len_off} - 4'd4;
  wire [3:0] type_index = fx_fr_pos[3:0] + {1'b0, hp_ctx_type_off} - 4'd4;
  wire [7:0] len_byte0 = window_byte(head_window, len_index);
  wire [7:0] len_byte1 = window_byte(head_window, len_index + 4'd1);
  wire [7:0] type_byte0 = window_byte(head_window, type_index);
  wire [7:0] type_byte1 = window_byte(head_window, type_index + 4'd1);

  wire [AMB_TYPE_W-1:0] len_value_s0 = !hp_ctx_len_w2 ? {8'd0, len_byte0} :
      hp_ctx_len_le ? {len_byte1, len_byte0} : {len_byte0, len_byte1};
  wire [AMB_TYPE_W-1:0] type_value_s0 = !hp_ctx_type_w2 ? {8'd0, type_byte0} :
      hp_ctx_type_le ? {type_byte1, type_byte0} : {type_byte0, type_byte1};

  // Size checks
  wire [SIZE_W-1:0] size_s0 = {2'b00, len_value_s0} +
      {{(SIZE_W - AMB_LEN_ADJ_W) {hp_ctx_len_adj[AMB_LEN_ADJ_W-1]}}, hp_ctx_len_adj};
  wire size_neg_s0 = size_s0[SIZE_W-1];
  wire size_bad_s0 = size_neg_s0 || (size_s0 < SIZE_MIN) || (size_s0 > SIZE_MAX) ||
      (size_s0 > {{(SIZE_W - AMB_FOFF_W) {1'b0}}, fx_fr_rem});
  wire [AMB_FOFF_W-1:0] rem_after_s0 = fx_fr_rem - size_s0[AMB_FOFF_W-1:0];
  wire packet_done_s0 = rem_after_s0 == {AMB_FOFF_W{1'b0}};
  wire trailing_s0 = !packet_done_s0 && (rem_after_s0 < REM_MIN);
  wire good_s0 = msg_s0 && !size_bad_s0;
  wire part_good_s0 = fx_fr_len_seen ? fx_fr_len_good : !size_bad_s0;
  wire signed [POS_W-1:0] next_pos_s0 = fx_fr_pos + $signed(
      {{(POS_W - AMB_MSIZE_W) {1'b0}}, size_s0[AMB_MSIZE_W-1:0]}
  ) - POS_STEP;

  // Type match, lowest valid code wins
  reg [AMB_DESC_PER_FEED-1:0] code_hit_s0;
  integer d;
  always @* begin
    code_hit_s0 = 32'd0;
    for (d = 0; d < AMB_DESC_PER_FEED; d = d + 1) begin
      code_hit_s0[d] = hp_ctx_type_valid[d] && (fx_type_codes[d*16+:16] == type_value_s0);
    end
  end

  integer p;
  always @* begin
    fx_hd_desc_s0 = 5'd0;
    for (p = AMB_DESC_PER_FEED - 1; p >= 0; p = p - 1) begin
      if (code_hit_s0[p]) begin
        fx_hd_desc_s0 = p[4:0];
      end
    end
  end

  wire any_hit_s0 = code_hit_s0 != 32'd0;

  // Bytes left after the packet header
  wire [AMB_FOFF_W:0] hdr_rem = {1'b0, hp_ctx_plen} - {6'd0, hp_ctx_hdr_len};
  wire hdr_short = hdr_rem[AMB_FOFF_W];
  wire hdr_empty = hdr_rem == {(AMB_FOFF_W + 1) {1'b0}};

  // A payload shorter than the header counts on its first word. The only word of a
  // withdrawn match is an empty cut word, and it must count nothing.
  wire hdr_bad_s0 = fx_fr_hdr_bad && hp_valid && hp_sop && !hp_cut;

  assign fx_hd_go_s0 = good_s0 && any_hit_s0;
  assign fx_hd_pos_s0 = fx_fr_pos;
  assign fx_hd_size_s0 = size_s0[AMB_MSIZE_W-1:0];
  assign fx_hd_msg_s0 = good_s0 || (part_s0 && part_good_s0);
  assign fx_hd_unknown_s0 = good_s0 && !any_hit_s0;
  assign fx_hd_malformed_s0 = hdr_bad_s0 || trail_s0 || (msg_s0 && size_bad_s0) ||
      (part_s0 && !part_good_s0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fx_fr_armed <= 1'b0;
      fx_fr_on <= 1'b0;
      fx_fr_hdr_bad <= 1'b0;
      fx_fr_ended <= 1'b0;
      fx_fr_last <= POS_FLOOR;
      fx_fr_trail <= 1'b0;
      fx_fr_len_seen <= 1'b0;
    end else begin
      if (hp_match || (last_s0 < POS_FLOOR + POS_STEP)) begin
        fx_fr_last <= POS_FLOOR;
      end else begin
        fx_fr_last <= last_s0 - POS_STEP;
      end
      if (hp_match) begin
        fx_fr_armed <= !hdr_short && !hdr_empty;
        fx_fr_on <= 1'b0;
        fx_fr_hdr_bad <= hdr_short;
        fx_fr_ended <= 1'b0;
      end else begin
        if (hp_valid && hp_sop) begin
          fx_fr_hdr_bad <= 1'b0;
        end
        if (hp_valid && hp_sop && fx_fr_armed) begin
          fx_fr_on <= 1'b1;
          fx_fr_armed <= 1'b0;
          fx_fr_trail <= fx_fr_first_trail;
          fx_fr_len_seen <= 1'b0;
        end else if (resolve_s0) begin
          fx_fr_on <= msg_s0 && !size_bad_s0 && !packet_done_s0;
          fx_fr_trail <= trailing_s0;
          fx_fr_len_seen <= 1'b0;
        end else if (stuck_s0) begin
          fx_fr_on <= 1'b0;
        end else if (len_early_s0) begin
          fx_fr_len_seen <= 1'b1;
        end
        if (hp_valid && hp_eop) begin
          fx_fr_ended <= 1'b1;
          fx_fr_armed <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (hp_match) begin
      fx_fr_first_rem   <= hdr_rem[AMB_FOFF_W-1:0];
      fx_fr_first_trail <= hdr_rem < {1'b0, REM_MIN};
    end
    if (len_early_s0) begin
      fx_fr_len_good <= !size_bad_s0;
    end
    if (hp_valid && hp_sop && fx_fr_armed) begin
      fx_fr_pos <= POS_NEXT_HP0 + $signed(
          {{(POS_W - 3) {1'b0}}, first_lane_s0}
      ) + $signed(
          {{(POS_W - 9) {1'b0}}, hp_ctx_hdr_len}
      );
      fx_fr_rem <= fx_fr_first_rem;
    end else if (good_s0) begin
      fx_fr_pos <= next_pos_s0;
      fx_fr_rem <= rem_after_s0;
    end else begin
      fx_fr_pos <= fx_fr_pos - POS_STEP;
    end
  end

endmodule
