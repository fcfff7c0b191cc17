// Assertions for amb_oe_regs and its raw frame FIFOs
module amb_oe_regs_chk (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire pready,
    input wire pslverr,
    input wire or_wr_setup,
    input wire or_rd_first,
    input wire or_wr_go,
    input wire or_cmd_go,
    input wire or_cmd_busy,
    input wire [2:0] or_cmd_hold_q,
    input wire or_cmd_valid,
    input wire [2:0] or_cmd,
    input wire or_init_done,
    input wire acc_init_done,
    input wire rcv_init_done,
    input wire or_tick,
    input wire [15:0] or_tick_period_q,
    input wire or_hmsg_valid,
    input wire or_hmsg_push,
    input wire acc_hmsg_rd_en,
    input wire acc_hmsg_taken,
    input wire acc_hrep_valid,
    input wire or_hrep_full,
    input wire [4:0] or_hrep_count,
    input wire [4:0] or_hmsg_out_q,
    input wire or_hrep_pop,
    input wire [9:0] or_hmsg_words_q,
    input wire or_raw_pending,
    input wire otx_raw_pop,
    input wire [3:0] or_irq_mask_q,
    input wire [3:0] or_irq_pending,
    input wire irq,
    input wire or_cnt_clear
);

  // APB timing: a write completes in its first access cycle, a read in its second
  ap_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) or_wr_setup |=> pready);
  ap_read_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n) or_rd_first |-> !pready);
  ap_read_second_ready :
  assert property (@(posedge clk) disable iff (!rst_n) or_rd_first |=> pready);
  ap_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  ap_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  ap_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Commands leave one at a time and only OPEN, CLOSE and ABORT reach the connection unit
  ap_cmd_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      or_cmd_valid |-> or_cmd == 3'd3 || or_cmd == 3'd4 || or_cmd == 3'd5);
  ap_cmd_not_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) or_cmd_go |-> !or_cmd_busy);
  ap_cmd_busy_after :
  assert property (@(posedge clk) disable iff (!rst_n) or_cmd_go |=> or_cmd_hold_q == 3'd4);
  ap_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) or_cmd_valid |=> !or_cmd_valid);

  // Sweeps
  ap_init_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> or_init_done == $past(acc_init_done && rcv_init_done));

  // Ticks are at least TICK_PERIOD cycles apart unless the period was just rewritten
  ap_tick_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      or_tick && or_tick_period_q == 16'd1 && $stable(or_tick_period_q) |=> or_tick);
  ap_tick_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      or_tick && or_tick_period_q > 16'd1 && $stable(or_tick_period_q) |=> !or_tick);

  // The staging RAM serves one side at a time
  ap_hmsg_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(or_hmsg_push && acc_hmsg_rd_en));
  ap_hmsg_read_while_taken :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hmsg_rd_en |-> or_hmsg_valid);
  ap_hmsg_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hmsg_taken |-> or_hmsg_valid);

  // No host report is lost: every one has a place and belongs to an outstanding message
  ap_hrep_room :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hrep_valid |-> !or_hrep_full);
  ap_hrep_owed :
  assert property (@(posedge clk) disable iff (!rst_n) acc_hrep_valid |-> or_hmsg_out_q != 0);
  ap_hrep_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, or_hrep_count} + {1'b0, or_hmsg_out_q} <= 6'd16);
  ap_hmsg_words_bound :
  assert property (@(posedge clk) disable iff (!rst_n) or_hmsg_words_q <= 10'd512);

  // The transmitter pops raw words only of a pending frame
  ap_raw_pop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) otx_raw_pop |-> or_raw_pending);

  // Interrupt
  ap_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> irq == $past(|(or_irq_pending & or_irq_mask_q)));

endmodule

// Raw FIFO: the head is valid wherever it is popped, and the pointers stay in order
module amb_oe_regs_fifo_chk (
    input wire clk,
    input wire rst_n,
    input wire fifo_pop,
    input wire fifo_skip,
    input wire fifo_head_valid,
    input wire fifo_push,
    input wire fifo_hold_q,
    input wire fifo_wr_go,
    input wire fifo_rd_go,
    input wire fifo_bank0_wr,
    input wire fifo_bank0_rd,
    input wire fifo_bank1_wr,
    input wire fifo_bank1_rd,
    input wire [9:0] fifo_wr_q,
    input wire [9:0] fifo_vis_q,
    input wire [9:0] fifo_fetch_q,
    input wire [9:0] fifo_rd_q,
    input wire [9:0] fifo_used
);

  ap_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_head_valid);
  ap_bank0_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_bank0_wr && fifo_bank0_rd));
  ap_bank1_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_bank1_wr && fifo_bank1_rd));
  ap_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_hold_q || fifo_wr_go);
  ap_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used <= 10'd512);
  ap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_fetch_q - fifo_rd_q) <= (fifo_vis_q - fifo_rd_q) &&
      (fifo_vis_q - fifo_rd_q) <= (fifo_wr_q - fifo_rd_q));

endmodule

// Raw receive path: a popped word belongs to the head frame, and the frame list and
// the words agree
module amb_oe_regs_raw_chk (
    input wire clk,
    input wire rst_n,
    input wire raw_rx_pop,
    input wire raw_rx_drop,
    input wire raw_rx_ready,
    input wire or_raw_rx_head_valid,
    input wire raw_rx_kept,
    input wire raw_rx_lost,
    input wire prs_raw_end,
    input wire otx_raw_pop,
    input wire or_raw_tx_head_valid
);

  ap_rx_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_rx_pop |-> raw_rx_ready && or_raw_rx_head_valid);
  ap_rx_drop_head :
  assert property (@(posedge clk) disable iff (!rst_n) raw_rx_drop |-> raw_rx_ready);
  ap_rx_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(raw_rx_kept && raw_rx_lost));
  ap_rx_end :
  assert property (@(posedge clk) disable iff (!rst_n) raw_rx_kept || raw_rx_lost |-> prs_raw_end);
  ap_tx_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) otx_raw_pop |-> or_raw_tx_head_valid);

endmodule

bind amb_oe_regs amb_oe_regs_chk u_amb_oe_regs_chk (.*);

bind amb_oe_regs_fifo amb_oe_regs_fifo_chk u_amb_oe_regs_fifo_chk (.*);

bind amb_oe_regs_raw amb_oe_regs_raw_chk u_amb_oe_regs_raw_chk (.*);

bind amb_oe_regs amb_assert_arm u_or_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
