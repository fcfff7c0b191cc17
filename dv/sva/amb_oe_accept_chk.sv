// Assertions for amb_oe_accept
module amb_oe_accept_chk (
    input wire clk,
    input wire rst_n,
    input wire init_q,
    input wire msg_valid,
    input wire msg_first,
    input wire msg_ready,
    input wire [10:0] msg_len,
    input wire a_valid,
    input wire a_ok,
    input wire [2:0] dq_count,
    input wire [2:0] dq_held,
    input wire pq_overflow,
    input wire pad_overflow,
    input wire store_overflow,
    input wire gq_overflow,
    input wire [4:0] gq_count,
    input wire gr_go,
    input wire gq_hit,
    input wire rj_valid_q,
    input wire [10:0] count_q[16],
    input wire [13:0] rows_q[16],
    input wire [63:0] or_mdesc_log2,
    input wire [63:0] or_txb_log2,
    input wire rep_valid,
    input wire rep_ready,
    input wire [3:0] rep_conn,
    input wire [15:0] rep_tag,
    input wire [3:0] rep_reason,
    input wire acc_hrep_valid,
    input wire [3:0] acc_hrep_reason,
    input wire acc_adm_valid,
    input wire [3:0] acc_adm_conn,
    input wire [9:0] acc_adm_desc,
    input wire [12:0] acc_adm_row,
    input wire [159:0] or_mdesc_base,
    input wire [207:0] or_txb_base,
    input wire [10:0] acc_adm_len,
    input wire acc_adm_ready,
    input wire acc_rewind_valid,
    input wire sch_desc_rd,
    input wire acc_desc_valid,
    input wire otx_txb_rd,
    input wire acc_txb_rvalid,
    input wire or_hmsg_valid,
    input wire acc_hmsg_taken,
    input wire acc_hmsg_rd_en,
    input wire hs_busy_q,
    input wire acc_ev_drop_state,
    input wire acc_ev_drop_length,
    input wire acc_ev_drop_spec_busy,
    input wire acc_ev_drop_desc,
    input wire acc_ev_drop_buffer,
    input wire acc_ev_gate_reject,
    input wire acc_ev_gate_ignored,
    input wire acc_ev_cancelled,
    input wire acc_ev_resolve_timeout
);

  // Index inside the region of base and log2 size
  function automatic bit acc_adm_log2_ok(input logic [15:0] index, input logic [15:0] base,
                                         input logic [3:0] log2, input int width);
    logic [15:0] mask;
    mask = (log2 >= width) ? 16'hFFFF : ((16'd1 << log2) - 16'd1);
    return ((index ^ base) & ~mask & ((16'd1 << width) - 16'd1)) == 16'd0;
  endfunction

  // Message port
  ap_ready_needs_init :
  assert property (@(posedge clk) disable iff (!rst_n) msg_ready |-> init_q);
  ap_ready_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) msg_ready |-> dq_held <= 3'd2);
  ap_drop_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dq_held <= 3'd4);
  ap_drop_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dq_count <= 3'd4);
  ap_drop_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid && !a_ok |-> dq_count < 3'd4);
  ap_first_len_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && msg_first && msg_ready |-> !$isunknown(
      msg_len
  ));

  // Internal queues
  ap_row_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !pq_overflow);
  ap_pad_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !pad_overflow);
  ap_store_queues :
  assert property (@(posedge clk) disable iff (!rst_n) !store_overflow);
  ap_gate_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !gq_overflow && gq_count <= 5'd16);
  ap_gate_rewind_matched :
  assert property (@(posedge clk) disable iff (!rst_n) gr_go |-> rj_valid_q && gq_hit);

  // Regions never hold more than their size
  for (genvar c = 0; c < 16; c++) begin : g_conn
    wire [3:0] dlog2 = or_mdesc_log2[c*4+:4];
    wire [3:0] rlog2 = or_txb_log2[c*4+:4];
    ap_desc_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[c] <= (dlog2 >= 4'd10 ? 11'd1024 : 11'd1 << dlog2));
    ap_row_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        rows_q[c] <= (rlog2 >= 4'd13 ? 14'd8192 : 14'd1 << rlog2));
    ap_rows_need_desc :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[c] == 0 |-> rows_q[c] == 0);
  end

  // Report port holds until taken
  ap_rep_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && !rep_ready |=> rep_valid && $stable(
      rep_conn
  ) && $stable(
      rep_tag
  ) && $stable(
      rep_reason
  ));
  ap_rep_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> rep_reason <= 4'd5 || (rep_reason >= 4'd8 && rep_reason <= 4'd12));
  ap_hrep_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_hrep_valid |-> acc_hrep_reason <= 4'd5 ||
      (acc_hrep_reason >= 4'd8 && acc_hrep_reason <= 4'd12));

  // Admissions and rewinds
  ap_adm_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_adm_valid |-> acc_adm_len != 11'd0 && acc_adm_len <= 11'd1460);
  ap_adm_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) acc_adm_valid |-> (acc_adm_log2_ok(
      acc_adm_desc, or_mdesc_base[acc_adm_conn*10+:10], or_mdesc_log2[acc_adm_conn*4+:4], 10
  ) && acc_adm_log2_ok(
      {3'd0, acc_adm_row},
      {3'd0, or_txb_base[acc_adm_conn*13+:13]},
      or_txb_log2[acc_adm_conn*4+:4],
      13
  )));
  ap_rewind_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(acc_rewind_valid));
  ap_adm_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) acc_adm_valid |-> !$isunknown(
      acc_adm_ready
  ));

  // Read ports
  ap_desc_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) acc_desc_valid == $past(sch_desc_rd, 2));
  ap_txb_one_in_two :
  assert property (@(posedge clk) disable iff (!rst_n) otx_txb_rd |=> !otx_txb_rd);
  ap_txb_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc_txb_rvalid |-> $past(
      otx_txb_rd, 2
  ) || $past(
      otx_txb_rd, 3
  ));
  ap_txb_answered :
  assert property (@(posedge clk) disable iff (!rst_n) otx_txb_rd |-> ##3 (acc_txb_rvalid || $past(
      acc_txb_rvalid
  )));

  // Host messages
  ap_taken_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hmsg_taken |=> !acc_hmsg_taken);
  ap_taken_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hmsg_taken |-> hs_busy_q);
  ap_staging_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hmsg_rd_en |-> hs_busy_q);
  ap_host_held :
  assert property (@(posedge clk) disable iff (!rst_n) hs_busy_q && !acc_hmsg_taken && !$past(
      acc_hmsg_taken
  ) |-> or_hmsg_valid);

  // Counter pulses
  ap_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        acc_ev_drop_state,
        acc_ev_drop_length,
        acc_ev_drop_spec_busy,
        acc_ev_drop_desc,
        acc_ev_drop_buffer
      }
  ));
  ap_gate_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(acc_ev_gate_reject && acc_ev_gate_ignored));
  ap_removed_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(acc_ev_cancelled && acc_ev_resolve_timeout));

endmodule

bind amb_oe_accept amb_oe_accept_chk u_amb_oe_accept_chk (.*);

bind amb_oe_accept amb_assert_arm u_acc_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
