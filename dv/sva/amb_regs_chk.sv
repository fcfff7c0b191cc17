// Assertions for amb_regs
module amb_regs_chk #(
    parameter integer CNT_N = 29
) (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr,
    input wire [11:0] rg_strobes,
    input wire kill_sync,
    input wire rg_kill,
    input wire rg_kill_pin,
    input wire rg_ctrl_kill,
    input wire rg_active_bank,
    input wire rg_swap_pending,
    input wire rg_swap_accept,
    input wire ta_busy,
    input wire rg_start_bank0,
    input wire rg_start_bank1,
    input wire rg_retire_bank0,
    input wire rg_retire_bank1,
    input wire [5:0] rg_frames_bank0,
    input wire [5:0] rg_frames_bank1,
    input wire [1:0] cc_bank_busy,
    input wire rg_cnt_clear,
    input wire [31:0] rg_cnt[CNT_N],
    input wire rg_htx_send,
    input wire [11:0] rg_htx_len,
    input wire rg_rate_load,
    input wire rg_oid_load
);

  // APB: pready is low only in the first cycle after reset, and responses and write
  // strobes come only in the access cycle
  ap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |=> pready);
  ap_err_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);
  ap_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(psel && penable && pready && !pwrite) |-> prdata == 0);
  ap_strobe_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_strobes != 0 |-> psel && penable && pready && pwrite);
  ap_strobe_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rg_strobes));

  // Kill
  ap_kill_pin_set :
  assert property (@(posedge clk) disable iff (!rst_n) kill_sync |=> rg_kill_pin);
  ap_kill_or :
  assert property (@(posedge clk) disable iff (!rst_n) rg_kill == (rg_ctrl_kill || rg_kill_pin));

  // Bank swap
  ap_swap_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_accept |-> !ta_busy && !rg_swap_pending);
  ap_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) rg_active_bank != $past(
      rg_active_bank
  ) |-> $past(
      rg_swap_accept
  ));
  ap_swap_sets_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rg_swap_accept |=> rg_swap_pending);
  ap_pending_clear_bank0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && !rg_active_bank && rg_frames_bank1 != 0 |=> rg_swap_pending);
  ap_pending_clear_bank1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && rg_active_bank && rg_frames_bank0 != 0 |=> rg_swap_pending);
  ap_pending_race0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && rg_active_bank && rg_start_bank0 |=> rg_swap_pending);
  ap_pending_race1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && !rg_active_bank && rg_start_bank1 |=> rg_swap_pending);
  ap_pending_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && cc_bank_busy[!rg_active_bank] |=> rg_swap_pending);

  // Frames in flight never wrap
  ap_frames0_under :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_retire_bank0 && !rg_start_bank0 |-> rg_frames_bank0 != 0);
  ap_frames1_under :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_retire_bank1 && !rg_start_bank1 |-> rg_frames_bank1 != 0);
  ap_frames0_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_start_bank0 && !rg_retire_bank0 |-> rg_frames_bank0 != 6'h3F);
  ap_frames1_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_start_bank1 && !rg_retire_bank1 |-> rg_frames_bank1 != 6'h3F);

  // Counter clear
  logic cnt_any;

  always_comb begin
    cnt_any = 1'b0;
    for (int i = 0; i < CNT_N; i++) cnt_any |= |rg_cnt[i];
  end

  ap_cnt_clear :
  assert property (@(posedge clk) disable iff (!rst_n) rg_cnt_clear |=> !cnt_any);

  // Pulses
  ap_htx_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_htx_send |-> rg_htx_len != 0 && rg_htx_len <= 12'd2048);
  ap_htx_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rg_htx_send |=> !rg_htx_send);
  ap_rate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rg_rate_load |=> !rg_rate_load);
  ap_oid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rg_oid_load |=> !rg_oid_load);

endmodule

bind amb_regs amb_regs_chk #(
    .CNT_N(AMB_CNT_N)
) u_amb_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .rg_strobes({
      rg_wr_ctrl,
      rg_swap_accept,
      rg_kill_clear,
      rg_wr_max_frame,
      rg_wr_refill,
      rg_wr_burst,
      rg_wr_oid_lo,
      rg_wr_oid_hi,
      rg_wr_seed0,
      rg_wr_seed1,
      rg_wr_htx,
      rg_tbl_wr_q
    }),
    .kill_sync(kill_sync),
    .rg_kill(rg_kill),
    .rg_kill_pin(rg_kill_pin),
    .rg_ctrl_kill(rg_ctrl_kill),
    .rg_active_bank(rg_active_bank),
    .rg_swap_pending(rg_swap_pending),
    .rg_swap_accept(rg_swap_accept),
    .ta_busy(ta_busy),
    .rg_start_bank0(rg_start_bank0),
    .rg_start_bank1(rg_start_bank1),
    .rg_retire_bank0(rg_retire_bank0),
    .rg_retire_bank1(rg_retire_bank1),
    .rg_frames_bank0(rg_frames_bank0),
    .rg_frames_bank1(rg_frames_bank1),
    .cc_bank_busy(cc_bank_busy),
    .rg_cnt_clear(rg_cnt_clear),
    .rg_cnt(rg_cnt),
    .rg_htx_send(rg_htx_send),
    .rg_htx_len(rg_htx_len),
    .rg_rate_load(rg_rate_load),
    .rg_oid_load(rg_oid_load)
);
