// Per-descriptor state of the accept unit, held in flops.
// Every event that ends or changes many messages at once (resolve, resolve timeout, gate
// rewind, abort) is applied to every descriptor in one cycle, in the order admission,
// resolve, gate rewind, timeout, abort, so that the first event to end a message fixes its
// reason. The lookups are plain multiplexers on the flops. The wire status for the
// transmitter is registered here, and the persist and scheduler look-ups search the live
// flops with one copy each of amb_oe_accept_find.
module amb_oe_accept_desc (
    clk,
    rst_n,
    dadm_valid,
    dadm_desc,
    dadm_spec,
    dadm_group,
    dadm_cut,
    drs_valid,
    drs_group,
    drs_commit,
    otx_timeout_valid,
    otx_timeout_desc,
    dto_hit,
    dto_group,
    dgr_valid,
    dgr_desc,
    dgr_tail,
    dgr_base,
    dgr_mask,
    dab_valid,
    dab_base,
    dab_mask,
    dfr_valid,
    dfr_desc,
    dhf_valid,
    dhf_desc,
    dlt_valid,
    dlt_desc,
    dsb_valid,
    dsb_desc,
    ddn_valid,
    ddn_desc,
    otx_end_valid,
    otx_end_kind,
    otx_end_desc,
    otx_end_poison,
    otx_wire_valid,
    otx_wire_desc,
    acc_wire_hold,
    acc_wire_poison,
    lk_gate_desc,
    lk_gate_live,
    lk_end_good,
    lk_end_live,
    lk_walk_desc,
    lk_walk_live,
    lk_walk_reason,
    lk_sched_desc,
    lk_sched_live,
    lk_sched_ready,
    lk_sched_sent,
    lk_sched_done,
    lk_ready_desc,
    lk_ready_live,
    lk_ready_cut,
    dlk_valid,
    dlk_from,
    dlk_tail,
    dlk_base,
    dlk_mask,
    acc_look_valid,
    acc_look_found,
    acc_look_desc,
    dfd_valid,
    dfd_from,
    dfd_tail,
    dfd_base,
    dfd_mask,
    acc_find_valid,
    acc_find_found,
    acc_find_desc,
    dlive
);

  `include "amb_oe_defs.vh"

  localparam integer N = AMB_OE_MDESC;
  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer P = AMB_OE_DPOS_W;
  localparam integer GROUP_W = AMB_OE_GROUP_W;
  localparam integer KIND_W = AMB_OE_KIND_W;
  localparam integer POISON_W = AMB_OE_POISON_W;
  localparam integer REASON_W = AMB_OE_REASON_W;

  input wire clk;
  input wire rst_n;

  // Admission
  input wire dadm_valid;
  input wire [AW-1:0] dadm_desc;
  input wire dadm_spec;
  input wire [GROUP_W-1:0] dadm_group;
  input wire dadm_cut;

  // Resolve
  input wire drs_valid;
  input wire [GROUP_W-1:0] drs_group;
  input wire drs_commit;

  // Resolve timeout, decided here
  input wire otx_timeout_valid;
  input wire [AW-1:0] otx_timeout_desc;
  output wire dto_hit;
  output wire [GROUP_W-1:0] dto_group;

  // Gate rewind of [dgr_desc, dgr_tail) in one region
  input wire dgr_valid;
  input wire [AW-1:0] dgr_desc;
  input wire [AW-1:0] dgr_tail;
  input wire [AW-1:0] dgr_base;
  input wire [AW-1:0] dgr_mask;

  // Abort of one region
  input wire dab_valid;
  input wire [AW-1:0] dab_base;
  input wire [AW-1:0] dab_mask;

  // Frees, a taken report and a host report
  input wire dfr_valid;
  input wire [AW-1:0] dfr_desc;
  input wire dhf_valid;
  input wire [AW-1:0] dhf_desc;

  // Payload events
  input wire dlt_valid;
  input wire [AW-1:0] dlt_desc;
  input wire dsb_valid;
  input wire [AW-1:0] dsb_desc;
  input wire ddn_valid;
  input wire [AW-1:0] ddn_desc;

  // Transmitter
  input wire otx_end_valid;
  input wire [KIND_W-1:0] otx_end_kind;
  input wire [AW-1:0] otx_end_desc;
  input wire [POISON_W-1:0] otx_end_poison;
  input wire otx_wire_valid;
  input wire [AW-1:0] otx_wire_desc;
  output reg acc_wire_hold;
  output reg [POISON_W-1:0] acc_wire_poison;

  // Lookups
  input wire [AW-1:0] lk_gate_desc;
  output wire lk_gate_live;
  output wire lk_end_good;
  output wire lk_end_live;
  input wire [AW-1:0] lk_walk_desc;
  output wire lk_walk_live;
  output wire [REASON_W-1:0] lk_walk_reason;
  input wire [AW-1:0] lk_sched_desc;
  output wire lk_sched_live;
  output wire lk_sched_ready;
  output wire lk_sched_sent;
  output wire lk_sched_done;
  input wire [AW-1:0] lk_ready_desc;
  output wire lk_ready_live;
  output wire lk_ready_cut;

  // Persist look-up, the request registered in the cycle before
  input wire dlk_valid;
  input wire [P-1:0] dlk_from;
  input wire [P-1:0] dlk_tail;
  input wire [AW-1:0] dlk_base;
  input wire [AW-1:0] dlk_mask;
  output wire acc_look_valid;
  output wire acc_look_found;
  output wire [P-1:0] acc_look_desc;

  // Scheduler look-up, the request registered in the cycle before
  input wire dfd_valid;
  input wire [P-1:0] dfd_from;
  input wire [P-1:0] dfd_tail;
  input wire [AW-1:0] dfd_base;
  input wire [AW-1:0] dfd_mask;
  output wire acc_find_valid;
  output wire acc_find_found;
  output wire [P-1:0] acc_find_desc;

  // Live flops, for the checker
  output wire [N-1:0] dlive;

  // Final reasons as stored, 0 while live
  localparam [2:0] END_CANCELLED = 3'd1;
  localparam [2:0] END_TIMEOUT = 3'd2;
  localparam [2:0] END_GATE = 3'd3;
  localparam [2:0] END_BEHIND = 3'd4;
  localparam [2:0] END_ABORTED = 3'd5;

  localparam [N-1:0] ONES = {N{1'b1}};
  localparam [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  function [N-1:0] decode;
    input [AW-1:0] index;
    input enable;
    begin
      decode = enable ? (ONE << index) : {N{1'b0}};
    end
  endfunction

  // Descriptors [base, base + mask]
  function [N-1:0] region;
    input [AW-1:0] base;
    input [AW-1:0] mask;
    reg [P-1:0] first;
    reg [P-1:0] past;
    begin
      first  = {1'b0, base & ~mask};
      past   = first + {1'b0, mask} + {{AW{1'b0}}, 1'b1};
      region = (ONES << first) & ~(ONES << past);
    end
  endfunction

  // One bit per descriptor, the reason and group as bit planes
  reg [N-1:0] occ_q;
  reg [N-1:0] spec_q;
  reg [N-1:0] good_q;
  reg [N-1:0] late_q;
  reg [N-1:0] sumbad_q;
  reg [N-1:0] done_q;
  reg [N-1:0] sent_q;
  reg [N-1:0] cut_q;
  reg [N-1:0] reason_q[0:2];
  reg [N-1:0] group_q[0:GROUP_W-1];

  wire [N-1:0] live = occ_q & ~(reason_q[0] | reason_q[1] | reason_q[2]);
  assign dlive = live;
  wire [N-1:0] occ = occ_q;
  wire [N-1:0] spec = spec_q;
  wire [N-1:0] good = good_q;
  wire [N-1:0] late = late_q;
  wire [N-1:0] sumbad = sumbad_q;
  wire [N-1:0] done = done_q;
  wire [N-1:0] sent = sent_q;
  wire [N-1:0] cut = cut_q;

  function [2:0] reason_at;
    input [AW-1:0] index;
    begin
      reason_at = {reason_q[2][index], reason_q[1][index], reason_q[0][index]};
    end
  endfunction

  // Timeout: a live unresolved message whose group is not resolved in this cycle
  wire [GROUP_W-1:0] to_group;
  assign dto_hit = otx_timeout_valid && live[otx_timeout_desc] && spec[otx_timeout_desc] &&
      !(drs_valid && drs_group == to_group);
  assign dto_group = to_group;

  wire end_data = otx_end_valid &&
      (otx_end_kind == AMB_OE_KIND_DATA || otx_end_kind == AMB_OE_KIND_RESEND);

  // Admission first
  wire [N-1:0] adm = decode(dadm_desc, dadm_valid);
  wire [N-1:0] occ_a = occ_q | adm;
  wire [N-1:0] reason_a[0:2];
  wire [N-1:0] group_a[0:GROUP_W-1];
  assign reason_a[0] = reason_q[0] & ~adm;
  assign reason_a[1] = reason_q[1] & ~adm;
  assign reason_a[2] = reason_q[2] & ~adm;

  // Group bit planes
  genvar b;
  generate
    for (b = 0; b < GROUP_W; b = b + 1) begin : g_group
      assign group_a[b] = (group_q[b] & ~adm) | (adm & {N{dadm_group[b]}});
      assign to_group[b] = group_q[b][otx_timeout_desc];
    end
  endgenerate
  wire [N-1:0] spec_a = (spec_q & ~adm) | (adm & {N{dadm_spec}});
  wire [N-1:0] live_a = occ_a & ~(reason_a[0] | reason_a[1] | reason_a[2]);

  function [N-1:0] in_group;
    input [GROUP_W-1:0] group;
    integer plane;
    begin
      in_group = ONES;
      for (plane = 0; plane < GROUP_W; plane = plane + 1) begin
        in_group = in_group & ~(group_a[plane] ^ {N{group[plane]}});
      end
    end
  endfunction

  // Resolve
  wire [N-1:0] rs_hit = {N{drs_valid}} & live_a & spec_a & in_group(drs_group);
  wire [N-1:0] rs_cancel = rs_hit & {N{!drs_commit}};
  wire [N-1:0] live_r = live_a & ~rs_cancel;
  wire [N-1:0] spec_r = spec_a & ~rs_hit;

  // Gate rewind of the ring from the rejected descriptor to the tail. The rejected
  // descriptor is live, so when it has the tail's index the region is full and the whole
  // region is in the range.
  wire [N-1:0] ge_desc = ONES << dgr_desc;
  wire [N-1:0] lt_tail = ~(ONES << dgr_tail);
  wire gr_wrap = dgr_desc >= dgr_tail;
  wire [N-1:0] gr_range = region(
      dgr_base, dgr_mask
  ) & (gr_wrap ? (ge_desc | lt_tail) : (ge_desc & lt_tail));
  wire [N-1:0] gr_hit = {N{dgr_valid}} & live_r & gr_range;
  wire [N-1:0] gr_first = decode(dgr_desc, 1'b1);
  wire [N-1:0] live_g = live_r & ~gr_hit;

  // Timeout, then abort
  wire [N-1:0] to_hit = {N{dto_hit}} & live_g & spec_r & in_group(dto_group);
  wire [N-1:0] live_t = live_g & ~to_hit;
  wire [N-1:0] ab_hit = {N{dab_valid}} & live_t & region(dab_base, dab_mask);

  wire [N-1:0] freed = decode(dfr_desc, dfr_valid) | decode(dhf_desc, dhf_valid);
  wire [N-1:0] good_set = decode(otx_end_desc, end_data && otx_end_poison == AMB_OE_POISON_NONE);

  // Live after this cycle's events, for reads and gate queue entries registered now
  wire [N-1:0] live_d = live_t & ~ab_hit & ~freed;

  // A frame starts where otx_wire_valid rises or names another descriptor
  reg wire_valid_q;
  reg [AW-1:0] wire_desc_q;
  wire wire_new = otx_wire_valid && (!wire_valid_q || otx_wire_desc != wire_desc_q);

  // Every hit needs the descriptor live after the events before it, so at most one is set
  integer plane;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q <= {N{1'b0}};
      spec_q <= {N{1'b0}};
      good_q <= {N{1'b0}};
      late_q <= {N{1'b0}};
      sumbad_q <= {N{1'b0}};
      done_q <= {N{1'b0}};
      sent_q <= {N{1'b0}};
      cut_q <= {N{1'b0}};
      reason_q[0] <= {N{1'b0}};
      reason_q[1] <= {N{1'b0}};
      reason_q[2] <= {N{1'b0}};
      for (plane = 0; plane < GROUP_W; plane = plane + 1) begin
        group_q[plane] <= {N{1'b0}};
      end
    end else begin
      occ_q <= occ_a & ~freed;
      reason_q[0] <= reason_a[0] | rs_cancel | (gr_hit & gr_first) | ab_hit;
      reason_q[1] <= reason_a[1] | to_hit | (gr_hit & gr_first);
      reason_q[2] <= reason_a[2] | (gr_hit & ~gr_first) | ab_hit;
      spec_q <= spec_r & ~gr_hit & ~to_hit & ~ab_hit;
      for (plane = 0; plane < GROUP_W; plane = plane + 1) begin
        group_q[plane] <= group_a[plane];
      end
      good_q <= (good_q | good_set) & ~adm;
      late_q <= (late_q | decode(dlt_desc, dlt_valid)) & ~adm;
      sumbad_q <= (sumbad_q | decode(dsb_desc, dsb_valid)) & ~adm;
      done_q <= (done_q | decode(ddn_desc, ddn_valid)) & ~adm;
      sent_q <= (sent_q | decode(otx_wire_desc, wire_new)) & ~adm;
      cut_q <= (cut_q & ~adm) | (adm & {N{dadm_cut}});
    end
  end

  // Lookups
  function [REASON_W-1:0] port_reason;
    input [2:0] stored;
    begin
      case (stored)
        END_CANCELLED: port_reason = AMB_OE_RSN_CANCELLED;
        END_TIMEOUT: port_reason = AMB_OE_RSN_RESOLVE_TIMEOUT;
        END_GATE: port_reason = AMB_OE_RSN_GATE_REJECTED;
        END_BEHIND: port_reason = AMB_OE_RSN_BEHIND_REJECT;
        END_ABORTED: port_reason = AMB_OE_RSN_ABORTED;
        default: port_reason = AMB_OE_RSN_ACKED;
      endcase
    end
  endfunction

  // A reject of a message cancelled in the same cycle is ignored
  assign lk_gate_live = live_r[lk_gate_desc];
  assign lk_end_good = good[otx_end_desc];
  assign lk_end_live = live_d[otx_end_desc];
  assign lk_walk_live = live[lk_walk_desc];
  assign lk_walk_reason = port_reason(reason_at(lk_walk_desc));
  assign lk_sched_live = live_d[lk_sched_desc];
  assign lk_sched_ready = done[lk_sched_desc] || (cut[lk_sched_desc] && !late[lk_sched_desc]);
  assign lk_sched_sent = sent[lk_sched_desc];
  assign lk_sched_done = done[lk_sched_desc];
  assign lk_ready_live = live[lk_ready_desc];
  assign lk_ready_cut = cut[lk_ready_desc];

  // Wire status. Only a frame that started before its message was whole is poisoned for a
  // late word, because a frame started later reads whole rows. A wrong supplied sum also
  // poisons the message's first frame, which carries the supplied sum wherever it starts.
  reg wire_early_q;
  reg wire_first_q;
  reg wire_gone_q;
  wire wire_early = wire_new ? !done[otx_wire_desc] : wire_early_q;
  wire wire_first = wire_new ? !sent[otx_wire_desc] : wire_first_q;
  wire [2:0] wire_reason = reason_at(otx_wire_desc);

  // A free of the frame's descriptor is kept for the rest of the frame, because an
  // admission can take the descriptor again before the FCS decision and its flags then
  // describe the new message. A host free counts one cycle late, because its report is
  // queued at the edge after the free and the poison follows that edge as it follows the
  // edge a source report is taken.
  reg wire_hfree_q;
  wire wire_freed = (dfr_valid && dfr_desc == otx_wire_desc) || (wire_hfree_q && !wire_new);
  wire wire_gone = wire_new ? !occ[otx_wire_desc] : wire_gone_q;

  reg [POISON_W-1:0] wire_poison_d;
  always @(*) begin
    wire_poison_d = AMB_OE_POISON_NONE;
    if (wire_gone) begin
      wire_poison_d = AMB_OE_POISON_REMOVED;
    end else begin
      case (wire_reason)
        END_CANCELLED: wire_poison_d = AMB_OE_POISON_CANCEL;
        END_TIMEOUT: wire_poison_d = AMB_OE_POISON_TIMEOUT;
        END_GATE, END_BEHIND: wire_poison_d = AMB_OE_POISON_REMOVED;
        END_ABORTED: wire_poison_d = AMB_OE_POISON_ABORT;
        default: begin
          if (wire_early && late[otx_wire_desc]) begin
            wire_poison_d = AMB_OE_POISON_UNDERRUN;
          end else if ((wire_early || wire_first) && sumbad[otx_wire_desc]) begin
            wire_poison_d = AMB_OE_POISON_SUM;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_valid_q <= 1'b0;
      wire_desc_q <= {AW{1'b0}};
      wire_early_q <= 1'b0;
      wire_first_q <= 1'b0;
      wire_gone_q <= 1'b0;
      wire_hfree_q <= 1'b0;
      acc_wire_hold <= 1'b0;
      acc_wire_poison <= AMB_OE_POISON_NONE;
    end else begin
      wire_valid_q <= otx_wire_valid;
      wire_desc_q <= otx_wire_desc;
      wire_early_q <= wire_early;
      wire_first_q <= wire_first;
      wire_gone_q <= otx_wire_valid && (wire_gone || wire_freed);
      wire_hfree_q <= otx_wire_valid && dhf_valid && dhf_desc == otx_wire_desc;
      acc_wire_hold <= otx_wire_valid && !wire_gone && live[otx_wire_desc] &&
          spec[otx_wire_desc];
      acc_wire_poison <= otx_wire_valid ? wire_poison_d : AMB_OE_POISON_NONE;
    end
  end

  // Look-ups of the first live descriptor from a position, persist and scheduler
  amb_oe_accept_find u_look (
      .clk(clk),
      .rst_n(rst_n),
      .fd_live(live),
      .fd_valid(dlk_valid),
      .fd_from(dlk_from),
      .fd_tail(dlk_tail),
      .fd_base(dlk_base),
      .fd_mask(dlk_mask),
      .fd_answer_valid(acc_look_valid),
      .fd_answer_found(acc_look_found),
      .fd_answer_desc(acc_look_desc)
  );

  amb_oe_accept_find u_find (
      .clk(clk),
      .rst_n(rst_n),
      .fd_live(live),
      .fd_valid(dfd_valid),
      .fd_from(dfd_from),
      .fd_tail(dfd_tail),
      .fd_base(dfd_base),
      .fd_mask(dfd_mask),
      .fd_answer_valid(acc_find_valid),
      .fd_answer_found(acc_find_found),
      .fd_answer_desc(acc_find_desc)
  );
endmodule
