// Formal harness for amb_rg_verdict, bound into the unit
// We keep the frame bookkeeping that the specification implies beside the unit: the frames
// that have a record and no verdict, the results each frame tag has collected, the late
// flag and the TCP sequence state of one session picked by a free constant. From these we
// state when each verdict is formed and what it must be, and we follow one frame record and
// one /S/ timestamp, picked at random, through the queues to their verdict.
module amb_rg_verdict_fv (
    input wire clk,
    input wire rst_n,
    input wire rxm_frame_start,
    input wire [63:0] rr_now,
    input wire rr_default_pass,
    input wire rx_fr_valid,
    input wire [1:0] rx_fr_frame,
    input wire [2:0] rx_fr_inbound,
    input wire [4:0] rx_fr_reason,
    input wire [8:0] rx_fr_msg_index,
    input wire rx_fr_msg_valid,
    input wire [2:0] rx_fr_class,
    input wire [3:0] rx_fr_checked,
    input wire rx_fr_checked_frame,
    input wire rx_fr_arp,
    input wire [4:0] rx_fr_session,
    input wire rx_fr_tcp,
    input wire rx_fr_syn,
    input wire rx_fr_rst,
    input wire rx_fr_fin,
    input wire [31:0] rx_fr_seq,
    input wire [10:0] rx_fr_pl_len,
    input wire rc_res_valid,
    input wire [1:0] rc_res_frame,
    input wire [4:0] rc_res_order_reason,
    input wire [4:0] rc_res_cumul_reason,
    input wire rd_late,
    input wire rv_dl_valid,
    input wire [1:0] rv_dl_action,
    input wire rv_commit_valid,
    input wire rv_commit_pass,
    input wire [1:0] rv_commit_frame,
    input wire rv_tok_valid,
    input wire rv_tok_commit,
    input wire [4:0] rv_tok_session,
    input wire [3:0] rv_tok_count,
    input wire rej_valid,
    input wire [4:0] rej_reason,
    input wire rej_tcp,
    input wire [31:0] rej_seq,
    input wire [63:0] rej_ts,
    input wire rv_ev_passed,
    input wire rv_ev_retrans,
    input wire rr_rv_req,
    input wire rr_tbl_we,
    input wire [12:0] rr_tbl_index,
    input wire [511:0] rr_tbl_wdata,
    input wire rv_tbl_ack,
    input wire [511:0] rv_tbl_rdata,
    // Internal signals
    input wire rv_form,
    input wire rv_host_go,
    input wire rv_late_q,
    input wire [63:0] rv_now_prev_q,
    input wire [1:0] rv_h_frame,
    input wire [2:0] rv_h_inbound,
    input wire [4:0] rv_h_reason,
    input wire [8:0] rv_h_msg_index,
    input wire rv_h_msg_valid,
    input wire [2:0] rv_h_class,
    input wire [3:0] rv_h_checked,
    input wire rv_h_checked_frame,
    input wire rv_h_arp,
    input wire [4:0] rv_h_session,
    input wire rv_h_tcp,
    input wire rv_h_syn,
    input wire rv_h_rst,
    input wire rv_h_fin,
    input wire [31:0] rv_h_seq,
    input wire [10:0] rv_h_pl_len,
    input wire [31:0] rv_expected_q[0:31],
    input wire [31:0] rv_expected_valid_q,
    input wire [3:0] rv_slot_count_q[0:3],
    input wire rv_slot_order_valid_q[0:3],
    input wire rv_slot_any_valid_q[0:3],
    input wire [80:0] frq_mem[0:7],
    input wire [2:0] frq_rd_q,
    input wire [2:0] frq_wr_q,
    input wire [3:0] frq_count_q,
    input wire [63:0] tsq_mem[0:15],
    input wire [3:0] tsq_rd_q,
    input wire [3:0] tsq_wr_q,
    input wire [4:0] tsq_count_q
);

  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  // Frame record layout in the queue, as packed by the unit
  localparam integer FR_CHECKED = 54;
  localparam integer FR_FRAME = 79;

  // Frames with a record and no verdict, and frames started without a record, that the
  // environment allows
  localparam [3:0] OPEN_MAX = 4'd4;
  localparam [3:0] UNRECORDED_MAX = 4'd4;
  localparam [3:0] CHECKED_MAX = 4'd8;

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

  // The session whose sequence state we model, a free value that holds
  reg [4:0] fv_sess;

  always @(posedge clk) fv_sess <= fv_sess;

  // Picks of the followed record and timestamp, never driven and so free in every cycle
  (* anyseq *) reg fv_pick_rec;
  (* anyseq *) reg fv_pick_ts;

  // Frame counts
  // fv_open counts records without a verdict, fv_begun frames started without a verdict.
  // fv_form_tag is the tag of the next frame to get its verdict, fv_push_tag the tag of the
  // next record.
  reg [3:0] fv_open;
  reg [3:0] fv_begun;
  reg [1:0] fv_form_tag;
  reg [1:0] fv_push_tag;

  wire [3:0] fv_unrecorded = fv_begun - fv_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_open <= 4'd0;
      fv_begun <= 4'd0;
      fv_form_tag <= 2'd0;
      fv_push_tag <= 2'd0;
    end else begin
      fv_open <= fv_open + {3'd0, rx_fr_valid} - {3'd0, rv_form};
      fv_begun <= fv_begun + {3'd0, rxm_frame_start} - {3'd0, rv_form};
      if (rv_form) fv_form_tag <= fv_form_tag + 2'd1;
      if (rx_fr_valid) fv_push_tag <= fv_push_tag + 2'd1;
    end
  end

  // Results per frame tag
  reg [3:0] fv_res_count[0:3];
  reg fv_res_order[0:3];
  reg fv_res_cumul[0:3];
  reg fv_has_rec[0:3];
  reg [3:0] fv_rec_checked[0:3];

  wire [3:0] fv_res_count_d[0:3];
  wire fv_res_order_d[0:3];
  wire fv_res_cumul_d[0:3];
  wire [3:0] fv_res_limit[0:3];

  genvar tag_g;
  generate
    for (tag_g = 0; tag_g < 4; tag_g = tag_g + 1) begin : g_tag
      wire here = rc_res_valid && (rc_res_frame == tag_g);
      wire push = rx_fr_valid && (rx_fr_frame == tag_g);
      wire clear = rv_form && (fv_form_tag == tag_g);

      assign fv_res_count_d[tag_g] = fv_res_count[tag_g] + {3'd0, here};
      assign fv_res_order_d[tag_g] = fv_res_order[tag_g] ||
          (here && rc_res_order_reason != AMB_RG_RSN_NONE);
      assign fv_res_cumul_d[tag_g] = fv_res_cumul[tag_g] ||
          (here && rc_res_cumul_reason != AMB_RG_RSN_NONE);
      assign fv_res_limit[tag_g] = fv_has_rec[tag_g] ? fv_rec_checked[tag_g] : CHECKED_MAX;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fv_res_count[tag_g] <= 4'd0;
          fv_res_order[tag_g] <= 1'b0;
          fv_res_cumul[tag_g] <= 1'b0;
          fv_has_rec[tag_g] <= 1'b0;
        end else begin
          fv_res_count[tag_g] <= clear ? 4'd0 : fv_res_count_d[tag_g];
          fv_res_order[tag_g] <= !clear && fv_res_order_d[tag_g];
          fv_res_cumul[tag_g] <= !clear && fv_res_cumul_d[tag_g];
          fv_has_rec[tag_g] <= !clear && (push || fv_has_rec[tag_g]);
        end
      end

      always @(posedge clk) begin
        if (push) fv_rec_checked[tag_g] <= rx_fr_checked;
      end

      // Results come in message order, so a frame's results follow the record of the frame
      // before it. A result therefore belongs to a frame with a record and results still
      // missing, or to the frame whose record comes next.
      always @(*) begin
        if (fv_live && here) begin
          if (fv_has_rec[tag_g]) assume (fv_res_count[tag_g] < fv_rec_checked[tag_g]);
          else assume (fv_push_tag == tag_g && fv_res_count[tag_g] < CHECKED_MAX);
        end
      end
    end
  endgenerate

  // Environment
  always @(*) begin
    if (fv_live) begin
      if (rx_fr_valid) begin
        assume (rx_fr_frame == fv_push_tag);
        assume (rx_fr_checked <= CHECKED_MAX);
        assume (fv_res_count_d[rx_fr_frame] <= rx_fr_checked);
        assume (fv_open < OPEN_MAX);
        assume (fv_unrecorded != 4'd0);
        if (rx_fr_tcp) assume (rx_fr_checked_frame);
      end
      if (rxm_frame_start) assume (fv_unrecorded < UNRECORDED_MAX);
    end
  end

  // Host sequence commands
  // The registers hold a command until its ack and drop the request in the next cycle
  reg fv_req_s1;
  reg fv_ack_s1;
  reg fv_we_s1;
  reg [12:0] fv_index_s1;
  reg [32:0] fv_wdata_s1;

  always @(posedge clk) begin
    fv_req_s1 <= rr_rv_req;
    fv_ack_s1 <= rv_tbl_ack;
    fv_we_s1 <= rr_tbl_we;
    fv_index_s1 <= rr_tbl_index;
    fv_wdata_s1 <= rr_tbl_wdata[32:0];
  end

  always @(*) begin
    if (!rst_n) assume (!rr_rv_req);
    if (fv_live) begin
      if (rr_rv_req) assume (rr_tbl_index < AMB_RG_SESSIONS);
      if (fv_ack_s1) begin
        assume (!rr_rv_req);
      end else if (fv_req_s1) begin
        assume (rr_rv_req);
        assume (rr_tbl_we == fv_we_s1 && rr_tbl_index == fv_index_s1 &&
                rr_tbl_wdata[32:0] == fv_wdata_s1);
      end
    end
  end

  // A command is applied once, in its first cycle without a verdict
  reg fv_host_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_host_done <= 1'b0;
    else fv_host_done <= rr_rv_req && (fv_host_done || rv_host_go);
  end

  wire fv_host_due = rr_rv_req && !fv_host_done && !rv_form;
  wire fv_host_mine = rr_tbl_index[4:0] == fv_sess;

  // Late flag, applied to the next verdict formed in its cycle or later
  reg fv_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_late <= 1'b0;
    else fv_late <= (fv_late || rd_late) && !rv_form;
  end

  // Verdict of the head frame, from the specification
  wire [3:0] fv_head_count = fv_res_count_d[fv_form_tag];
  wire fv_head_complete = (fv_open != 4'd0) ?
      (fv_head_count == fv_rec_checked[fv_form_tag]) :
      (rx_fr_valid && fv_head_count == rx_fr_checked);

  wire [31:0] fv_e = rv_expected_q[rv_h_session];
  wire fv_e_valid = rv_expected_valid_q[rv_h_session];
  wire [31:0] fv_len = {21'd0, rv_h_pl_len};
  wire fv_payload = rv_h_pl_len != 11'd0;
  wire fv_data = rv_h_tcp && fv_payload && !rv_h_syn;
  wire fv_syn_payload = rv_h_tcp && fv_payload && rv_h_syn;
  wire fv_new = fv_data && fv_e_valid && rv_h_seq == fv_e;
  wire [31:0] fv_behind = fv_e - rv_h_seq - fv_len;
  wire fv_retrans = fv_data && fv_e_valid && rv_h_seq != fv_e && !fv_behind[31];
  wire fv_seq_bad = fv_data && !fv_new && !fv_retrans;

  wire fv_abort = rv_h_inbound == AMB_RG_INB_ABORT;
  wire fv_fcs_bad = rv_h_inbound == AMB_RG_INB_FCS;
  wire fv_inbound_fail = rv_h_inbound == AMB_RG_INB_PREAMBLE || rv_h_inbound == AMB_RG_INB_INIT ||
      rv_h_inbound == AMB_RG_INB_OVERSIZE || rv_h_inbound == AMB_RG_INB_RUNT;
  wire fv_reason = rv_h_reason != AMB_RG_RSN_NONE;
  wire fv_default_fail = !rv_h_checked_frame && !rv_h_arp && !rr_default_pass;
  wire fv_frame_fail = fv_inbound_fail || (fv_reason && !rv_h_msg_valid) || fv_default_fail ||
      fv_syn_payload || fv_seq_bad;
  wire fv_msg_fail = (fv_reason && rv_h_msg_valid) || fv_res_order_d[fv_form_tag] ||
      (fv_res_cumul_d[fv_form_tag] && !fv_retrans);
  wire fv_late_now = fv_late || rd_late;
  wire fv_reject = !fv_abort && (fv_frame_fail || fv_msg_fail || (fv_late_now && !fv_fcs_bad));
  wire fv_pass = !fv_abort && !fv_reject && !fv_fcs_bad;
  wire fv_commit = fv_pass && !fv_retrans;
  wire [1:0] fv_action = fv_abort ? AMB_RG_ACT_ABORT :
      fv_reject ? AMB_RG_ACT_POISON : AMB_RG_ACT_PASS;

  // Sequence state of the picked session
  // Rules of the specification: a passing SYN or RST without payload sets E to S + 1 or
  // clears its valid bit (RST wins), a passing new segment moves E to S + L (+1 with FIN),
  // and a host write replaces both. Nothing else changes them.
  reg [31:0] fv_seq_e;
  reg fv_seq_valid;

  wire fv_mine = rv_form && rv_h_session == fv_sess;
  wire rv_e_valid_mine = rv_expected_valid_q[fv_sess];
  wire fv_reject_other = fv_inbound_fail || (fv_reason && !rv_h_msg_valid) || fv_default_fail;
  wire fv_tcp_pass = fv_mine && fv_pass && rv_h_tcp;
  wire fv_host_write = fv_host_due && rr_tbl_we && fv_host_mine;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_seq_e <= 32'd0;
      fv_seq_valid <= 1'b0;
    end else if (fv_host_write) begin
      fv_seq_e <= rr_tbl_wdata[AMB_RG_TCP_SEQ_EXPECTED_LSB+:32];
      fv_seq_valid <= rr_tbl_wdata[AMB_RG_TCP_SEQ_VALID];
    end else if (fv_tcp_pass && !fv_payload && rv_h_rst) begin
      fv_seq_valid <= 1'b0;
    end else if (fv_tcp_pass && !fv_payload && rv_h_syn) begin
      fv_seq_e <= rv_h_seq + 32'd1;
      fv_seq_valid <= 1'b1;
    end else if (fv_tcp_pass && fv_new) begin
      fv_seq_e <= rv_h_seq + fv_len + {31'd0, rv_h_fin};
    end
  end

  // Followed frame record
  reg fv_rec_seen;
  reg fv_rec_gone;
  reg [3:0] fv_rec_ahead;
  reg [80:0] fv_rec;

  wire [80:0] fv_rec_in = {
    rx_fr_frame, rx_fr_inbound, rx_fr_reason, rx_fr_msg_index, rx_fr_msg_valid, rx_fr_class,
    rx_fr_checked, rx_fr_checked_frame, rx_fr_arp, rx_fr_session, rx_fr_tcp, rx_fr_syn,
    rx_fr_rst, rx_fr_fin, rx_fr_seq, rx_fr_pl_len
  };
  wire [80:0] fv_head_fields = {
    rv_h_frame, rv_h_inbound, rv_h_reason, rv_h_msg_index, rv_h_msg_valid, rv_h_class,
    rv_h_checked, rv_h_checked_frame, rv_h_arp, rv_h_session, rv_h_tcp, rv_h_syn, rv_h_rst,
    rv_h_fin, rv_h_seq, rv_h_pl_len
  };
  wire fv_rec_pick = fv_live && rx_fr_valid && !fv_rec_seen && fv_pick_rec;
  wire fv_rec_now = fv_rec_pick ? (fv_open == 4'd0) : (fv_rec_seen && !fv_rec_gone && fv_rec_ahead == 4'd0);
  wire [80:0] fv_rec_expect = fv_rec_pick ? fv_rec_in : fv_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rec_seen <= 1'b0;
      fv_rec_gone <= 1'b0;
      fv_rec_ahead <= 4'd0;
    end else begin
      if (fv_rec_pick) begin
        fv_rec_seen <= 1'b1;
        fv_rec_gone <= rv_form && fv_open == 4'd0;
        fv_rec_ahead <= fv_open - {3'd0, rv_form};
      end else if (rv_form && fv_rec_seen && !fv_rec_gone) begin
        if (fv_rec_ahead == 4'd0) fv_rec_gone <= 1'b1;
        else fv_rec_ahead <= fv_rec_ahead - 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (fv_rec_pick) fv_rec <= fv_rec_in;
  end

  // Followed /S/ timestamp, the counter value of the cycle before the start pulse
  reg [63:0] fv_now_s1;
  reg fv_ts_seen;
  reg fv_ts_gone;
  reg [3:0] fv_ts_ahead;
  reg [63:0] fv_ts;

  wire fv_ts_pick = fv_live && rxm_frame_start && !fv_ts_seen && fv_pick_ts;
  wire fv_ts_now = fv_ts_seen && !fv_ts_gone && fv_ts_ahead == 4'd0;

  always @(posedge clk) begin
    fv_now_s1 <= rr_now;
    if (fv_ts_pick) fv_ts <= fv_now_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_ts_seen <= 1'b0;
      fv_ts_gone <= 1'b0;
      fv_ts_ahead <= 4'd0;
    end else begin
      if (fv_ts_pick) begin
        fv_ts_seen <= 1'b1;
        fv_ts_ahead <= fv_begun - {3'd0, rv_form};
      end
      if (rv_form && fv_ts_seen && !fv_ts_gone) begin
        if (fv_ts_ahead == 4'd0) fv_ts_gone <= 1'b1;
        else fv_ts_ahead <= fv_ts_ahead - 4'd1;
      end
    end
  end

  // Verdict of the previous cycle, for the registered outputs
  reg fv_v_valid;
  reg [1:0] fv_v_action;
  reg fv_v_reject;
  reg fv_v_commit;
  reg fv_v_retrans_pass;
  reg fv_v_records;
  reg [1:0] fv_v_tag;
  reg [3:0] fv_v_checked;
  reg [4:0] fv_v_session;
  reg fv_v_ts;
  reg fv_v_host;
  reg fv_v_host_mine;
  reg [32:0] fv_v_host_read;
  reg [4:0] fv_v_reason;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_v_valid <= 1'b0;
      fv_v_host <= 1'b0;
    end else begin
      fv_v_valid <= rv_form;
      fv_v_host <= fv_host_due;
    end
  end

  always @(posedge clk) begin
    fv_v_action <= fv_action;
    fv_v_reject <= fv_reject;
    fv_v_commit <= fv_commit;
    fv_v_retrans_pass <= fv_pass && fv_retrans;
    fv_v_records <= rv_h_checked != 4'd0;
    fv_v_tag <= fv_form_tag;
    fv_v_checked <= rv_h_checked;
    fv_v_session <= rv_h_session;
    fv_v_ts <= fv_ts_now;
    fv_v_host_mine <= fv_host_mine;
    fv_v_host_read <= {fv_seq_valid, fv_seq_e};
    if (fv_inbound_fail || (fv_reason && !rv_h_msg_valid) || fv_default_fail) begin
      fv_v_reason <= AMB_RG_RSN_NONE;
    end else if (fv_syn_payload) begin
      fv_v_reason <= AMB_RG_RSN_SYN_PAYLOAD;
    end else if (fv_seq_bad) begin
      fv_v_reason <= AMB_RG_RSN_SEQUENCE;
    end else begin
      fv_v_reason <= AMB_RG_RSN_NONE;
    end
  end

`ifdef FV_COVER

  // A host write to the picked session after one of its verdicts, and a new segment of
  // that session checked against the written E
  reg fv_cov_verdict;
  reg fv_cov_host;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_cov_verdict <= 1'b0;
      fv_cov_host <= 1'b0;
    end else begin
      if (fv_mine) fv_cov_verdict <= 1'b1;
      if (fv_host_write && fv_cov_verdict) fv_cov_host <= 1'b1;
    end
  end

  wire [31:0] fv_cov_next = rv_h_seq + fv_len + {31'd0, rv_h_fin};

  always @(*) begin
    if (fv_live) begin
      c_new : cover (fv_tcp_pass && fv_new && rv_commit_valid);
      c_new_fin : cover (fv_tcp_pass && fv_new && rv_h_fin);
      c_wrap : cover (fv_tcp_pass && fv_new && fv_cov_next < rv_h_seq && fv_cov_next != 32'd0);
      c_retrans : cover (fv_mine && fv_pass && fv_retrans && fv_res_cumul_d[fv_form_tag]);
      c_sequence : cover (fv_mine && fv_seq_bad && fv_e_valid && !fv_reject_other);
      c_syn_payload : cover (fv_mine && fv_syn_payload && !fv_abort);
      c_syn : cover (fv_tcp_pass && !fv_payload && rv_h_syn && !rv_h_rst);
      c_rst : cover (fv_tcp_pass && !fv_payload && rv_h_rst && rv_e_valid_mine);
      c_host_between : cover (fv_tcp_pass && fv_new && fv_cov_host);
      c_host_read : cover (rv_tbl_ack && fv_v_host_mine && fv_v_host_read[32]);
      c_queue_full : cover (fv_open == OPEN_MAX);
      c_late : cover (rv_form && fv_late && !rd_late && fv_pass == 1'b0 && !fv_frame_fail);
      c_reject_ts : cover (rej_valid && fv_v_ts);
      c_bypass : cover (rv_form && fv_open == 4'd0 && rv_h_checked != 4'd0);
    end
  end

`else

  // Order: the verdict of each frame comes in the first cycle in which its record and all
  // of its results are there, and the frames leave in the order of their records
  always @(*) begin
    if (fv_live) begin
      a_form_first : assert (rv_form == fv_head_complete);
      if (rv_form) a_form_tag : assert (rv_h_frame == fv_form_tag);
      if (rv_form && fv_rec_now) a_form_record : assert (fv_head_fields == fv_rec_expect);
    end
  end

  // One action per verdict, and one commit or discard when the frame sent records
  always @(*) begin
    if (fv_live) begin
      a_action_once : assert (rv_dl_valid == fv_v_valid);
      a_commit_once : assert (rv_commit_valid == (fv_v_valid && fv_v_records));
      a_tok_once : assert (rv_tok_valid == rv_commit_valid);
      if (fv_v_valid) begin
        a_action : assert (rv_dl_action == fv_v_action);
        a_reject_once : assert (rej_valid == fv_v_reject);
      end else begin
        a_reject_verdict : assert (!rej_valid);
      end
      if (rv_commit_valid) begin
        a_commit : assert (rv_commit_pass == fv_v_commit && rv_tok_commit == fv_v_commit);
        a_commit_frame : assert (rv_commit_frame == fv_v_tag);
        a_tok_count : assert (rv_tok_count == fv_v_checked && rv_tok_session == fv_v_session);
      end
      a_retrans : assert (rv_ev_retrans == (fv_v_valid && fv_v_retrans_pass));
      if (rej_valid && fv_v_reason != AMB_RG_RSN_NONE) a_tcp_reason : assert (rej_reason == fv_v_reason);
      if (rej_valid && fv_v_ts) a_reject_ts : assert (rej_ts == fv_ts);
    end
  end

  // Sequence state and host commands
  always @(*) begin
    if (fv_live) begin
      a_seq_e : assert (rv_expected_q[fv_sess] == fv_seq_e);
      a_seq_valid : assert (rv_expected_valid_q[fv_sess] == fv_seq_valid);
      a_host_go : assert (rv_host_go == fv_host_due);
      a_host_ack : assert (rv_tbl_ack == fv_v_host);
      if (rv_tbl_ack && fv_v_host_mine) begin
        a_host_read : assert (rv_tbl_rdata[32:0] == fv_v_host_read);
      end
    end
  end

  // Lemmas that make the proof inductive
  wire [3:0] fv_slot_ts = tsq_rd_q + fv_ts_ahead;

  always @(*) begin
    if (fv_live) begin
      l_open : assert (fv_open <= OPEN_MAX && fv_open == frq_count_q);
      l_begun : assert (fv_open <= fv_begun && fv_unrecorded <= UNRECORDED_MAX);
      l_begun_queue : assert ({1'b0, fv_begun} == tsq_count_q);
      l_frq_pointers : assert (frq_wr_q - frq_rd_q == frq_count_q[2:0]);
      l_tsq_pointers : assert (tsq_wr_q - tsq_rd_q == tsq_count_q[3:0]);
      l_push_tag : assert (fv_push_tag == fv_form_tag + fv_open[1:0]);
      l_late : assert (rv_late_q == fv_late);
      l_now : assert (rv_now_prev_q == fv_now_s1);
      l_host_done : assert (fv_host_done == (rv_tbl_ack || fv_ack_s1));
      if (rv_tbl_ack) l_host_req : assert (fv_req_s1 && !fv_ack_s1);
      if (fv_rec_seen && !fv_rec_gone) begin
        l_rec_ahead : assert (fv_rec_ahead < fv_open);
        l_rec_queue : assert (frq_mem[frq_rd_q+fv_rec_ahead[2:0]] == fv_rec);
      end
      if (fv_ts_seen && !fv_ts_gone) begin
        l_ts_ahead : assert (fv_ts_ahead < fv_begun);
        l_ts_queue : assert (tsq_mem[fv_slot_ts] == fv_ts);
      end
    end
  end

  // Per queue position and per tag
  genvar index_g;
  generate
    for (index_g = 0; index_g < 4; index_g = index_g + 1) begin : g_lemma
      wire [2:0] slot = frq_rd_q + index_g;
      wire [1:0] slot_tag = fv_form_tag + index_g;
      wire queued = index_g < fv_open;

      always @(*) begin
        if (fv_live) begin
          l_has_rec : assert (fv_has_rec[slot_tag] == queued);
          if (queued) begin
            l_queue_tag : assert (frq_mem[slot][FR_FRAME+:2] == slot_tag);
            l_queue_checked : assert (frq_mem[slot][FR_CHECKED+:4] == fv_rec_checked[slot_tag]);
          end
          if (fv_has_rec[index_g]) l_rec_checked : assert (fv_rec_checked[index_g] <= CHECKED_MAX);
          if (!fv_has_rec[index_g] && fv_res_count[index_g] != 4'd0) begin
            l_early_results : assert (fv_push_tag == index_g);
          end
          l_res_limit : assert (fv_res_count[index_g] <= fv_res_limit[index_g]);
          l_slot_count : assert (rv_slot_count_q[index_g] == fv_res_count[index_g]);
          l_slot_order : assert (rv_slot_order_valid_q[index_g] == fv_res_order[index_g]);
          l_slot_any : assert (rv_slot_any_valid_q[index_g] ==
                               (fv_res_order[index_g] || fv_res_cumul[index_g]));
        end
      end
    end
  endgenerate

`endif

endmodule

bind amb_rg_verdict amb_rg_verdict_fv u_rg_verdict_fv (
    .clk(clk),
    .rst_n(rst_n),
    .rxm_frame_start(rxm_frame_start),
    .rr_now(rr_now),
    .rr_default_pass(rr_default_pass),
    .rx_fr_valid(rx_fr_valid),
    .rx_fr_frame(rx_fr_frame),
    .rx_fr_inbound(rx_fr_inbound),
    .rx_fr_reason(rx_fr_reason),
    .rx_fr_msg_index(rx_fr_msg_index),
    .rx_fr_msg_valid(rx_fr_msg_valid),
    .rx_fr_class(rx_fr_class),
    .rx_fr_checked(rx_fr_checked),
    .rx_fr_checked_frame(rx_fr_checked_frame),
    .rx_fr_arp(rx_fr_arp),
    .rx_fr_session(rx_fr_session),
    .rx_fr_tcp(rx_fr_tcp),
    .rx_fr_syn(rx_fr_syn),
    .rx_fr_rst(rx_fr_rst),
    .rx_fr_fin(rx_fr_fin),
    .rx_fr_seq(rx_fr_seq),
    .rx_fr_pl_len(rx_fr_pl_len),
    .rc_res_valid(rc_res_valid),
    .rc_res_frame(rc_res_frame),
    .rc_res_order_reason(rc_res_order_reason),
    .rc_res_cumul_reason(rc_res_cumul_reason),
    .rd_late(rd_late),
    .rv_dl_valid(rv_dl_valid),
    .rv_dl_action(rv_dl_action),
    .rv_commit_valid(rv_commit_valid),
    .rv_commit_pass(rv_commit_pass),
    .rv_commit_frame(rv_commit_frame),
    .rv_tok_valid(rv_tok_valid),
    .rv_tok_commit(rv_tok_commit),
    .rv_tok_session(rv_tok_session),
    .rv_tok_count(rv_tok_count),
    .rej_valid(rej_valid),
    .rej_reason(rej_reason),
    .rej_tcp(rej_tcp),
    .rej_seq(rej_seq),
    .rej_ts(rej_ts),
    .rv_ev_passed(rv_ev_passed),
    .rv_ev_retrans(rv_ev_retrans),
    .rr_rv_req(rr_rv_req),
    .rr_tbl_we(rr_tbl_we),
    .rr_tbl_index(rr_tbl_index),
    .rr_tbl_wdata(rr_tbl_wdata),
    .rv_tbl_ack(rv_tbl_ack),
    .rv_tbl_rdata(rv_tbl_rdata),
    .rv_form(rv_form),
    .rv_host_go(rv_host_go),
    .rv_late_q(rv_late_q),
    .rv_now_prev_q(rv_now_prev_q),
    .rv_h_frame(rv_h_frame),
    .rv_h_inbound(rv_h_inbound),
    .rv_h_reason(rv_h_reason),
    .rv_h_msg_index(rv_h_msg_index),
    .rv_h_msg_valid(rv_h_msg_valid),
    .rv_h_class(rv_h_class),
    .rv_h_checked(rv_h_checked),
    .rv_h_checked_frame(rv_h_checked_frame),
    .rv_h_arp(rv_h_arp),
    .rv_h_session(rv_h_session),
    .rv_h_tcp(rv_h_tcp),
    .rv_h_syn(rv_h_syn),
    .rv_h_rst(rv_h_rst),
    .rv_h_fin(rv_h_fin),
    .rv_h_seq(rv_h_seq),
    .rv_h_pl_len(rv_h_pl_len),
    .rv_expected_q(rv_expected_q),
    .rv_expected_valid_q(rv_expected_valid_q),
    .rv_slot_count_q(rv_slot_count_q),
    .rv_slot_order_valid_q(rv_slot_order_valid_q),
    .rv_slot_any_valid_q(rv_slot_any_valid_q),
    .frq_mem(u_frq.fifo_mem),
    .frq_rd_q(u_frq.fifo_rd_q),
    .frq_wr_q(u_frq.fifo_wr_q),
    .frq_count_q(u_frq.fifo_count_q),
    .tsq_mem(u_tsq.fifo_mem),
    .tsq_rd_q(u_tsq.fifo_rd_q),
    .tsq_wr_q(u_tsq.fifo_wr_q),
    .tsq_count_q(u_tsq.fifo_count_q)
);
