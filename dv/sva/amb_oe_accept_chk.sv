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
    input wire [10:0] acc_adm_desc,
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
    input wire acc_ev_resolve_timeout,
    input wire [10:0] tail_q[16],
    input wire [175:0] acc_head,
    input wire [1023:0] desc_live,
    input wire con_look_valid,
    input wire [3:0] con_look_conn,
    input wire [10:0] con_look_desc,
    input wire acc_look_valid,
    input wire acc_look_found,
    input wire [10:0] acc_look_desc,
    input wire sch_find_valid,
    input wire [3:0] sch_find_conn,
    input wire [10:0] sch_find_desc,
    input wire acc_find_valid,
    input wire acc_find_found,
    input wire [10:0] acc_find_desc,
    input wire otx_wire_valid,
    input wire [9:0] otx_wire_desc,
    input wire [2:0] acc_wire_poison,
    input wire fr_valid,
    input wire [9:0] fr_desc,
    input wire hf_valid,
    input wire [9:0] hf_desc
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

  // Distance from position p to position q in a region of 2^log2 descriptors
  function automatic int unsigned pos_distance(input logic [10:0] p, input logic [10:0] q,
                                               input logic [3:0] log2);
    int unsigned size;
    int unsigned vp;
    int unsigned vq;
    size = (log2 >= 4'd10) ? 1024 : (1 << log2);
    vp = (p[10] ? size : 0) + (int'(p[9:0]) & (size - 1));
    vq = (q[10] ? size : 0) + (int'(q[9:0]) & (size - 1));
    return (vq + 2 * size - vp) % (2 * size);
  endfunction

  // Regions never hold more than their size
  for (genvar c = 0; c < 16; c++) begin : g_conn
    wire [3:0] dlog2 = or_mdesc_log2[c*4+:4];
    wire [3:0] rlog2 = or_txb_log2[c*4+:4];
    wire [10:0] head = acc_head[c*11+:11];
    ap_head_tail_distance :
    assert property (@(posedge clk) disable iff (!rst_n)
        pos_distance(head, tail_q[c], dlog2) <= (dlog2 >= 4'd10 ? 1024 : 1 << dlog2));
    ap_count_is_distance :
    assert property (@(posedge clk) disable iff (!rst_n)
        pos_distance(head, tail_q[c], dlog2) == int'(count_q[c]));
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
      {6'd0, acc_adm_desc[9:0]},
      {6'd0, or_mdesc_base[acc_adm_conn*10+:10]},
      or_mdesc_log2[acc_adm_conn*4+:4],
      10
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

  // Persist look-up against a walk of the ring over the live flops and the tail as they
  // stand after the request cycle
  function automatic logic [11:0] look_reference(input logic [1023:0] live,
                                                 input logic [10:0] from,
                                                 input logic [10:0] tail,
                                                 input logic [3:0] log2);
    logic [9:0] mask;
    logic [10:0] pos;
    mask = (log2 >= 4'd10) ? 10'h3FF : ((10'd1 << log2) - 10'd1);
    pos  = from;
    for (int k = 0; k <= 1024; k++) begin
      if (pos == tail) return {1'b0, 11'd0};
      if (live[pos[9:0]]) return {1'b1, pos};
      pos = {pos[10] ^ ((pos[9:0] & mask) == mask), (pos[9:0] & ~mask) | ((pos[9:0] + 10'd1) & mask)};
    end
    return {1'b0, 11'd0};
  endfunction

  logic look_req_q;
  logic [3:0] look_conn_req_q;
  logic [10:0] look_from_req_q;
  logic [11:0] look_expect_q[2];
  logic [1:0] look_expect_valid_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_req_q <= 1'b0;
      look_expect_valid_q <= 2'b00;
    end else begin
      look_req_q <= con_look_valid;
      look_conn_req_q <= con_look_conn;
      look_from_req_q <= con_look_desc;
      look_expect_valid_q <= {look_expect_valid_q[0], look_req_q};
      if (look_req_q) begin
        look_expect_q[0] <= look_reference(
            desc_live, look_from_req_q, tail_q[look_conn_req_q],
            or_mdesc_log2[look_conn_req_q*4+:4]
        );
      end
      look_expect_q[1] <= look_expect_q[0];
    end
  end

  ap_look_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc_look_valid == look_expect_valid_q[1]);
  ap_look_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_look_valid |-> acc_look_found == look_expect_q[1][11] &&
      (!acc_look_found || acc_look_desc == look_expect_q[1][10:0]));

  // Scheduler look-up, checked the same way
  logic find_req_q;
  logic [3:0] find_conn_req_q;
  logic [10:0] find_from_req_q;
  logic [11:0] find_expect_q[2];
  logic [10:0] find_from_q[2];
  logic [1:0] find_expect_valid_q;
  logic [1:0] find_with_look_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_req_q <= 1'b0;
      find_expect_valid_q <= 2'b00;
      find_with_look_q <= 2'b00;
    end else begin
      find_req_q <= sch_find_valid;
      find_conn_req_q <= sch_find_conn;
      find_from_req_q <= sch_find_desc;
      find_expect_valid_q <= {find_expect_valid_q[0], find_req_q};
      find_with_look_q <= {find_with_look_q[0], find_req_q && look_req_q};
      if (find_req_q) begin
        find_expect_q[0] <= look_reference(
            desc_live, find_from_req_q, tail_q[find_conn_req_q],
            or_mdesc_log2[find_conn_req_q*4+:4]
        );
      end
      find_expect_q[1] <= find_expect_q[0];
      find_from_q[0] <= find_from_req_q;
      find_from_q[1] <= find_from_q[0];
    end
  end

  ap_find_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc_find_valid == find_expect_valid_q[1]);
  ap_find_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_find_valid |-> acc_find_found == find_expect_q[1][11] &&
      (!acc_find_found || acc_find_desc == find_expect_q[1][10:0]));

  // A skip over removed descriptors, and both look-ups answered together
  c_find_past_removed :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_find_valid && acc_find_found && acc_find_desc != find_from_q[1]);
  c_find_with_look :
  cover property (@(posedge clk) disable iff (!rst_n) find_with_look_q[1] && acc_look_valid);

  // A frame on the wire whose descriptor is freed leaves poisoned, whatever takes the
  // descriptor afterwards. The poison shows from the edge after a source report is taken
  // and from the second edge after a host free, because the host report is queued one
  // edge after its free.
  logic wire_on_q;
  logic [9:0] wire_desc_q;
  logic wire_freed_q;
  logic wire_dead_q;
  logic host_free_q;
  logic host_clean_q;
  wire wire_same = otx_wire_valid && wire_on_q && otx_wire_desc == wire_desc_q;
  wire src_free_now = otx_wire_valid && fr_valid && fr_desc == otx_wire_desc;
  wire host_free_now = otx_wire_valid && hf_valid && hf_desc == otx_wire_desc;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_on_q <= 1'b0;
      wire_desc_q <= 10'd0;
      wire_freed_q <= 1'b0;
      wire_dead_q <= 1'b0;
      host_free_q <= 1'b0;
      host_clean_q <= 1'b0;
    end else begin
      wire_on_q <= otx_wire_valid;
      wire_desc_q <= otx_wire_desc;
      wire_freed_q <= otx_wire_valid && ((wire_same && (wire_freed_q || host_free_q)) ||
          src_free_now);
      wire_dead_q <= otx_wire_valid && (wire_same ? wire_dead_q : !desc_live[otx_wire_desc]);
      host_free_q <= host_free_now;
      // A live message whose frame has no other cause for POISON_REMOVED
      host_clean_q <= host_free_now && desc_live[otx_wire_desc] && !gr_go &&
          !(wire_same && (wire_freed_q || wire_dead_q));
    end
  end

  ap_wire_freed_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wire_same && wire_freed_q |=> acc_wire_poison == 3'd5);
  ap_wire_host_free_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      wire_same && host_clean_q |=> acc_wire_poison != 3'd5);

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
