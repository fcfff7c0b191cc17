// Keeps every assertion off until reset has been applied once
module amb_assert_arm (
    input wire clk,
    input wire rst_n
);

  localparam integer HISTORY_EDGES = 4;

  reg reset_seen;
  integer edges_after_reset;

  // Flops start random in simulation, so checks before the first reset see junk. They
  // turn on a few edges after the first clock edge that saw reset, so that no $past
  // reaches back before it. A unit's synchronized reset can start low at random, which
  // resets the unit at that edge but leaves earlier history random.
  initial begin
    $assertoff;
    reset_seen = 1'b0;
    edges_after_reset = 0;
  end

  always @(posedge clk) begin
    if (reset_seen) begin
      if (edges_after_reset == HISTORY_EDGES) begin
        $asserton;
      end
      if (edges_after_reset <= HISTORY_EDGES) begin
        edges_after_reset <= edges_after_reset + 1;
      end
    end
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

endmodule

// Bound into the top and every unit, so unit testbenches get it too
bind amb_t2t amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_rx_mac amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_hdr_parser amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_field_extract amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_price_scale amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_instr_lookup amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_instr_state amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_rule_engine amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_commit_ctrl amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_order_builder amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_tx_mac amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_regs amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);

bind amb_table_access amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
