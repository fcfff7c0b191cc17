// Keeps every assertion off until reset has been applied once
module amb_assert_arm (
    input wire clk,
    input wire rst_n
);

  // Flops start random in simulation, so checks before the first reset see junk.
  initial $assertoff;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      $asserton;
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
