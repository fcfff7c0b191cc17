// Formal harness for amb_rg_regs, bound into the unit
// The command task bounds how long BUSY stays set, given how long the datapath may keep
// each table port. The log task follows one reject entry, picked by a free input, from
// rej_valid until it is popped or dropped, so it covers every entry.
module amb_rg_regs_fv #(
    parameter integer ACK_MAX = 543
) (
    input wire clk,
    input wire rst_n,
    input wire lk_init_done,
    input wire rx_init_done,
    input wire rs_init_done,
    input wire rr_init_done,
    input wire rr_tbl_busy,
    input wire [5:0] rr_pend,
    input wire [5:0] rr_reqs,
    input wire [5:0] rr_acks,
    input wire rej_valid,
    input wire [69:0] rej_entry,
    input wire [63:0] rej_ts,
    input wire rr_log_pop,
    input wire [4:0] rr_log_rd_q,
    input wire [4:0] rr_log_wr_q,
    input wire [5:0] rr_log_count_q,
    input wire [69:0] rr_log_q[0:31],
    input wire [63:0] rr_log_ts_q[0:31],
    input wire [69:0] rr_log_head,
    input wire [63:0] rr_log_head_ts,
    input wire rr_cnt_clear,
    input wire [31:0] rr_overflow_cnt
);

  localparam integer AGE_W = 10;
  localparam [AGE_W-1:0] AGE_LIMIT = ACK_MAX[AGE_W-1:0];

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

`ifdef FV_COMMAND

  // Table ports
  // A unit acks only its own request, and at most ACK_MAX cycles after the request rises,
  // because the datapath frees every port within the rest of a frame and its gap. The
  // initialization sweeps run once, so their done inputs never fall.
  reg [AGE_W-1:0] fv_age[0:5];
  reg [AGE_W-1:0] fv_busy_age;
  reg fv_init_q;
  reg fv_busy_q;
  integer unit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (unit = 0; unit < 6; unit = unit + 1) fv_age[unit] <= {AGE_W{1'b0}};
      fv_busy_age <= {AGE_W{1'b0}};
      fv_init_q   <= 1'b0;
      fv_busy_q   <= 1'b0;
    end else begin
      fv_busy_q <= rr_tbl_busy;
      for (unit = 0; unit < 6; unit = unit + 1) begin
        if (rr_reqs[unit] && !rr_acks[unit]) fv_age[unit] <= fv_age[unit] + 1'b1;
        else fv_age[unit] <= {AGE_W{1'b0}};
      end
      if (!rr_tbl_busy) fv_busy_age <= {AGE_W{1'b0}};
      else if (rr_init_done) fv_busy_age <= fv_busy_age + 1'b1;
      fv_init_q <= lk_init_done && rx_init_done && rs_init_done;
    end
  end

  always @(*) begin
    assume ((rr_acks & ~rr_reqs) == 6'd0);
    for (unit = 0; unit < 6; unit = unit + 1) begin
      if (rr_reqs[unit] && fv_age[unit] >= AGE_LIMIT) assume (rr_acks[unit]);
    end
    if (fv_init_q) assume (lk_init_done && rx_init_done && rs_init_done);
  end

  // BUSY is set for at most ACK_MAX + 1 cycles once initialization is done
  always @(*) begin
    if (fv_live) begin
      a_busy_bound : assert (!(rr_tbl_busy && rr_init_done) || fv_busy_age <= AGE_LIMIT);
    end
  end

  // Lemmas, proof aids only
  reg [5:0] age_ok;

  always @(*) begin
    for (unit = 0; unit < 6; unit = unit + 1) begin
      age_ok[unit] = rr_reqs[unit] ? (fv_age[unit] == fv_busy_age && fv_age[unit] <= AGE_LIMIT) :
          (fv_age[unit] == {AGE_W{1'b0}});
    end
  end

  always @(*) begin
    if (fv_live) begin
      l_init : assert (rr_init_done == fv_init_q);
      l_ages : assert (&age_ok);
      l_busy_idle : assert (fv_busy_q || fv_busy_age == {AGE_W{1'b0}});
      l_busy_init : assert (rr_init_done || fv_busy_age == {AGE_W{1'b0}});
      l_reqs : assert (rr_reqs == (rr_init_done ? rr_pend : 6'd0));
      l_busy : assert (rr_tbl_busy == (rr_pend != 6'd0));
    end
  end

`ifdef FV_COVER
  // The bound is met, so it is exact
  always @(*) begin
    if (fv_live) begin
      c_longest_wait : cover (rr_tbl_busy && rr_init_done && fv_busy_age == AGE_LIMIT);
      c_session_write : cover (rr_pend[1] && rr_pend[4] && rr_acks[1]);
    end
  end
`endif

`else

  // Tracked entry
  // fv_pick is left undriven, and the script makes it a free input in every cycle. The
  // first rej_valid with fv_pick set is tracked.
  reg fv_pick;
  reg fv_used;
  reg fv_held;
  reg [5:0] fv_ahead;
  reg [69:0] fv_entry;
  reg [63:0] fv_entry_ts;

  wire log_full = rr_log_count_q == 6'd32;
  wire log_empty = rr_log_count_q == 6'd0;
  wire watch_in = rej_valid && fv_pick && !fv_used;
  wire watch_out = fv_held && rr_log_pop && (fv_ahead == 6'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_used <= 1'b0;
      fv_held <= 1'b0;
      fv_ahead <= 6'd0;
      fv_entry <= 70'd0;
      fv_entry_ts <= 64'd0;
    end else begin
      if (watch_in) fv_used <= 1'b1;
      if (watch_in && !log_full) begin
        fv_held <= 1'b1;
        fv_ahead <= rr_log_count_q - {5'd0, rr_log_pop};
        fv_entry <= rej_entry;
        fv_entry_ts <= rej_ts;
      end else if (watch_out) begin
        fv_held <= 1'b0;
      end else if (fv_held && rr_log_pop) begin
        fv_ahead <= fv_ahead - 6'd1;
      end
    end
  end

  // Count of entries, from pushes and pops
  reg [5:0] fv_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_count <= 6'd0;
    end else begin
      fv_count <= fv_count + {5'd0, rej_valid && !log_full} - {5'd0, rr_log_pop};
    end
  end

  // Overflow counter of the cycle before
  reg fv_overflow_q;
  reg fv_clear_q;
  reg [31:0] fv_overflow_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_overflow_q <= 1'b0;
      fv_clear_q <= 1'b0;
      fv_overflow_cnt_q <= 32'd0;
    end else begin
      fv_overflow_q <= rej_valid && log_full;
      fv_clear_q <= rr_cnt_clear;
      fv_overflow_cnt_q <= rr_overflow_cnt;
    end
  end

  always @(*) begin
    if (fv_live) begin
      // Bounds, and pops only from a log that holds an entry
      a_count_max : assert (rr_log_count_q <= 6'd32);
      a_count_exact : assert (rr_log_count_q == fv_count);
      a_pop_held : assert (!rr_log_pop || !log_empty);

`ifndef FV_OVERFLOW
      // The head is zero when the log is empty
      a_empty_head : assert (!log_empty || (rr_log_head == 70'd0 && rr_log_head_ts == 64'd0));

      // The tracked entry reaches the head with its own fields, and leaves once
      a_ahead_held : assert (!fv_held || fv_ahead < rr_log_count_q);
      a_head_entry :
      assert (!fv_held || fv_ahead != 6'd0 ||
          (rr_log_head == fv_entry && rr_log_head_ts == fv_entry_ts));

`endif

      // Every entry that meets a full log is counted, a pop in the same cycle included
      a_overflow_counted :
      assert (rr_overflow_cnt == (fv_clear_q ? 32'd0 : fv_overflow_cnt_q + {31'd0, fv_overflow_q}));
    end
  end

`ifndef FV_OVERFLOW
  // Lemmas, proof aids only
  wire [4:0] watch_slot = rr_log_rd_q + fv_ahead[4:0];

  always @(*) begin
    if (fv_live) begin
      l_pointers : assert (rr_log_wr_q - rr_log_rd_q == rr_log_count_q[4:0]);
      l_slot :
      assert (!fv_held ||
          (rr_log_q[watch_slot] == fv_entry && rr_log_ts_q[watch_slot] == fv_entry_ts));
    end
  end
`endif

`ifdef FV_COVER
  // A full log with a pop in the same cycle, and the tracked entry popped
  always @(*) begin
    if (fv_live) begin
      c_full_pop : cover (rej_valid && log_full && rr_log_pop);
      c_watch_out : cover (watch_out);
      c_watch_dropped : cover (watch_in && log_full);
    end
  end
`endif

`endif

endmodule

bind amb_rg_regs amb_rg_regs_fv #(
`ifdef FV_ACK_MAX
    .ACK_MAX(`FV_ACK_MAX)
`else
    .ACK_MAX(543)
`endif
) u_rg_regs_fv (
    .clk(clk),
    .rst_n(rst_n),
    .lk_init_done(lk_init_done),
    .rx_init_done(rx_init_done),
    .rs_init_done(rs_init_done),
    .rr_init_done(rr_init_done),
    .rr_tbl_busy(rr_tbl_busy),
    .rr_pend({rr_rv_pend_q, rr_rc_pend_q, rr_rs_pend_q, rr_rx_pend_q, rr_rp_pend_q, rr_lk_pend_q}),
    .rr_reqs({rr_rv_req, rr_rc_req, rr_rs_req, rr_rx_req, rr_rp_req, rr_lk_req}),
    .rr_acks({rv_tbl_ack, rc_tbl_ack, rs_tbl_ack, rx_tbl_ack, rp_tbl_ack, lk_ta_ack}),
    .rej_valid(rej_valid),
    .rej_entry({
      rej_seq,
      rej_instr,
      rej_tcp,
      rej_instr_valid,
      rej_msg_valid,
      rej_session_valid,
      rej_session,
      rej_msg_index,
      rej_class,
      rej_reason
    }),
    .rej_ts(rej_ts),
    .rr_log_pop(rr_log_pop),
    .rr_log_rd_q(rr_log_rd_q),
    .rr_log_wr_q(rr_log_wr_q),
    .rr_log_count_q(rr_log_count_q),
    .rr_log_q(rr_log_q),
    .rr_log_ts_q(rr_log_ts_q),
    .rr_log_head(rr_log_head),
    .rr_log_head_ts(rr_log_head_ts),
    .rr_cnt_clear(rr_cnt_clear),
    .rr_overflow_cnt(rr_cnt_q[AMB_RG_CNT_LOG_OVERFLOW])
);
