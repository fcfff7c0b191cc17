// Commit control.
// Every fire is checked against the kill switch, the token bucket and the queue space in its
// arrival cycle, and an accepted fire takes the next order ID and enters an 8-entry shift
// queue whose head is in flops, so an empty queue hands the order over the next cycle.
// Each entry tracks its frame's verdict, and the head is handed over, held or dropped
// according to its policy. One order at a time is in transmission.
module amb_commit_ctrl #(
    parameter integer TMPL_AW = 8
) (
    clk,
    rst_n,
    re_fire_valid,
    re_fire_sell,
    re_fire_tmpl,
    re_fire_bank,
    re_fire_price,
    re_fire_qty,
    re_fire_policy,
    re_fire_ts,
    re_verdict_valid,
    re_verdict_pass,
    re_verdict_bank,
    rg_kill,
    rg_rate_refill,
    rg_rate_burst,
    rg_rate_load,
    rg_oid_load,
    rg_oid_value,
    cc_next_oid,
    cc_ord_valid,
    tx_ord_ready,
    cc_ord_tmpl,
    cc_ord_bank,
    cc_ord_price,
    cc_ord_qty,
    cc_ord_oid,
    cc_ord_ts,
    cc_inflight_known,
    cc_inflight_pass,
    tx_ord_done,
    cc_frame_retire,
    cc_frame_retire_bank,
    cc_bank_busy,
    cc_ev_fire,
    cc_ev_queued,
    cc_ev_killed,
    cc_ev_rate_limited,
    cc_ev_queue_full,
    cc_ev_check_failed,
    cc_ev_poisoned
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  input wire clk;
  input wire rst_n;

  input wire re_fire_valid;
  // The side is already folded into the template, price and quantity
  /* verilator lint_off UNUSEDSIGNAL */
  input wire re_fire_sell;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [TMPL_AW-1:0] re_fire_tmpl;
  input wire re_fire_bank;
  input wire [AMB_PX_W-1:0] re_fire_price;
  input wire [AMB_QTY_W-1:0] re_fire_qty;
  input wire re_fire_policy;
  input wire [AMB_TS_W-1:0] re_fire_ts;
  input wire re_verdict_valid;
  input wire re_verdict_pass;
  input wire re_verdict_bank;

  input wire rg_kill;
  input wire [AMB_RATE_W-1:0] rg_rate_refill;
  input wire [AMB_RATE_W-1:0] rg_rate_burst;
  input wire rg_rate_load;
  input wire rg_oid_load;
  input wire [AMB_OID_W-1:0] rg_oid_value;
  output reg [AMB_OID_W-1:0] cc_next_oid;

  output wire cc_ord_valid;
  input wire tx_ord_ready;
  output wire [TMPL_AW-1:0] cc_ord_tmpl;
  output wire cc_ord_bank;
  output wire [AMB_PX_W-1:0] cc_ord_price;
  output wire [AMB_QTY_W-1:0] cc_ord_qty;
  output wire [AMB_OID_W-1:0] cc_ord_oid;
  output wire [AMB_TS_W-1:0] cc_ord_ts;
  output reg cc_inflight_known;
  output reg cc_inflight_pass;
  input wire tx_ord_done;

  output reg cc_frame_retire;
  output reg cc_frame_retire_bank;
  output wire [AMB_BANKS-1:0] cc_bank_busy;

  output reg cc_ev_fire;
  output reg cc_ev_queued;
  output reg [AMB_CNT_INC_W-1:0] cc_ev_killed;
  output reg cc_ev_rate_limited;
  output reg cc_ev_queue_full;
  output reg cc_ev_check_failed;
  output reg cc_ev_poisoned;

  localparam integer DEPTH = AMB_ORDQ_DEPTH;
  localparam integer COUNT_W = 4;
  localparam integer TOKEN_W = AMB_RATE_W + 1;

  // Queue storage, slot 0 is the head
  reg [DEPTH-1:0] cc_q_valid;
  reg [DEPTH-1:0] cc_q_known;
  reg [DEPTH-1:0] cc_q_pass;
  reg [DEPTH-1:0] cc_q_policy;
  reg [DEPTH-1:0] cc_q_bank;
  reg [TMPL_AW-1:0] cc_q_tmpl[0:DEPTH-1];
  reg [AMB_PX_W-1:0] cc_q_price[0:DEPTH-1];
  reg [AMB_QTY_W-1:0] cc_q_qty[0:DEPTH-1];
  reg [AMB_OID_W-1:0] cc_q_oid[0:DEPTH-1];
  reg [AMB_TS_W-1:0] cc_q_ts[0:DEPTH-1];
  reg [COUNT_W-1:0] cc_q_count;

  // Order in transmission
  reg cc_inflight;
  reg cc_inflight_bank;

  // Token bucket
  reg [TOKEN_W-1:0] cc_tokens;
  reg [AMB_RATE_W-1:0] cc_refill_count;

  // Fire checks
  wire cc_rate_on = (rg_rate_refill != {AMB_RATE_W{1'b0}});
  wire cc_no_token = (cc_tokens == {TOKEN_W{1'b0}});
  wire cc_q_full = cc_q_valid[DEPTH-1];

  wire cc_fire_killed = re_fire_valid && rg_kill;
  wire cc_fire_rate_limited = re_fire_valid && !rg_kill && cc_rate_on && cc_no_token;
  wire cc_fire_queue_full = re_fire_valid && !rg_kill && !(cc_rate_on && cc_no_token) && cc_q_full;
  wire cc_push = re_fire_valid && !rg_kill && !(cc_rate_on && cc_no_token) && !cc_q_full;
  wire cc_take_token = cc_push && cc_rate_on;
  wire [AMB_OID_W-1:0] cc_push_oid = rg_oid_load ? rg_oid_value : cc_next_oid;

  // Head decision
  wire cc_head_valid = cc_q_valid[0];
  wire cc_head_failed = cc_q_known[0] && !cc_q_pass[0];
  wire cc_head_cleared = (cc_q_policy[0] == AMB_POL_POISON) || cc_q_known[0];

  wire cc_discard = rg_kill && cc_head_valid;
  wire cc_drop_failed = !rg_kill && cc_head_valid && cc_head_failed;
  assign cc_ord_valid = !rg_kill && cc_head_valid && !cc_head_failed && cc_head_cleared &&
      !cc_inflight;
  wire cc_handover = cc_ord_valid && tx_ord_ready;
  wire cc_pop = cc_discard || cc_drop_failed || cc_handover;

  assign cc_ord_tmpl = cc_q_tmpl[0];
  assign cc_ord_bank = cc_q_bank[0];
  assign cc_ord_price = cc_q_price[0];
  assign cc_ord_qty = cc_q_qty[0];
  assign cc_ord_oid = cc_q_oid[0];
  assign cc_ord_ts = cc_q_ts[0];

  // Queue update: shift on pop, new entry behind the last one, verdict to every pending entry
  wire [COUNT_W-1:0] cc_push_slot = cc_q_count - {{(COUNT_W - 1) {1'b0}}, cc_pop};

  reg [DEPTH-1:0] cc_q_valid_next;
  reg [DEPTH-1:0] cc_q_known_next;
  reg [DEPTH-1:0] cc_q_pass_next;
  reg [DEPTH-1:0] cc_q_policy_next;
  reg [DEPTH-1:0] cc_q_bank_next;
  reg [DEPTH-1:0] cc_q_load;
  integer slot;
  integer entry;

  always @(*) begin
    if (cc_pop) begin
      cc_q_valid_next  = {1'b0, cc_q_valid[DEPTH-1:1]};
      cc_q_known_next  = {1'b0, cc_q_known[DEPTH-1:1]};
      cc_q_pass_next   = {1'b0, cc_q_pass[DEPTH-1:1]};
      cc_q_policy_next = {1'b0, cc_q_policy[DEPTH-1:1]};
      cc_q_bank_next   = {1'b0, cc_q_bank[DEPTH-1:1]};
    end else begin
      cc_q_valid_next  = cc_q_valid;
      cc_q_known_next  = cc_q_known;
      cc_q_pass_next   = cc_q_pass;
      cc_q_policy_next = cc_q_policy;
      cc_q_bank_next   = cc_q_bank;
    end

    if (re_verdict_valid) begin
      cc_q_pass_next = (cc_q_pass_next & cc_q_known_next) |
          ({DEPTH{re_verdict_pass}} & ~cc_q_known_next);
      cc_q_known_next = {DEPTH{1'b1}};
    end

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      cc_q_load[slot] = cc_push && (cc_push_slot == slot[COUNT_W-1:0]);
      if (cc_q_load[slot]) begin
        cc_q_valid_next[slot]  = 1'b1;
        cc_q_known_next[slot]  = 1'b0;
        cc_q_pass_next[slot]   = 1'b0;
        cc_q_policy_next[slot] = re_fire_policy;
        cc_q_bank_next[slot]   = re_fire_bank;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_q_valid  <= {DEPTH{1'b0}};
      cc_q_known  <= {DEPTH{1'b0}};
      cc_q_pass   <= {DEPTH{1'b0}};
      cc_q_policy <= {DEPTH{1'b0}};
      cc_q_bank   <= {DEPTH{1'b0}};
      cc_q_count  <= {COUNT_W{1'b0}};
    end else begin
      cc_q_valid  <= cc_q_valid_next;
      cc_q_known  <= cc_q_known_next;
      cc_q_pass   <= cc_q_pass_next;
      cc_q_policy <= cc_q_policy_next;
      cc_q_bank   <= cc_q_bank_next;
      cc_q_count  <= cc_push_slot + {{(COUNT_W - 1) {1'b0}}, cc_push};
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (cc_q_load[entry]) begin
        cc_q_tmpl[entry] <= re_fire_tmpl;
        cc_q_price[entry] <= re_fire_price;
        cc_q_qty[entry] <= re_fire_qty;
        cc_q_oid[entry] <= cc_push_oid;
        cc_q_ts[entry] <= re_fire_ts;
      end else if (cc_pop && entry < DEPTH - 1) begin
        cc_q_tmpl[entry] <= cc_q_tmpl[entry+1];
        cc_q_price[entry] <= cc_q_price[entry+1];
        cc_q_qty[entry] <= cc_q_qty[entry+1];
        cc_q_oid[entry] <= cc_q_oid[entry+1];
        cc_q_ts[entry] <= cc_q_ts[entry+1];
      end
    end
  end

  // Order in transmission, from handover until the MAC is done with it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_inflight <= 1'b0;
      cc_inflight_bank <= 1'b0;
      cc_inflight_known <= 1'b0;
      cc_inflight_pass <= 1'b0;
    end else if (cc_handover) begin
      cc_inflight <= 1'b1;
      cc_inflight_bank <= cc_q_bank[0];
      cc_inflight_known <= cc_q_known[0] || re_verdict_valid;
      cc_inflight_pass <= cc_q_known[0] ? cc_q_pass[0] : re_verdict_pass;
    end else if (tx_ord_done) begin
      cc_inflight <= 1'b0;
      cc_inflight_known <= 1'b0;
      cc_inflight_pass <= 1'b0;
    end else if (cc_inflight && !cc_inflight_known && re_verdict_valid) begin
      cc_inflight_known <= 1'b1;
      cc_inflight_pass  <= re_verdict_pass;
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < AMB_BANKS; bank = bank + 1) begin : g_busy
      localparam BANK_ID = (bank == 1) ? 1'b1 : 1'b0;
      wire [DEPTH-1:0] cc_bank_match = BANK_ID ? cc_q_bank : ~cc_q_bank;
      assign cc_bank_busy[bank] = |(cc_q_valid & cc_bank_match) ||
          (cc_inflight && (cc_inflight_bank == BANK_ID));
    end
  endgenerate

  // Token bucket, the load pulse comes with the new register values in place
  wire [AMB_RATE_W:0] cc_refill_count_inc = {1'b0, cc_refill_count} + 1'b1;
  wire cc_refill_tick = cc_rate_on && (cc_refill_count_inc >= {1'b0, rg_rate_refill});
  wire [TOKEN_W-1:0] cc_tokens_sum = cc_tokens + {{(TOKEN_W - 1) {1'b0}}, cc_refill_tick} -
      {{(TOKEN_W - 1) {1'b0}}, cc_take_token};
  wire [TOKEN_W-1:0] cc_burst = {1'b0, rg_rate_burst};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_tokens <= {1'b0, AMB_RATE_BURST_RESET};
      cc_refill_count <= {AMB_RATE_W{1'b0}};
    end else begin
      if (rg_rate_load) begin
        cc_tokens <= cc_burst;
        cc_refill_count <= {AMB_RATE_W{1'b0}};
      end else begin
        cc_tokens <= (cc_tokens_sum > cc_burst) ? cc_burst : cc_tokens_sum;
        if (cc_refill_tick) begin
          cc_refill_count <= {AMB_RATE_W{1'b0}};
        end else if (cc_rate_on) begin
          cc_refill_count <= cc_refill_count_inc[AMB_RATE_W-1:0];
        end
      end
    end
  end

  // Order IDs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_next_oid <= {AMB_OID_W{1'b0}};
    end else if (cc_push) begin
      cc_next_oid <= cc_push_oid + 1'b1;
    end else if (rg_oid_load) begin
      cc_next_oid <= rg_oid_value;
    end
  end

  // Events and frame retirement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_ev_fire <= 1'b0;
      cc_ev_queued <= 1'b0;
      cc_ev_killed <= {AMB_CNT_INC_W{1'b0}};
      cc_ev_rate_limited <= 1'b0;
      cc_ev_queue_full <= 1'b0;
      cc_ev_check_failed <= 1'b0;
      cc_ev_poisoned <= 1'b0;
      cc_frame_retire <= 1'b0;
      cc_frame_retire_bank <= 1'b0;
    end else begin
      cc_ev_fire <= re_fire_valid;
      cc_ev_queued <= cc_push;
      cc_ev_killed <= {1'b0, cc_fire_killed} + {1'b0, cc_discard};
      cc_ev_rate_limited <= cc_fire_rate_limited;
      cc_ev_queue_full <= cc_fire_queue_full;
      cc_ev_check_failed <= cc_drop_failed && (cc_q_policy[0] == AMB_POL_WAIT);
      cc_ev_poisoned <= cc_drop_failed && (cc_q_policy[0] == AMB_POL_POISON);
      cc_frame_retire <= re_verdict_valid;
      cc_frame_retire_bank <= re_verdict_bank;
    end
  end

endmodule
