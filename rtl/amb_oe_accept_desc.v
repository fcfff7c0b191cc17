// Per-descriptor state of the accept unit, held in flops.
// Every event that ends or changes many messages at once (resolve, resolve timeout, gate
// rewind, abort) is applied to all 1,024 descriptors in one cycle, in the order admission,
// resolve, gate rewind, timeout, abort, so that the first event to end a message fixes its
// reason. The lookups are plain multiplexers on the flops, and the wire status for the
// transmitter is registered here.
module amb_oe_accept_desc (
    input wire clk,
    input wire rst_n,

    // Admission
    input wire dadm_valid,
    input wire [9:0] dadm_desc,
    input wire dadm_spec,
    input wire [3:0] dadm_group,
    input wire dadm_cut,

    // Resolve
    input wire drs_valid,
    input wire [3:0] drs_group,
    input wire drs_commit,

    // Resolve timeout, decided here
    input wire otx_timeout_valid,
    input wire [9:0] otx_timeout_desc,
    output wire dto_hit,
    output wire [3:0] dto_group,

    // Gate rewind of [dgr_desc, dgr_tail) in one region
    input wire dgr_valid,
    input wire [9:0] dgr_desc,
    input wire [9:0] dgr_tail,
    input wire [9:0] dgr_base,
    input wire [9:0] dgr_mask,

    // Abort of one region
    input wire dab_valid,
    input wire [9:0] dab_base,
    input wire [9:0] dab_mask,

    // Frees, a taken report and a host report
    input wire dfr_valid,
    input wire [9:0] dfr_desc,
    input wire dhf_valid,
    input wire [9:0] dhf_desc,

    // Payload events
    input wire dlt_valid,
    input wire [9:0] dlt_desc,
    input wire dsb_valid,
    input wire [9:0] dsb_desc,
    input wire ddn_valid,
    input wire [9:0] ddn_desc,

    // Transmitter
    input wire otx_end_valid,
    input wire [3:0] otx_end_kind,
    input wire [9:0] otx_end_desc,
    input wire [2:0] otx_end_poison,
    input wire otx_wire_valid,
    input wire [9:0] otx_wire_desc,
    output reg acc_wire_hold,
    output reg [2:0] acc_wire_poison,

    // Lookups
    input wire [9:0] lk_gate_desc,
    output wire lk_gate_live,
    output wire lk_end_good,
    output wire lk_end_live,
    input wire [9:0] lk_walk_desc,
    output wire lk_walk_live,
    output wire [3:0] lk_walk_reason,
    input wire [9:0] lk_sched_desc,
    output wire lk_sched_live,
    output wire lk_sched_ready,
    output wire lk_sched_sent,
    output wire lk_sched_done,
    input wire [9:0] lk_ready_desc,
    output wire lk_ready_live,
    output wire lk_ready_cut
);

  `include "amb_oe_defs.vh"

  localparam integer N = AMB_OE_MDESC;

  // Final reasons as stored, 0 while live
  localparam [2:0] END_NONE = 3'd0;
  localparam [2:0] END_CANCELLED = 3'd1;
  localparam [2:0] END_TIMEOUT = 3'd2;
  localparam [2:0] END_GATE = 3'd3;
  localparam [2:0] END_BEHIND = 3'd4;
  localparam [2:0] END_ABORTED = 3'd5;

  wire [N-1:0] occ;
  wire [N-1:0] live;
  wire [N-1:0] spec;
  wire [N-1:0] good;
  wire [N-1:0] late;
  wire [N-1:0] sumbad;
  wire [N-1:0] done;
  wire [N-1:0] sent;
  wire [N-1:0] cut;
  wire [2:0] reason[0:N-1];
  wire [3:0] group[0:N-1];

  // Timeout: a live unresolved message whose group is not resolved in this cycle
  wire [3:0] to_group = group[otx_timeout_desc];
  assign dto_hit = otx_timeout_valid && live[otx_timeout_desc] && spec[otx_timeout_desc] &&
      !(drs_valid && drs_group == to_group);
  assign dto_group = to_group;

  wire gr_wrap = (dgr_desc >= dgr_tail);
  wire end_data = otx_end_valid &&
      (otx_end_kind == AMB_OE_KIND_DATA || otx_end_kind == AMB_OE_KIND_RESEND);

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_desc
      localparam [9:0] IDX = i;

      reg occ_q;
      reg [2:0] reason_q;
      reg spec_q;
      reg [3:0] group_q;
      reg good_q;
      reg late_q;
      reg sumbad_q;
      reg done_q;
      reg sent_q;
      reg cut_q;

      // Admission first
      wire adm = dadm_valid && dadm_desc == IDX;
      wire occ_a = occ_q || adm;
      wire [2:0] reason_a = adm ? END_NONE : reason_q;
      wire spec_a = adm ? dadm_spec : spec_q;
      wire [3:0] group_a = adm ? dadm_group : group_q;
      wire live_a = occ_a && reason_a == END_NONE;

      // Resolve
      wire rs_hit = drs_valid && live_a && spec_a && group_a == drs_group;
      wire rs_cancel = rs_hit && !drs_commit;
      wire live_r = live_a && !rs_cancel;
      wire spec_r = spec_a && !rs_hit;

      // Gate rewind
      // The first and last descriptors make one of these constant
      /* verilator lint_off CMPCONST */
      wire ge_desc = IDX >= dgr_desc;
      wire lt_tail = IDX < dgr_tail;
      /* verilator lint_on CMPCONST */
      wire gr_region = ((IDX ^ dgr_base) & ~dgr_mask) == 10'd0;
      wire gr_range = gr_region && (gr_wrap ? (ge_desc || lt_tail) : (ge_desc && lt_tail));
      wire gr_hit = dgr_valid && live_r && gr_range;
      wire live_g = live_r && !gr_hit;

      // Timeout
      wire to_hit = dto_hit && live_g && spec_r && group_a == dto_group;
      wire live_t = live_g && !to_hit;

      // Abort
      wire ab_hit = dab_valid && live_t && ((IDX ^ dab_base) & ~dab_mask) == 10'd0;

      wire [2:0] reason_d = rs_cancel ? END_CANCELLED :
          gr_hit ? ((IDX == dgr_desc) ? END_GATE : END_BEHIND) :
          to_hit ? END_TIMEOUT : ab_hit ? END_ABORTED : reason_a;
      wire freed = (dfr_valid && dfr_desc == IDX) || (dhf_valid && dhf_desc == IDX);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occ_q <= 1'b0;
          reason_q <= END_NONE;
          spec_q <= 1'b0;
          group_q <= 4'd0;
          good_q <= 1'b0;
          late_q <= 1'b0;
          sumbad_q <= 1'b0;
          done_q <= 1'b0;
          sent_q <= 1'b0;
          cut_q <= 1'b0;
        end else begin
          occ_q <= occ_a && !freed;
          reason_q <= reason_d;
          spec_q <= spec_r && !gr_hit && !to_hit && !ab_hit;
          group_q <= group_a;
          if (adm) begin
            good_q <= 1'b0;
            late_q <= 1'b0;
            sumbad_q <= 1'b0;
            done_q <= 1'b0;
            sent_q <= 1'b0;
            cut_q <= dadm_cut;
          end else begin
            if (end_data && otx_end_desc == IDX && otx_end_poison == AMB_OE_POISON_NONE) begin
              good_q <= 1'b1;
            end
            if (dlt_valid && dlt_desc == IDX) begin
              late_q <= 1'b1;
            end
            if (dsb_valid && dsb_desc == IDX) begin
              sumbad_q <= 1'b1;
            end
            if (ddn_valid && ddn_desc == IDX) begin
              done_q <= 1'b1;
            end
            if (otx_wire_valid && otx_wire_desc == IDX) begin
              sent_q <= 1'b1;
            end
          end
        end
      end

      assign occ[i] = occ_q;
      assign live[i] = occ_q && reason_q == END_NONE;
      assign spec[i] = spec_q;
      assign good[i] = good_q;
      assign late[i] = late_q;
      assign sumbad[i] = sumbad_q;
      assign done[i] = done_q;
      assign sent[i] = sent_q;
      assign cut[i] = cut_q;
      assign reason[i] = reason_q;
      assign group[i] = group_q;
    end
  endgenerate

  // Lookups
  function [3:0] port_reason;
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

  assign lk_gate_live = live[lk_gate_desc];
  assign lk_end_good = good[otx_end_desc];
  assign lk_end_live = live[otx_end_desc];
  assign lk_walk_live = live[lk_walk_desc];
  assign lk_walk_reason = port_reason(reason[lk_walk_desc]);
  assign lk_sched_live = live[lk_sched_desc];
  assign lk_sched_ready = done[lk_sched_desc] || (cut[lk_sched_desc] && !late[lk_sched_desc]);
  assign lk_sched_sent = sent[lk_sched_desc];
  assign lk_sched_done = done[lk_sched_desc];
  assign lk_ready_live = live[lk_ready_desc];
  assign lk_ready_cut = cut[lk_ready_desc];

  // Wire status. A frame that started before its message was whole can be poisoned for a
  // late word or a wrong supplied sum; a frame started later reads only whole rows.
  reg wire_valid_q;
  reg [9:0] wire_desc_q;
  reg wire_early_q;
  wire wire_new = otx_wire_valid && (!wire_valid_q || otx_wire_desc != wire_desc_q);
  wire wire_early = wire_new ? !done[otx_wire_desc] : wire_early_q;
  wire [2:0] wire_reason = reason[otx_wire_desc];

  reg [2:0] wire_poison_d;
  always @(*) begin
    wire_poison_d = AMB_OE_POISON_NONE;
    if (!occ[otx_wire_desc]) begin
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
          end else if (wire_early && sumbad[otx_wire_desc]) begin
            wire_poison_d = AMB_OE_POISON_SUM;
          end
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_valid_q <= 1'b0;
      wire_desc_q <= 10'd0;
      wire_early_q <= 1'b0;
      acc_wire_hold <= 1'b0;
      acc_wire_poison <= AMB_OE_POISON_NONE;
    end else begin
      wire_valid_q <= otx_wire_valid;
      wire_desc_q <= otx_wire_desc;
      wire_early_q <= wire_early;
      acc_wire_hold <= otx_wire_valid && live[otx_wire_desc] && spec[otx_wire_desc];
      acc_wire_poison <= otx_wire_valid ? wire_poison_d : AMB_OE_POISON_NONE;
    end
  end

endmodule
