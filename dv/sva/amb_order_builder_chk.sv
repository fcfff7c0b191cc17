// Order builder checks
module amb_order_builder_chk (
    input logic clk,
    input logic rst_n,
    input logic cc_ord_valid,
    input logic tx_ord_ready,
    input logic [63:0] cc_ord_ts,
    input logic ob_start,
    input logic ob_rd_active,
    input logic ob_valid,
    input logic ob_last,
    input logic [3:0] ob_be,
    input logic [63:0] ob_ts,
    input logic ta_ob_req,
    input logic ob_ta_ack,
    input logic ob_ta_go,
    input logic ob_rd_go,
    input logic ob_first_s1,
    input logic ob_ipcsum_en,
    input logic [7:0] ob_ipcsum_off,
    input logic ob_udpcsum_en,
    input logic [7:0] ob_udpcsum_off
);

  localparam int MAX_WORDS = 32;

  // Checksum words are updated from the patch sums, which are ready from word 3
  localparam int MIN_CSUM_OFFSET = 12;

  logic [5:0] words;
  logic streaming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words <= '0;
      streaming <= 1'b0;
    end else begin
      if (ob_start) begin
        words <= '0;
        streaming <= 1'b1;
      end else if (ob_valid) begin
        words <= words + 6'd1;
        if (ob_last) streaming <= 1'b0;
      end
    end
  end

  // Handover
  assert property (@(posedge clk) disable iff (!rst_n) tx_ord_ready |-> !ob_rd_active && !streaming)
  else $error("transmitter ready while an order is being built");

  // The registers take the order's receive timestamp while its /S/ goes out
  assert property (@(posedge clk) disable iff (!rst_n) ob_start |=> ob_ts == $past(cc_ord_ts))
  else $error("timestamp not the handed-over order's");

  assert property (@(posedge clk) disable iff (!rst_n) !ob_start |=> $stable(ob_ts))
  else $error("timestamp changed without a handover");

  // Word stream
  assert property (@(posedge clk) disable iff (!rst_n) ob_start |=> ##1 ob_valid)
  else $error("first word not two cycles after the handover");

  assert property (@(posedge clk) disable iff (!rst_n) ob_valid && !ob_last |=> ob_valid)
  else $error("gap in the word stream");

  assert property (@(posedge clk) disable iff (!rst_n) ob_valid |-> streaming)
  else $error("word outside an order");

  assert property (@(posedge clk) disable iff (!rst_n) ob_valid |-> int'(words) < MAX_WORDS)
  else $error("order longer than a template");

  assert property (@(posedge clk) disable iff (!rst_n)
      ob_valid |-> (ob_last ? ob_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111} : ob_be == 4'hF))
  else $error("bad byte enables");

  // Host port
  assert property (@(posedge clk) disable iff (!rst_n) ob_ta_go |-> !ob_rd_go)
  else $error("host access in a datapath read cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ob_ta_ack |-> $past(ta_ob_req) && !$past(ob_ta_ack))
  else $error("ack without a request");

  // Template metadata the builder can honour
  assert property (@(posedge clk) disable iff (!rst_n)
      ob_first_s1 && ob_ipcsum_en |-> int'(ob_ipcsum_off) >= MIN_CSUM_OFFSET && !ob_ipcsum_off[0])
  else $error("IPv4 checksum offset %0d is odd or too early", ob_ipcsum_off);

  assert property (@(posedge clk) disable iff (!rst_n)
      ob_first_s1 && ob_udpcsum_en |-> int'(ob_udpcsum_off) >= MIN_CSUM_OFFSET && !ob_udpcsum_off[0])
  else $error("UDP checksum offset %0d is odd or too early", ob_udpcsum_off);

endmodule

bind amb_order_builder amb_order_builder_chk u_order_builder_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cc_ord_valid(cc_ord_valid),
    .tx_ord_ready(tx_ord_ready),
    .cc_ord_ts(cc_ord_ts),
    .ob_start(ob_start),
    .ob_rd_active(ob_rd_active),
    .ob_valid(ob_valid),
    .ob_last(ob_last),
    .ob_be(ob_be),
    .ob_ts(ob_ts),
    .ta_ob_req(ta_ob_req),
    .ob_ta_ack(ob_ta_ack),
    .ob_ta_go(ob_ta_go),
    .ob_rd_go(ob_rd_go),
    .ob_first_s1(ob_first_s1),
    .ob_ipcsum_en(ob_meta_s1[PK_IPCSUM_EN]),
    .ob_ipcsum_off(ob_ipcsum_off),
    .ob_udpcsum_en(ob_meta_s1[PK_UDPCSUM_EN]),
    .ob_udpcsum_off(ob_udpcsum_off)
);
