// Commit control checker
module amb_commit_ctrl_chk (
    input wire clk,
    input wire rst_n,
    input wire re_fire_valid,
    input wire rg_kill,
    input wire rg_oid_load,
    input wire cc_push,
    input wire cc_pop,
    input wire cc_handover,
    input wire cc_discard,
    input wire cc_drop_failed,
    input wire cc_fire_killed,
    input wire cc_fire_rate_limited,
    input wire cc_fire_queue_full,
    input wire cc_take_token,
    input wire [16:0] cc_tokens,
    input wire [63:0] cc_push_oid,
    input wire [7:0] cc_q_valid,
    input wire [3:0] cc_q_count,
    input wire cc_ord_valid,
    input wire tx_ord_ready,
    input wire [63:0] cc_ord_oid,
    input wire tx_ord_done,
    input wire cc_ev_fire,
    input wire [1:0] cc_ev_killed,
    input wire cc_ev_rate_limited,
    input wire cc_ev_queue_full,
    input wire cc_ev_check_failed,
    input wire cc_ev_poisoned
);

  localparam integer DEPTH = 8;

  // Shadow queue of order IDs
  reg [63:0] chk_oid[0:DEPTH-1];
  reg [2:0] chk_oid_wr;
  reg [2:0] chk_oid_rd;
  reg [3:0] chk_oid_count;
  reg [63:0] chk_last_oid;
  reg chk_oid_seen;
  reg chk_oid_loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_oid_wr <= 3'd0;
      chk_oid_rd <= 3'd0;
      chk_oid_count <= 4'd0;
      chk_oid_seen <= 1'b0;
      chk_oid_loaded <= 1'b0;
      chk_last_oid <= 64'd0;
    end else begin
      if (cc_push) begin
        chk_oid[chk_oid_wr] <= cc_push_oid;
        chk_oid_wr <= chk_oid_wr + 3'd1;
        chk_last_oid <= cc_push_oid;
        chk_oid_seen <= 1'b1;
      end
      if (cc_pop) begin
        chk_oid_rd <= chk_oid_rd + 3'd1;
      end
      chk_oid_count <= chk_oid_count + {3'd0, cc_push} - {3'd0, cc_pop};
      if (cc_push) begin
        chk_oid_loaded <= 1'b0;
      end else if (rg_oid_load) begin
        chk_oid_loaded <= 1'b1;
      end
    end
  end

  // Order in transmission as seen at the ports
  reg chk_inflight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_inflight <= 1'b0;
    end else if (cc_ord_valid && tx_ord_ready) begin
      chk_inflight <= 1'b1;
    end else if (tx_ord_done) begin
      chk_inflight <= 1'b0;
    end
  end

  // Totals of every outcome, from the event outputs
  reg [31:0] chk_fires;
  reg [31:0] chk_ended;
  reg chk_handover_s1;

  wire [31:0] chk_ended_now = {31'd0, chk_handover_s1} + {31'd0, cc_ev_queue_full} +
      {31'd0, cc_ev_rate_limited} + {31'd0, cc_ev_check_failed} + {31'd0, cc_ev_poisoned} +
      {30'd0, cc_ev_killed};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_fires <= 32'd0;
      chk_ended <= 32'd0;
      chk_handover_s1 <= 1'b0;
    end else begin
      chk_fires <= chk_fires + {31'd0, cc_ev_fire};
      chk_ended <= chk_ended + chk_ended_now;
      chk_handover_s1 <= cc_ord_valid && tx_ord_ready;
    end
  end

  // Queue bounds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cc_push |-> cc_q_count < 4'd8);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cc_q_count <= 4'd8);
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, cc_q_valid} == ((9'd1 << cc_q_count) - 9'd1));
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cc_pop |-> cc_q_valid[0]);

  // Order IDs step by one between loads, wrapping at 2^64
  a_oid_increase :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_push && chk_oid_seen && !chk_oid_loaded && !rg_oid_load |->
          cc_push_oid == chk_last_oid + 64'd1);

  // Every queued order leaves exactly once, in order
  a_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n) chk_oid_count == cc_q_count);
  a_handover_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_ord_valid |-> chk_oid_count != 4'd0 && cc_ord_oid == chk_oid[chk_oid_rd]);
  a_one_exit :
  assert property (@(posedge clk) disable iff (!rst_n) cc_pop |-> $onehot(
      {cc_discard, cc_drop_failed, cc_handover}
  ));
  a_handover_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_ord_valid && tx_ord_ready |-> cc_handover && cc_pop);

  // One order in transmission at a time
  a_no_handover_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) cc_ord_valid |-> !chk_inflight);
  a_done_when_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ord_done |-> chk_inflight);

  // Kill holds every order back
  a_kill_no_handover :
  assert property (@(posedge clk) disable iff (!rst_n) rg_kill |-> !cc_ord_valid && !cc_push);

  // Every fire has exactly one outcome, and every outcome is counted
  a_fire_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) re_fire_valid |-> $onehot(
      {cc_push, cc_fire_killed, cc_fire_rate_limited, cc_fire_queue_full}
  ));
  a_no_outcome_without_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      !re_fire_valid |-> !(cc_push || cc_fire_killed || cc_fire_rate_limited ||
                           cc_fire_queue_full));
  a_counts_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fires + {31'd0, cc_ev_fire} == chk_ended + chk_ended_now + {28'd0, cc_q_count});
  a_token_present :
  assert property (@(posedge clk) disable iff (!rst_n) cc_take_token |-> cc_tokens != 17'd0);

endmodule

bind amb_commit_ctrl amb_commit_ctrl_chk u_commit_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .re_fire_valid(re_fire_valid),
    .rg_kill(rg_kill),
    .rg_oid_load(rg_oid_load),
    .cc_push(cc_push),
    .cc_pop(cc_pop),
    .cc_handover(cc_handover),
    .cc_discard(cc_discard),
    .cc_drop_failed(cc_drop_failed),
    .cc_fire_killed(cc_fire_killed),
    .cc_fire_rate_limited(cc_fire_rate_limited),
    .cc_fire_queue_full(cc_fire_queue_full),
    .cc_take_token(cc_take_token),
    .cc_tokens(cc_tokens),
    .cc_push_oid(cc_push_oid),
    .cc_q_valid(cc_q_valid),
    .cc_q_count(cc_q_count),
    .cc_ord_valid(cc_ord_valid),
    .tx_ord_ready(tx_ord_ready),
    .cc_ord_oid(cc_ord_oid),
    .tx_ord_done(tx_ord_done),
    .cc_ev_fire(cc_ev_fire),
    .cc_ev_killed(cc_ev_killed),
    .cc_ev_rate_limited(cc_ev_rate_limited),
    .cc_ev_queue_full(cc_ev_queue_full),
    .cc_ev_check_failed(cc_ev_check_failed),
    .cc_ev_poisoned(cc_ev_poisoned)
);
