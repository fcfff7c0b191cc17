// Field extractor checker
module amb_field_extract_chk (
    input wire clk,
    input wire rst_n,
    input wire hp_valid,
    input wire [3:0] hp_be,
    input wire hp_sop,
    input wire hp_eop,
    input wire hp_cut,
    input wire hp_match,
    input wire [7:0] hp_ctx_keyspace,
    input wire hp_ctx_bank,
    input wire fx_key_valid,
    input wire [3:0] fx_key_msg,
    input wire [7:0] fx_key_space,
    input wire fx_key_bank,
    input wire fx_rec_valid,
    input wire [3:0] fx_rec_msg,
    input wire [1:0] fx_rec_kind,
    input wire fx_verdict_valid,
    input wire ta_fx_req,
    input wire fx_ta_ack,
    input wire fx_cx_on,
    input wire fx_cx_load_s1,
    input wire fx_cx_end_s2,
    input wire [2:0] fx_malformed_pend,
    input wire fx_ev_msg,
    input wire fx_ev_malformed,
    input wire fx_ev_unknown_type
);

  localparam [1:0] REC_NORMAL = 2'd0;
  localparam [1:0] REC_NOKEY = 2'd1;
  localparam [1:0] REC_ABANDON = 2'd2;

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // Keys waiting for their record, and the next message number
  reg chk_key_wait;
  reg [3:0] chk_key_num;
  reg [3:0] chk_num_next;
  reg chk_verdict_seen;
  reg chk_open;
  reg chk_gap;
  reg chk_before_sop;
  reg chk_withdrawn;

  wire rec_keyed = fx_rec_valid && (fx_rec_kind != REC_NOKEY);
  wire rec_nokey = fx_rec_valid && (fx_rec_kind == REC_NOKEY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_key_wait <= 1'b0;
      chk_key_num <= 4'd0;
      chk_num_next <= 4'd0;
      chk_verdict_seen <= 1'b0;
      chk_open <= 1'b0;
      chk_gap <= 1'b0;
      chk_before_sop <= 1'b0;
      chk_withdrawn <= 1'b0;
    end else begin
      if (fx_key_valid) begin
        chk_key_wait <= 1'b1;
        chk_key_num  <= fx_key_msg;
      end else if (rec_keyed) begin
        chk_key_wait <= 1'b0;
      end
      chk_num_next <= chk_num_next + {3'd0, fx_key_valid} + {3'd0, rec_nokey};
      if (hp_match) begin
        chk_verdict_seen <= 1'b0;
      end else if (fx_verdict_valid) begin
        chk_verdict_seen <= 1'b1;
      end
      if (hp_valid && hp_eop) begin
        chk_open <= 1'b0;
        chk_gap  <= 1'b0;
      end else if (hp_valid && hp_sop) begin
        chk_open <= 1'b1;
        chk_gap  <= 1'b0;
      end else if (chk_open && !hp_valid) begin
        chk_gap <= 1'b1;
      end
      if (hp_match) begin
        chk_before_sop <= 1'b1;
        chk_withdrawn  <= 1'b0;
      end else if (hp_valid && hp_sop) begin
        chk_before_sop <= 1'b0;
        chk_withdrawn  <= hp_cut && (hp_be == 4'h0);
      end
    end
  end

  // Each key is followed by one NORMAL or ABANDON record with its number
  a_keyed_record_has_key :
  assert property (@(posedge clk) disable iff (checks_off)
      rec_keyed |-> chk_key_wait && (fx_rec_msg == chk_key_num));
  a_nokey_record_alone :
  assert property (@(posedge clk) disable iff (checks_off) rec_nokey |-> !chk_key_wait);
  a_key_after_record :
  assert property (@(posedge clk) disable iff (checks_off) fx_key_valid |-> !chk_key_wait || rec_keyed);

  // Message numbers count records in order
  a_nokey_number :
  assert property (@(posedge clk) disable iff (checks_off) rec_nokey |-> fx_rec_msg == chk_num_next);
  a_key_number :
  assert property (@(posedge clk) disable iff (checks_off)
      fx_key_valid |-> fx_key_msg == chk_num_next + {3'd0, rec_nokey});
  a_key_context :
  assert property (@(posedge clk) disable iff (checks_off)
      fx_key_valid |-> fx_key_space == hp_ctx_keyspace && fx_key_bank == hp_ctx_bank);
  a_record_kind :
  assert property (@(posedge clk) disable iff (checks_off)
      fx_rec_valid |-> fx_rec_kind inside {REC_NORMAL, REC_NOKEY, REC_ABANDON});

  // Verdicts come behind every key and record of their frame
  a_no_verdict_on_wait :
  assert property (@(posedge clk) disable iff (checks_off) fx_verdict_valid |-> !chk_key_wait);
  a_verdict_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      fx_verdict_valid |-> !fx_rec_valid && !fx_key_valid);
  a_nothing_after_verdict :
  assert property (@(posedge clk) disable iff (checks_off)
      chk_verdict_seen |-> !fx_rec_valid && !fx_key_valid);

  // One message is captured at a time, and the last one ends by the cycle the next one loads
  a_context_free_on_load :
  assert property (@(posedge clk) disable iff (checks_off) fx_cx_load_s1 |-> !fx_cx_on || fx_cx_end_s2);
  a_malformed_bounded :
  assert property (@(posedge clk) disable iff (checks_off) fx_malformed_pend <= 3'd2);

  // Payload bytes arrive in consecutive cycles; only the word that ends a cut stream may follow a gap
  a_gap_only_before_cut :
  assert property (@(posedge clk) disable iff (checks_off)
      hp_valid && chk_gap |-> hp_eop && (hp_be == 4'h0));

  // A stream that starts with its empty cut word had its match withdrawn and counts nothing
  a_withdrawn_quiet :
  assert property (@(posedge clk) disable iff (checks_off)
      chk_before_sop || chk_withdrawn |-> !fx_ev_msg && !fx_ev_malformed && !fx_ev_unknown_type);

  // Host port
  a_ack_on_request :
  assert property (@(posedge clk) disable iff (checks_off) fx_ta_ack |-> $past(ta_fx_req));

endmodule

bind amb_field_extract amb_field_extract_chk u_amb_field_extract_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hp_valid(hp_valid),
    .hp_be(hp_be),
    .hp_sop(hp_sop),
    .hp_eop(hp_eop),
    .hp_cut(hp_cut),
    .hp_match(hp_match),
    .hp_ctx_keyspace(hp_ctx_keyspace),
    .hp_ctx_bank(hp_ctx_bank),
    .fx_key_valid(fx_key_valid),
    .fx_key_msg(fx_key_msg),
    .fx_key_space(fx_key_space),
    .fx_key_bank(fx_key_bank),
    .fx_rec_valid(fx_rec_valid),
    .fx_rec_msg(fx_rec_msg),
    .fx_rec_kind(fx_rec_kind),
    .fx_verdict_valid(fx_verdict_valid),
    .ta_fx_req(ta_fx_req),
    .fx_ta_ack(fx_ta_ack),
    .fx_cx_on(fx_cx_on),
    .fx_cx_load_s1(fx_cx_load_s1),
    .fx_cx_end_s2(fx_cx_end_s2),
    .fx_malformed_pend(fx_malformed_pend),
    .fx_ev_msg(fx_ev_msg),
    .fx_ev_malformed(fx_ev_malformed),
    .fx_ev_unknown_type(fx_ev_unknown_type)
);
