// Queue of data frames sent while the gate is enabled, oldest in entry 0.
// A frame is pushed when its last FCS byte leaves and pops GATE_WINDOW cycles later. A
// reject is matched to the oldest open entry with its session and sequence number, and the
// matched entry is used up, so a later reject of the same numbers finds the next frame.
module amb_oe_gate_queue (
    clk,
    rst_n,
    gq_enable,
    gq_window,
    gq_push,
    gq_push_session,
    gq_push_conn,
    gq_push_seq,
    gq_push_desc,
    gq_push_first,
    gq_push_live,
    gq_free_a_valid,
    gq_free_a_desc,
    gq_free_b_valid,
    gq_free_b_desc,
    gq_rej_valid,
    gq_rej_session,
    gq_rej_seq,
    gq_hit,
    gq_hit_conn,
    gq_hit_desc,
    gq_hit_seq,
    gq_hit_first,
    gq_hold,
    gq_hold_seq,
    gq_count,
    gq_overflow
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_seq.vh"

  localparam integer DEPTH = AMB_OE_GATE_QUEUE;
  localparam integer QAW = AMB_OE_GATE_QUEUE_AW;
  localparam integer C = AMB_OE_CONNS;
  localparam integer CONN_W = AMB_OE_CONN_W;
  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer SEQ_W = AMB_OE_SEQ_W;
  localparam integer SESSION_W = AMB_OE_GATE_SESSION_W;
  localparam integer WIN_W = AMB_OE_GATE_WINDOW_W;

  input wire clk;
  input wire rst_n;
  input wire gq_enable;
  input wire [WIN_W-1:0] gq_window;

  // Push
  input wire gq_push;
  input wire [SESSION_W-1:0] gq_push_session;
  input wire [CONN_W-1:0] gq_push_conn;
  input wire [SEQ_W-1:0] gq_push_seq;
  input wire [AW-1:0] gq_push_desc;
  input wire gq_push_first;
  input wire gq_push_live;

  // Freed descriptors, whose entries are no longer live
  input wire gq_free_a_valid;
  input wire [AW-1:0] gq_free_a_desc;
  input wire gq_free_b_valid;
  input wire [AW-1:0] gq_free_b_desc;

  // Reject match
  input wire gq_rej_valid;
  input wire [SESSION_W-1:0] gq_rej_session;
  input wire [SEQ_W-1:0] gq_rej_seq;
  output wire gq_hit;
  output wire [CONN_W-1:0] gq_hit_conn;
  output wire [AW-1:0] gq_hit_desc;
  output wire [SEQ_W-1:0] gq_hit_seq;
  output wire gq_hit_first;

  // Per-connection hold of data frames
  output wire [C-1:0] gq_hold;
  output wire [C*SEQ_W-1:0] gq_hold_seq;

  output wire [QAW:0] gq_count;
  output wire gq_overflow;

  reg [QAW:0] count_q;
  reg valid_q[0:DEPTH-1];
  reg [SESSION_W-1:0] session_q[0:DEPTH-1];
  reg [CONN_W-1:0] conn_q[0:DEPTH-1];
  reg [SEQ_W-1:0] seq_q[0:DEPTH-1];
  reg [AW-1:0] desc_q[0:DEPTH-1];
  reg first_q[0:DEPTH-1];
  reg live_q[0:DEPTH-1];
  reg [WIN_W-1:0] left_q[0:DEPTH-1];

  // Open entries and the oldest match. An entry counts down the cycles left in its window.

  reg [DEPTH-1:0] open;
  reg [DEPTH-1:0] match;
  reg [QAW:0] hit_index;
  reg hit;
  integer k;

  always @(*) begin
    hit = 1'b0;
    hit_index = {(QAW + 1) {1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      open[k]  = valid_q[k] && (k < count_q) && left_q[k] != {WIN_W{1'b0}};
      match[k] = open[k] && session_q[k] == gq_rej_session && seq_q[k] == gq_rej_seq;
    end
    for (k = DEPTH - 1; k >= 0; k = k - 1) begin
      if (match[k]) begin
        hit = 1'b1;
        hit_index = k[QAW:0];
      end
    end
  end

  wire [QAW-1:0] hit_slot = hit_index[QAW-1:0];
  assign gq_hit = gq_rej_valid && hit;
  assign gq_hit_conn = conn_q[hit_slot];
  assign gq_hit_desc = desc_q[hit_slot];
  assign gq_hit_seq = seq_q[hit_slot];
  assign gq_hit_first = first_q[hit_slot] && live_q[hit_slot];

  // The oldest entry leaves once its window has passed or its match used it up

  wire pop = count_q != {(QAW + 1) {1'b0}} && (!valid_q[0] || left_q[0] == {WIN_W{1'b0}});
  wire full = count_q == DEPTH[QAW:0];
  wire push = gq_push && gq_enable && !(full && !pop);
  wire [QAW-1:0] push_at = count_q[QAW-1:0] - {{(QAW - 1) {1'b0}}, pop};

  assign gq_count = count_q;
  assign gq_overflow = gq_push && gq_enable && full && !pop;

  // Entries after a pop, the match used up and freed descriptors cleared
  reg sh_valid[0:DEPTH-1];
  reg sh_live[0:DEPTH-1];
  reg sh_first[0:DEPTH-1];
  reg [SESSION_W-1:0] sh_session[0:DEPTH-1];
  reg [CONN_W-1:0] sh_conn[0:DEPTH-1];
  reg [SEQ_W-1:0] sh_seq[0:DEPTH-1];
  reg [AW-1:0] sh_desc[0:DEPTH-1];
  reg [WIN_W-1:0] sh_left[0:DEPTH-1];
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      sh_valid[k] = valid_q[k] && !(gq_rej_valid && hit && hit_index == k[QAW:0]);
      sh_live[k] = live_q[k] && !(gq_free_a_valid && gq_free_a_desc == desc_q[k]) &&
          !(gq_free_b_valid && gq_free_b_desc == desc_q[k]);
      sh_first[k] = first_q[k];
      sh_session[k] = session_q[k];
      sh_conn[k] = conn_q[k];
      sh_seq[k] = seq_q[k];
      sh_desc[k] = desc_q[k];
      sh_left[k] = left_q[k] - {{(WIN_W - 1) {1'b0}}, left_q[k] != {WIN_W{1'b0}}};
    end
    if (pop) begin
      for (k = 0; k < DEPTH - 1; k = k + 1) begin
        sh_valid[k] = sh_valid[k+1];
        sh_live[k] = sh_live[k+1];
        sh_first[k] = sh_first[k+1];
        sh_session[k] = sh_session[k+1];
        sh_conn[k] = sh_conn[k+1];
        sh_seq[k] = sh_seq[k+1];
        sh_desc[k] = sh_desc[k+1];
        sh_left[k] = sh_left[k+1];
      end
      sh_valid[DEPTH-1] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {(QAW + 1) {1'b0}};

      for (k = 0; k < DEPTH; k = k + 1) begin
        valid_q[k] <= 1'b0;
        live_q[k] <= 1'b0;
        first_q[k] <= 1'b0;
        session_q[k] <= {SESSION_W{1'b0}};
        conn_q[k] <= {CONN_W{1'b0}};
        seq_q[k] <= {SEQ_W{1'b0}};
        desc_q[k] <= {AW{1'b0}};
        left_q[k] <= {WIN_W{1'b0}};
      end
    end else begin

      if (!gq_enable) begin
        count_q <= {(QAW + 1) {1'b0}};
      end else begin
        count_q <= count_q - {{QAW{1'b0}}, pop} + {{QAW{1'b0}}, push};
      end

      for (k = 0; k < DEPTH; k = k + 1) begin
        valid_q[k] <= sh_valid[k];
        live_q[k] <= sh_live[k];
        first_q[k] <= sh_first[k];
        session_q[k] <= sh_session[k];
        conn_q[k] <= sh_conn[k];
        seq_q[k] <= sh_seq[k];
        desc_q[k] <= sh_desc[k];
        left_q[k] <= sh_left[k];
      end

      if (push) begin
        valid_q[push_at] <= 1'b1;
        live_q[push_at] <= gq_push_live;
        first_q[push_at] <= gq_push_first;
        session_q[push_at] <= gq_push_session;
        conn_q[push_at] <= gq_push_conn;
        seq_q[push_at] <= gq_push_seq;
        desc_q[push_at] <= gq_push_desc;
        left_q[push_at] <= gq_window;
      end
    end
  end

  // Hold per connection. A frame starts only above every open entry of its connection, so
  // the newest entry has the highest sequence number and closes last. We follow its window
  // and number and ignore a match that closed it early, which only lengthens the wait.
  reg [WIN_W-1:0] hold_left_q[0:C-1];
  reg [SEQ_W-1:0] hold_seq_q[0:C-1];
  reg [C-1:0] hold_q;
  reg [WIN_W-1:0] hold_left_d[0:C-1];
  reg [C-1:0] hold_take;
  integer h;

  always @(*) begin
    for (h = 0; h < C; h = h + 1) begin
      hold_left_d[h] = hold_left_q[h] - {{(WIN_W - 1) {1'b0}}, hold_left_q[h] != {WIN_W{1'b0}}};
      if (gq_push && gq_push_conn == h[CONN_W-1:0] && gq_window > hold_left_d[h]) begin
        hold_left_d[h] = gq_window;
      end
      if (!gq_enable) begin
        hold_left_d[h] = {WIN_W{1'b0}};
      end
      hold_take[h] = gq_push && gq_enable && gq_push_conn == h[CONN_W-1:0] &&
          (!hold_q[h] || seq_le(hold_seq_q[h], gq_push_seq));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {C{1'b0}};
      for (h = 0; h < C; h = h + 1) begin
        hold_left_q[h] <= {WIN_W{1'b0}};
        hold_seq_q[h]  <= {SEQ_W{1'b0}};
      end
    end else begin
      for (h = 0; h < C; h = h + 1) begin
        hold_left_q[h] <= hold_left_d[h];
        hold_q[h] <= hold_left_d[h] != {WIN_W{1'b0}};
        if (hold_take[h]) begin
          hold_seq_q[h] <= gq_push_seq;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < C; g = g + 1) begin : g_hold
      assign gq_hold[g] = hold_q[g];
      assign gq_hold_seq[g*SEQ_W+:SEQ_W] = hold_seq_q[g];
    end
  endgenerate

endmodule
