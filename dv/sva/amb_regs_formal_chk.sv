// Simulation twins of the register block formal properties
module amb_regs_formal_chk (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire pslverr,
    input wire ta_busy,
    input wire rg_active_bank,
    input wire rg_swap_pending,
    input wire rg_swap_accept,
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
  wire swap_write = psel && penable && pwrite && (paddr[15:2] == AMB_REG_BANK_SWAP[15:2]);
  wire swap_blocked = ta_busy || rg_swap_pending;

  // SWAP_PENDING holds while the old bank has a frame or an order
  ap_pending_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rg_swap_pending && (old_frames != 6'd0 || old_start || cc_bank_busy[old_bank]) |=>
          rg_swap_pending);

  // BANK_SWAP is taken only when idle, and a refused one changes nothing
  ap_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rg_swap_accept |-> !swap_blocked);
  ap_refused_err :
  assert property (@(posedge clk) disable iff (!rst_n) swap_write && swap_blocked |-> pslverr);
  ap_refused_bank :
  assert property (@(posedge clk) disable iff (!rst_n) swap_write && swap_blocked |=> $stable(
      rg_active_bank
  ));
  ap_flip_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rg_active_bank != $past(
      rg_active_bank
  ) |-> $past(
      swap_write && !swap_blocked
  ));
  ap_accept_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_write && !swap_blocked |=> rg_active_bank != $past(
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
    .pslverr(pslverr),
    .ta_busy(ta_busy),
    .rg_active_bank(rg_active_bank),
    .rg_swap_pending(rg_swap_pending),
    .rg_swap_accept(rg_swap_accept),
    .rg_start_bank0(rg_start_bank0),
    .rg_start_bank1(rg_start_bank1),
    .rg_frames_bank0(rg_frames_bank0),
    .rg_frames_bank1(rg_frames_bank1),
    .cc_bank_busy(cc_bank_busy)
);
