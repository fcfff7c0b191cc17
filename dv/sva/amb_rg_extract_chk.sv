// Assertions for amb_rg_extract
module amb_rg_extract_chk (
    input wire clk,
    input wire rst_n,
    input wire rp_pl_valid,
    input wire [3:0] rp_pl_be,
    input wire [10:0] rp_pl_offset,
    input wire rp_pl_last,
    input wire rp_sess_valid,
    input wire rp_fact_valid,
    input wire rx_key_valid,
    input wire [3:0] rx_key_msg,
    input wire rx_rec_valid,
    input wire [3:0] rx_rec_msg,
    input wire [1:0] rx_rec_frame,
    input wire rx_rec_abandon,
    input wire [2:0] rx_rec_class,
    input wire rx_rec_side_ok,
    input wire [31:0] rx_rec_qty,
    input wire rx_rec_qty_ok,
    input wire rx_fr_valid,
    input wire [1:0] rx_fr_frame,
    input wire [3:0] rx_fr_checked,
    input wire [1:0] rx_ev_msg_new,
    input wire [1:0] rx_ev_msg_replace,
    input wire [1:0] rx_ev_msg_cancel,
    input wire [1:0] rx_ev_msg_pass,
    input wire [1:0] rx_ev_msg_block,
    input wire [1:0] rx_ev_msg_unknown,
    input wire rx_init_done,
    input wire rr_rx_req,
    input wire rr_tbl_we,
    input wire [12:0] rr_tbl_index,
    input wire [511:0] rr_tbl_wdata,
    input wire rx_tbl_ack,
    input wire [511:0] rx_tbl_rdata,
    input wire [4:0] rp_sess_index,
    input wire rx_merge,
    input wire row_en,
    input wire row_we,
    input wire [4:0] row_addr,
    input wire [1311:0] row_wdata,
    input wire [1311:0] row_rdata,
    input wire rx_open,
    input wire rx_sweep_on,
    input wire [10:0] rx_word,
    input wire key_crowd,
    input wire rec_crowd,
    input wire ctx_clash
);

  // Keys and records
  logic [3:0] chk_keys;
  logic [3:0] chk_recs;
  logic [1:0] chk_frame;
  logic [3:0] chk_frame_recs;

  wire [3:0] keys_now = chk_keys + {3'd0, rx_key_valid};
  wire [3:0] open_keys = keys_now - chk_recs;
  wire [3:0] frame_recs_now = chk_frame_recs + {3'd0, rx_rec_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_keys <= 4'd0;
      chk_recs <= 4'd0;
      chk_frame <= 2'd0;
      chk_frame_recs <= 4'd0;
    end else begin
      chk_keys <= keys_now;
      chk_recs <= chk_recs + {3'd0, rx_rec_valid};
      if (rx_fr_valid) begin
        chk_frame <= chk_frame + 2'd1;
        chk_frame_recs <= 4'd0;
      end else begin
        chk_frame_recs <= frame_recs_now;
      end
    end
  end

  ap_key_number :
  assert property (@(posedge clk) disable iff (!rst_n) rx_key_valid |-> rx_key_msg == chk_keys);
  ap_record_number :
  assert property (@(posedge clk) disable iff (!rst_n) rx_rec_valid |-> rx_rec_msg == chk_recs);
  ap_record_after_key :
  assert property (@(posedge clk) disable iff (!rst_n) rx_rec_valid |-> open_keys != 4'd0);
  ap_keys_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_keys <= 4'd2);
  ap_record_order_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_rec_valid |-> rx_rec_class inside {3'd0, 3'd1});
  ap_abandon_charges_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_rec_valid && rx_rec_abandon |-> !rx_rec_side_ok && !rx_rec_qty_ok && rx_rec_qty == 32'd0);
  ap_quantity_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_rec_valid && !rx_rec_qty_ok |-> rx_rec_qty == 32'd0);

  // Frame records follow their facts and every record of their frame
  ap_frame_after_fact :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fr_valid == $past(rp_fact_valid));
  ap_frame_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fr_valid |-> rx_fr_frame == chk_frame);
  ap_record_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rx_rec_valid |-> rx_rec_frame == chk_frame);
  ap_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fr_valid |-> rx_fr_checked == frame_recs_now && rx_fr_checked <= 4'd8);
  ap_frame_closes_keys :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_fr_valid |-> open_keys == {3'd0, rx_rec_valid});

  // One slip register each for keys and records, and one message in capture at a time
  ap_key_slip_room :
  assert property (@(posedge clk) disable iff (!rst_n) !key_crowd);
  ap_record_slip_room :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_crowd);
  ap_context_free :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_clash);

  // Headers are at least 8 bytes apart, so at most one message is framed in a cycle
  wire [2:0] framed = {2'd0, rx_ev_msg_new != 2'd0} + {2'd0, rx_ev_msg_replace != 2'd0} +
      {2'd0, rx_ev_msg_cancel != 2'd0} + {2'd0, rx_ev_msg_pass != 2'd0} +
      {2'd0, rx_ev_msg_unknown != 2'd0};
  ap_one_message_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      framed <= 3'd1 && rx_ev_msg_block <= 2'd1 && rx_ev_msg_new <= 2'd1);

  // Payload stream as the parser sends it
  logic [1:0] first_lane;
  always_comb begin
    casez (rp_pl_be)
      4'b???1: first_lane = 2'd0;
      4'b??10: first_lane = 2'd1;
      4'b?100: first_lane = 2'd2;
      default: first_lane = 2'd3;
    endcase
  end

  wire bytes_in = rp_pl_valid && rp_pl_be != 4'd0;
  ap_payload_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_pl_valid |-> rp_pl_be inside {4'h0, 4'h1, 4'h3, 4'h7, 4'hF, 4'hE, 4'hC, 4'h8, 4'h6,
                                       4'h2, 4'h4});
  ap_payload_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      bytes_in && rx_open |-> {2'd0, rp_pl_offset} + 13'd2 == {rx_word, first_lane});
  ap_payload_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) bytes_in |-> rx_open);
  ap_session_before_payload :
  assert property (@(posedge clk) disable iff (!rst_n) rp_sess_valid |-> !rp_pl_valid && !rx_open);
  ap_no_bytes_with_fact :
  assert property (@(posedge clk) disable iff (!rst_n) rp_fact_valid |-> !bytes_in);
  ap_last_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_pl_valid && rp_pl_last && rx_open |=> !rx_open);

  // Sweep and host port
  ap_no_session_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sweep_on |-> !rp_sess_valid);
  ap_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rx_init_done |=> rx_init_done);
  ap_init_done_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rx_init_done == !rx_sweep_on);
  ap_ack_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tbl_ack |-> $past(rr_rx_req));
  ap_host_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tbl_ack |-> !$past(rx_open) && !$past(rp_sess_valid) && !$past(rx_sweep_on));
  ap_single_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rx_tbl_ack |=> !rx_tbl_ack);

  // Descriptor rows, 16 descriptors of 82 bits per session
  localparam int DESC_W = 82;
  localparam int ROW_W = 16 * DESC_W;

  wire [3:0] host_slot = rr_tbl_index[3:0];
  wire [4:0] host_row = rr_tbl_index[8:4];
  wire host_write = row_we && !rx_sweep_on;
  logic [DESC_W-1:0] host_desc;
  logic [DESC_W-1:0] row_desc;
  logic [ROW_W-1:0] merged_row;
  logic [511:0] read_entry;

  always_comb begin
    host_desc = {60'd0, rr_tbl_wdata[21:0]};
    for (int f = 0; f < 4; f++) host_desc[22+15*f+:15] = rr_tbl_wdata[32+16*f+:15];
    merged_row = row_rdata;
    merged_row[host_slot*DESC_W+:DESC_W] = host_desc;
    row_desc = row_rdata[host_slot*DESC_W+:DESC_W];
    read_entry = {490'd0, row_desc[21:0]};
    for (int f = 0; f < 4; f++) read_entry[32+16*f+:15] = row_desc[22+15*f+:15];
  end

  ap_sweep_clears_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_sweep_on |-> row_en && row_we && row_wdata == '0);
  ap_match_reads_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_sess_valid |-> row_en && !row_we && row_addr == rp_sess_index);
  ap_row_held_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rx_open |-> !row_en);

  // A host write is a read of its session row and, in the next cycle, a write of the same
  // row with only the addressed descriptor replaced. A match in between cancels the write.
  ap_merge_after_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_write |-> rx_merge && $past(row_en && !row_we && rr_rx_req && rr_tbl_we) &&
          $past(!rp_sess_valid) && row_addr == $past(row_addr));
  ap_no_match_in_merge :
  assert property (@(posedge clk) disable iff (!rst_n) host_write |-> !rp_sess_valid);
  ap_merge_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_write |-> row_addr == host_row && row_wdata == merged_row);
  ap_merge_dropped_on_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_merge && rp_sess_valid |=> !rx_tbl_ack && !rx_merge);
  ap_write_acked_after_row_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tbl_ack && rr_tbl_we |-> $past(host_write));

  // A host read returns the addressed descriptor of the row it read
  ap_read_from_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_tbl_ack && !rr_tbl_we |-> $past(row_en && !row_we && !rp_sess_valid) &&
          $past(row_addr) == host_row && rx_tbl_rdata == read_entry);

endmodule

bind amb_rg_extract amb_rg_extract_chk u_amb_rg_extract_chk (.*);

bind amb_rg_extract amb_assert_arm u_rx_assert_arm (
    .clk  (clk),
    .rst_n(rst_n)
);
