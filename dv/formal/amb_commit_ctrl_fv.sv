// Formal harness for amb_commit_ctrl, bound into the unit
// We follow one order, picked by an arbitrary constant order ID, from the cycle it is
// pushed until it leaves the queue, and check that it is held in exactly one slot with its
// own fields, leaves once, and is counted when it is dropped. Since the ID is free, this
// covers every order. The progress task replaces the safety checks with a bound on how long
// a head that may leave is held back.
module amb_commit_ctrl_fv #(
    parameter integer TMPL_AW = 8
) (
    input wire clk,
    input wire rst_n,
    input wire re_fire_valid,
    input wire [TMPL_AW-1:0] re_fire_tmpl,
    input wire re_fire_bank,
    input wire [63:0] re_fire_price,
    input wire [31:0] re_fire_qty,
    input wire re_fire_policy,
    input wire [63:0] re_fire_ts,
    input wire rg_kill,
    input wire rg_oid_load,
    input wire [63:0] rg_oid_value,
    input wire [63:0] cc_next_oid,
    input wire cc_ord_valid,
    input wire tx_ord_ready,
    input wire [TMPL_AW-1:0] cc_ord_tmpl,
    input wire cc_ord_bank,
    input wire [63:0] cc_ord_price,
    input wire [31:0] cc_ord_qty,
    input wire [63:0] cc_ord_oid,
    input wire [63:0] cc_ord_ts,
    input wire tx_ord_done,
    input wire [1:0] cc_ev_killed,
    input wire cc_ev_check_failed,
    input wire cc_ev_poisoned,
    input wire cc_ev_queued,
    input wire cc_push,
    input wire cc_pop,
    input wire cc_discard,
    input wire cc_drop_failed,
    input wire cc_handover,
    input wire [63:0] cc_push_oid,
    input wire [7:0] cc_q_valid,
    input wire [7:0] cc_q_known,
    input wire [7:0] cc_q_policy,
    input wire [7:0] cc_q_bank,
    input wire [3:0] cc_q_count,
    input wire [TMPL_AW-1:0] cc_q_tmpl[0:7],
    input wire [63:0] cc_q_price[0:7],
    input wire [31:0] cc_q_qty[0:7],
    input wire [63:0] cc_q_oid[0:7],
    input wire [63:0] cc_q_ts[0:7],
    input wire cc_inflight
);

  localparam integer DEPTH = 8;
  localparam [63:0] OID_MAX = {64{1'b1}};
  localparam [7:0] DEPTH_CODE = 8'd8;
  localparam integer FIELDS_W = TMPL_AW + 2 + 64 + 32 + 64;

  // Cycles from handover to tx_ord_done that the progress task allows
  localparam integer DONE_MAX = 4;

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

  // Queue occupancy, in every task
  wire [7:0] fv_count_mask = (8'd1 << cc_q_count) - 8'd1;

  always @(*) begin
    if (fv_live) begin
      a_count_max : assert ({4'd0, cc_q_count} <= DEPTH_CODE);
      a_valid_count : assert (cc_q_valid == fv_count_mask);
    end
  end

`ifdef FV_FIELDS

  // Fields tied to the order ID
  // Queue slots move every field of an entry together and never look at the values, so we
  // give each fire fields that are a fixed function of the ID it takes. A slot or handover
  // whose fields do not match its ID then shows a field that was mixed up or lost.
  function automatic [FIELDS_W-1:0] fv_fields(input [63:0] oid);
    fv_fields = {oid[TMPL_AW-1:0], oid[5], ^oid[15:8], ~oid, oid[47:16], {oid[31:0], oid[63:32]}};
  endfunction

  always @(*) begin
    if (cc_push) begin
      assume ({re_fire_tmpl, re_fire_bank, re_fire_policy, re_fire_price, re_fire_qty,
               re_fire_ts} == fv_fields(cc_push_oid));
    end
  end

  wire [FIELDS_W-1:0] fv_ord_fields = {
    cc_ord_tmpl, cc_ord_bank, cc_q_policy[0], cc_ord_price, cc_ord_qty, cc_ord_ts
  };
  reg [DEPTH-1:0] fv_slot_ok;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      fv_slot_ok[slot] = !cc_q_valid[slot] ||
          ({cc_q_tmpl[slot], cc_q_bank[slot], cc_q_policy[slot], cc_q_price[slot],
            cc_q_qty[slot], cc_q_ts[slot]} == fv_fields(cc_q_oid[slot]));
    end
  end

  always @(*) begin
    if (fv_live) begin
      a_slot_fields : assert (&fv_slot_ok);
      a_handover_fields : assert (!cc_ord_valid || fv_ord_fields == fv_fields(cc_ord_oid));
    end
  end

`elsif FV_QUEUE

  // Order ID rules
  // A host load may set the next ID below IDs still queued, and the order check would then
  // fail by design, so loads are taken only at or above the next ID. IDs wrap only after
  // 2^64 orders, so traces stop before the next ID reaches its top value.
  always @(*) begin
    if (rg_oid_load) assume (rg_oid_value >= cc_next_oid && rg_oid_value != OID_MAX);
    assume (cc_next_oid != OID_MAX);
  end

  // Tracked order
  // The target ID has no reset and holds its value, so it starts at any value and stays
  reg [63:0] fv_target;

  always @(posedge clk) fv_target <= fv_target;

  reg  fv_seen;
  reg  fv_gone;

  wire fv_push_target = cc_push && (cc_push_oid == fv_target);
  wire fv_head_target = cc_q_valid[0] && (cc_q_oid[0] == fv_target);
  wire fv_exit_target = cc_pop && fv_head_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_seen <= 1'b0;
      fv_gone <= 1'b0;
    end else begin
      if (fv_push_target) fv_seen <= 1'b1;
      if (fv_exit_target) fv_gone <= 1'b1;
    end
  end

  // Slots holding the tracked order, and slots in ID order
  reg [DEPTH-1:0] fv_hits;
  reg [DEPTH-1:0] fv_sorted;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      fv_hits[slot] = cc_q_valid[slot] && (cc_q_oid[slot] == fv_target);
      if (slot == DEPTH - 1 || !cc_q_valid[slot+1]) begin
        fv_sorted[slot] = !cc_q_valid[slot] || (cc_q_oid[slot] < cc_next_oid);
      end else begin
        fv_sorted[slot] = cc_q_oid[slot] < cc_q_oid[slot+1];
      end
    end
  end

  // Last order ID handed over
  reg fv_handed;
  reg [63:0] fv_last_oid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_handed   <= 1'b0;
      fv_last_oid <= 64'd0;
    end else if (cc_ord_valid && tx_ord_ready) begin
      fv_handed   <= 1'b1;
      fv_last_oid <= cc_ord_oid;
    end
  end

  // Exits of the previous cycle, for their event outputs
  reg fv_discard_s1;
  reg fv_drop_s1;
  reg fv_drop_wait_s1;
  reg fv_push_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_discard_s1 <= 1'b0;
      fv_drop_s1 <= 1'b0;
      fv_drop_wait_s1 <= 1'b0;
      fv_push_s1 <= 1'b0;
    end else begin
      fv_discard_s1 <= cc_discard;
      fv_drop_s1 <= cc_drop_failed;
      fv_drop_wait_s1 <= cc_q_policy[0];
      fv_push_s1 <= cc_push;
    end
  end

  // Cycles in a row with kill active, saturating
  reg [3:0] fv_kill_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_kill_run <= 4'd0;
    else if (!rg_kill) fv_kill_run <= 4'd0;
    else if (fv_kill_run != 4'hF) fv_kill_run <= fv_kill_run + 4'd1;
  end

  wire [2:0] fv_exits = {cc_discard, cc_drop_failed, cc_handover};

  always @(*) begin
    if (fv_live) begin
      // Queue bounds
      a_push_room : assert (!cc_push || cc_q_count < 4'd8);
      a_pop_valid : assert (!cc_pop || cc_q_valid[0]);

      // One exit at a time
      a_exit_onehot : assert ((fv_exits & (fv_exits - 3'd1)) == 3'd0);
      a_pop_exit : assert (cc_pop == (cc_discard || cc_drop_failed || cc_handover));
      a_handover_port : assert ((cc_ord_valid && tx_ord_ready) == cc_handover);

      // Tracked order held in exactly one slot from push to exit
      a_id_fresh : assert (!(fv_push_target && fv_seen));
      a_absent_before : assert (fv_seen || fv_hits == 8'd0);
      a_absent_after : assert (!fv_gone || fv_hits == 8'd0);
      a_held_once :
      assert (!fv_seen || fv_gone || (fv_hits != 8'd0 && (fv_hits & (fv_hits - 8'd1)) == 8'd0));
      a_exit_once : assert (!(fv_exit_target && fv_gone));
      a_gone_seen : assert (!fv_gone || fv_seen);
      a_seen_below : assert (!fv_seen || fv_target < cc_next_oid);
      a_gone_ahead : assert (!(fv_gone && cc_q_valid[0]) || fv_target < cc_q_oid[0]);

      // Drops are counted in the next cycle
      a_discard_counted : assert (!fv_discard_s1 || cc_ev_killed != 2'd0);
      a_drop_counted :
      assert (!fv_drop_s1 ||
          (fv_drop_wait_s1 ? cc_ev_check_failed && !cc_ev_poisoned :
                             cc_ev_poisoned && !cc_ev_check_failed));
      a_push_counted : assert (fv_push_s1 == cc_ev_queued);

      // Handed over IDs strictly increase
      a_oid_order :
      assert (!(cc_ord_valid && tx_ord_ready && fv_handed) || cc_ord_oid > fv_last_oid);
      a_oid_sorted : assert (&fv_sorted);
      a_oid_behind : assert (!(fv_handed && cc_q_valid[0]) || fv_last_oid < cc_q_oid[0]);
      a_oid_next : assert (!fv_handed || fv_last_oid < cc_next_oid);

      // A head that may leave does leave, and kill empties the queue in 8 cycles
      a_kill_drains : assert (!(rg_kill && cc_q_valid[0]) || cc_pop);
      a_kill_empty : assert (fv_kill_run < 4'd8 || cc_q_count == 4'd0);
      a_kill_rate :
      assert (fv_kill_run >= 4'd8 || {1'b0, cc_q_count} + {1'b0, fv_kill_run} <= 5'd8);
      a_ready_takes :
      assert (!(cc_q_valid[0] && (cc_q_known[0] || !cc_q_policy[0]) &&
          tx_ord_ready && !cc_inflight) || cc_pop);
    end
  end

`ifdef FV_COVER
  // Every way out is reachable for the tracked order
  always @(*) begin
    if (fv_live) begin
      c_queue_full : cover (cc_q_count == 4'd8 && re_fire_valid && !rg_kill);
      c_kill_full : cover (fv_kill_run == 4'd7 && cc_q_count == 4'd1);
      c_target_last : cover (fv_seen && fv_hits[DEPTH-1]);
      c_target_handed : cover (fv_exit_target && cc_handover && fv_handed);
      c_target_killed : cover (fv_exit_target && cc_discard);
      c_target_check_failed : cover (fv_exit_target && cc_drop_failed && cc_q_policy[0]);
      c_target_poisoned : cover (fv_exit_target && cc_drop_failed && !cc_q_policy[0]);
    end
  end
`endif

`elsif FV_PROGRESS

  // Builder and transmit MAC model
  // The builder is always ready, and the transmit MAC ends an order between one and
  // DONE_MAX cycles after its handover. Done pulses come only while an order is out,
  // as in the top level.
  reg fv_out;
  reg [3:0] fv_out_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_out <= 1'b0;
      fv_out_age <= 4'd0;
    end else if (cc_ord_valid && tx_ord_ready) begin
      fv_out <= 1'b1;
      fv_out_age <= 4'd1;
    end else if (tx_ord_done) begin
      fv_out <= 1'b0;
      fv_out_age <= 4'd0;
    end else if (fv_out) begin
      fv_out_age <= fv_out_age + 4'd1;
    end
  end

  always @(*) begin
    assume (tx_ord_ready);
    if (!fv_out) assume (!tx_ord_done);
    if (fv_out && fv_out_age >= DONE_MAX[3:0]) assume (tx_ord_done);
  end

  // Cycles that a head with a known verdict, or under send-and-poison, has waited
  reg [3:0] fv_stall;
  wire fv_head_ready = cc_q_valid[0] && (cc_q_known[0] || !cc_q_policy[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_stall <= 4'd0;
    end else if (fv_head_ready && !cc_pop) begin
      fv_stall <= fv_stall + 4'd1;
    end else begin
      fv_stall <= 4'd0;
    end
  end

  always @(*) begin
    if (fv_live) begin
      a_inflight_model : assert (cc_inflight == fv_out);
      a_head_bound : assert (fv_stall <= DONE_MAX[3:0]);
      a_head_leaves : assert (!(fv_head_ready && fv_stall == DONE_MAX[3:0]) || cc_pop);
    end
  end

`ifdef FV_COVER
  // The bound is met, so it is exact
  always @(*) begin
    if (fv_live) c_bound_met : cover (fv_head_ready && fv_stall == DONE_MAX[3:0]);
  end
`endif

`endif

endmodule

bind amb_commit_ctrl amb_commit_ctrl_fv #(
    .TMPL_AW(TMPL_AW)
) u_commit_ctrl_fv (
    .clk(clk),
    .rst_n(rst_n),
    .re_fire_valid(re_fire_valid),
    .re_fire_tmpl(re_fire_tmpl),
    .re_fire_bank(re_fire_bank),
    .re_fire_price(re_fire_price),
    .re_fire_qty(re_fire_qty),
    .re_fire_policy(re_fire_policy),
    .re_fire_ts(re_fire_ts),
    .rg_kill(rg_kill),
    .rg_oid_load(rg_oid_load),
    .rg_oid_value(rg_oid_value),
    .cc_next_oid(cc_next_oid),
    .cc_ord_valid(cc_ord_valid),
    .tx_ord_ready(tx_ord_ready),
    .cc_ord_tmpl(cc_ord_tmpl),
    .cc_ord_bank(cc_ord_bank),
    .cc_ord_price(cc_ord_price),
    .cc_ord_qty(cc_ord_qty),
    .cc_ord_oid(cc_ord_oid),
    .cc_ord_ts(cc_ord_ts),
    .tx_ord_done(tx_ord_done),
    .cc_ev_killed(cc_ev_killed),
    .cc_ev_check_failed(cc_ev_check_failed),
    .cc_ev_poisoned(cc_ev_poisoned),
    .cc_ev_queued(cc_ev_queued),
    .cc_push(cc_push),
    .cc_pop(cc_pop),
    .cc_discard(cc_discard),
    .cc_drop_failed(cc_drop_failed),
    .cc_handover(cc_handover),
    .cc_push_oid(cc_push_oid),
    .cc_q_valid(cc_q_valid),
    .cc_q_known(cc_q_known),
    .cc_q_policy(cc_q_policy),
    .cc_q_bank(cc_q_bank),
    .cc_q_count(cc_q_count),
    .cc_q_tmpl(cc_q_tmpl),
    .cc_q_price(cc_q_price),
    .cc_q_qty(cc_q_qty),
    .cc_q_oid(cc_q_oid),
    .cc_q_ts(cc_q_ts),
    .cc_inflight(cc_inflight)
);
