// Simulation twins of the register formal properties
// The formal harness follows one log entry picked by a free input. Here a shadow log
// follows every entry.
module amb_rg_regs_formal_chk #(
    parameter integer BUSY_MAX = 544
) (
    input wire clk,
    input wire rst_n,
    input wire rr_init_done,
    input wire rr_tbl_busy,
    input wire rej_valid,
    input wire [69:0] rej_entry,
    input wire [63:0] rej_ts,
    input wire rr_log_pop,
    input wire [5:0] rr_log_count_q,
    input wire [69:0] rr_log_head,
    input wire [63:0] rr_log_head_ts,
    input wire rr_cnt_clear,
    input wire [31:0] rr_overflow_cnt
);

  // Busy cycles once initialization is done
  integer busy_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_age <= 0;
    end else if (!rr_tbl_busy) begin
      busy_age <= 0;
    end else if (rr_init_done) begin
      busy_age <= busy_age + 1;
    end
  end

  ap_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rr_tbl_busy && rr_init_done |-> busy_age < BUSY_MAX);

  // Shadow log
  reg [133:0] shadow[0:31];
  reg [4:0] shadow_rd;
  reg [4:0] shadow_wr;
  reg [5:0] shadow_count;

  wire shadow_full = shadow_count == 6'd32;
  wire shadow_push = rej_valid && !shadow_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_rd <= 5'd0;
      shadow_wr <= 5'd0;
      shadow_count <= 6'd0;
    end else begin
      if (shadow_push) begin
        shadow[shadow_wr] <= {rej_ts, rej_entry};
        shadow_wr <= shadow_wr + 5'd1;
      end
      if (rr_log_pop) shadow_rd <= shadow_rd + 5'd1;
      shadow_count <= shadow_count + {5'd0, shadow_push} - {5'd0, rr_log_pop};
    end
  end

  ap_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rr_log_count_q == shadow_count);
  ap_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) rr_log_pop |-> shadow_count != 6'd0);
  ap_head_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_count != 6'd0 |-> {rr_log_head_ts, rr_log_head} == shadow[shadow_rd]);
  ap_empty_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_count == 6'd0 |-> rr_log_head == 70'd0 && rr_log_head_ts == 64'd0);

  // Every entry that meets a full log is counted, a pop in the same cycle included
  ap_overflow_counted :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rr_overflow_cnt == ($past(
      rr_cnt_clear
  ) ? 32'd0 : $past(
      rr_overflow_cnt
  ) + {31'd0, $past(
      rej_valid && shadow_full
  )}));

endmodule

bind amb_rg_regs amb_rg_regs_formal_chk u_rg_regs_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rr_init_done(rr_init_done),
    .rr_tbl_busy(rr_tbl_busy),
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
    .rr_log_count_q(rr_log_count_q),
    .rr_log_head(rr_log_head),
    .rr_log_head_ts(rr_log_head_ts),
    .rr_cnt_clear(rr_cnt_clear),
    .rr_overflow_cnt(rr_cnt_q[AMB_RG_CNT_LOG_OVERFLOW])
);
