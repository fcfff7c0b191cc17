// Order-entry receive parser checker
module amb_oe_parser_chk (
    input wire clk,
    input wire rst_n,
    input wire rxm_valid,
    input wire rxm_verdict_valid,
    input wire prs_hdr_valid,
    input wire [5:0] prs_flags,
    input wire prs_mss_valid,
    input wire [10:0] prs_len,
    input wire prs_pay_valid,
    input wire [3:0] prs_pay_be,
    input wire prs_end_valid,
    input wire prs_end_pass,
    input wire prs_raw_valid,
    input wire prs_raw_sof,
    input wire prs_raw_end,
    input wire prs_raw_keep,
    input wire [10:0] prs_raw_len,
    input wire prs_ev_ip_csum,
    input wire prs_ev_tcp_csum,
    input wire prs_ev_fragment,
    input wire prs_ev_malformed,
    input wire prs_hdr_sent,
    input wire [2:0] opt_state
);

  localparam integer FLAG_SYN = 1;

  // Armed after the first reset
  reg chk_armed;
  initial chk_armed = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b1;
    end
  end
  wire chk_off = !rst_n || !chk_armed;

  // Matched segment: header, payload words, one end
  reg chk_seg_open;
  reg chk_pay_short;
  reg [11:0] chk_pay_bytes;
  reg [10:0] chk_len;
  wire [2:0] pay_count = {2'b00, prs_pay_be[0]} + {2'b00, prs_pay_be[1]} +
      {2'b00, prs_pay_be[2]} + {2'b00, prs_pay_be[3]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seg_open <= 1'b0;
      chk_pay_short <= 1'b0;
      chk_pay_bytes <= 12'd0;
      chk_len <= 11'd0;
    end else begin
      if (prs_hdr_valid) begin
        chk_seg_open <= 1'b1;
        chk_pay_short <= 1'b0;
        chk_pay_bytes <= 12'd0;
        chk_len <= prs_len;
      end else if (prs_end_valid) begin
        chk_seg_open <= 1'b0;
      end
      if (prs_pay_valid) begin
        chk_pay_bytes <= chk_pay_bytes + {9'd0, pay_count};
        chk_pay_short <= prs_pay_be != 4'hF;
      end
    end
  end

  a_header_single :
  assert property (@(posedge clk) disable iff (chk_off) prs_hdr_valid |-> !chk_seg_open);
  a_end_has_header :
  assert property (@(posedge clk) disable iff (chk_off) prs_end_valid |-> chk_seg_open);
  a_payload_in_segment :
  assert property (@(posedge clk) disable iff (chk_off) prs_pay_valid |-> chk_seg_open);
  a_payload_lanes :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_pay_valid |-> prs_pay_be inside {4'h1, 4'h3, 4'h7, 4'hF});
  a_payload_short_is_last :
  assert property (@(posedge clk) disable iff (chk_off) prs_pay_valid |-> !chk_pay_short);
  a_payload_length :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_end_valid && prs_end_pass |-> chk_pay_bytes == {1'b0, chk_len});
  a_payload_before_end :
  assert property (@(posedge clk) disable iff (chk_off) prs_end_valid |-> !prs_pay_valid);
  a_mss_on_syn :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_hdr_valid && prs_mss_valid |-> prs_flags[FLAG_SYN]);
  a_header_marks_frame :
  assert property (@(posedge clk) disable iff (chk_off) prs_hdr_valid |-> prs_hdr_sent);

  // Raw copy: whole words only, then one end with the byte count
  reg chk_raw_open;
  reg [9:0] chk_raw_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_raw_open  <= 1'b0;
      chk_raw_words <= 10'd0;
    end else begin
      if (prs_raw_valid) begin
        chk_raw_open  <= 1'b1;
        chk_raw_words <= prs_raw_sof ? 10'd1 : chk_raw_words + 10'd1;
      end
      if (prs_raw_end) begin
        chk_raw_open <= 1'b0;
      end
    end
  end

  a_raw_starts_with_sof :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_raw_valid && !chk_raw_open |-> prs_raw_sof);
  a_raw_sof_once :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_raw_valid && chk_raw_open |-> !prs_raw_sof);
  a_raw_end_open :
  assert property (@(posedge clk) disable iff (chk_off) prs_raw_end |-> chk_raw_open);
  a_raw_words_fit_length :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_raw_end |->
      ({1'b0, prs_raw_len} + 12'd3) >> 2 == {2'b00, chk_raw_words});
  a_raw_end_after_words :
  assert property (@(posedge clk) disable iff (chk_off) prs_raw_end |-> !prs_raw_valid);

  // Verdicts and counter pulses
  a_verdict_apart_from_data :
  assert property (@(posedge clk) disable iff (chk_off) !(rxm_valid && rxm_verdict_valid));
  a_one_reason :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      {prs_ev_ip_csum, prs_ev_tcp_csum, prs_ev_fragment, prs_ev_malformed}
  ));
  a_reason_not_kept :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_raw_end && (prs_ev_ip_csum || prs_ev_tcp_csum || prs_ev_fragment || prs_ev_malformed)
      |-> !prs_raw_keep);
  a_reason_fails_segment :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_end_valid && (prs_ev_tcp_csum || prs_ev_malformed) |-> !prs_end_pass);
  a_option_state_legal :
  assert property (@(posedge clk) disable iff (chk_off) opt_state <= 3'd5);

endmodule

bind amb_oe_parser amb_oe_parser_chk u_oe_parser_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rxm_valid(rxm_valid),
    .rxm_verdict_valid(rxm_verdict_valid),
    .prs_hdr_valid(prs_hdr_valid),
    .prs_flags(prs_flags),
    .prs_mss_valid(prs_mss_valid),
    .prs_len(prs_len),
    .prs_pay_valid(prs_pay_valid),
    .prs_pay_be(prs_pay_be),
    .prs_end_valid(prs_end_valid),
    .prs_end_pass(prs_end_pass),
    .prs_raw_valid(prs_raw_valid),
    .prs_raw_sof(prs_raw_sof),
    .prs_raw_end(prs_raw_end),
    .prs_raw_keep(prs_raw_keep),
    .prs_raw_len(prs_raw_len),
    .prs_ev_ip_csum(prs_ev_ip_csum),
    .prs_ev_tcp_csum(prs_ev_tcp_csum),
    .prs_ev_fragment(prs_ev_fragment),
    .prs_ev_malformed(prs_ev_malformed),
    .prs_hdr_sent(prs_hdr_sent),
    .opt_state(prs_opt[11:9])
);
