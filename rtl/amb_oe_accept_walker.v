// Report walker and drop report queue of the accept unit.
// Each connection keeps the descriptor at its walk pointer in a small cache (tag, end,
// rows), loaded from the walker's own RAM. A cached descriptor is looked at again when its
// end is acknowledged or when an event touched its connection, and one report a cycle is
// issued, connections taken round robin. Drop reports go first. A source descriptor is
// freed when its report is taken, a host descriptor when its report is issued.
module amb_oe_accept_walker (
    clk,
    rst_n,
    or_mdesc_base,
    or_mdesc_log2,
    wk_tail,
    con_snd_una,
    con_abort_valid,
    con_abort_conn,
    wk_dirty,
    ww_valid,
    ww_desc,
    ww_tag,
    ww_host,
    ww_end,
    ww_rows,
    lk_walk_desc,
    lk_walk_live,
    lk_walk_reason,
    dq_push,
    dq_conn,
    dq_tag,
    dq_reason,
    dq_host,
    dq_count,
    dq_held,
    rep_valid,
    rep_ready,
    rep_conn,
    rep_tag,
    rep_reason,
    acc_hrep_valid,
    acc_hrep_conn,
    acc_hrep_tag,
    acc_hrep_reason,
    acc_ev_cancelled,
    acc_ev_resolve_timeout,
    acc_head,
    fr_valid,
    fr_conn,
    fr_desc,
    fr_rows,
    hf_valid,
    hf_conn,
    hf_desc,
    hf_rows
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_seq.vh"
  `include "amb_oe_pos.vh"

  // Round robin steps the connection index modulo 2^CONN_W, so AMB_OE_CONNS must be
  // exactly 2^AMB_OE_CONN_W
  localparam integer C = AMB_OE_CONNS;
  localparam integer CONN_W = AMB_OE_CONN_W;
  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer P = AMB_OE_DPOS_W;
  localparam integer LOG2_W = AMB_OE_LOG2_W;
  localparam integer SEQ_W = AMB_OE_SEQ_W;
  localparam integer TAG_W = AMB_OE_TAG_W;
  localparam integer REASON_W = AMB_OE_REASON_W;
  localparam integer ROWS_W = AMB_OE_LEN_W - 3;
  localparam integer WW = TAG_W + 1 + SEQ_W + ROWS_W;
  localparam integer DQ_W = CONN_W + TAG_W + REASON_W + 1;
  localparam integer DQ_AW = AMB_OE_DROP_REP_AW;
  localparam [CONN_W-1:0] CONN_STEP = 1;

  input wire clk;
  input wire rst_n;

  input wire [C*AW-1:0] or_mdesc_base;
  input wire [C*LOG2_W-1:0] or_mdesc_log2;
  input wire [C*P-1:0] wk_tail;
  input wire [C*SEQ_W-1:0] con_snd_una;
  input wire con_abort_valid;
  input wire [CONN_W-1:0] con_abort_conn;
  input wire [C-1:0] wk_dirty;

  // Admission record
  input wire ww_valid;
  input wire [AW-1:0] ww_desc;
  input wire [TAG_W-1:0] ww_tag;
  input wire ww_host;
  input wire [SEQ_W-1:0] ww_end;
  input wire [ROWS_W-1:0] ww_rows;

  // Descriptor state lookup
  output wire [AW-1:0] lk_walk_desc;
  input wire lk_walk_live;
  input wire [REASON_W-1:0] lk_walk_reason;

  // Drop reports
  input wire dq_push;
  input wire [CONN_W-1:0] dq_conn;
  input wire [TAG_W-1:0] dq_tag;
  input wire [REASON_W-1:0] dq_reason;
  input wire dq_host;
  output wire [DQ_AW:0] dq_count;
  output wire [DQ_AW:0] dq_held;

  // Report ports
  output reg rep_valid;
  input wire rep_ready;
  output reg [CONN_W-1:0] rep_conn;
  output reg [TAG_W-1:0] rep_tag;
  output reg [REASON_W-1:0] rep_reason;
  output reg acc_hrep_valid;
  output reg [CONN_W-1:0] acc_hrep_conn;
  output reg [TAG_W-1:0] acc_hrep_tag;
  output reg [REASON_W-1:0] acc_hrep_reason;
  output reg acc_ev_cancelled;
  output reg acc_ev_resolve_timeout;

  // Heads and frees
  output wire [C*P-1:0] acc_head;
  output wire fr_valid;
  output wire [CONN_W-1:0] fr_conn;
  output wire [AW-1:0] fr_desc;
  output wire [ROWS_W-1:0] fr_rows;
  output wire hf_valid;
  output wire [CONN_W-1:0] hf_conn;
  output wire [AW-1:0] hf_desc;
  output wire [ROWS_W-1:0] hf_rows;

  // Per-connection walk state
  reg [P-1:0] head_q[0:C-1];
  reg [P-1:0] wk_q[0:C-1];
  reg cv_q[0:C-1];
  reg dirty_q[0:C-1];
  reg [TAG_W-1:0] ctag_q[0:C-1];
  reg chost_q[0:C-1];
  reg [SEQ_W-1:0] cend_q[0:C-1];
  reg [ROWS_W-1:0] crows_q[0:C-1];
  reg [SEQ_W-1:0] abort_una_q[0:C-1];
  reg [CONN_W-1:0] rr_q;
  reg [CONN_W-1:0] ld_rr_q;
  reg ld_q;
  reg [CONN_W-1:0] ld_conn_q;
  reg [AW-1:0] rep_desc_q;
  reg [ROWS_W-1:0] rep_rows_q;
  reg rep_drop_q;

  wire [AW-1:0] mask[0:C-1];
  wire [C-1:0] elig;
  wire [C-1:0] need;
  wire [C-1:0] acked;

  genvar g;
  generate
    for (g = 0; g < C; g = g + 1) begin : g_conn
      assign mask[g] = pos_mask(or_mdesc_log2[g*LOG2_W+:LOG2_W]);
      assign acked[g] = seq_le(cend_q[g], con_snd_una[g*SEQ_W+:SEQ_W]);
      // A source report may follow its connection's report that is taken in this cycle
      assign elig[g] = cv_q[g] && (dirty_q[g] || acked[g]) &&
          !(rep_valid && rep_conn == g[CONN_W-1:0] && !(rep_ready && !chost_q[g]));
      assign need[g] = !cv_q[g] && wk_q[g] != wk_tail[g*P+:P] &&
          !(ld_q && ld_conn_q == g[CONN_W-1:0]);
      assign acc_head[g*P+:P] = head_q[g];
    end
  endgenerate

  // Round robin from a pointer
  function [CONN_W:0] pick;
    input [C-1:0] req;
    input [CONN_W-1:0] from;
    integer n;
    reg [CONN_W-1:0] idx;
    begin
      pick = {(CONN_W + 1) {1'b0}};
      for (n = C - 1; n >= 0; n = n - 1) begin
        idx = from + n[CONN_W-1:0];
        if (req[idx]) begin
          pick = {1'b1, idx};
        end
      end
    end
  endfunction

  // Drop queue
  wire [DQ_W-1:0] dq_head;
  wire dq_empty;
  // The drop queue cannot fill, because msg_ready and the host admission wait for room
  /* verilator lint_off UNUSEDSIGNAL */
  wire dq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire rep_free = !rep_valid || rep_ready;
  wire dq_host_head = dq_head[0];
  wire dq_go = !dq_empty && (dq_host_head || rep_free);

  // Walker choice
  wire [CONN_W:0] wk_pick = pick(elig, rr_q);
  wire wk_any = dq_empty && rep_free && wk_pick[CONN_W];
  wire [CONN_W-1:0] wk_c = wk_pick[CONN_W-1:0];
  wire [P-1:0] wk_next = pos_next(wk_q[wk_c], mask[wk_c]);

  // Walker RAM: tag, host flag, end and rows of every descriptor. The next descriptor of
  // the connection being looked at is read at once, and kept only if a report was issued.
  wire pf_go = wk_any && !ww_valid && wk_next != wk_tail[wk_c*P+:P];
  wire [CONN_W:0] ld_pick = pick(need, ld_rr_q);
  wire ld_go = !ww_valid && !pf_go && ld_pick[CONN_W];
  wire [CONN_W-1:0] ld_c = ld_pick[CONN_W-1:0];
  wire [WW-1:0] wram_rdata;

  amb_ram_sp #(
      .WIDTH(WW),
      .DEPTH(AMB_OE_MDESC),
      .AW(AMB_OE_MDESC_AW)
  ) u_wram (
      .clk(clk),
      .ram_en(ww_valid || pf_go || ld_go),
      .ram_we(ww_valid),
      .ram_addr(ww_valid ? ww_desc : pf_go ? wk_next[AW-1:0] : wk_q[ld_c][AW-1:0]),
      .ram_wdata({ww_tag, ww_host, ww_end, ww_rows}),
      .ram_rdata(wram_rdata)
  );

  amb_fifo #(
      .WIDTH(DQ_W),
      .DEPTH(AMB_OE_DROP_REP_DEPTH),
      .AW(DQ_AW)
  ) u_dq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(dq_push),
      .fifo_wdata({dq_conn, dq_tag, dq_reason, dq_host}),
      .fifo_pop(dq_go),
      .fifo_rdata(dq_head),
      .fifo_empty(dq_empty),
      .fifo_full(dq_full),
      .fifo_count(dq_count)
  );

  // Decision
  assign lk_walk_desc = wk_q[wk_c][AW-1:0];
  wire wk_abort_acked = lk_walk_reason == AMB_OE_RSN_ABORTED && seq_le(
      cend_q[wk_c], abort_una_q[wk_c]
  );
  wire wk_report = wk_any && (!lk_walk_live || acked[wk_c]);
  wire [REASON_W-1:0] wk_reason = (lk_walk_live || wk_abort_acked) ? AMB_OE_RSN_ACKED :
      lk_walk_reason;
  wire wk_host = chost_q[wk_c];

  // A drop report on the port keeps its place until it is taken
  assign dq_held  = dq_count + {{DQ_AW{1'b0}}, rep_valid && rep_drop_q};

  assign fr_valid = rep_valid && rep_ready && !rep_drop_q;
  assign fr_conn  = rep_conn;
  assign fr_desc  = rep_desc_q;
  assign fr_rows  = rep_rows_q;
  assign hf_valid = wk_report && wk_host;
  assign hf_conn  = wk_c;
  assign hf_desc  = wk_q[wk_c][AW-1:0];
  assign hf_rows  = crows_q[wk_c];

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < C; c = c + 1) begin
        head_q[c] <= {P{1'b0}};
        wk_q[c] <= {P{1'b0}};
        cv_q[c] <= 1'b0;
        dirty_q[c] <= 1'b0;
        ctag_q[c] <= {TAG_W{1'b0}};
        chost_q[c] <= 1'b0;
        cend_q[c] <= {SEQ_W{1'b0}};
        crows_q[c] <= {ROWS_W{1'b0}};
        abort_una_q[c] <= {SEQ_W{1'b0}};
      end
      rr_q <= {CONN_W{1'b0}};
      ld_rr_q <= {CONN_W{1'b0}};
      ld_q <= 1'b0;
      ld_conn_q <= {CONN_W{1'b0}};
      rep_valid <= 1'b0;
      rep_conn <= {CONN_W{1'b0}};
      rep_tag <= {TAG_W{1'b0}};
      rep_reason <= {REASON_W{1'b0}};
      rep_desc_q <= {AW{1'b0}};
      rep_rows_q <= {ROWS_W{1'b0}};
      rep_drop_q <= 1'b0;
      acc_hrep_valid <= 1'b0;
      acc_hrep_conn <= {CONN_W{1'b0}};
      acc_hrep_tag <= {TAG_W{1'b0}};
      acc_hrep_reason <= {REASON_W{1'b0}};
      acc_ev_cancelled <= 1'b0;
      acc_ev_resolve_timeout <= 1'b0;
    end else begin
      // A region written while the connection was idle moves its pointers to the new base
      for (c = 0; c < C; c = c + 1) begin
        if (wk_dirty[c]) begin
          dirty_q[c] <= 1'b1;
        end
        if (con_abort_valid && con_abort_conn == c[CONN_W-1:0]) begin
          abort_una_q[c] <= con_snd_una[c*SEQ_W+:SEQ_W];
        end
        if (((head_q[c][AW-1:0] ^ or_mdesc_base[c*AW+:AW]) & ~mask[c]) != {AW{1'b0}}) begin
          head_q[c] <= {1'b0, or_mdesc_base[c*AW+:AW]};
          wk_q[c]   <= {1'b0, or_mdesc_base[c*AW+:AW]};
        end
      end

      // Cache loads
      ld_q <= ld_go || pf_go;
      if (pf_go) begin
        ld_conn_q <= wk_c;
      end else if (ld_go) begin
        ld_conn_q <= ld_c;
        ld_rr_q   <= ld_c + CONN_STEP;
      end
      if (ld_q && !cv_q[ld_conn_q]) begin
        cv_q[ld_conn_q] <= 1'b1;
        dirty_q[ld_conn_q] <= 1'b1;
        {ctag_q[ld_conn_q], chost_q[ld_conn_q], cend_q[ld_conn_q], crows_q[ld_conn_q]} <=
            wram_rdata;
      end

      // Frees
      if (fr_valid) begin
        head_q[rep_conn] <= pos_next(head_q[rep_conn], mask[rep_conn]);
      end
      if (hf_valid) begin
        head_q[wk_c] <= pos_next(head_q[wk_c], mask[wk_c]);
      end

      // Reports
      if (rep_valid && rep_ready) begin
        rep_valid <= 1'b0;
      end
      acc_hrep_valid <= 1'b0;
      acc_ev_cancelled <= 1'b0;
      acc_ev_resolve_timeout <= 1'b0;
      if (dq_go) begin
        if (dq_host_head) begin
          acc_hrep_valid <= 1'b1;
          {acc_hrep_conn, acc_hrep_tag, acc_hrep_reason} <= dq_head[DQ_W-1:1];
        end else begin
          rep_valid <= 1'b1;
          rep_drop_q <= 1'b1;
          {rep_conn, rep_tag, rep_reason} <= dq_head[DQ_W-1:1];
        end
      end else if (wk_any) begin
        rr_q <= wk_c + CONN_STEP;
        dirty_q[wk_c] <= wk_dirty[wk_c];
        if (wk_report) begin
          cv_q[wk_c] <= 1'b0;
          wk_q[wk_c] <= wk_next;
          acc_ev_cancelled <= wk_reason == AMB_OE_RSN_CANCELLED;
          acc_ev_resolve_timeout <= wk_reason == AMB_OE_RSN_RESOLVE_TIMEOUT;
          if (wk_host) begin
            acc_hrep_valid <= 1'b1;
            acc_hrep_conn <= wk_c;
            acc_hrep_tag <= ctag_q[wk_c];
            acc_hrep_reason <= wk_reason;
          end else begin
            rep_valid <= 1'b1;
            rep_drop_q <= 1'b0;
            rep_conn <= wk_c;
            rep_tag <= ctag_q[wk_c];
            rep_reason <= wk_reason;
            rep_desc_q <= wk_q[wk_c][AW-1:0];
            rep_rows_q <= crows_q[wk_c];
          end
        end
      end
    end
  end

endmodule
