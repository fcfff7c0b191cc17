// Checker for amb_rg_state
module amb_rg_state_chk #(
    parameter int PENDING = 24,
    parameter int ORDER_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rs_init_done,
    input logic lk_valid,
    input logic rx_rec_valid,
    input logic [3:0] rx_rec_msg,
    input logic rx_rec_desc_ok,
    input logic rx_rec_abandon,
    input logic rec_valid_s5,
    input logic [3:0] rec_msg_s5,
    input logic [3:0] lk_msg,
    input logic [1:0] lkq_count,
    input logic lkq_push,
    input logic lkq_pop,
    input logic [3:0] lkq_head_msg,
    input logic rs_valid,
    input logic [3:0] rs_msg,
    input logic check_rd,
    input logic charge_s6,
    input logic [1:0] frame_s6,
    input logic free_any,
    input logic [PENDING-1:0] pend_valid,
    input logic [PENDING-1:0] pend_issued,
    input logic [1:0] pend_tag[PENDING],
    input logic [3:0] order_count,
    input logic push_commit,
    input logic push_host,
    input logic order_pop,
    input logic [ORDER_DEPTH-1:0] order_host,
    input logic [2*ORDER_DEPTH-1:0] order_tag,
    input logic [2:0] order_rd_ptr,
    input logic discard,
    input logic [1:0] commit_frame,
    input logic dr_read,
    input logic [1:0] wb_count,
    input logic wb_push,
    input logic wb_write,
    input logic wb_charge_head,
    input logic [4:0] wb_slot_head,
    input logic lim_issue,
    input logic rr_rs_req,
    input logic rs_tbl_ack
);

  // The pending sum adds four equal groups and entries are indexed in 5 bits, so a table
  // size that breaks either would leave entries out of the sum
  initial begin
    assert (PENDING % 4 == 0 && PENDING <= 32)
    else $fatal(1, "pending table of %0d entries is not a multiple of 4 up to 32", PENDING);
  end

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // Upstream protocol
  a_no_record_in_init :
  assert property (@(posedge clk) disable iff (checks_off) (rx_rec_valid || lk_valid) |-> rs_init_done);
  a_lookup_in_time :
  assert property (@(posedge clk) disable iff (checks_off)
      rec_valid_s5 && lkq_count == 0 |-> lk_valid);

  // Every record joins the lookup result of its own message
  a_join_msg_queue :
  assert property (@(posedge clk) disable iff (checks_off)
      rec_valid_s5 && lkq_count != 0 |-> lkq_head_msg == rec_msg_s5);
  a_join_msg_direct :
  assert property (@(posedge clk) disable iff (checks_off)
      rec_valid_s5 && lkq_count == 0 |-> lk_msg == rec_msg_s5);

  // Lookup queue bounds
  a_lkq_overflow :
  assert property (@(posedge clk) disable iff (checks_off) lkq_push |-> lkq_count < 2 || lkq_pop);
  a_lkq_underflow :
  assert property (@(posedge clk) disable iff (checks_off) lkq_pop |-> lkq_count != 0);

  // One state record per message record, five cycles later
  a_record_out :
  assert property (@(posedge clk) disable iff (checks_off) rx_rec_valid |-> ##5 rs_valid);
  a_record_msg :
  assert property (@(posedge clk) disable iff (checks_off) rx_rec_valid |-> ##5 rs_msg == $past(rx_rec_msg, 5));
  a_record_only :
  assert property (@(posedge clk) disable iff (checks_off) rs_valid |-> $past(rx_rec_valid, 5));

  // A record with a DESC failure or cut short makes no charge
  a_no_charge :
  assert property (@(posedge clk) disable iff (checks_off)
      rx_rec_valid && (!rx_rec_desc_ok || rx_rec_abandon) |=> ##1 !charge_s6);

  // The pending table never overflows
  a_pending_room :
  assert property (@(posedge clk) disable iff (checks_off) charge_s6 |-> free_any);

  // A frame tag is not reused while an older frame with that tag still has entries
  function automatic logic tag_queued(input logic [1:0] tag);
    for (int n = 0; n < ORDER_DEPTH; n++) begin
      if (n < order_count && !order_host[(int'(order_rd_ptr) + n) % ORDER_DEPTH] &&
          order_tag[((int'(order_rd_ptr) + n) % ORDER_DEPTH)*2+:2] == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic tag_in_table(input logic [1:0] tag, input logic issued_only);
    for (int n = 0; n < PENDING; n++) begin
      if (pend_valid[n] && pend_tag[n] == tag && (pend_issued[n] || !issued_only)) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_tag_not_reused :
  assert property (@(posedge clk) disable iff (checks_off)
      charge_s6 |-> !tag_queued(frame_s6) && !tag_in_table(frame_s6, 1'b1));

  // Empty of a frame after its discard
  a_discard_empties :
  assert property (@(posedge clk) disable iff (checks_off)
      discard && !tag_queued(commit_frame) |=> !tag_in_table($past(commit_frame), 1'b0));

  // Order queue bounds
  a_order_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      int'(order_count) + int'(push_commit) + int'(push_host) - int'(order_pop) <= ORDER_DEPTH);
  a_order_underflow :
  assert property (@(posedge clk) disable iff (checks_off) order_pop |-> order_count != 0);

  // Write buffer bounds
  a_wb_overflow :
  assert property (@(posedge clk) disable iff (checks_off) wb_push |-> wb_count < 2 || wb_write);
  a_wb_underflow :
  assert property (@(posedge clk) disable iff (checks_off) wb_write |-> wb_count != 0);

  // The datapath has priority at both RAM ports
  a_check_first :
  assert property (@(posedge clk) disable iff (checks_off) check_rd |-> !dr_read && !wb_write && !lim_issue);

  // A charge leaves the table in the cycle its write is issued, and not before
  a_charge_written_once :
  assert property (@(posedge clk) disable iff (checks_off)
      wb_write && wb_charge_head |-> pend_valid[wb_slot_head] && pend_issued[wb_slot_head]);
  a_charge_leaves :
  assert property (@(posedge clk) disable iff (checks_off)
      wb_write && wb_charge_head |=> !pend_valid[$past(wb_slot_head)]);

  // Host handshake
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (checks_off) rs_tbl_ack |-> rr_rs_req);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (checks_off) rs_tbl_ack |=> !rs_tbl_ack);
  a_init_stays :
  assert property (@(posedge clk) disable iff (checks_off) rs_init_done |=> rs_init_done);

endmodule

bind amb_rg_state amb_rg_state_chk #(
    .PENDING(PENDING),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_amb_rg_state_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rs_init_done(rs_init_done),
    .lk_valid(lk_valid),
    .rx_rec_valid(rx_rec_valid),
    .rx_rec_msg(rx_rec_msg),
    .rx_rec_desc_ok(rx_rec_desc_ok),
    .rx_rec_abandon(rx_rec_abandon),
    .rec_valid_s5(rs_rec_valid_s5),
    .rec_msg_s5(rs_rec_msg_s5),
    .lk_msg(lk_msg),
    .lkq_count(rs_lkq_count),
    .lkq_push(rs_lkq_push),
    .lkq_pop(rs_lkq_pop),
    .lkq_head_msg(rs_lkq_msg[0]),
    .rs_valid(rs_valid),
    .rs_msg(rs_msg),
    .check_rd(rs_check_rd_s6),
    .charge_s6(rs_charge_s6),
    .frame_s6(rs_frame_s6),
    .free_any(rs_free_any_s6),
    .pend_valid(rs_pend_valid),
    .pend_issued(rs_pend_issued),
    .pend_tag(rs_pend_tag),
    .order_count(rs_order_count),
    .push_commit(rs_push_commit),
    .push_host(rs_push_host),
    .order_pop(rs_order_pop),
    .order_host(rs_order_host),
    .order_tag(rs_order_tag),
    .order_rd_ptr(rs_order_rd_ptr),
    .discard(rs_discard),
    .commit_frame(rv_commit_frame),
    .dr_read(rs_dr_read),
    .wb_count(rs_wb_count),
    .wb_push(rs_wb_push),
    .wb_write(rs_wb_write),
    .wb_charge_head(rs_wb_charge[0]),
    .wb_slot_head(rs_wb_slot[0]),
    .lim_issue(rs_lim_issue),
    .rr_rs_req(rr_rs_req),
    .rs_tbl_ack(rs_tbl_ack)
);
