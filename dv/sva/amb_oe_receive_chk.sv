// Order-entry receive unit checker
module amb_oe_receive_chk (
    input wire clk,
    input wire rst_n,
    input wire prs_hdr_valid,
    input wire [3:0] prs_conn,
    input wire prs_pay_valid,
    input wire prs_end_valid,
    input wire dlv_rxb_rd_en,
    input wire dlv_rseg_rd_en,
    input wire [12:0] dlv_rxb_rd_row,
    input wire [8:0] dlv_rseg_rd_idx,
    input wire [12:0] rcv_wp_addr,
    input wire [8:0] rcv_desc_idx,
    input wire rcv_seg_busy,
    input wire [16*4-1:0] con_state,
    input wire [16*14-1:0] dlv_row_head,
    input wire [16*10-1:0] dlv_seg_head,
    input wire [16*4-1:0] or_rxb_log2,
    input wire [16*4-1:0] or_rseg_log2,
    input wire rcv_ev_valid,
    input wire [3:0] rcv_ev_conn,
    input wire [10:0] rcv_ev_len,
    input wire [10:0] rcv_ev_taken,
    input wire [1:0] rcv_ev_data,
    input wire rcv_ev_fin,
    input wire rcv_ev_drop,
    input wire [16*16-1:0] rcv_wnd,
    input wire [16*10-1:0] rcv_seg_tail,
    input wire [16*10-1:0] rcv_seg_res,
    input wire [16*14-1:0] rcv_row_tail,
    input wire rcv_phase,
    input wire rcv_ev_segments,
    input wire rcv_ev_out_of_order,
    input wire rcv_ev_duplicate,
    input wire [1:0] rcv_cm_state,
    input wire rcv_hdr_d1,
    input wire rcv_hdr_d2,
    input wire rcv_end_q1,
    input wire rcv_end_q2,
    input wire rcv_pass_q2,
    input wire [10:0] rcv_left,
    input wire rcv_wp_valid,
    input wire row_done,
    input wire row_partial,
    input wire wp_write,
    input wire desc_write
);

  localparam [1:0] DATA_IN_ORDER = 2'd1;
  localparam [1:0] DATA_AFTER = 2'd2;
  localparam [1:0] DATA_OLD = 2'd3;
  localparam [1:0] CM_IDLE = 2'd0;
  localparam [1:0] CM_FLUSH = 2'd1;

  // Armed after the first reset
  reg chk_armed;
  initial chk_armed = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b1;
    end
  end
  wire chk_off = !rst_n || !chk_armed;

  // One segment in the unit at a time
  a_header_when_idle :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_hdr_valid |-> rcv_cm_state == CM_IDLE && !rcv_hdr_d1 && !rcv_hdr_d2 && !rcv_end_q1 &&
      !rcv_end_q2 && !rcv_ev_valid);
  a_payload_after_decision :
  assert property (@(posedge clk) disable iff (chk_off) prs_pay_valid |-> !prs_hdr_valid);
  a_end_after_decision :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_end_valid |-> !prs_hdr_valid && !rcv_hdr_d1);

  // A connection's next header sees its last event applied
  reg [3:0] chk_last_conn;
  reg [3:0] chk_since_event;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_conn   <= 4'd0;
      chk_since_event <= 4'hF;
    end else if (rcv_ev_valid) begin
      chk_last_conn   <= rcv_ev_conn;
      chk_since_event <= 4'd0;
    end else if (chk_since_event != 4'hF) begin
      chk_since_event <= chk_since_event + 4'd1;
    end
  end

  a_event_applied_before_header :
  assert property (@(posedge clk) disable iff (chk_off)
      prs_hdr_valid && prs_conn == chk_last_conn |-> chk_since_event >= 4'd3);

  // Buffer port: writes in write cycles, reads in read cycles, no row lost
  a_row_read_in_read_cycle :
  assert property (@(posedge clk) disable iff (chk_off) dlv_rxb_rd_en |-> rcv_phase);
  a_desc_read_in_read_cycle :
  assert property (@(posedge clk) disable iff (chk_off) dlv_rseg_rd_en |-> rcv_phase);
  a_row_write_in_write_cycle :
  assert property (@(posedge clk) disable iff (chk_off) wp_write |-> !rcv_phase);
  a_desc_write_in_write_cycle :
  assert property (@(posedge clk) disable iff (chk_off) desc_write |-> !rcv_phase);
  a_row_not_overwritten :
  assert property (@(posedge clk) disable iff (chk_off)
      row_done || row_partial |-> !rcv_wp_valid || wp_write);
  a_phase_toggles :
  assert property (@(posedge clk) disable iff (chk_off)
      $past(rst_n) |-> rcv_phase != $past(rcv_phase));
  a_all_taken_bytes_arrived :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_cm_state == CM_FLUSH |-> rcv_left == 11'd0);

  // No RAM word is read before it has been written since reset
  bit [511:0] chk_seg_written;
  bit [8191:0] chk_row_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_seg_written <= '0;
      chk_row_written <= '0;
    end else begin
      if (desc_write) chk_seg_written[rcv_desc_idx] <= 1'b1;
      if (wp_write) chk_row_written[rcv_wp_addr] <= 1'b1;
    end
  end

  a_desc_read_written :
  assert property (@(posedge clk) disable iff (chk_off)
      dlv_rseg_rd_en |-> chk_seg_written[dlv_rseg_rd_idx]);
  a_row_read_written :
  assert property (@(posedge clk) disable iff (chk_off)
      dlv_rxb_rd_en |-> chk_row_written[dlv_rxb_rd_row]);

  // A segment of a connection CLOSED after its header commits nothing, and the unit is
  // busy from the header to the descriptor write
  a_busy_from_header :
  assert property (@(posedge clk) disable iff (chk_off) prs_hdr_valid |=> rcv_seg_busy);
  a_busy_to_descriptor :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_cm_state != CM_IDLE || rcv_hdr_d1 || rcv_hdr_d2 || rcv_end_q1 |-> rcv_seg_busy);
  bit chk_closed_q;
  wire [3:0] chk_ev_state = con_state[rcv_ev_conn*4+:4];

  always @(posedge clk) chk_closed_q <= chk_ev_state == 4'd0;

  a_closed_commits_nothing :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_valid && chk_closed_q |-> rcv_ev_taken == 11'd0 && !rcv_ev_fin);

  // Events
  a_taken_within_length :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_valid |-> rcv_ev_taken <= rcv_ev_len);
  a_taken_in_order :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_valid && rcv_ev_taken != 11'd0 |-> rcv_ev_data == DATA_IN_ORDER);
  a_drop_takes_nothing :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_valid && rcv_ev_drop |-> rcv_ev_taken == 11'd0 && !rcv_ev_fin);
  a_event_at_passed_end :
  assert property (@(posedge clk) disable iff (chk_off) rcv_ev_valid |-> $past(
      rcv_end_q2 && rcv_pass_q2
  ));
  a_segments_pulse :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_segments |-> rcv_ev_valid && rcv_ev_taken != 11'd0);
  a_out_of_order_pulse :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_out_of_order == (rcv_ev_valid && rcv_ev_data == DATA_AFTER));
  a_duplicate_pulse :
  assert property (@(posedge clk) disable iff (chk_off)
      rcv_ev_duplicate == (rcv_ev_valid && rcv_ev_data == DATA_OLD));

  // Rings never hold more than their region, and windows count whole rows
  for (genvar c = 0; c < 16; c++) begin : g_conn
    wire [13:0] rows_used = rcv_row_tail[c*14+:14] - dlv_row_head[c*14+:14];
    wire [ 9:0] segs_used = rcv_seg_res[c*10+:10] - dlv_seg_head[c*10+:10];
    wire [ 9:0] segs_published = rcv_seg_res[c*10+:10] - rcv_seg_tail[c*10+:10];
    wire [15:0] wnd = rcv_wnd[c*16+:16];
    wire [ 3:0] row_log2 = or_rxb_log2[c*4+:4] > 4'd13 ? 4'd13 : or_rxb_log2[c*4+:4];
    wire [ 3:0] seg_log2 = or_rseg_log2[c*4+:4] > 4'd9 ? 4'd9 : or_rseg_log2[c*4+:4];
    wire [13:0] rows_free = (14'd1 << row_log2) - rows_used;
    wire [15:0] wnd_fresh = segs_used >= (10'd1 << seg_log2) ? 16'd0 :
        rows_free[13] ? 16'hFFFF : {rows_free[12:0], 3'b000};

    // We keep last cycle's window in a flop of our own, because $past of a wire in this
    // loop reads another instance's wire under the simulator we use
    reg [15:0] wnd_fresh_q;
    reg wnd_fresh_valid;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wnd_fresh_q <= 16'd0;
        wnd_fresh_valid <= 1'b0;
      end else begin
        wnd_fresh_q <= wnd_fresh;
        wnd_fresh_valid <= 1'b1;
      end
    end

    a_rows_in_region :
    assert property (@(posedge clk) disable iff (chk_off) rows_used <= (14'd1 << row_log2));
    a_segs_in_region :
    assert property (@(posedge clk) disable iff (chk_off) segs_used <= (10'd1 << seg_log2));
    a_publish_behind_reserve :
    assert property (@(posedge clk) disable iff (chk_off) segs_published <= 10'd1);
    a_window_rows :
    assert property (@(posedge clk) disable iff (chk_off) wnd[2:0] == 3'd0 || wnd == 16'hFFFF);

    // One register behind the rings, so an acknowledgement never takes an older window
    a_window_one_cycle :
    assert property (@(posedge clk) disable iff (chk_off)
        wnd_fresh_valid |-> wnd == wnd_fresh_q);
  end

endmodule

bind amb_oe_receive amb_oe_receive_chk u_oe_receive_chk (
    .clk(clk),
    .rst_n(rst_n),
    .prs_hdr_valid(prs_hdr_valid),
    .prs_conn(prs_conn),
    .prs_pay_valid(prs_pay_valid),
    .prs_end_valid(prs_end_valid),
    .dlv_rxb_rd_en(dlv_rxb_rd_en),
    .dlv_rseg_rd_en(dlv_rseg_rd_en),
    .dlv_rxb_rd_row(dlv_rxb_rd_row),
    .dlv_rseg_rd_idx(dlv_rseg_rd_idx),
    .rcv_wp_addr(rcv_wp_addr),
    .rcv_desc_idx(rcv_desc_idx),
    .rcv_seg_busy(rcv_seg_busy),
    .con_state(con_state),
    .dlv_row_head(dlv_row_head),
    .dlv_seg_head(dlv_seg_head),
    .or_rxb_log2(or_rxb_log2),
    .or_rseg_log2(or_rseg_log2),
    .rcv_ev_valid(rcv_ev_valid),
    .rcv_ev_conn(rcv_ev_conn),
    .rcv_ev_len(rcv_ev_len),
    .rcv_ev_taken(rcv_ev_taken),
    .rcv_ev_data(rcv_ev_data),
    .rcv_ev_fin(rcv_ev_fin),
    .rcv_ev_drop(rcv_ev_drop),
    .rcv_wnd(rcv_wnd),
    .rcv_seg_tail(rcv_seg_tail),
    .rcv_seg_res(rcv_seg_res),
    .rcv_row_tail(rcv_row_tail),
    .rcv_phase(rcv_phase),
    .rcv_ev_segments(rcv_ev_segments),
    .rcv_ev_out_of_order(rcv_ev_out_of_order),
    .rcv_ev_duplicate(rcv_ev_duplicate),
    .rcv_cm_state(rcv_cm_state),
    .rcv_hdr_d1(rcv_hdr_d1),
    .rcv_hdr_d2(rcv_hdr_d2),
    .rcv_end_q1(rcv_end_q1),
    .rcv_end_q2(rcv_end_q2),
    .rcv_pass_q2(rcv_pass_q2),
    .rcv_left(rcv_left),
    .rcv_wp_valid(rcv_wp_valid),
    .row_done(row_done),
    .row_partial(row_partial),
    .wp_write(wp_write),
    .desc_write(desc_write)
);
