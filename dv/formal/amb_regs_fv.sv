// Formal harness for amb_regs, bound into the unit
// The APB master keeps to the protocol, and every other input is free apart from reset, so
// start and retire pulses may even wrap the frame counts. The swap rules hold whatever
// the counts are.
module amb_regs_fv (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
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

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

  // APB master
  // A setup cycle or an access cycle without pready is followed by an access cycle of the
  // same transfer, and an access cycle follows nothing else. A transfer may be set up in
  // reset, so its first access cycle is the first cycle after it.
  reg fv_open = 1'b0;
  reg fv_write_s1 = 1'b0;
  reg [15:0] fv_addr_s1 = 16'd0;
  reg [31:0] fv_wdata_s1 = 32'd0;

  always @(posedge clk) begin
    fv_open <= psel && (!penable || !pready);
    fv_write_s1 <= pwrite;
    fv_addr_s1 <= paddr;
    fv_wdata_s1 <= pwdata;
  end

  always @(*) begin
    if (fv_open) begin
      assume (psel && penable && pwrite == fv_write_s1 && paddr == fv_addr_s1 &&
              pwdata == fv_wdata_s1);
    end else begin
      assume (!(psel && penable));
    end
  end

  // Old bank activity and the BANK_SWAP and STATUS accesses
  wire fv_old_bank = !rg_active_bank;
  wire [5:0] fv_old_frames = fv_old_bank ? rg_frames_bank1 : rg_frames_bank0;
  wire fv_old_start = fv_old_bank ? rg_start_bank1 : rg_start_bank0;
  wire fv_old_busy = cc_bank_busy[fv_old_bank];
  wire fv_done = psel && penable && pready;
  wire fv_swap_done = fv_done && pwrite && (paddr[15:2] == AMB_REG_BANK_SWAP[15:2]);
  wire fv_status_done = fv_done && !pwrite && (paddr[15:2] == AMB_REG_STATUS[15:2]);
  wire fv_swap_blocked = ta_busy || rg_swap_pending;

  // Previous cycle, which is the setup cycle of a transfer that completes now
  reg fv_live_s1;
  reg fv_hold_s1;
  reg fv_blocked_s1;
  reg fv_refused_s1;
  reg fv_swap_ok_s1;
  reg fv_bank_s1;
  reg fv_pending_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_live_s1 <= 1'b0;
      fv_hold_s1 <= 1'b0;
      fv_blocked_s1 <= 1'b0;
      fv_refused_s1 <= 1'b0;
      fv_swap_ok_s1 <= 1'b0;
      fv_bank_s1 <= 1'b0;
      fv_pending_s1 <= 1'b0;
    end else begin
      fv_live_s1 <= 1'b1;
      fv_hold_s1 <= rg_swap_pending && ((fv_old_frames != 6'd0) || fv_old_start || fv_old_busy);
      fv_blocked_s1 <= fv_swap_blocked;
      fv_refused_s1 <= fv_swap_done && fv_blocked_s1;
      fv_swap_ok_s1 <= fv_swap_done && !fv_blocked_s1;
      fv_bank_s1 <= rg_active_bank;
      fv_pending_s1 <= rg_swap_pending;
    end
  end

  always @(*) begin
    if (fv_live) begin
      // Every transfer completes in its first access cycle, except the first after reset
      a_ready : assert (!fv_live_s1 || pready);
      a_err_in_access : assert (!pslverr || fv_done);
      a_rdata_idle : assert ((fv_done && !pwrite) || prdata == 32'd0);
      a_tbl_wr_in_access : assert (!rg_tbl_wr || (fv_done && pwrite));

      // A read returns the value of its setup cycle
      a_status_read :
      assert (!fv_status_done || (prdata[AMB_STATUS_ACTIVE_BANK] == fv_bank_s1 &&
                              prdata[AMB_STATUS_SWAP_PENDING] == fv_pending_s1));

      // SWAP_PENDING holds while the old bank has a frame or an order
      a_pending_holds : assert (!fv_hold_s1 || rg_swap_pending);

      // BANK_SWAP is taken only when idle in its setup cycle, and a refused one changes
      // nothing
      a_accept_idle : assert (!rg_swap_accept || (fv_swap_done && !fv_blocked_s1));
      a_refused_err : assert (!(fv_swap_done && fv_blocked_s1) || pslverr);
      a_accepted_ok : assert (!(fv_swap_done && !fv_blocked_s1) || !pslverr);
      a_refused_bank : assert (!fv_refused_s1 || rg_active_bank == fv_bank_s1);
      a_flip_accepted : assert (rg_active_bank == fv_bank_s1 || fv_swap_ok_s1);
      a_accept_flips : assert (!fv_swap_ok_s1 || (rg_active_bank != fv_bank_s1 && rg_swap_pending));
    end
  end

`ifdef FV_COVER
  // A swap is held by each cause, one completes, one is refused, and a transfer set up in
  // reset completes
  always @(*) begin
    if (fv_live) begin
      c_held_frames : cover (rg_swap_pending && fv_old_frames != 6'd0);
      c_held_busy : cover (rg_swap_pending && fv_old_frames == 6'd0 && fv_old_busy);
      c_held_start : cover (rg_swap_pending && fv_old_frames == 6'd0 && fv_old_start);
      c_cleared : cover (fv_pending_s1 && !rg_swap_pending);
      c_refused : cover (fv_swap_done && fv_blocked_s1);
      c_through_reset : cover (!fv_live_s1 && psel && penable);
    end
  end
`endif

endmodule

bind amb_regs amb_regs_fv u_regs_fv (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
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
