// Simulation twins of the verdict unit formal properties
// The formal harness follows one record, one timestamp and one session picked at random.
// Here shadow queues follow every record and every /S/ timestamp, and the sequence state
// of every session is modelled.

// The FIFO checker comes in with this twin, because the gate's testbenches bind only the
// amb_rg_ checkers
`include "amb_fifo_chk.sv"

module amb_rg_verdict_formal_chk (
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
    input wire [63:0] rej_ts,
    input wire rv_ev_retrans,
    input wire rr_rv_req,
    input wire rr_tbl_we,
    input wire [12:0] rr_tbl_index,
    input wire [511:0] rr_tbl_wdata,
    input wire rv_tbl_ack,
    input wire [511:0] rv_tbl_rdata,
    input wire rv_form,
    input wire rv_host_go,
    input wire [1:0] rv_h_frame,
    input wire [2:0] rv_h_inbound,
    input wire [4:0] rv_h_reason,
    input wire rv_h_msg_valid,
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
    input wire [31:0] rv_expected_q[32],
    input wire [31:0] rv_expected_valid_q
);

  localparam [2:0] INB_PREAMBLE = 3'd1;
  localparam [2:0] INB_INIT = 3'd2;
  localparam [2:0] INB_ABORT = 3'd3;
  localparam [2:0] INB_RUNT = 3'd4;
  localparam [2:0] INB_OVERSIZE = 3'd5;
  localparam [2:0] INB_FCS = 3'd6;
  localparam [1:0] ACT_PASS = 2'd0;
  localparam [1:0] ACT_POISON = 2'd1;
  localparam [1:0] ACT_ABORT = 2'd2;
  localparam [4:0] RSN_SYN_PAYLOAD = 5'd9;
  localparam [4:0] RSN_SEQUENCE = 5'd10;

  typedef struct packed {
    logic [1:0] frame;
    logic [2:0] inbound;
    logic [4:0] reason;
    logic msg_valid;
    logic [3:0] checked;
    logic checked_frame;
    logic arp;
    logic [4:0] session;
    logic tcp;
    logic syn;
    logic rst;
    logic fin;
    logic [31:0] seq;
    logic [10:0] pl_len;
  } record_t;

  record_t incoming;

  assign incoming = '{
          frame: rx_fr_frame,
          inbound: rx_fr_inbound,
          reason: rx_fr_reason,
          msg_valid: rx_fr_msg_valid,
          checked: rx_fr_checked,
          checked_frame: rx_fr_checked_frame,
          arp: rx_fr_arp,
          session: rx_fr_session,
          tcp: rx_fr_tcp,
          syn: rx_fr_syn,
          rst: rx_fr_rst,
          fin: rx_fr_fin,
          seq: rx_fr_seq,
          pl_len: rx_fr_pl_len
      };

  // Shadow queues of records and /S/ timestamps, deeper than the unit's own
  localparam integer SHADOW = 32;

  record_t records[SHADOW];
  int record_rd;
  int record_count;
  logic [63:0] stamps[SHADOW];
  int stamp_rd;
  int stamp_count;
  logic [63:0] now_prev;

  wire head_valid = record_count != 0 || rx_fr_valid;
  record_t head;

  assign head = record_count != 0 ? records[record_rd] : incoming;

  // Results per frame tag since that tag's last verdict
  logic [3:0] res_count[4];
  logic res_order[4];
  logic res_cumul[4];

  wire here_head = rc_res_valid && rc_res_frame == head.frame;
  wire [3:0] head_count = res_count[head.frame] + 4'(here_head);
  wire head_order = res_order[head.frame] || (here_head && rc_res_order_reason != 0);
  wire head_cumul = res_cumul[head.frame] || (here_head && rc_res_cumul_reason != 0);

  // Late flag and sequence state
  logic late;
  logic [31:0] model_e[32];
  logic [31:0] model_valid;
  logic host_done;

  wire host_due = rr_rv_req && !host_done && !rv_form;
  wire [4:0] host_session = rr_tbl_index[4:0];

  // Verdict of the head frame
  wire [31:0] e = model_e[head.session];
  wire e_valid = model_valid[head.session];
  wire [31:0] len = 32'(head.pl_len);
  wire payload = head.pl_len != 0;
  wire data = head.tcp && payload && !head.syn;
  wire syn_payload = head.tcp && payload && head.syn;
  wire seq_new = data && e_valid && head.seq == e;
  wire [31:0] behind = e - head.seq - len;
  wire retrans = data && e_valid && head.seq != e && !behind[31];
  wire seq_bad = data && !seq_new && !retrans;

  wire abort = head.inbound == INB_ABORT;
  wire fcs_bad = head.inbound == INB_FCS;
  wire inbound_fail = head.inbound inside {INB_PREAMBLE, INB_INIT, INB_OVERSIZE, INB_RUNT};
  wire low_reason = inbound_fail || (head.reason != 0 && !head.msg_valid) ||
      (!head.checked_frame && !head.arp && !rr_default_pass);
  wire frame_fail = low_reason || syn_payload || seq_bad;
  wire msg_fail = (head.reason != 0 && head.msg_valid) || head_order || (head_cumul && !retrans);
  wire reject = !abort && (frame_fail || msg_fail || ((late || rd_late) && !fcs_bad));
  wire pass = !abort && !reject && !fcs_bad;
  wire commit = pass && !retrans;
  wire [1:0] action = abort ? ACT_ABORT : reject ? ACT_POISON : ACT_PASS;
  wire [4:0] tcp_reason = low_reason ? 5'd0 : syn_payload ? RSN_SYN_PAYLOAD :
      seq_bad ? RSN_SEQUENCE : 5'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_rd <= 0;
      record_count <= 0;
      stamp_rd <= 0;
      stamp_count <= 0;
      res_count <= '{default: '0};
      res_order <= '{default: '0};
      res_cumul <= '{default: '0};
      late <= 1'b0;
      model_valid <= '0;
      model_e <= '{default: '0};
      host_done <= 1'b0;
    end else begin
      // Records and timestamps
      if (rx_fr_valid && !(rv_form && record_count == 0)) begin
        records[(record_rd + record_count) % SHADOW] <= incoming;
      end
      if (rv_form && record_count != 0) record_rd <= (record_rd + 1) % SHADOW;
      record_count <= record_count + int'(rx_fr_valid) - int'(rv_form);
      if (rxm_frame_start) stamps[(stamp_rd + stamp_count) % SHADOW] <= now_prev;
      if (rv_form && stamp_count != 0) stamp_rd <= (stamp_rd + 1) % SHADOW;
      stamp_count <= stamp_count + int'(rxm_frame_start) - int'(rv_form && stamp_count != 0);

      // Results
      for (int tag = 0; tag < 4; tag++) begin
        if (rv_form && head.frame == 2'(tag)) begin
          res_count[tag] <= '0;
          res_order[tag] <= 1'b0;
          res_cumul[tag] <= 1'b0;
        end else if (rc_res_valid && rc_res_frame == 2'(tag)) begin
          res_count[tag] <= res_count[tag] + 4'd1;
          if (rc_res_order_reason != 0) res_order[tag] <= 1'b1;
          if (rc_res_cumul_reason != 0) res_cumul[tag] <= 1'b1;
        end
      end

      late <= (late || rd_late) && !rv_form;

      // Sequence rules, and host commands in cycles without a verdict
      host_done <= rr_rv_req && (host_done || host_due);
      if (host_due && rr_tbl_we) begin
        model_e[host_session] <= rr_tbl_wdata[31:0];
        model_valid[host_session] <= rr_tbl_wdata[32];
      end
      if (rv_form && pass && head.tcp) begin
        if (!payload && head.rst) begin
          model_valid[head.session] <= 1'b0;
        end else if (!payload && head.syn) begin
          model_e[head.session] <= head.seq + 32'd1;
          model_valid[head.session] <= 1'b1;
        end else if (seq_new) begin
          model_e[head.session] <= head.seq + len + 32'(head.fin);
        end
      end
    end
  end

  always_ff @(posedge clk) now_prev <= rr_now;

  // Values of the previous cycle for the registered outputs
  logic form_s1;
  logic [1:0] action_s1;
  logic reject_s1;
  logic commit_s1;
  logic records_s1;
  logic retrans_pass_s1;
  logic [1:0] tag_s1;
  logic [3:0] checked_s1;
  logic [4:0] session_s1;
  logic [4:0] tcp_reason_s1;
  logic stamp_s1;
  logic [63:0] stamp_value_s1;
  logic host_s1;
  logic [32:0] host_read_s1;

  always_ff @(posedge clk) begin
    form_s1 <= rv_form;
    action_s1 <= action;
    reject_s1 <= reject;
    commit_s1 <= commit;
    records_s1 <= head.checked != 0;
    retrans_pass_s1 <= pass && retrans;
    tag_s1 <= head.frame;
    checked_s1 <= head.checked;
    session_s1 <= head.session;
    tcp_reason_s1 <= tcp_reason;
    stamp_s1 <= stamp_count != 0;
    stamp_value_s1 <= stamps[stamp_rd];
    host_s1 <= host_due;
    host_read_s1 <= {model_valid[host_session], model_e[host_session]};
  end

  // Order and the first complete cycle
  ap_form_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_form == (head_valid && head_count == head.checked));
  ap_form_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_form |-> {rv_h_frame, rv_h_inbound, rv_h_reason, rv_h_msg_valid, rv_h_checked,
      rv_h_checked_frame, rv_h_arp, rv_h_session, rv_h_tcp, rv_h_syn, rv_h_rst, rv_h_fin,
      rv_h_seq, rv_h_pl_len} == head);
  ap_form_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) rv_form |-> stamp_count != 0);
  ap_shadow_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_count < SHADOW && stamp_count < SHADOW);

  // One action, one commit or discard
  ap_action_once :
  assert property (@(posedge clk) disable iff (!rst_n) rv_dl_valid == form_s1);
  ap_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_commit_valid == (form_s1 && records_s1) && rv_tok_valid == rv_commit_valid);
  ap_action :
  assert property (@(posedge clk) disable iff (!rst_n) rv_dl_valid |-> rv_dl_action == action_s1);
  ap_reject_once :
  assert property (@(posedge clk) disable iff (!rst_n) rej_valid == (form_s1 && reject_s1));
  ap_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_commit_valid |-> rv_commit_pass == commit_s1 && rv_tok_commit == commit_s1 &&
      rv_commit_frame == tag_s1 && rv_tok_count == checked_s1 && rv_tok_session == session_s1);
  ap_retrans :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_ev_retrans == (form_s1 && retrans_pass_s1));
  ap_tcp_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rej_valid && tcp_reason_s1 != 0 |-> rej_reason == tcp_reason_s1);
  ap_reject_ts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rej_valid && stamp_s1 |-> rej_ts == stamp_value_s1);

  // Sequence state and host commands
  for (genvar session = 0; session < 32; session++) begin : g_session
    ap_seq_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        rv_expected_q[session] == model_e[session] &&
        rv_expected_valid_q[session] == model_valid[session]);
  end

  ap_host_go :
  assert property (@(posedge clk) disable iff (!rst_n) rv_host_go == host_due);
  ap_host_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rv_tbl_ack == host_s1);
  ap_host_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rv_tbl_ack |-> rv_tbl_rdata[32:0] == host_read_s1);

endmodule

bind amb_rg_verdict amb_rg_verdict_formal_chk u_rg_verdict_formal_chk (.*);

// Formal assumptions of the verdict proof, checked where the real units drive the verdict
// unit. It is bound into the gate top only, since the unit testbench is not held to them.
module amb_rg_verdict_env_chk (
    input wire clk,
    input wire rst_n,
    input wire rxm_frame_start,
    input wire rx_fr_valid,
    input wire [1:0] rx_fr_frame,
    input wire [3:0] rx_fr_checked,
    input wire rx_fr_checked_frame,
    input wire rx_fr_tcp,
    input wire rc_res_valid,
    input wire [1:0] rc_res_frame,
    input wire rv_form,
    input wire rr_rv_req,
    input wire rr_tbl_we,
    input wire [12:0] rr_tbl_index,
    input wire [511:0] rr_tbl_wdata,
    input wire rv_tbl_ack
);

  // Frame counts and results per tag, as the formal harness keeps them
  int open;
  int unrecorded;
  logic [1:0] push_tag;
  logic [1:0] form_tag;
  logic [3:0] res_count[4];
  logic has_rec[4];
  logic [3:0] rec_checked[4];

  wire here_push_tag = rc_res_valid && rc_res_frame == rx_fr_frame;
  wire [3:0] push_count = res_count[rx_fr_frame] + 4'(here_push_tag);
  wire result_ok = !rc_res_valid || (has_rec[rc_res_frame] ?
      res_count[rc_res_frame] < rec_checked[rc_res_frame] :
      rc_res_frame == push_tag && res_count[rc_res_frame] < 4'd8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 0;
      unrecorded <= 0;
      push_tag <= '0;
      form_tag <= '0;
      res_count <= '{default: '0};
      has_rec <= '{default: '0};
    end else begin
      open <= open + int'(rx_fr_valid) - int'(rv_form);
      unrecorded <= unrecorded + int'(rxm_frame_start) - int'(rx_fr_valid);
      if (rx_fr_valid) push_tag <= push_tag + 2'd1;
      if (rv_form) form_tag <= form_tag + 2'd1;
      for (int tag = 0; tag < 4; tag++) begin
        if (rv_form && form_tag == 2'(tag)) begin
          res_count[tag] <= '0;
          has_rec[tag] <= 1'b0;
        end else begin
          if (rc_res_valid && rc_res_frame == 2'(tag)) res_count[tag] <= res_count[tag] + 4'd1;
          if (rx_fr_valid && rx_fr_frame == 2'(tag)) has_rec[tag] <= 1'b1;
        end
        if (rx_fr_valid && rx_fr_frame == 2'(tag)) rec_checked[tag] <= rx_fr_checked;
      end
    end
  end

  // Records and results
  ap_env_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fr_valid |-> rx_fr_frame == push_tag && rx_fr_checked <= 4'd8);
  ap_env_open :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fr_valid |-> open < 4);
  ap_env_push_results :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fr_valid |-> push_count <= rx_fr_checked);
  ap_env_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_ok);
  ap_env_tcp :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fr_valid && rx_fr_tcp |-> rx_fr_checked_frame);

  // Starts
  ap_env_record_start :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fr_valid |-> unrecorded > 0);
  ap_env_starts :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_frame_start |-> unrecorded < 4);

  // Host sequence commands
  ap_env_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_rv_req && !rv_tbl_ack |=> rr_rv_req && $stable(rr_tbl_we) && $stable(rr_tbl_index) &&
      $stable(rr_tbl_wdata[32:0]));
  ap_env_host_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rv_tbl_ack |=> !rr_rv_req);
  ap_env_host_index :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rv_req |-> rr_tbl_index < 13'd32);

endmodule

bind amb_rg amb_rg_verdict_env_chk u_rg_verdict_env_chk (
    .clk(clk),
    .rst_n(u_verdict.rst_n),
    .rxm_frame_start(u_verdict.rxm_frame_start),
    .rx_fr_valid(u_verdict.rx_fr_valid),
    .rx_fr_frame(u_verdict.rx_fr_frame),
    .rx_fr_checked(u_verdict.rx_fr_checked),
    .rx_fr_checked_frame(u_verdict.rx_fr_checked_frame),
    .rx_fr_tcp(u_verdict.rx_fr_tcp),
    .rc_res_valid(u_verdict.rc_res_valid),
    .rc_res_frame(u_verdict.rc_res_frame),
    .rv_form(u_verdict.rv_form),
    .rr_rv_req(u_verdict.rr_rv_req),
    .rr_tbl_we(u_verdict.rr_tbl_we),
    .rr_tbl_index(u_verdict.rr_tbl_index),
    .rr_tbl_wdata(u_verdict.rr_tbl_wdata),
    .rv_tbl_ack(u_verdict.rv_tbl_ack)
);
