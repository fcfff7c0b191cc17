// Cover points of the risk gate test plan, bound into the gate top

module amb_rg_cover #(
    parameter int PENDING = 24,
    parameter int FRAME_CHARGES = 8,
    parameter int SESSIONS = 32,
    parameter int LOG_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [PENDING-1:0] pend_valid,
    input logic [PENDING-1:0] pend_issued,
    input logic [PENDING-1:0] match_buy,
    input logic [PENDING-1:0] match_sell,
    input logic rv_commit_valid,
    input logic [1:0] rv_commit_frame,
    input logic dr_read,
    input logic issue_host,
    input logic [11:0] dr_index,
    input logic [1:0] head_tag,

    input logic rc_res_valid,
    input logic [1:0] rc_res_frame,
    input logic [4:0] rc_res_order_reason,

    input logic rx_fr_valid,
    input logic rx_fr_tcp,
    input logic rx_fr_syn,
    input logic rx_fr_rst,
    input logic rx_fr_fin,
    input logic [10:0] rx_fr_pl_len,
    input logic rv_form,
    input logic rv_seq_new,
    input logic rv_seq_retrans,
    input logic rv_seq_bad,
    input logic [31:0] expected[SESSIONS],
    input logic [SESSIONS-1:0] expected_valid,
    input logic rv_tbl_ack,
    input logic rd_late,

    input logic rej_valid,
    input logic [4:0] rej_reason,
    input logic [5:0] log_count,
    input logic log_pop
);

  localparam logic [4:0] RSN_KILL = 5'd15;

  // Pending table occupancy
  int occupancy;

  always_comb begin
    occupancy = 0;
    for (int n = 0; n < PENDING; n++) occupancy += int'(pend_valid[n]);
  end

  // Exposure updates of one row in issue order: a charge, a host command, then a charge
  // of another frame
  logic [11:0] row;
  logic [1:0] row_tag;
  logic row_charged;
  logic row_host;

  wire charge_issue = dr_read && !issue_host;
  wire host_between = charge_issue && row_host && dr_index == row && head_tag != row_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row <= 12'd0;
      row_tag <= 2'd0;
      row_charged <= 1'b0;
      row_host <= 1'b0;
    end else if (charge_issue) begin
      row <= dr_index;
      row_tag <= head_tag;
      row_charged <= 1'b1;
      row_host <= 1'b0;
    end else if (dr_read) begin
      row_host <= row_charged && dr_index == row;
      row_charged <= 1'b0;
    end
  end

  // Kill rising between two results of one frame
  logic [1:0] kill_frame;
  logic kill_open;
  logic kill_clear_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_frame <= 2'd0;
      kill_open <= 1'b0;
      kill_clear_seen <= 1'b0;
    end else if (rc_res_valid) begin
      kill_frame <= rc_res_frame;
      kill_open <= 1'b1;
      kill_clear_seen <= (kill_open && kill_frame == rc_res_frame && kill_clear_seen) ||
          rc_res_order_reason != RSN_KILL;
    end else if (rv_commit_valid && rv_commit_frame == kill_frame) begin
      kill_open <= 1'b0;
    end
  end

  // E advancing through zero, a host write excluded
  logic [31:0] expected_last[SESSIONS];
  logic [SESSIONS-1:0] expected_valid_last;
  logic seq_wrap;

  always_ff @(posedge clk) begin
    expected_last <= expected;
    expected_valid_last <= expected_valid;
  end

  always_comb begin
    seq_wrap = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (expected_valid_last[s] && expected_valid[s] && !rv_tbl_ack &&
          expected[s] < expected_last[s] && expected[s] - expected_last[s] < 32'd4096) begin
        seq_wrap = 1'b1;
      end
    end
  end

  wire log_room = log_count != LOG_DEPTH[5:0];
  wire tcp_record = rx_fr_valid && rx_fr_tcp;

  // Pending charges and commits
  c_rg_check_at_commit :
  cover property (@(posedge clk) disable iff (!rst_n) |((match_buy | match_sell) & pend_issued));
  c_rg_pending_peak :
  cover property (@(posedge clk) disable iff (!rst_n) occupancy > FRAME_CHARGES);
  c_rg_host_between_commits :
  cover property (@(posedge clk) disable iff (!rst_n) host_between);

  // Verdicts
  c_rg_late_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) rd_late);
  c_rg_kill_inside_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      rc_res_valid && rc_res_order_reason == RSN_KILL && kill_open &&
      kill_frame == rc_res_frame && kill_clear_seen);

  // TCP segment classes
  c_rg_tcp_new :
  cover property (@(posedge clk) disable iff (!rst_n) rv_form && rv_seq_new);
  c_rg_tcp_retrans :
  cover property (@(posedge clk) disable iff (!rst_n) rv_form && rv_seq_retrans);
  c_rg_tcp_bad_seq :
  cover property (@(posedge clk) disable iff (!rst_n) rv_form && rv_seq_bad);
  c_rg_tcp_syn :
  cover property (@(posedge clk) disable iff (!rst_n) tcp_record && rx_fr_syn);
  c_rg_tcp_rst :
  cover property (@(posedge clk) disable iff (!rst_n) tcp_record && rx_fr_rst);
  c_rg_tcp_fin :
  cover property (@(posedge clk) disable iff (!rst_n)
      tcp_record && rx_fr_fin && rx_fr_pl_len != 11'd0);
  c_rg_tcp_no_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
      tcp_record && rx_fr_pl_len == 11'd0 && !rx_fr_syn && !rx_fr_rst && !rx_fr_fin);
  c_rg_tcp_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) seq_wrap);

  // Reject log
  c_rg_log_full_pop :
  cover property (@(posedge clk) disable iff (!rst_n) !log_room && rej_valid && log_pop);
  c_rg_log_reason1 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd1);
  c_rg_log_reason2 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd2);
  c_rg_log_reason3 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd3);
  c_rg_log_reason4 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd4);
  c_rg_log_reason5 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd5);
  c_rg_log_reason6 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd6);
  c_rg_log_reason7 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd7);
  c_rg_log_reason8 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd8);
  c_rg_log_reason9 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd9);
  c_rg_log_reason10 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd10);
  c_rg_log_reason11 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd11);
  c_rg_log_reason12 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd12);
  c_rg_log_reason13 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd13);
  c_rg_log_reason14 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd14);
  c_rg_log_reason15 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd15);
  c_rg_log_reason16 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd16);
  c_rg_log_reason17 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd17);
  c_rg_log_reason18 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd18);
  c_rg_log_reason19 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd19);
  c_rg_log_reason20 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd20);
  c_rg_log_reason21 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd21);
  c_rg_log_reason22 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd22);
  c_rg_log_reason23 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd23);
  c_rg_log_reason24 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd24);
  c_rg_log_reason25 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd25);
  c_rg_log_reason26 :
  cover property (@(posedge clk) disable iff (!rst_n) log_room && rej_valid && rej_reason == 5'd26);

endmodule

bind amb_rg amb_rg_cover u_rg_cover (
    .clk(clk),
    .rst_n(rst_n_sync),
    .pend_valid(u_state.rs_pend_valid),
    .pend_issued(u_state.rs_pend_issued),
    .match_buy(u_state.rs_match_buy_s6),
    .match_sell(u_state.rs_match_sell_s6),
    .rv_commit_valid(rv_commit_valid),
    .rv_commit_frame(rv_commit_frame),
    .dr_read(u_state.rs_dr_read),
    .issue_host(u_state.rs_issue_host),
    .dr_index(u_state.rs_dr_index),
    .head_tag(u_state.rs_head_tag),
    .rc_res_valid(rc_res_valid),
    .rc_res_frame(rc_res_frame),
    .rc_res_order_reason(rc_res_order_reason),
    .rx_fr_valid(rx_fr_valid),
    .rx_fr_tcp(rx_fr_tcp),
    .rx_fr_syn(rx_fr_syn),
    .rx_fr_rst(rx_fr_rst),
    .rx_fr_fin(rx_fr_fin),
    .rx_fr_pl_len(rx_fr_pl_len),
    .rv_form(u_verdict.rv_form),
    .rv_seq_new(u_verdict.rv_seq_new),
    .rv_seq_retrans(u_verdict.rv_seq_retrans),
    .rv_seq_bad(u_verdict.rv_seq_bad),
    .expected(u_verdict.rv_expected_q),
    .expected_valid(u_verdict.rv_expected_valid_q),
    .rv_tbl_ack(rv_tbl_ack),
    .rd_late(rd_late),
    .rej_valid(rej_valid),
    .rej_reason(rej_reason),
    .log_count(u_regs.rr_log_count_q),
    .log_pop(u_regs.rr_log_pop)
);
