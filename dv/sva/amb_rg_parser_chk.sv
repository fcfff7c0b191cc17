// Risk gate header parser checker
module amb_rg_parser_chk (
    input wire clk,
    input wire rst_n,
    input wire rxm_valid,
    input wire rxm_verdict_valid,
    input wire rp_pl_valid,
    input wire [3:0] rp_pl_be,
    input wire [10:0] rp_pl_offset,
    input wire rp_pl_last,
    input wire rp_pl_trunc,
    input wire rp_sess_valid,
    input wire rp_fact_valid,
    input wire [4:0] rp_fact_reason,
    input wire rp_fact_checked,
    input wire rp_fact_tcp,
    input wire rp_fact_syn,
    input wire rp_fact_rst,
    input wire rp_fact_fin,
    input wire rr_rp_req,
    input wire rp_tbl_ack,
    input wire host_write,
    input wire host_free,
    input wire [2:0] rp_state,
    input wire rp_stream,
    input wire rp_fr_sent,
    input wire [31:0] sess_tcp,
    input wire [31:0] sess_any_src,
    input wire [2:0] pin_ctl_lane
);

  // Armed after the first reset
  reg chk_armed;
  initial chk_armed = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b1;
    end
  end
  wire chk_off = !rst_n || !chk_armed;

  // Payload stream of one frame: session first, then words up to one last
  reg chk_open;
  reg chk_sess_seen;
  reg chk_first_done;
  reg [10:0] chk_next_offset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_open <= 1'b0;
      chk_sess_seen <= 1'b0;
      chk_first_done <= 1'b0;
      chk_next_offset <= 11'd0;
    end else begin
      if (rp_sess_valid) begin
        chk_open <= 1'b1;
        chk_sess_seen <= 1'b1;
        chk_first_done <= 1'b0;
      end else if (rp_pl_valid && rp_pl_last) begin
        chk_open <= 1'b0;
      end
      if (rp_fact_valid) begin
        chk_sess_seen <= 1'b0;
        chk_open <= 1'b0;
      end
      if (rp_pl_valid && rp_pl_be != 4'd0) begin
        chk_first_done  <= 1'b1;
        chk_next_offset <= chk_first_done ? rp_pl_offset + 11'd4 : rp_pl_offset + 11'd2;
      end
    end
  end

  a_payload_after_session :
  assert property (@(posedge clk) disable iff (chk_off) rp_pl_valid |-> chk_open);
  a_one_session_per_frame :
  assert property (@(posedge clk) disable iff (chk_off) rp_sess_valid |-> !chk_sess_seen);
  a_session_before_payload :
  assert property (@(posedge clk) disable iff (chk_off) rp_sess_valid |-> !rp_pl_valid);
  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_pl_valid |-> rp_pl_be inside {4'h0, 4'h1, 4'h3, 4'h7, 4'hF, 4'hE, 4'hC, 4'h8, 4'h6, 4'h4,
                                       4'h2});
  a_first_word_at_lane2 :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_pl_valid && rp_pl_be != 4'd0 && !chk_first_done |->
      rp_pl_offset == 11'd0 && rp_pl_be[2] && !rp_pl_be[1] && !rp_pl_be[0]);
  a_offset_step :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_pl_valid && rp_pl_be != 4'd0 && chk_first_done |->
      rp_pl_offset == chk_next_offset && rp_pl_be[0]);
  a_trunc_is_last :
  assert property (@(posedge clk) disable iff (chk_off) rp_pl_trunc |-> rp_pl_valid && rp_pl_last);
  a_open_stream_flushed :
  assert property (@(posedge clk) disable iff (chk_off) rp_fact_valid && $past(
      rp_stream
  ) |-> rp_pl_valid && rp_pl_last && rp_pl_trunc);

  // One fact per MAC verdict, one cycle later
  a_fact_follows_verdict :
  assert property (@(posedge clk) disable iff (chk_off) rp_fact_valid == $past(rxm_verdict_valid));
  a_checked_clean :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_fact_valid && rp_fact_checked |-> rp_fact_reason == 5'd0 && chk_sess_seen);
  a_reason_is_header :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_fact_valid |-> rp_fact_reason inside {5'd0, 5'd5, 5'd6, 5'd7});
  a_tcp_flags_checked :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_fact_valid && (rp_fact_syn || rp_fact_rst || rp_fact_fin) |-> rp_fact_tcp);
  a_tcp_is_checked :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_fact_valid && rp_fact_tcp |-> rp_fact_checked);

  // Host port: one ack per request, and no entry changes under a header walk
  a_ack_has_request :
  assert property (@(posedge clk) disable iff (chk_off) rp_tbl_ack |-> $past(rr_rp_req));
  a_ack_single :
  assert property (@(posedge clk) disable iff (chk_off) rp_tbl_ack |=> !rp_tbl_ack);
  a_write_outside_walk :
  assert property (@(posedge clk) disable iff (chk_off) host_write |-> host_free);
  a_no_tcp_wildcard :
  assert property (@(posedge clk) disable iff (chk_off) (sess_tcp & sess_any_src) == 32'd0);
  a_request_served :
  assert property (@(posedge clk) disable iff (chk_off)
      rr_rp_req && host_free && !rp_tbl_ack |=> rp_tbl_ack);

  // FCS bytes never in the payload
  // A payload word in cycle c came from the pins in c - 3, so a control character on the
  // pins in c - 2 marks the FCS lanes of this word, and one in c - 3 makes it all FCS.
  reg [2:0] chk_term_lane_1;
  reg [2:0] chk_term_lane_2;
  reg [2:0] chk_term_lane_3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_term_lane_1 <= 3'd4;
      chk_term_lane_2 <= 3'd4;
      chk_term_lane_3 <= 3'd4;
    end else begin
      chk_term_lane_1 <= pin_ctl_lane;
      chk_term_lane_2 <= chk_term_lane_1;
      chk_term_lane_3 <= chk_term_lane_2;
    end
  end

  wire [3:0] chk_fcs_lanes = (chk_term_lane_3 != 3'd4) ? 4'b1111 :
      (chk_term_lane_2 == 3'd4) ? 4'b0000 : ~((4'b0001 << chk_term_lane_2[1:0]) - 4'b0001);

  a_fcs_not_payload :
  assert property (@(posedge clk) disable iff (chk_off)
      rp_pl_valid |-> (rp_pl_be & chk_fcs_lanes) == 4'b0000);

  // Walk state
  a_state_legal :
  assert property (@(posedge clk) disable iff (chk_off) rp_state <= 3'd5);
  a_stream_after_send :
  assert property (@(posedge clk) disable iff (chk_off) rp_stream |-> rp_fr_sent);
  a_data_apart_from_verdict :
  assert property (@(posedge clk) disable iff (chk_off) !(rxm_valid && rxm_verdict_valid));

endmodule

bind amb_rg_parser amb_rg_parser_chk u_rg_parser_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rxm_valid(rxm_valid),
    .rxm_verdict_valid(rxm_verdict_valid),
    .rp_pl_valid(rp_pl_valid),
    .rp_pl_be(rp_pl_be),
    .rp_pl_offset(rp_pl_offset),
    .rp_pl_last(rp_pl_last),
    .rp_pl_trunc(rp_pl_trunc),
    .rp_sess_valid(rp_sess_valid),
    .rp_fact_valid(rp_fact_valid),
    .rp_fact_reason(rp_fact_reason),
    .rp_fact_checked(rp_fact_checked),
    .rp_fact_tcp(rp_fact_tcp),
    .rp_fact_syn(rp_fact_syn),
    .rp_fact_rst(rp_fact_rst),
    .rp_fact_fin(rp_fact_fin),
    .rr_rp_req(rr_rp_req),
    .rp_tbl_ack(rp_tbl_ack),
    .host_write(host_write),
    .host_free(host_free),
    .rp_state(rp_state),
    .rp_stream(rp_stream),
    .rp_fr_sent(rp_fr_sent),
    .sess_tcp(sess_tcp),
    .sess_any_src(sess_any_src),
    .pin_ctl_lane(pin_ctl_lane)
);
