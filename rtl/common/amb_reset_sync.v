// Reset synchronizer wrapper, asynchronous assert and synchronous release
module amb_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg rst_meta;
  reg rst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta <= 1'b0;
      rst_q <= 1'b0;
    end else begin
      rst_meta <= 1'b1;
      rst_q <= rst_meta;
    end
  end

  assign rst_n_sync = rst_q;

endmodule
