// Header parser checker
module amb_hdr_parser_chk (
    input wire clk,
    input wire rst_n,
    input wire rxm_valid,
    input wire rxm_verdict_valid,
    input wire hp_valid,
    input wire [3:0] hp_be,
    input wire hp_sop,
    input wire hp_eop,
    input wire hp_cut,
    input wire hp_match,
    input wire hp_verdict_valid,
    input wire hp_verdict_pass,
    input wire hp_ev_not_udp,
    input wire hp_ev_ip_err,
    input wire hp_ev_ip_csum_err,
    input wire hp_ev_no_feed,
    input wire hp_ev_packet,
    input wire hp_ev_truncated,
    input wire ta_hp_req,
    input wire hp_ta_ack,
    input wire [2:0] hp_state,
    input wire hp_su_go_s1,
    input wire hp_su_go_s2
);

  // Payload stream: match, then sop through eop
  reg chk_matched;
  reg chk_open;
  reg [1:0] chk_verdicts;
  reg chk_short;
  reg chk_match_q;
  reg chk_withdrawn;

  // A match that is not counted the next cycle had its UDP length in the FCS
  wire chk_withdrawn_now = chk_withdrawn || (chk_match_q && !hp_ev_packet);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_matched <= 1'b0;
      chk_open <= 1'b0;
      chk_verdicts <= 2'd0;
      chk_short <= 1'b0;
      chk_match_q <= 1'b0;
      chk_withdrawn <= 1'b0;
    end else begin
      chk_match_q   <= hp_match;
      chk_withdrawn <= chk_withdrawn_now && !(hp_valid && hp_eop);
      if (hp_valid && hp_eop) begin
        chk_short <= 1'b0;
      end else if (hp_valid && !hp_be[3]) begin
        chk_short <= 1'b1;
      end
      if (hp_match) begin
        chk_matched <= 1'b1;
      end else if (hp_valid && hp_sop) begin
        chk_matched <= 1'b0;
      end
      if (hp_valid && hp_eop) begin
        chk_open <= 1'b0;
      end else if (hp_valid && hp_sop) begin
        chk_open <= 1'b1;
      end
      chk_verdicts <= chk_verdicts + {1'b0, rxm_verdict_valid} - {1'b0, hp_verdict_valid};
    end
  end

  a_sop_after_match :
  assert property (@(posedge clk) disable iff (!rst_n) hp_valid && hp_sop |-> chk_matched);
  a_word_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) hp_valid && !hp_sop |-> chk_open);
  a_match_outside_stream :
  assert property (@(posedge clk) disable iff (!rst_n) hp_match |-> !chk_open && !hp_valid);
  a_verdict_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n) hp_verdict_valid |-> !chk_open);
  a_verdict_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(hp_verdict_valid && hp_valid));
  a_cut_on_eop :
  assert property (@(posedge clk) disable iff (!rst_n) hp_valid && hp_cut |-> hp_eop);
  a_cut_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      hp_valid && hp_cut |-> ##1 hp_verdict_valid && !hp_verdict_pass);
  a_be_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      hp_valid |-> hp_be inside {4'h0, 4'h1, 4'h2, 4'h3, 4'h4, 4'h6, 4'h7, 4'h8, 4'hC, 4'hE,
                                 4'hF});
  // A partial word inside the stream is the last word of a cut frame
  a_short_then_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      hp_valid && chk_short |-> hp_cut && hp_be == 4'h0);

  // Verdicts in order, each two cycles after the MAC's
  a_verdict_delay :
  assert property (@(posedge clk) disable iff (!rst_n) rxm_verdict_valid |-> ##2 hp_verdict_valid);
  a_verdict_count :
  assert property (@(posedge clk) disable iff (!rst_n) chk_verdicts <= 2'd2);
  a_no_input_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(rxm_valid && rxm_verdict_valid));

  // One header outcome at a time
  a_header_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hp_ev_not_udp, hp_ev_ip_err, hp_ev_ip_csum_err, hp_ev_no_feed, hp_ev_packet}
  ));
  a_packet_after_match :
  assert property (@(posedge clk) disable iff (!rst_n) hp_ev_packet |-> chk_match_q);
  a_withdrawn_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      hp_valid && chk_withdrawn_now |-> hp_sop && hp_eop && hp_cut && hp_be == 4'h0);
  a_truncated_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      hp_ev_truncated |-> ##1 hp_verdict_valid && !hp_verdict_pass);

  // Host port waits for the datapath
  a_ack_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hp_ta_ack |=> !hp_ta_ack);
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) hp_ta_ack |-> $past(ta_hp_req));
  a_ack_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) hp_ta_ack |-> $past(
      hp_state != 3'd1 && hp_state != 3'd2 && hp_state != 3'd3 && !hp_su_go_s1 && !hp_su_go_s2
  ));

endmodule

bind amb_hdr_parser amb_hdr_parser_chk u_hdr_parser_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rxm_valid(rxm_valid),
    .rxm_verdict_valid(rxm_verdict_valid),
    .hp_valid(hp_valid),
    .hp_be(hp_be),
    .hp_sop(hp_sop),
    .hp_eop(hp_eop),
    .hp_cut(hp_cut),
    .hp_match(hp_match),
    .hp_verdict_valid(hp_verdict_valid),
    .hp_verdict_pass(hp_verdict_pass),
    .hp_ev_not_udp(hp_ev_not_udp),
    .hp_ev_ip_err(hp_ev_ip_err),
    .hp_ev_ip_csum_err(hp_ev_ip_csum_err),
    .hp_ev_no_feed(hp_ev_no_feed),
    .hp_ev_packet(hp_ev_packet),
    .hp_ev_truncated(hp_ev_truncated),
    .ta_hp_req(ta_hp_req),
    .hp_ta_ack(hp_ta_ack),
    .hp_state(hp_state),
    .hp_su_go_s1(hp_su_go_s1),
    .hp_su_go_s2(hp_su_go_s2)
);
