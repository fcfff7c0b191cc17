// Simulation twins of the register block formal properties
module amb_regs_formal_chk (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr,
    input wire ta_busy,
    input wire rg_active_bank,
    input wire rg_swap_pending,
    input wire rg_swap_accept,
    input wire rg_tbl_wr,
    input wire rg_start_bank0,
    input wire rg_start_bank1,
    input wire [5:0] rg_frames_bank0,
    input wire [5:0] rg_frames_bank1,
    input wire [1:0] cc_bank_busy
);

  `include "amb_regmap.vh"

  wire old_bank = !rg_active_bank;
  wire [5:0] old_frames = old_bank ? rg_frames_bank1 : rg_frames_bank0;
  wire old_start = old_bank ? rg_start_bank1 : rg_start_bank0;
  wire done = psel && penable && pready;
  wire swap_done = done && pwrite && (paddr[15:2] == AMB_REG_BANK_SWAP[15:2]);
  wire status_done = done && !pwrite && (paddr[15:2] == AMB_REG_STATUS[15:2]);
  wire swap_blocked = ta_busy || rg_swap_pending;

  // A transfer completes in the cycle after its setup cycle, except the first after reset
  ap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pready);
  ap_err_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> done);
  ap_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && !pwrite) |-> prdata == 0);
  ap_tbl_wr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rg_tbl_wr |-> done && pwrite);

  // A read returns the value of its setup cycle
  ap_status_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 status_done |->
      prdata[AMB_STATUS_ACTIVE_BANK] == $past(
      rg_active_bank
  ) && prdata[AMB_STATUS_SWAP_PENDING] == $past(
      rg_swap_pending
  ));

  // SWAP_PENDING holds while the old bank has a frame or an order
  ap_pending_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && (old_frames != 6'd0 || old_start || cc_bank_busy[old_bank]) |=>
          rg_swap_pending);

  // BANK_SWAP is taken only when idle in its setup cycle, and a refused one changes nothing
  ap_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rg_swap_accept |-> swap_done && !$past(
      swap_blocked
  ));
  ap_refused_err :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 swap_done && $past(
      swap_blocked
  ) |-> pslverr);
  ap_accepted_ok :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 swap_done && !$past(
      swap_blocked
  ) |-> !pslverr);
  ap_refused_bank :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 swap_done && $past(
      swap_blocked
  ) |=> $stable(
      rg_active_bank
  ));
  ap_flip_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 rg_active_bank != $past(
      rg_active_bank
  ) |-> $past(
      swap_done && !$past(swap_blocked)
  ));
  ap_accept_flips :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 swap_done && !$past(
      swap_blocked
  ) |=> rg_active_bank != $past(
      rg_active_bank
  ) && rg_swap_pending);

endmodule

bind amb_regs amb_regs_formal_chk u_regs_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .ta_busy(ta_busy),
    .rg_active_bank(rg_active_bank),
    .rg_swap_pending(rg_swap_pending),
    .rg_swap_accept(rg_swap_accept),
    .rg_tbl_wr(rg_tbl_wr),
    .rg_start_bank0(rg_start_bank0),
    .rg_start_bank1(rg_start_bank1),
    .rg_frames_bank0(rg_frames_bank0),
    .rg_frames_bank1(rg_frames_bank1),
    .cc_bank_busy(cc_bank_busy)
);
