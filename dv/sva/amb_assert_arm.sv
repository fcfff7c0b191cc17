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

bind amb_t2t amb_assert_arm u_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
