// Simulation twins of the commit control formal properties
// The formal harness follows one order with a free ID. Here a shadow queue follows every
// order instead, and the progress bound is checked in its one-cycle form, because the
// testbenches do not keep the builder ready.
module amb_commit_ctrl_formal_chk #(
    parameter integer TMPL_AW = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [TMPL_AW-1:0] re_fire_tmpl,
    input wire re_fire_bank,
    input wire [63:0] re_fire_price,
    input wire [31:0] re_fire_qty,
    input wire re_fire_policy,
    input wire [63:0] re_fire_ts,
    input wire rg_kill,
    input wire cc_ord_valid,
    input wire tx_ord_ready,
    input wire [TMPL_AW-1:0] cc_ord_tmpl,
    input wire cc_ord_bank,
    input wire [63:0] cc_ord_price,
    input wire [31:0] cc_ord_qty,
    input wire [63:0] cc_ord_oid,
    input wire [63:0] cc_ord_ts,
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
    input wire [3:0] cc_q_count,
    input wire [63:0] cc_q_oid[8],
    input wire cc_inflight
);

  localparam integer DEPTH = 8;
  localparam integer ENTRY_W = TMPL_AW + 2 + 64 + 32 + 64 + 64;

  // Shadow queue of every accepted order and the ID run it belongs to
  logic [ENTRY_W-1:0] shadow[DEPTH];
  logic [DEPTH-1:0] shadow_run;
  logic [2:0] shadow_rd;
  logic [2:0] shadow_wr;
  logic [3:0] shadow_count;
  logic pushed_any;
  logic [63:0] last_push_oid;
  logic run;

  // A push whose ID is not above the previous one follows a host load or a wrap and starts
  // a new run, and order is only checked inside a run.
  wire new_run = pushed_any && (cc_push_oid <= last_push_oid);
  wire push_run = new_run ? !run : run;
  wire [ENTRY_W-1:0] push_entry = {
    re_fire_tmpl, re_fire_bank, re_fire_policy, re_fire_price, re_fire_qty, cc_push_oid, re_fire_ts
  };
  wire [ENTRY_W-1:0] head_entry = shadow[shadow_rd];
  wire [ENTRY_W-1:0] ord_entry = {
    cc_ord_tmpl, cc_ord_bank, cc_q_policy[0], cc_ord_price, cc_ord_qty, cc_ord_oid, cc_ord_ts
  };
  wire [63:0] head_oid = head_entry[127:64];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_run <= '0;
      shadow_rd <= '0;
      shadow_wr <= '0;
      shadow_count <= '0;
      pushed_any <= 1'b0;
      last_push_oid <= '0;
      run <= 1'b0;
    end else begin
      if (cc_push) begin
        shadow[shadow_wr] <= push_entry;
        shadow_run[shadow_wr] <= push_run;
        shadow_wr <= shadow_wr + 3'd1;
        pushed_any <= 1'b1;
        last_push_oid <= cc_push_oid;
        run <= push_run;
      end
      if (cc_pop) shadow_rd <= shadow_rd + 3'd1;
      shadow_count <= shadow_count + {3'd0, cc_push} - {3'd0, cc_pop};
    end
  end

  // Last handover
  logic handed;
  logic handed_run;
  logic [63:0] handed_oid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed <= 1'b0;
      handed_run <= 1'b0;
      handed_oid <= '0;
    end else if (cc_ord_valid && tx_ord_ready) begin
      handed <= 1'b1;
      handed_run <= shadow_run[shadow_rd];
      handed_oid <= cc_ord_oid;
    end
  end

  // Queue bounds
  ap_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) cc_q_count <= 4'd8);
  ap_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_q_valid == 8'((9'd1 << cc_q_count) - 9'd1));
  ap_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) cc_push |-> cc_q_count < 4'd8);
  ap_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cc_pop |-> cc_q_valid[0]);

  // One exit at a time
  ap_exit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cc_discard, cc_drop_failed, cc_handover}
  ));
  ap_pop_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_pop == (cc_discard || cc_drop_failed || cc_handover));
  ap_handover_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cc_ord_valid && tx_ord_ready) == cc_handover);

  // Every order held once and leaving once, with its own fields
  ap_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count == cc_q_count);
  ap_exit_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_pop |-> shadow_count != 4'd0 && cc_q_oid[0] == head_oid);
  ap_handover_fields :
  assert property (@(posedge clk) disable iff (!rst_n) cc_ord_valid |-> ord_entry == head_entry);

  // Drops are counted in the next cycle
  ap_discard_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cc_discard |=> cc_ev_killed != 2'd0);
  ap_check_failed_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_drop_failed && cc_q_policy[0] |=> cc_ev_check_failed && !cc_ev_poisoned);
  ap_poisoned_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_drop_failed && !cc_q_policy[0] |=> cc_ev_poisoned && !cc_ev_check_failed);
  ap_push_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cc_push |=> cc_ev_queued);
  ap_queued_pushed :
  assert property (@(posedge clk) disable iff (!rst_n) !cc_push |=> !cc_ev_queued);

  // Handed over IDs strictly increase inside a run
  ap_oid_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_ord_valid && tx_ord_ready && handed && handed_run == shadow_run[shadow_rd] |->
          cc_ord_oid > handed_oid);

  // A head that may leave does leave, and kill empties the queue in 8 cycles
  ap_kill_drains :
  assert property (@(posedge clk) disable iff (!rst_n) rg_kill && cc_q_valid[0] |-> cc_pop);
  ap_kill_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rg_kill [* 8] |=> cc_q_count == 4'd0);
  ap_ready_takes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_q_valid[0] && (cc_q_known[0] || !cc_q_policy[0]) && tx_ord_ready && !cc_inflight |->
          cc_pop);

endmodule

bind amb_commit_ctrl amb_commit_ctrl_formal_chk #(
    .TMPL_AW(TMPL_AW)
) u_commit_ctrl_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .re_fire_tmpl(re_fire_tmpl),
    .re_fire_bank(re_fire_bank),
    .re_fire_price(re_fire_price),
    .re_fire_qty(re_fire_qty),
    .re_fire_policy(re_fire_policy),
    .re_fire_ts(re_fire_ts),
    .rg_kill(rg_kill),
    .cc_ord_valid(cc_ord_valid),
    .tx_ord_ready(tx_ord_ready),
    .cc_ord_tmpl(cc_ord_tmpl),
    .cc_ord_bank(cc_ord_bank),
    .cc_ord_price(cc_ord_price),
    .cc_ord_qty(cc_ord_qty),
    .cc_ord_oid(cc_ord_oid),
    .cc_ord_ts(cc_ord_ts),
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
    .cc_q_count(cc_q_count),
    .cc_q_oid(cc_q_oid),
    .cc_inflight(cc_inflight)
);
