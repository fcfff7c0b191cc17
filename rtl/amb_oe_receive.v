// Receive unit of the order-entry engine.
// At a matched header we read the connection's state and decide in three cycles what the
// segment delivers: how many bytes are trimmed at the front, how many are taken, and
// whether its FIN is in order. The payload is delayed two cycles to meet that decision,
// realigned to the first byte taken and packed into 8-byte rows, which go into the RX
// buffer in write-phase cycles. At the frame's end the segment either commits, with one
// descriptor and a tail that moves only once its last row is in the RAM, or is dropped.
module amb_oe_receive (
    clk,
    rst_n,
    prs_hdr_valid,
    prs_conn,
    prs_seq,
    prs_ack,
    prs_flags,
    prs_wnd,
    prs_mss_valid,
    prs_mss,
    prs_len,
    prs_pay_valid,
    prs_pay_data,
    prs_end_valid,
    prs_end_pass,
    con_state,
    con_rcv_nxt,
    con_snd_max,
    con_send_limit,
    or_rxb_base,
    or_rxb_log2,
    or_rseg_base,
    or_rseg_log2,
    dlv_row_head,
    dlv_seg_head,
    dlv_rxb_rd_en,
    dlv_rxb_rd_row,
    dlv_rseg_rd_en,
    dlv_rseg_rd_idx,
    rcv_ev_valid,
    rcv_ev_conn,
    rcv_ev_seq,
    rcv_ev_ack,
    rcv_ev_flags,
    rcv_ev_wnd,
    rcv_ev_mss_valid,
    rcv_ev_mss,
    rcv_ev_len,
    rcv_ev_taken,
    rcv_ev_data,
    rcv_ev_fin,
    rcv_ev_drop,
    rcv_wnd,
    rcv_wnd_open,
    rcv_wnd_open_conn,
    rcv_seg_tail,
    rcv_rxb_rdata,
    rcv_rseg_rdata,
    rcv_phase,
    rcv_ev_segments,
    rcv_ev_out_of_order,
    rcv_ev_duplicate,
    rcv_seg_busy,
    rcv_init_done
);

  `include "amb_oe_defs.vh"

  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer SEQ_W = AMB_OE_SEQ_W;
  localparam integer LEN_W = AMB_OE_LEN_W;
  localparam integer ROW_AW = AMB_OE_RXB_AW;
  localparam integer SEG_AW = AMB_OE_RSEG_AW;
  localparam integer ROW_CTR_W = ROW_AW + 1;
  localparam integer SEG_CTR_W = SEG_AW + 1;
  localparam integer DESC_W = 1 + LEN_W + ROW_AW;
  localparam integer ROW_W = AMB_OE_ROW_W;
  localparam integer WORD_W = AMB_OE_DATA_W;
  localparam integer SKIP_W = LEN_W - 2;
  localparam integer ROWS_W = LEN_W - 2;
  localparam integer LIMIT_W = AMB_OE_LEN_W;
  localparam integer WND_W = AMB_OE_WND_W;
  localparam integer INIT_W = 2;

  // Data class of a segment event
  localparam [1:0] DATA_NONE = 2'd0;
  localparam [1:0] DATA_IN_ORDER = 2'd1;
  localparam [1:0] DATA_AFTER = 2'd2;
  localparam [1:0] DATA_OLD = 2'd3;

  // Commit steps
  localparam [1:0] CM_IDLE = 2'd0;
  localparam [1:0] CM_FLUSH = 2'd1;
  localparam [1:0] CM_DESC = 2'd2;

  localparam [WND_W-1:0] WND_MAX = {WND_W{1'b1}};
  // Byte counts of a ring, at least one bit wider than a window
  localparam integer BYTES_W = (ROW_CTR_W + 3 > WND_W) ? ROW_CTR_W + 3 : WND_W + 1;

  input wire clk;
  input wire rst_n;
  input wire prs_hdr_valid;
  input wire [AMB_OE_CONN_W-1:0] prs_conn;
  input wire [SEQ_W-1:0] prs_seq;
  input wire [SEQ_W-1:0] prs_ack;
  input wire [AMB_OE_FLAGS_W-1:0] prs_flags;
  input wire [WND_W-1:0] prs_wnd;
  input wire prs_mss_valid;
  input wire [15:0] prs_mss;
  input wire [LEN_W-1:0] prs_len;
  input wire prs_pay_valid;
  input wire [WORD_W-1:0] prs_pay_data;
  input wire prs_end_valid;
  input wire prs_end_pass;
  input wire [CONNS*AMB_OE_STATE_W-1:0] con_state;
  input wire [CONNS*SEQ_W-1:0] con_rcv_nxt;
  input wire [CONNS*SEQ_W-1:0] con_snd_max;
  input wire [CONNS*LIMIT_W-1:0] con_send_limit;
  input wire [CONNS*ROW_AW-1:0] or_rxb_base;
  input wire [CONNS*AMB_OE_LOG2_W-1:0] or_rxb_log2;
  input wire [CONNS*SEG_AW-1:0] or_rseg_base;
  input wire [CONNS*AMB_OE_LOG2_W-1:0] or_rseg_log2;
  input wire [CONNS*ROW_CTR_W-1:0] dlv_row_head;
  input wire [CONNS*SEG_CTR_W-1:0] dlv_seg_head;
  input wire dlv_rxb_rd_en;
  input wire [ROW_AW-1:0] dlv_rxb_rd_row;
  input wire dlv_rseg_rd_en;
  input wire [SEG_AW-1:0] dlv_rseg_rd_idx;
  output reg rcv_ev_valid;
  output reg [AMB_OE_CONN_W-1:0] rcv_ev_conn;
  output reg [SEQ_W-1:0] rcv_ev_seq;
  output reg [SEQ_W-1:0] rcv_ev_ack;
  output reg [AMB_OE_FLAGS_W-1:0] rcv_ev_flags;
  output reg [WND_W-1:0] rcv_ev_wnd;
  output reg rcv_ev_mss_valid;
  output reg [15:0] rcv_ev_mss;
  output reg [LEN_W-1:0] rcv_ev_len;
  output reg [LEN_W-1:0] rcv_ev_taken;
  output reg [1:0] rcv_ev_data;
  output reg rcv_ev_fin;
  output reg rcv_ev_drop;
  output reg [CONNS*WND_W-1:0] rcv_wnd;
  output reg rcv_wnd_open;
  output reg [AMB_OE_CONN_W-1:0] rcv_wnd_open_conn;
  output reg [CONNS*SEG_CTR_W-1:0] rcv_seg_tail;
  output wire [ROW_W-1:0] rcv_rxb_rdata;
  output wire [DESC_W-1:0] rcv_rseg_rdata;
  output reg rcv_phase;
  output reg rcv_ev_segments;
  output reg rcv_ev_out_of_order;
  output reg rcv_ev_duplicate;
  output reg rcv_seg_busy;
  output reg rcv_init_done;

  function [ROW_AW-1:0] row_mask;
    input [AMB_OE_LOG2_W-1:0] log2;
    begin
      row_mask = (log2 >= ROW_AW[AMB_OE_LOG2_W-1:0]) ? {ROW_AW{1'b1}} : ~({ROW_AW{1'b1}} << log2);
    end
  endfunction

  function [SEG_AW-1:0] seg_mask;
    input [AMB_OE_LOG2_W-1:0] log2;
    begin
      seg_mask = (log2 >= SEG_AW[AMB_OE_LOG2_W-1:0]) ? {SEG_AW{1'b1}} : ~({SEG_AW{1'b1}} << log2);
    end
  endfunction

  function [AMB_OE_CONN_W-1:0] lowest_conn;
    input [CONNS-1:0] bits;
    integer index;
    begin
      lowest_conn = {AMB_OE_CONN_W{1'b0}};
      for (index = CONNS - 1; index >= 0; index = index - 1) begin
        if (bits[index]) begin
          lowest_conn = index[AMB_OE_CONN_W-1:0];
        end
      end
    end
  endfunction

  // Phase flop: 0 writes, 1 reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_phase <= 1'b0;
    end else begin
      rcv_phase <= !rcv_phase;
    end
  end

  // Ring tails reserved at the event. The published descriptor tail moves only once the
  // descriptor and the segment's last row are in the RAMs.
  reg [CONNS*ROW_CTR_W-1:0] rcv_row_tail;
  reg [CONNS*SEG_CTR_W-1:0] rcv_seg_res;
  reg [CONNS-1:0] rcv_seg_full;

  // Decision at the header

  reg rcv_hdr_d1;
  reg [AMB_OE_STATE_W-1:0] rcv_state_d1;
  reg [SEQ_W-1:0] rcv_nxt_d1;
  reg [SEQ_W-1:0] rcv_max_d1;
  reg [WND_W-1:0] rcv_rwnd_d1;
  reg [ROW_CTR_W-1:0] rcv_row_ctr_d1;
  reg [ROW_AW-1:0] rcv_rxb_base_d1;
  reg [AMB_OE_LOG2_W-1:0] rcv_rxb_log2_d1;
  reg [SEG_AW-1:0] rcv_rseg_base_d1;
  reg [AMB_OE_LOG2_W-1:0] rcv_rseg_log2_d1;
  reg [SEG_AW-1:0] rcv_seg_ctr_d1;
  reg rcv_seg_full_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_hdr_d1 <= 1'b0;
    end else begin
      rcv_hdr_d1 <= prs_hdr_valid;
    end
  end

  always @(posedge clk) begin
    if (prs_hdr_valid) begin
      rcv_ev_conn <= prs_conn;
      rcv_ev_seq <= prs_seq;
      rcv_ev_ack <= prs_ack;
      rcv_ev_flags <= prs_flags;
      rcv_ev_wnd <= prs_wnd;
      rcv_ev_mss_valid <= prs_mss_valid;
      rcv_ev_mss <= prs_mss;
      rcv_ev_len <= prs_len;
      rcv_state_d1 <= con_state[prs_conn*AMB_OE_STATE_W+:AMB_OE_STATE_W];
      rcv_nxt_d1 <= con_rcv_nxt[prs_conn*SEQ_W+:SEQ_W];
      rcv_max_d1 <= con_snd_max[prs_conn*SEQ_W+:SEQ_W];
      rcv_rwnd_d1 <= rcv_wnd[prs_conn*WND_W+:WND_W];
      rcv_row_ctr_d1 <= rcv_row_tail[prs_conn*ROW_CTR_W+:ROW_CTR_W];
      rcv_rxb_base_d1 <= or_rxb_base[prs_conn*ROW_AW+:ROW_AW];
      rcv_rxb_log2_d1 <= or_rxb_log2[prs_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
      rcv_rseg_base_d1 <= or_rseg_base[prs_conn*SEG_AW+:SEG_AW];
      rcv_rseg_log2_d1 <= or_rseg_log2[prs_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
      rcv_seg_ctr_d1 <= rcv_seg_res[prs_conn*SEG_CTR_W+:SEG_AW];
      rcv_seg_full_d1 <= rcv_seg_full[prs_conn];
    end
  end

  // Region addresses, a cycle after the header so that the wide connection select at the
  // header feeds flops only
  reg  [ROW_AW-1:0] rcv_row_first_d2;
  reg  [ROW_AW-1:0] rcv_row_base_d2;
  reg  [ROW_AW-1:0] rcv_row_mask_d2;
  reg  [SEG_AW-1:0] rcv_seg_idx_d2;

  wire [ROW_AW-1:0] hdr_row_mask = row_mask(rcv_rxb_log2_d1);
  wire [ROW_AW-1:0] hdr_row_base = rcv_rxb_base_d1 & ~hdr_row_mask;
  wire [SEG_AW-1:0] hdr_seg_mask = seg_mask(rcv_rseg_log2_d1);

  always @(posedge clk) begin
    if (rcv_hdr_d1) begin
      rcv_row_base_d2  <= hdr_row_base;
      rcv_row_mask_d2  <= hdr_row_mask;
      rcv_row_first_d2 <= hdr_row_base | (rcv_row_ctr_d1[ROW_AW-1:0] & hdr_row_mask);
      rcv_seg_idx_d2   <= (rcv_rseg_base_d1 & ~hdr_seg_mask) | (rcv_seg_ctr_d1 & hdr_seg_mask);
    end
  end

  // Sequence compares
  reg rcv_hdr_d2;
  reg rcv_after_d2;
  reg rcv_off_small_d2;
  reg [LEN_W-1:0] rcv_off_d2;
  reg rcv_ack_bad_d2;
  reg rcv_synced_d2;
  reg rcv_take_state_d2;

  wire [SEQ_W-1:0] seq_ahead = rcv_ev_seq - rcv_nxt_d1;
  wire [SEQ_W-1:0] seq_behind = rcv_nxt_d1 - rcv_ev_seq;
  wire [SEQ_W-1:0] ack_ahead = rcv_ev_ack - rcv_max_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_hdr_d2 <= 1'b0;
    end else begin
      rcv_hdr_d2 <= rcv_hdr_d1;
    end
  end

  always @(posedge clk) begin
    if (rcv_hdr_d1) begin
      rcv_after_d2 <= (seq_ahead != {SEQ_W{1'b0}}) && !seq_ahead[SEQ_W-1];
      rcv_off_small_d2 <= seq_behind[SEQ_W-1:LEN_W] == {(SEQ_W - LEN_W) {1'b0}};
      rcv_off_d2 <= seq_behind[LEN_W-1:0];
      rcv_ack_bad_d2 <= rcv_ev_flags[AMB_OE_FLAG_ACK] && (ack_ahead != {SEQ_W{1'b0}}) &&
          !ack_ahead[SEQ_W-1];
      rcv_synced_d2 <= (rcv_state_d1 != AMB_OE_ST_CLOSED) && (rcv_state_d1 != AMB_OE_ST_SYN_SENT);
      rcv_take_state_d2 <= (rcv_state_d1 == AMB_OE_ST_ESTABLISHED) ||
          (rcv_state_d1 == AMB_OE_ST_FIN_WAIT_1) || (rcv_state_d1 == AMB_OE_ST_FIN_WAIT_2);
    end
  end

  // Take, trim and FIN
  reg [LEN_W-1:0] rcv_taken_d3;
  reg [ROWS_W-1:0] rcv_rows_d3;
  reg [1:0] rcv_data_d3;
  reg rcv_fin_d3;
  reg rcv_drop_d3;

  wire dec_drop = rcv_ev_flags[AMB_OE_FLAG_RST] ||
      (rcv_synced_d2 && (rcv_ev_flags[AMB_OE_FLAG_SYN] || rcv_ack_bad_d2));
  wire dec_in_reach = !rcv_after_d2 && rcv_off_small_d2 && (rcv_off_d2 <= rcv_ev_len);
  wire [LEN_W-1:0] dec_rest = rcv_ev_len - rcv_off_d2;
  wire dec_trim_end = {5'd0, dec_rest} > rcv_rwnd_d1;
  wire [LEN_W-1:0] dec_take = dec_trim_end ? rcv_rwnd_d1[LEN_W-1:0] : dec_rest;
  wire dec_old = !rcv_after_d2 && !(dec_in_reach && (dec_rest != {LEN_W{1'b0}}));
  wire dec_live = !dec_drop && rcv_synced_d2;
  wire [LEN_W-1:0] dec_taken = (dec_live && rcv_take_state_d2 && dec_in_reach) ? dec_take :
      {LEN_W{1'b0}};
  wire [ROWS_W-1:0] dec_rows = {1'b0, dec_taken[LEN_W-1:3]} + {{(ROWS_W - 1) {1'b0}}, |dec_taken[2:0]};
  reg [1:0] dec_data;

  always @* begin
    if (!dec_live || (rcv_ev_len == {LEN_W{1'b0}})) begin
      dec_data = DATA_NONE;
    end else if (rcv_after_d2) begin
      dec_data = DATA_AFTER;
    end else if (dec_old) begin
      dec_data = DATA_OLD;
    end else begin
      dec_data = DATA_IN_ORDER;
    end
  end

  always @(posedge clk) begin
    if (rcv_hdr_d2) begin
      rcv_taken_d3 <= dec_taken;
      rcv_rows_d3 <= dec_rows;
      rcv_data_d3 <= dec_data;
      // A FIN needs a descriptor for its end-of-stream mark, so it waits while the
      // connection has none free, as the peer would see at a zero window
      rcv_fin_d3 <= dec_live && rcv_take_state_d2 && rcv_ev_flags[AMB_OE_FLAG_FIN] &&
          dec_in_reach && !dec_trim_end && !rcv_seg_full_d1;
      rcv_drop_d3 <= dec_drop;
    end
  end

  // Payload: delay, trim, realign and pack into rows

  reg rcv_pay_q1;
  reg rcv_pay_q2;
  reg [WORD_W-1:0] rcv_pay_data_q1;
  reg [WORD_W-1:0] rcv_pay_data_q2;
  reg rcv_end_q1;
  reg rcv_end_q2;
  reg rcv_pass_q1;
  reg rcv_pass_q2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_pay_q1  <= 1'b0;
      rcv_pay_q2  <= 1'b0;
      rcv_end_q1  <= 1'b0;
      rcv_end_q2  <= 1'b0;
      rcv_pass_q1 <= 1'b0;
      rcv_pass_q2 <= 1'b0;
    end else begin
      rcv_pay_q1  <= prs_pay_valid;
      rcv_pay_q2  <= rcv_pay_q1;
      rcv_end_q1  <= prs_end_valid;
      rcv_end_q2  <= rcv_end_q1;
      rcv_pass_q1 <= prs_end_valid && prs_end_pass;
      rcv_pass_q2 <= rcv_pass_q1;
    end
  end

  always @(posedge clk) begin
    rcv_pay_data_q1 <= prs_pay_data;
    rcv_pay_data_q2 <= rcv_pay_data_q1;
  end

  reg [SKIP_W-1:0] rcv_skip;
  reg [1:0] rcv_shift;
  reg [LEN_W-1:0] rcv_left;
  reg rcv_have_prev;
  reg [WORD_W-1:8] rcv_prev;
  reg rcv_half;
  reg [WORD_W-1:0] rcv_low;
  reg [ROW_CTR_W-1:0] rcv_row_ctr;
  reg [ROW_AW-1:0] rcv_row_base;
  reg [ROW_AW-1:0] rcv_row_mask;
  reg rcv_wp_valid;
  reg [ROW_W-1:0] rcv_wp_data;
  reg [ROW_AW-1:0] rcv_wp_addr;
  reg [1:0] rcv_cm_state;

  // Connection closed during the segment
  //
  // A segment whose connection is CLOSED in any cycle after its header is not committed.
  // The host may rewrite a CLOSED connection's regions, and a descriptor placed with the
  // old ones would be read at the new ones, at a word never written.
  reg rcv_closed_seen;
  wire closed_now = con_state[rcv_ev_conn*AMB_OE_STATE_W+:AMB_OE_STATE_W] == AMB_OE_ST_CLOSED;
  wire seg_closed = rcv_closed_seen || closed_now;
  wire [LEN_W-1:0] taken_end = seg_closed ? {LEN_W{1'b0}} : rcv_taken_d3;
  wire fin_end = rcv_fin_d3 && !seg_closed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_closed_seen <= 1'b0;
    end else if (rcv_hdr_d1) begin
      rcv_closed_seen <= closed_now;
    end else begin
      rcv_closed_seen <= seg_closed;
    end
  end

  wire commit_now = rcv_end_q2 && rcv_pass_q2 && (taken_end != {LEN_W{1'b0}} || fin_end);
  wire pay_word = rcv_pay_q2 && (rcv_skip == {SKIP_W{1'b0}});
  wire flush_word = rcv_end_q2 && (rcv_shift != 2'd0) && rcv_have_prev;
  wire [WORD_W-1:0] stream_next = flush_word ? {WORD_W{1'b0}} : rcv_pay_data_q2;
  reg [WORD_W-1:0] stream_word;

  always @* begin
    case (rcv_shift)
      2'd1: stream_word = {stream_next[7:0], rcv_prev[31:8]};
      2'd2: stream_word = {stream_next[15:0], rcv_prev[31:16]};
      2'd3: stream_word = {stream_next[23:0], rcv_prev[31:24]};
      default: stream_word = stream_next;
    endcase
  end

  wire out_valid = (rcv_left != {LEN_W{1'b0}}) &&
      (flush_word || (pay_word && ((rcv_shift == 2'd0) || rcv_have_prev)));
  wire [LEN_W-1:0] out_bytes = (rcv_left > 11'd4) ? 11'd4 : rcv_left;
  wire [ROW_AW-1:0] row_addr = rcv_row_base | (rcv_row_ctr[ROW_AW-1:0] & rcv_row_mask);
  wire row_done = out_valid && rcv_half;
  wire row_partial = (rcv_cm_state == CM_FLUSH) && rcv_half;
  wire wp_write = !rcv_phase && rcv_wp_valid;
  wire desc_write = !rcv_phase && (rcv_cm_state == CM_DESC);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_skip <= {SKIP_W{1'b0}};
      rcv_shift <= 2'd0;
      rcv_left <= {LEN_W{1'b0}};
      rcv_have_prev <= 1'b0;
      rcv_half <= 1'b0;
      rcv_row_ctr <= {ROW_CTR_W{1'b0}};
      rcv_wp_valid <= 1'b0;
      rcv_cm_state <= CM_IDLE;
    end else begin
      if (rcv_hdr_d2) begin
        rcv_skip <= rcv_off_d2[LEN_W-1:2];
        rcv_shift <= rcv_off_d2[1:0];
        rcv_left <= seg_closed ? {LEN_W{1'b0}} : dec_taken;
        rcv_have_prev <= 1'b0;
        rcv_half <= 1'b0;
        rcv_row_ctr <= rcv_row_ctr_d1;
      end else begin
        if (rcv_pay_q2 && (rcv_skip != {SKIP_W{1'b0}})) begin
          rcv_skip <= rcv_skip - 1'b1;
        end
        if (pay_word) begin
          rcv_have_prev <= 1'b1;
        end
        if (seg_closed) begin
          rcv_left <= {LEN_W{1'b0}};
        end else if (out_valid) begin
          rcv_left <= rcv_left - out_bytes;
        end
        if (out_valid) begin
          rcv_half <= !rcv_half;
        end
        if (row_done || row_partial) begin
          rcv_row_ctr <= rcv_row_ctr + 1'b1;
        end
        if (row_partial) begin
          rcv_half <= 1'b0;
        end
      end

      if (row_done || row_partial) begin
        rcv_wp_valid <= 1'b1;
      end else if (wp_write) begin
        rcv_wp_valid <= 1'b0;
      end

      case (rcv_cm_state)
        CM_IDLE: begin
          if (commit_now) begin
            rcv_cm_state <= CM_FLUSH;
          end
        end
        CM_FLUSH: rcv_cm_state <= CM_DESC;
        default: begin
          if (desc_write) begin
            rcv_cm_state <= CM_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (rcv_hdr_d2) begin
      rcv_row_base <= rcv_row_base_d2;
      rcv_row_mask <= rcv_row_mask_d2;
    end
    if (pay_word) begin
      rcv_prev <= rcv_pay_data_q2[WORD_W-1:8];
    end
    if (out_valid && !rcv_half) begin
      rcv_low <= stream_word;
    end
    if (row_done) begin
      rcv_wp_data <= {stream_word, rcv_low};
      rcv_wp_addr <= row_addr;
    end else if (row_partial) begin
      rcv_wp_data <= {{WORD_W{1'b0}}, rcv_low};
      rcv_wp_addr <= row_addr;
    end
  end

  // Events, ring tails and the RAMs

  // Tails of the segment's connection, moved by one shared adder each
  wire [ROW_CTR_W-1:0] row_tail_next = rcv_row_tail[rcv_ev_conn*ROW_CTR_W+:ROW_CTR_W] +
      {{(ROW_CTR_W - ROWS_W) {1'b0}}, rcv_rows_d3};
  wire [SEG_CTR_W-1:0] seg_res_next = rcv_seg_res[rcv_ev_conn*SEG_CTR_W+:SEG_CTR_W] + 1'b1;
  wire [SEG_CTR_W-1:0] seg_tail_next = rcv_seg_tail[rcv_ev_conn*SEG_CTR_W+:SEG_CTR_W] + 1'b1;
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_ev_valid <= 1'b0;
      rcv_ev_taken <= {LEN_W{1'b0}};
      rcv_ev_data <= DATA_NONE;
      rcv_ev_fin <= 1'b0;
      rcv_ev_drop <= 1'b0;
      rcv_ev_segments <= 1'b0;
      rcv_ev_out_of_order <= 1'b0;
      rcv_ev_duplicate <= 1'b0;
      rcv_row_tail <= {(CONNS * ROW_CTR_W) {1'b0}};
      rcv_seg_res <= {(CONNS * SEG_CTR_W) {1'b0}};
      rcv_seg_tail <= {(CONNS * SEG_CTR_W) {1'b0}};
    end else begin
      rcv_ev_valid <= rcv_end_q2 && rcv_pass_q2;
      rcv_ev_segments <= rcv_end_q2 && rcv_pass_q2 && (taken_end != {LEN_W{1'b0}});
      rcv_ev_out_of_order <= rcv_end_q2 && rcv_pass_q2 && (rcv_data_d3 == DATA_AFTER);
      rcv_ev_duplicate <= rcv_end_q2 && rcv_pass_q2 && (rcv_data_d3 == DATA_OLD);
      if (rcv_end_q2) begin
        rcv_ev_taken <= taken_end;
        rcv_ev_data  <= rcv_data_d3;
        rcv_ev_fin   <= fin_end;
        rcv_ev_drop  <= rcv_drop_d3;
      end
      for (slot = 0; slot < CONNS; slot = slot + 1) begin
        if (rcv_ev_conn == slot[AMB_OE_CONN_W-1:0]) begin
          if (commit_now) begin
            rcv_row_tail[slot*ROW_CTR_W+:ROW_CTR_W] <= row_tail_next;
            rcv_seg_res[slot*SEG_CTR_W+:SEG_CTR_W]  <= seg_res_next;
          end
          if (desc_write) begin
            rcv_seg_tail[slot*SEG_CTR_W+:SEG_CTR_W] <= seg_tail_next;
          end
        end
      end
    end
  end

  // A segment from its header to its descriptor write, so that the delivery unit does not
  // call the connection idle before the descriptor is published
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_seg_busy <= 1'b0;
    end else if (prs_hdr_valid) begin
      rcv_seg_busy <= 1'b1;
    end else if ((rcv_end_q2 && !commit_now) || desc_write) begin
      rcv_seg_busy <= 1'b0;
    end
  end

  // Segment descriptor of the commit in progress
  reg [DESC_W-1:0] rcv_desc;
  reg [SEG_AW-1:0] rcv_desc_idx;

  always @(posedge clk) begin
    if (commit_now) begin
      rcv_desc <= {fin_end, taken_end, rcv_row_first_d2};
      rcv_desc_idx <= rcv_seg_idx_d2;
    end
  end

  amb_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(AMB_OE_RXB_ROWS),
      .AW(ROW_AW)
  ) u_rxb (
      .clk(clk),
      .ram_en(rcv_phase ? dlv_rxb_rd_en : rcv_wp_valid),
      .ram_we(wp_write),
      .ram_addr(rcv_phase ? dlv_rxb_rd_row : rcv_wp_addr),
      .ram_wdata(rcv_wp_data),
      .ram_rdata(rcv_rxb_rdata)
  );

  amb_ram_sp #(
      .WIDTH(DESC_W),
      .DEPTH(AMB_OE_RSEG),
      .AW(SEG_AW)
  ) u_rseg (
      .clk(clk),
      .ram_en(rcv_phase ? dlv_rseg_rd_en : desc_write),
      .ram_we(desc_write),
      .ram_addr(rcv_phase ? dlv_rseg_rd_idx : rcv_desc_idx),
      .ram_wdata(rcv_desc),
      .ram_rdata(rcv_rseg_rdata)
  );

  // Receive windows
  //
  // A window is one register behind the ring tails, so it counts a committed segment from
  // the cycle after the segment's event. That is also the first cycle in which the
  // connection unit shows the new RCV.NXT and the owed acknowledgement, so a stage added
  // here would let a frame carry the acknowledgement with the old window.

  reg [CONNS-1:0] rcv_below;
  reg [CONNS-1:0] rcv_open_pend;
  reg [CONNS-1:0] full_next;
  reg [CONNS*WND_W-1:0] wnd_next;
  reg [CONNS-1:0] below_now;
  reg [CONNS-1:0] open_new;
  reg [INIT_W-1:0] rcv_init_count;

  integer conn;
  reg [ROW_CTR_W-1:0] size_rows;
  reg [ROW_CTR_W-1:0] used_rows;
  reg [SEG_CTR_W-1:0] size_segs;
  reg [SEG_CTR_W-1:0] used_segs;
  reg [ROW_CTR_W-1:0] free_rows;
  reg [BYTES_W-1:0] free_bytes;
  reg [BYTES_W-1:0] half_bytes;
  reg [WND_W-1:0] wnd_now;
  reg [WND_W-1:0] wnd_sent;
  reg [BYTES_W-1:0] wnd_wide;
  reg [LIMIT_W-1:0] limit;
  reg [AMB_OE_STATE_W-1:0] state;

  always @* begin
    for (conn = 0; conn < CONNS; conn = conn + 1) begin
      size_rows = {1'b0, row_mask(or_rxb_log2[conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W])} + 1'b1;
      used_rows = rcv_row_tail[conn*ROW_CTR_W+:ROW_CTR_W] - dlv_row_head[conn*ROW_CTR_W+:ROW_CTR_W];
      size_segs = {1'b0, seg_mask(or_rseg_log2[conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W])} + 1'b1;
      used_segs = rcv_seg_res[conn*SEG_CTR_W+:SEG_CTR_W] - dlv_seg_head[conn*SEG_CTR_W+:SEG_CTR_W];
      free_rows = size_rows - used_rows;
      full_next[conn] = used_segs >= size_segs;
      free_bytes = {BYTES_W{1'b0}};
      free_bytes[ROW_CTR_W+2:0] = {free_rows, 3'b000};

      if (full_next[conn]) begin
        wnd_now = {WND_W{1'b0}};
      end else if (free_bytes[BYTES_W-1:WND_W] != {(BYTES_W - WND_W) {1'b0}}) begin
        wnd_now = WND_MAX;
      end else begin
        wnd_now = free_bytes[WND_W-1:0];
      end
      wnd_next[conn*WND_W+:WND_W] = wnd_now;

      // The update threshold is the smaller of the send limit and half the region's bytes.
      // We compare with both rather than with their minimum, to keep a mux off this path.
      wnd_sent = rcv_wnd[conn*WND_W+:WND_W];
      wnd_wide = {BYTES_W{1'b0}};
      wnd_wide[WND_W-1:0] = wnd_sent;
      half_bytes = {BYTES_W{1'b0}};
      half_bytes[ROW_CTR_W+1:0] = {size_rows, 2'b00};
      limit = con_send_limit[conn*LIMIT_W+:LIMIT_W];
      state = con_state[conn*AMB_OE_STATE_W+:AMB_OE_STATE_W];
      below_now[conn] = (wnd_sent < {{(WND_W - LIMIT_W) {1'b0}}, limit}) &&
          (wnd_wide < half_bytes);
      open_new[conn] = (state != AMB_OE_ST_CLOSED) && (state != AMB_OE_ST_SYN_SENT) &&
          rcv_below[conn] && !below_now[conn];
    end
  end

  wire [AMB_OE_CONN_W-1:0] open_conn = lowest_conn(rcv_open_pend);
  wire [CONNS-1:0] open_clear = {{(CONNS - 1) {1'b0}}, |rcv_open_pend} << open_conn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_seg_full <= {CONNS{1'b1}};
      rcv_wnd <= {(CONNS * WND_W) {1'b0}};
      rcv_below <= {CONNS{1'b0}};
      rcv_open_pend <= {CONNS{1'b0}};
      rcv_wnd_open <= 1'b0;
      rcv_wnd_open_conn <= {AMB_OE_CONN_W{1'b0}};
      rcv_init_count <= {INIT_W{1'b0}};
      rcv_init_done <= 1'b0;
    end else begin
      rcv_seg_full <= full_next;
      rcv_wnd <= wnd_next;
      rcv_below <= below_now;
      rcv_open_pend <= (rcv_open_pend & ~open_clear) | open_new;
      rcv_wnd_open <= |rcv_open_pend;
      rcv_wnd_open_conn <= open_conn;

      // Ready once the windows have settled after reset
      if (!rcv_init_done) begin
        rcv_init_count <= rcv_init_count + 1'b1;
        rcv_init_done  <= &rcv_init_count;
      end
    end
  end

endmodule
