// Order-entry delivery unit checker
module amb_oe_deliver_chk (
    input wire clk,
    input wire rst_n,
    input wire [16*10-1:0] rcv_seg_tail,
    input wire rcv_phase,
    input wire cons_ready,
    input wire cons_valid,
    input wire [3:0] cons_conn,
    input wire [31:0] cons_data,
    input wire [2:0] cons_bytes,
    input wire cons_last,
    input wire cons_eos,
    input wire dlv_rxb_rd_en,
    input wire dlv_rseg_rd_en,
    input wire [16*10-1:0] dlv_seg_head,
    input wire [16*10-1:0] dlv_seg_rd,
    input wire [15:0] dlv_conn_idle,
    input wire dlv_cur_valid,
    input wire dlv_eos_pend,
    input wire q_push,
    input wire q_pop,
    input wire q_full,
    input wire q_empty
);

  // Armed after the first reset
  reg chk_armed;
  initial chk_armed = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b1;
    end
  end
  wire chk_off = !rst_n || !chk_armed;

  // Consumer handshake
  a_beat_held :
  assert property (@(posedge clk) disable iff (chk_off)
      cons_valid && !cons_ready |=> cons_valid && $stable(
      cons_conn
  ) && $stable(
      cons_data
  ) && $stable(
      cons_bytes
  ) && $stable(
      cons_last
  ) && $stable(
      cons_eos
  ));
  a_beat_bytes :
  assert property (@(posedge clk) disable iff (chk_off)
      cons_valid && !cons_eos |-> cons_bytes >= 3'd1 && cons_bytes <= 3'd4);
  a_inner_beats_full :
  assert property (@(posedge clk) disable iff (chk_off)
      cons_valid && !cons_last |-> cons_bytes == 3'd4);
  a_eos_beat :
  assert property (@(posedge clk) disable iff (chk_off)
      cons_valid && cons_eos |-> cons_last && cons_bytes == 3'd0);

  // Bursts never interleave
  reg chk_in_burst;
  reg [3:0] chk_burst_conn;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_burst   <= 1'b0;
      chk_burst_conn <= 4'd0;
    end else if (cons_valid && cons_ready) begin
      chk_in_burst   <= !cons_last;
      chk_burst_conn <= cons_conn;
    end
  end

  a_burst_one_conn :
  assert property (@(posedge clk) disable iff (chk_off)
      cons_valid && chk_in_burst |-> cons_conn == chk_burst_conn && !cons_eos);

  // Buffer reads in read cycles, and the row queue within its depth
  a_row_read_phase :
  assert property (@(posedge clk) disable iff (chk_off) dlv_rxb_rd_en |-> rcv_phase);
  a_desc_read_phase :
  assert property (@(posedge clk) disable iff (chk_off) dlv_rseg_rd_en |-> rcv_phase);
  a_queue_room :
  assert property (@(posedge clk) disable iff (chk_off) q_push |-> !q_full);
  a_queue_pop :
  assert property (@(posedge clk) disable iff (chk_off) q_pop |-> !q_empty);
  a_one_segment_state :
  assert property (@(posedge clk) disable iff (chk_off) !(dlv_cur_valid && dlv_eos_pend));

  // Reads and frees stay behind the committed tail
  for (genvar c = 0; c < 16; c++) begin : g_conn
    wire [9:0] unread = rcv_seg_tail[c*10+:10] - dlv_seg_rd[c*10+:10];
    wire [9:0] unfreed = dlv_seg_rd[c*10+:10] - dlv_seg_head[c*10+:10];

    a_read_behind_tail :
    assert property (@(posedge clk) disable iff (chk_off) unread <= 10'd512);
    a_free_behind_read :
    assert property (@(posedge clk) disable iff (chk_off) unfreed <= 10'd2);
    a_idle_has_nothing :
    assert property (@(posedge clk) disable iff (chk_off)
        dlv_conn_idle[c] |-> !(cons_valid && cons_conn == c));
  end

endmodule

bind amb_oe_deliver amb_oe_deliver_chk u_oe_deliver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rcv_seg_tail(rcv_seg_tail),
    .rcv_phase(rcv_phase),
    .cons_ready(cons_ready),
    .cons_valid(cons_valid),
    .cons_conn(cons_conn),
    .cons_data(cons_data),
    .cons_bytes(cons_bytes),
    .cons_last(cons_last),
    .cons_eos(cons_eos),
    .dlv_rxb_rd_en(dlv_rxb_rd_en),
    .dlv_rseg_rd_en(dlv_rseg_rd_en),
    .dlv_seg_head(dlv_seg_head),
    .dlv_seg_rd(dlv_seg_rd),
    .dlv_conn_idle(dlv_conn_idle),
    .dlv_cur_valid(dlv_cur_valid),
    .dlv_eos_pend(dlv_eos_pend),
    .q_push(dlv_rxb_ret || eos_push),
    .q_pop(q_pop),
    .q_full(q_full),
    .q_empty(q_empty)
);
