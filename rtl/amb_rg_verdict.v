// Frame verdicts of the risk gate, one per lane-0 /S/ and in arrival order.
// Frame records from extraction wait in a short queue, and check results collect in one
// slot per frame tag. We form a frame's verdict in the first cycle in which its record and
// all of its results are there, using the result that arrives in that cycle as well, and
// register the action, the commit or discard, the tokens, the reject port and the events.
// The TCP sequence state of every session lives here, so a verdict and a host sequence
// command are ordered against each other by construction.
module amb_rg_verdict (
    clk,
    rst_n,
    rxm_frame_start,
    rr_now,
    rr_default_pass,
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
    rc_res_valid,
    rc_res_msg,
    rc_res_frame,
    rc_res_msg_index,
    rc_res_class,
    rc_res_hit,
    rc_res_index,
    rc_res_order_reason,
    rc_res_cumul_reason,
    rd_late,
    rv_dl_valid,
    rv_dl_action,
    rv_commit_valid,
    rv_commit_pass,
    rv_commit_frame,
    rv_tok_valid,
    rv_tok_commit,
    rv_tok_session,
    rv_tok_count,
    rej_valid,
    rej_reason,
    rej_class,
    rej_msg_index,
    rej_msg_valid,
    rej_session,
    rej_session_valid,
    rej_instr,
    rej_instr_valid,
    rej_tcp,
    rej_seq,
    rej_ts,
    rv_ev_passed,
    rv_ev_default_pass,
    rv_ev_arp,
    rv_ev_retrans,
    rr_rv_req,
    rr_tbl_we,
    rr_tbl_table,
    rr_tbl_index,
    rr_tbl_wdata,
    rv_tbl_ack,
    rv_tbl_rdata
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  localparam integer FRQ_DEPTH = 8;
  localparam integer FRQ_AW = 3;
  localparam integer TSQ_DEPTH = 16;
  localparam integer TSQ_AW = 4;
  localparam integer SLOTS = 4;
  localparam integer SEQ_W = AMB_RG_TCP_SEQ_W;

  // Frame record fields, packed for the queue
  localparam integer FR_PL_LEN = 0;
  localparam integer FR_SEQ = FR_PL_LEN + AMB_RG_PL_OFF_W;
  localparam integer FR_FIN = FR_SEQ + SEQ_W;
  localparam integer FR_RST = FR_FIN + 1;
  localparam integer FR_SYN = FR_RST + 1;
  localparam integer FR_TCP = FR_SYN + 1;
  localparam integer FR_SESSION = FR_TCP + 1;
  localparam integer FR_ARP = FR_SESSION + AMB_RG_SESSION_AW;
  localparam integer FR_CHECKED_FRAME = FR_ARP + 1;
  localparam integer FR_CHECKED = FR_CHECKED_FRAME + 1;
  localparam integer FR_CLASS = FR_CHECKED + AMB_RG_CHECKED_W;
  localparam integer FR_MSG_VALID = FR_CLASS + AMB_RG_CLASS_W;
  localparam integer FR_MSG_INDEX = FR_MSG_VALID + 1;
  localparam integer FR_REASON = FR_MSG_INDEX + AMB_RG_MSG_INDEX_W;
  localparam integer FR_INBOUND = FR_REASON + AMB_RG_REASON_W;
  localparam integer FR_FRAME = FR_INBOUND + AMB_RG_INB_W;
  localparam integer FR_W = FR_FRAME + AMB_RG_FRAME_TAG_W;

  // Failing message record of a result slot
  localparam integer FAIL_REASON = 0;
  localparam integer FAIL_INSTR = FAIL_REASON + AMB_RG_REASON_W;
  localparam integer FAIL_HIT = FAIL_INSTR + AMB_RG_INSTR_AW;
  localparam integer FAIL_CLASS = FAIL_HIT + 1;
  localparam integer FAIL_INDEX = FAIL_CLASS + AMB_RG_CLASS_W;
  localparam integer FAIL_W = FAIL_INDEX + AMB_RG_MSG_INDEX_W;
  localparam integer FAIL_COMMON_W = AMB_RG_CLASS_W + 1 + AMB_RG_INSTR_AW;

  input wire clk;
  input wire rst_n;

  input wire rxm_frame_start;
  input wire [AMB_TS_W-1:0] rr_now;
  input wire rr_default_pass;

  input wire rx_fr_valid;
  input wire [AMB_RG_FRAME_TAG_W-1:0] rx_fr_frame;
  input wire [AMB_RG_INB_W-1:0] rx_fr_inbound;
  input wire [AMB_RG_REASON_W-1:0] rx_fr_reason;
  input wire [AMB_RG_MSG_INDEX_W-1:0] rx_fr_msg_index;
  input wire rx_fr_msg_valid;
  input wire [AMB_RG_CLASS_W-1:0] rx_fr_class;
  input wire [AMB_RG_CHECKED_W-1:0] rx_fr_checked;
  input wire rx_fr_checked_frame;
  input wire rx_fr_arp;
  input wire [AMB_RG_SESSION_AW-1:0] rx_fr_session;
  input wire rx_fr_tcp;
  input wire rx_fr_syn;
  input wire rx_fr_rst;
  input wire rx_fr_fin;
  input wire [SEQ_W-1:0] rx_fr_seq;
  input wire [AMB_RG_PL_OFF_W-1:0] rx_fr_pl_len;

  input wire rc_res_valid;
  // Results join their frame by tag, so the message number is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_MSGNUM_W-1:0] rc_res_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMB_RG_FRAME_TAG_W-1:0] rc_res_frame;
  input wire [AMB_RG_MSG_INDEX_W-1:0] rc_res_msg_index;
  input wire [AMB_RG_CLASS_W-1:0] rc_res_class;
  input wire rc_res_hit;
  input wire [AMB_RG_INSTR_AW-1:0] rc_res_index;
  input wire [AMB_RG_REASON_W-1:0] rc_res_order_reason;
  input wire [AMB_RG_REASON_W-1:0] rc_res_cumul_reason;

  input wire rd_late;

  output reg rv_dl_valid;
  output reg [AMB_RG_ACT_W-1:0] rv_dl_action;
  output reg rv_commit_valid;
  output reg rv_commit_pass;
  output reg [AMB_RG_FRAME_TAG_W-1:0] rv_commit_frame;
  output reg rv_tok_valid;
  output reg rv_tok_commit;
  output reg [AMB_RG_SESSION_AW-1:0] rv_tok_session;
  output reg [AMB_RG_CHECKED_W-1:0] rv_tok_count;

  output reg rej_valid;
  output reg [AMB_RG_REASON_W-1:0] rej_reason;
  output reg [AMB_RG_CLASS_W-1:0] rej_class;
  output reg [AMB_RG_MSG_INDEX_W-1:0] rej_msg_index;
  output reg rej_msg_valid;
  output reg [AMB_RG_SESSION_AW-1:0] rej_session;
  output reg rej_session_valid;
  output reg [AMB_RG_INSTR_AW-1:0] rej_instr;
  output reg rej_instr_valid;
  output reg rej_tcp;
  output reg [SEQ_W-1:0] rej_seq;
  output reg [AMB_TS_W-1:0] rej_ts;

  output reg rv_ev_passed;
  output reg rv_ev_default_pass;
  output reg rv_ev_arp;
  output reg rv_ev_retrans;

  // Only TCP_SEQ commands raise rr_rv_req, and a session index fits in the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rr_rv_req;
  input wire rr_tbl_we;
  input wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  input wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  input wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg rv_tbl_ack;
  output wire [AMB_TBL_DATA_W-1:0] rv_tbl_rdata;

  wire rv_form;
  reg rv_late_q;

  // Frame record queue
  wire [FR_W-1:0] rv_fr_in = {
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
    rx_fr_pl_len
  };

  wire [FR_W-1:0] rv_frq_head;
  wire rv_frq_empty;
  // Count and full flag for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire rv_frq_full;
  wire [FRQ_AW:0] rv_frq_count_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire rv_head_valid = !rv_frq_empty || rx_fr_valid;
  wire [FR_W-1:0] rv_head = rv_frq_empty ? rv_fr_in : rv_frq_head;
  wire rv_frq_push = rx_fr_valid && !(rv_frq_empty && rv_form);
  wire rv_frq_pop = rv_form && !rv_frq_empty;

  // A record that forms its verdict on arrival bypasses the queue
  amb_fifo #(
      .WIDTH(FR_W),
      .DEPTH(FRQ_DEPTH),
      .AW(FRQ_AW)
  ) u_frq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(rv_frq_push),
      .fifo_wdata(rv_fr_in),
      .fifo_pop(rv_frq_pop),
      .fifo_rdata(rv_frq_head),
      .fifo_empty(rv_frq_empty),
      .fifo_full(rv_frq_full),
      .fifo_count(rv_frq_count_q)
  );

  // Head record fields
  wire [AMB_RG_FRAME_TAG_W-1:0] rv_h_frame = rv_head[FR_FRAME+:AMB_RG_FRAME_TAG_W];
  wire [AMB_RG_INB_W-1:0] rv_h_inbound = rv_head[FR_INBOUND+:AMB_RG_INB_W];
  wire [AMB_RG_REASON_W-1:0] rv_h_reason = rv_head[FR_REASON+:AMB_RG_REASON_W];
  wire [AMB_RG_MSG_INDEX_W-1:0] rv_h_msg_index = rv_head[FR_MSG_INDEX+:AMB_RG_MSG_INDEX_W];
  wire rv_h_msg_valid = rv_head[FR_MSG_VALID];
  wire [AMB_RG_CLASS_W-1:0] rv_h_class = rv_head[FR_CLASS+:AMB_RG_CLASS_W];
  wire [AMB_RG_CHECKED_W-1:0] rv_h_checked = rv_head[FR_CHECKED+:AMB_RG_CHECKED_W];
  wire rv_h_checked_frame = rv_head[FR_CHECKED_FRAME];
  wire rv_h_arp = rv_head[FR_ARP];
  wire [AMB_RG_SESSION_AW-1:0] rv_h_session = rv_head[FR_SESSION+:AMB_RG_SESSION_AW];
  wire rv_h_tcp = rv_head[FR_TCP];
  wire rv_h_syn = rv_head[FR_SYN];
  wire rv_h_rst = rv_head[FR_RST];
  wire rv_h_fin = rv_head[FR_FIN];
  wire [SEQ_W-1:0] rv_h_seq = rv_head[FR_SEQ+:SEQ_W];
  wire [AMB_RG_PL_OFF_W-1:0] rv_h_pl_len = rv_head[FR_PL_LEN+:AMB_RG_PL_OFF_W];

  // Incoming result
  wire rv_res_order_fail = (rc_res_order_reason != AMB_RG_RSN_NONE);
  wire rv_res_any_fail = rv_res_order_fail || (rc_res_cumul_reason != AMB_RG_RSN_NONE);
  wire [AMB_RG_REASON_W-1:0] rv_res_any_reason = rv_res_order_fail ? rc_res_order_reason :
      rc_res_cumul_reason;
  wire [FAIL_COMMON_W-1:0] rv_res_common = {rc_res_class, rc_res_hit, rc_res_index};
  wire [FAIL_W-1:0] rv_res_order_rec = {rc_res_msg_index, rv_res_common, rc_res_order_reason};
  wire [FAIL_W-1:0] rv_res_any_rec = {rc_res_msg_index, rv_res_common, rv_res_any_reason};

  // Result slots, one per frame tag. Results come in message order, so the first failing
  // result of a frame is the one with the lowest index. We keep the first failing result
  // on per-order checks alone and on both kinds, because only the verdict knows whether
  // the frame is a retransmission, whose cumulative results are ignored.
  reg [AMB_RG_CHECKED_W-1:0] rv_slot_count_q[0:SLOTS-1];
  reg rv_slot_order_valid_q[0:SLOTS-1];
  reg [FAIL_W-1:0] rv_slot_order_q[0:SLOTS-1];
  reg rv_slot_any_valid_q[0:SLOTS-1];
  reg [FAIL_W-1:0] rv_slot_any_q[0:SLOTS-1];
  reg [FAIL_W-1:0] rv_slot_last_q[0:SLOTS-1];

  wire [AMB_RG_CHECKED_W-1:0] rv_slot_count_d[0:SLOTS-1];
  wire rv_slot_order_valid_d[0:SLOTS-1];
  wire [FAIL_W-1:0] rv_slot_order_d[0:SLOTS-1];
  wire rv_slot_any_valid_d[0:SLOTS-1];
  wire [FAIL_W-1:0] rv_slot_any_d[0:SLOTS-1];
  wire [FAIL_W-1:0] rv_slot_last_d[0:SLOTS-1];

  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : g_slot
      wire here = rc_res_valid && (rc_res_frame == slot_g[AMB_RG_FRAME_TAG_W-1:0]);
      wire clear = rv_form && (rv_h_frame == slot_g[AMB_RG_FRAME_TAG_W-1:0]);

      assign rv_slot_count_d[slot_g] = rv_slot_count_q[slot_g] +
          {{(AMB_RG_CHECKED_W - 1) {1'b0}}, here};
      assign rv_slot_order_valid_d[slot_g] = rv_slot_order_valid_q[slot_g] ||
          (here && rv_res_order_fail);
      assign rv_slot_order_d[slot_g] = (here && !rv_slot_order_valid_q[slot_g]) ?
          rv_res_order_rec : rv_slot_order_q[slot_g];
      assign rv_slot_any_valid_d[slot_g] = rv_slot_any_valid_q[slot_g] || (here && rv_res_any_fail);
      assign rv_slot_any_d[slot_g] = (here && !rv_slot_any_valid_q[slot_g]) ?
          rv_res_any_rec : rv_slot_any_q[slot_g];
      assign rv_slot_last_d[slot_g] = here ? rv_res_any_rec : rv_slot_last_q[slot_g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rv_slot_count_q[slot_g] <= {AMB_RG_CHECKED_W{1'b0}};
          rv_slot_order_valid_q[slot_g] <= 1'b0;
          rv_slot_any_valid_q[slot_g] <= 1'b0;
        end else if (clear) begin
          rv_slot_count_q[slot_g] <= {AMB_RG_CHECKED_W{1'b0}};
          rv_slot_order_valid_q[slot_g] <= 1'b0;
          rv_slot_any_valid_q[slot_g] <= 1'b0;
        end else begin
          rv_slot_count_q[slot_g] <= rv_slot_count_d[slot_g];
          rv_slot_order_valid_q[slot_g] <= rv_slot_order_valid_d[slot_g];
          rv_slot_any_valid_q[slot_g] <= rv_slot_any_valid_d[slot_g];
        end
      end

      always @(posedge clk) begin
        rv_slot_order_q[slot_g] <= rv_slot_order_d[slot_g];
        rv_slot_any_q[slot_g]   <= rv_slot_any_d[slot_g];
        rv_slot_last_q[slot_g]  <= rv_slot_last_d[slot_g];
      end
    end
  endgenerate

  // Head slot, including a result in this cycle
  wire [AMB_RG_CHECKED_W-1:0] rv_hs_count = rv_slot_count_d[rv_h_frame];
  wire rv_hs_order_valid = rv_slot_order_valid_d[rv_h_frame];
  wire [FAIL_W-1:0] rv_hs_order = rv_slot_order_d[rv_h_frame];
  wire rv_hs_any_valid = rv_slot_any_valid_d[rv_h_frame];
  wire [FAIL_W-1:0] rv_hs_any = rv_slot_any_d[rv_h_frame];
  wire [FAIL_W-1:0] rv_hs_last = rv_slot_last_d[rv_h_frame];

  assign rv_form = rv_head_valid && (rv_hs_count == rv_h_checked);

  // TCP sequence state
  reg [SEQ_W-1:0] rv_expected_q[0:AMB_RG_SESSIONS-1];
  reg [AMB_RG_SESSIONS-1:0] rv_expected_valid_q;

  wire [SEQ_W-1:0] rv_h_expected = rv_expected_q[rv_h_session];
  wire rv_h_expected_valid = rv_expected_valid_q[rv_h_session];
  wire [SEQ_W-1:0] rv_h_pl_len_ext = {{(SEQ_W - AMB_RG_PL_OFF_W) {1'b0}}, rv_h_pl_len};

  wire rv_has_payload = (rv_h_pl_len != {AMB_RG_PL_OFF_W{1'b0}});
  wire rv_seq_data = rv_h_tcp && rv_has_payload && !rv_h_syn;
  wire [SEQ_W-1:0] rv_seq_behind = rv_h_expected - rv_h_seq - rv_h_pl_len_ext;
  wire rv_seq_match = (rv_h_seq == rv_h_expected);
  wire rv_syn_payload = rv_h_tcp && rv_has_payload && rv_h_syn;
  wire rv_seq_new = rv_seq_data && rv_h_expected_valid && rv_seq_match;
  wire rv_seq_retrans = rv_seq_data && rv_h_expected_valid && !rv_seq_match &&
      !rv_seq_behind[SEQ_W-1];
  wire rv_seq_bad = rv_seq_data && !rv_seq_new && !rv_seq_retrans;

  // Frame reasons, lowest code first
  reg [AMB_RG_REASON_W-1:0] rv_inbound_reason;

  always @(*) begin
    case (rv_h_inbound)
      AMB_RG_INB_PREAMBLE: rv_inbound_reason = AMB_RG_RSN_PREAMBLE;
      AMB_RG_INB_INIT: rv_inbound_reason = AMB_RG_RSN_INIT;
      AMB_RG_INB_OVERSIZE: rv_inbound_reason = AMB_RG_RSN_MAX_FRAME;
      AMB_RG_INB_RUNT: rv_inbound_reason = AMB_RG_RSN_RUNT;
      default: rv_inbound_reason = AMB_RG_RSN_NONE;
    endcase
  end

  wire rv_abort = (rv_h_inbound == AMB_RG_INB_ABORT);
  wire rv_fcs_bad = (rv_h_inbound == AMB_RG_INB_FCS);
  wire rv_parse_fail = !rv_h_msg_valid && (rv_h_reason != AMB_RG_RSN_NONE);
  wire rv_default_fail = !rv_h_checked_frame && !rv_h_arp && !rr_default_pass;

  reg [AMB_RG_REASON_W-1:0] rv_frame_reason;

  always @(*) begin
    if (rv_inbound_reason != AMB_RG_RSN_NONE) begin
      rv_frame_reason = rv_inbound_reason;
    end else if (rv_parse_fail) begin
      rv_frame_reason = rv_h_reason;
    end else if (rv_default_fail) begin
      rv_frame_reason = AMB_RG_RSN_DEFAULT;
    end else if (rv_syn_payload) begin
      rv_frame_reason = AMB_RG_RSN_SYN_PAYLOAD;
    end else if (rv_seq_bad) begin
      rv_frame_reason = AMB_RG_RSN_SEQUENCE;
    end else begin
      rv_frame_reason = AMB_RG_RSN_NONE;
    end
  end

  // Message reason, lowest index first. A message reason from extraction (FRAMING, CAP,
  // BLOCK, UNKNOWN_TYPE) has a lower code than any check reason, so it also wins at the
  // same index. Its instrument comes from the frame's last result when that result is
  // the same message, which happens only for a message cut short after its key left.
  wire rv_check_fail_valid = rv_seq_retrans ? rv_hs_order_valid : rv_hs_any_valid;
  wire [FAIL_W-1:0] rv_check_fail = rv_seq_retrans ? rv_hs_order : rv_hs_any;
  wire [AMB_RG_MSG_INDEX_W-1:0] rv_check_fail_index = rv_check_fail[FAIL_INDEX+:AMB_RG_MSG_INDEX_W];
  wire rv_extract_fail = rv_h_msg_valid && (rv_h_reason != AMB_RG_RSN_NONE);
  wire rv_use_extract = rv_extract_fail &&
      (!rv_check_fail_valid || (rv_h_msg_index <= rv_check_fail_index));
  wire rv_last_same = (rv_hs_count != {AMB_RG_CHECKED_W{1'b0}}) &&
      (rv_hs_last[FAIL_INDEX+:AMB_RG_MSG_INDEX_W] == rv_h_msg_index);
  wire rv_msg_fail = rv_extract_fail || rv_check_fail_valid;

  wire [AMB_RG_REASON_W-1:0] rv_msg_reason = rv_use_extract ? rv_h_reason :
      rv_check_fail[FAIL_REASON+:AMB_RG_REASON_W];
  wire [AMB_RG_MSG_INDEX_W-1:0] rv_msg_index = rv_use_extract ? rv_h_msg_index :
      rv_check_fail_index;
  wire [AMB_RG_CLASS_W-1:0] rv_msg_class = rv_use_extract ? rv_h_class :
      rv_check_fail[FAIL_CLASS+:AMB_RG_CLASS_W];
  wire rv_msg_hit = rv_use_extract ? (rv_last_same && rv_hs_last[FAIL_HIT]) :
      rv_check_fail[FAIL_HIT];
  wire [AMB_RG_INSTR_AW-1:0] rv_msg_instr = rv_use_extract ?
      rv_hs_last[FAIL_INSTR+:AMB_RG_INSTR_AW] : rv_check_fail[FAIL_INSTR+:AMB_RG_INSTR_AW];

  // Outcome
  wire rv_late = rv_late_q || rd_late;
  wire rv_frame_fail = (rv_frame_reason != AMB_RG_RSN_NONE);
  wire rv_clean = !rv_abort && !rv_frame_fail && !rv_msg_fail;
  wire rv_late_fail = rv_clean && !rv_fcs_bad && rv_late;
  wire rv_reject = !rv_abort && (rv_frame_fail || rv_msg_fail || rv_late_fail);
  wire rv_passed = rv_clean && !rv_fcs_bad && !rv_late;
  wire rv_commit = rv_passed && !rv_seq_retrans;
  wire rv_msg_reported = !rv_frame_fail && rv_msg_fail;

  reg [AMB_RG_REASON_W-1:0] rv_reason;

  always @(*) begin
    if (rv_frame_fail) begin
      rv_reason = rv_frame_reason;
    end else if (rv_msg_fail) begin
      rv_reason = rv_msg_reason;
    end else begin
      rv_reason = AMB_RG_RSN_LATE;
    end
  end

  reg [AMB_RG_ACT_W-1:0] rv_action;

  always @(*) begin
    if (rv_abort) begin
      rv_action = AMB_RG_ACT_ABORT;
    end else if (rv_reject) begin
      rv_action = AMB_RG_ACT_POISON;
    end else begin
      rv_action = AMB_RG_ACT_PASS;
    end
  end

  // Late flag for the next verdict
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_late_q <= 1'b0;
    end else begin
      rv_late_q <= rv_late && !rv_form;
    end
  end

  // /S/ timestamps. The start pulse comes the cycle after /S/ was on the pins, so we push
  // the counter value of the cycle before.
  reg [AMB_TS_W-1:0] rv_now_prev_q;
  wire [AMB_TS_W-1:0] rv_ts_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rv_tsq_empty;
  wire rv_tsq_full;
  wire [TSQ_AW:0] rv_tsq_count_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rv_now_prev_q <= rr_now;
  end

  amb_fifo #(
      .WIDTH(AMB_TS_W),
      .DEPTH(TSQ_DEPTH),
      .AW(TSQ_AW)
  ) u_tsq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(rxm_frame_start),
      .fifo_wdata(rv_now_prev_q),
      .fifo_pop(rv_form),
      .fifo_rdata(rv_ts_head),
      .fifo_empty(rv_tsq_empty),
      .fifo_full(rv_tsq_full),
      .fifo_count(rv_tsq_count_q)
  );

  // Verdict outputs
  wire rv_has_records = (rv_h_checked != {AMB_RG_CHECKED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_dl_valid <= 1'b0;
      rv_dl_action <= AMB_RG_ACT_PASS;
      rv_commit_valid <= 1'b0;
      rv_commit_pass <= 1'b0;
      rv_commit_frame <= {AMB_RG_FRAME_TAG_W{1'b0}};
      rv_tok_valid <= 1'b0;
      rv_tok_commit <= 1'b0;
      rv_tok_session <= {AMB_RG_SESSION_AW{1'b0}};
      rv_tok_count <= {AMB_RG_CHECKED_W{1'b0}};
      rv_ev_passed <= 1'b0;
      rv_ev_default_pass <= 1'b0;
      rv_ev_arp <= 1'b0;
      rv_ev_retrans <= 1'b0;
    end else begin
      rv_dl_valid <= rv_form;
      rv_dl_action <= rv_action;
      rv_commit_valid <= rv_form && rv_has_records;
      rv_commit_pass <= rv_commit;
      rv_commit_frame <= rv_h_frame;
      rv_tok_valid <= rv_form && rv_has_records;
      rv_tok_commit <= rv_commit;
      rv_tok_session <= rv_h_session;
      rv_tok_count <= rv_h_checked;
      rv_ev_passed <= rv_form && rv_passed && rv_h_checked_frame;
      rv_ev_default_pass <= rv_form && rv_passed && !rv_h_checked_frame && !rv_h_arp;
      rv_ev_arp <= rv_form && rv_passed && rv_h_arp;
      rv_ev_retrans <= rv_form && rv_passed && rv_seq_retrans;
    end
  end

  // Reject port, zero in every field that is not valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_valid <= 1'b0;
      rej_reason <= AMB_RG_RSN_NONE;
      rej_class <= {AMB_RG_CLASS_W{1'b0}};
      rej_msg_index <= {AMB_RG_MSG_INDEX_W{1'b0}};
      rej_msg_valid <= 1'b0;
      rej_session <= {AMB_RG_SESSION_AW{1'b0}};
      rej_session_valid <= 1'b0;
      rej_instr <= {AMB_RG_INSTR_AW{1'b0}};
      rej_instr_valid <= 1'b0;
      rej_tcp <= 1'b0;
      rej_seq <= {SEQ_W{1'b0}};
      rej_ts <= {AMB_TS_W{1'b0}};
    end else begin
      rej_valid <= rv_form && rv_reject;
      rej_reason <= {AMB_RG_REASON_W{rv_form && rv_reject}} & rv_reason;
      rej_msg_valid <= rv_form && rv_reject && rv_msg_reported;
      rej_msg_index <= {AMB_RG_MSG_INDEX_W{rv_form && rv_reject && rv_msg_reported}} & rv_msg_index;
      rej_class <= {AMB_RG_CLASS_W{rv_form && rv_reject && rv_msg_reported}} & rv_msg_class;
      rej_instr_valid <= rv_form && rv_reject && rv_msg_reported && rv_msg_hit;
      rej_instr <= {AMB_RG_INSTR_AW{rv_form && rv_reject && rv_msg_reported && rv_msg_hit}} &
          rv_msg_instr;
      rej_session_valid <= rv_form && rv_reject && rv_h_checked_frame;
      rej_session <= {AMB_RG_SESSION_AW{rv_form && rv_reject && rv_h_checked_frame}} & rv_h_session;
      rej_tcp <= rv_form && rv_reject && rv_h_tcp;
      rej_seq <= {SEQ_W{rv_form && rv_reject && rv_h_tcp}} & rv_h_seq;
      rej_ts <= {AMB_TS_W{rv_form && rv_reject}} & rv_ts_head;
    end
  end

  // Host sequence command, applied in a cycle that forms no verdict
  wire rv_host_go = rr_rv_req && !rv_tbl_ack && !rv_form;
  wire [AMB_RG_SESSION_AW-1:0] rv_host_session = rr_tbl_index[AMB_RG_SESSION_AW-1:0];
  reg [SEQ_W:0] rv_host_rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_tbl_ack <= 1'b0;
    end else begin
      rv_tbl_ack <= rv_host_go;
    end
  end

  always @(posedge clk) begin
    if (rv_host_go) begin
      rv_host_rdata_q <= {rv_expected_valid_q[rv_host_session], rv_expected_q[rv_host_session]};
    end
  end

  assign rv_tbl_rdata = {
    {(AMB_TBL_DATA_W - SEQ_W - 1) {1'b0}}, rv_host_rdata_q[SEQ_W], rv_host_rdata_q[SEQ_W-1:0]
  };

  // Sequence updates: a new segment moves E past its payload (and FIN), a passing SYN
  // without payload sets it from the ISN and a passing RST without payload clears it
  wire rv_tcp_pass = rv_form && rv_passed && rv_h_tcp;
  wire rv_seq_load = rv_tcp_pass && (rv_has_payload ? rv_seq_new : (rv_h_syn && !rv_h_rst));
  wire rv_seq_clear = rv_tcp_pass && !rv_has_payload && rv_h_rst;
  wire rv_seq_carry = rv_has_payload ? rv_h_fin : 1'b1;
  wire [SEQ_W-1:0] rv_seq_next = rv_h_seq + (rv_has_payload ? rv_h_pl_len_ext : {SEQ_W{1'b0}}) +
      {{(SEQ_W - 1) {1'b0}}, rv_seq_carry};

  integer session_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_expected_valid_q <= {AMB_RG_SESSIONS{1'b0}};
    end else begin
      for (session_i = 0; session_i < AMB_RG_SESSIONS; session_i = session_i + 1) begin
        if (rv_host_go && rr_tbl_we && (rv_host_session == session_i[AMB_RG_SESSION_AW-1:0])) begin
          rv_expected_valid_q[session_i] <= rr_tbl_wdata[AMB_RG_TCP_SEQ_VALID];
        end else if (rv_h_session == session_i[AMB_RG_SESSION_AW-1:0]) begin
          if (rv_seq_load) begin
            rv_expected_valid_q[session_i] <= 1'b1;
          end else if (rv_seq_clear) begin
            rv_expected_valid_q[session_i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (session_i = 0; session_i < AMB_RG_SESSIONS; session_i = session_i + 1) begin
        rv_expected_q[session_i] <= {SEQ_W{1'b0}};
      end
    end else begin
      for (session_i = 0; session_i < AMB_RG_SESSIONS; session_i = session_i + 1) begin
        if (rv_host_go && rr_tbl_we && (rv_host_session == session_i[AMB_RG_SESSION_AW-1:0])) begin
          rv_expected_q[session_i] <= rr_tbl_wdata[AMB_RG_TCP_SEQ_EXPECTED_LSB+:SEQ_W];
        end else if (rv_seq_load && (rv_h_session == session_i[AMB_RG_SESSION_AW-1:0])) begin
          rv_expected_q[session_i] <= rv_seq_next;
        end
      end
    end
  end

endmodule
