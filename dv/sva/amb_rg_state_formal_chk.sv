// Simulation twins of the risk gate state unit formal properties
// The formal harness picks one charge with a free bit. Here we track the first charge
// inserted while none is tracked, until it has left the table and the pipeline and eight
// more cycles have passed, so that a run tracks many charges one after the other. Rows and
// forwarded data are compared whole, and the drain bound is checked for the full table.
module amb_rg_state_formal_chk #(
    parameter int PENDING = 24,
    parameter int IAW = 12,
    parameter int ROW_W = 144,
    parameter int ORDER_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rs_init_done,
    input logic rx_rec_valid,
    input logic rs_check_rd_s6,
    input logic [IAW-1:0] rs_index_s6,
    input logic rs_insert_s6,
    input logic [4:0] rs_free_slot_s6,
    input logic [1:0] rs_frame_s6,
    input logic rs_buy_s6,
    input logic [31:0] rs_qty_s6,
    input logic [PENDING-1:0] rs_match_buy_s6,
    input logic [PENDING-1:0] rs_match_sell_s6,
    input logic [PENDING-1:0] rs_pend_valid,
    input logic [PENDING-1:0] rs_pend_issued,
    input logic [PENDING-1:0] rs_pend_buy,
    input logic [1:0] rs_pend_tag[PENDING],
    input logic [IAW-1:0] rs_pend_index[PENDING],
    input logic [31:0] rs_pend_qty[PENDING],
    input logic rv_commit_valid,
    input logic rv_commit_pass,
    input logic [1:0] rv_commit_frame,
    input logic rs_push_commit,
    input logic rs_push_host,
    input logic [3:0] rs_order_count,
    input logic rs_order_pop,
    input logic [ORDER_DEPTH-1:0] rs_order_host,
    input logic [2*ORDER_DEPTH-1:0] rs_order_tag,
    input logic [2:0] rs_order_rd_ptr,
    input logic rs_issue_charge,
    input logic rs_issue_host,
    input logic [4:0] rs_cand_slot,
    input logic rs_dr_valid_s1,
    input logic rs_dr_host_s1,
    input logic [IAW-1:0] rs_dr_index_s1,
    input logic rs_side_buy_s1,
    input logic rs_host_read_s1,
    input logic rs_host_write_s1,
    input logic [ROW_W-1:0] rs_old_row_s1,
    input logic [ROW_W-1:0] rs_new_row_s1,
    input logic [ROW_W-1:0] rs_exp_rdata,
    input logic [1:0] rs_wb_count,
    input logic rs_wb_push,
    input logic rs_wb_write,
    input logic [IAW-1:0] rs_wb_index[2],
    input logic rs_wb_host[2],
    input logic [ROW_W-1:0] rs_wb_row[2],
    input logic rs_exp_en,
    input logic rs_exp_we,
    input logic [IAW-1:0] rs_exp_addr,
    input logic [ROW_W-1:0] rs_exp_wdata,
    input logic rr_rs_req,
    input logic rr_tbl_we,
    input logic [3:0] rr_tbl_table,
    input logic [12:0] rr_tbl_index,
    input logic rs_host_accept,
    input logic rs_tbl_ack
);

  `include "amb_rg_regmap.vh"

  localparam int ROWS = 1 << IAW;

  // Quiet cycles after which a full table, queue and pipeline have drained: two cycles for
  // each unit of work, counting two per waiting charge and one per queued command,
  // buffered write and read in the merge stage
  localparam int DRAIN_MAX = 2 * (2 * PENDING + ORDER_DEPTH + 3) + 3;

  localparam logic [1:0] PEND = 2'd0;
  localparam logic [1:0] COMMITTED = 2'd1;
  localparam logic [1:0] DISCARDED = 2'd2;

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  // Write buffer shadow
  logic [1:0] wb_n;
  logic [IAW-1:0] wb_index[2];
  logic [ROW_W-1:0] wb_row[2];
  logic [1:0] wb_buy[2];
  logic [1:0] wb_sell[2];

  // Tracked charge
  logic t_born;
  logic [4:0] t_slot;
  logic [1:0] t_tag;
  logic [IAW-1:0] t_index;
  logic t_buy;
  logic [31:0] t_qty;
  logic [1:0] t_state;
  logic t_left;
  logic t_over;
  logic t_s1;
  logic t_table_s7;
  logic [3:0] t_idle;
  logic [1:0] ram_buy[ROWS];
  logic [1:0] ram_sell[ROWS];

  wire t_verdict = rv_commit_valid && t_born && t_state == PEND && rv_commit_frame == t_tag;
  wire t_listed = t_born && !t_left && rs_pend_valid[t_slot];
  wire t_issue = rs_issue_charge && t_listed && rs_cand_slot == t_slot;
  wire t_in_record = t_born && !t_over &&
      (t_state == COMMITTED || (t_verdict && rv_commit_pass));
  wire host_push_write = rs_push_host && rr_tbl_we && rr_tbl_table == AMB_RG_TBL_EXPOSURE &&
      rr_tbl_index[IAW-1:0] == t_index;

  // Stop tracking once the charge is gone from the table and the pipeline
  wire t_busy = t_listed || t_s1 || (wb_n != 2'd0 && wb_index[0] == t_index) ||
      (wb_n == 2'd2 && wb_index[1] == t_index);
  wire t_retire = t_born && !t_busy && t_idle == 4'd8;

  // Source a read of the previous cycle must see
  logic [ROW_W-1:0] old_row;
  logic [1:0] old_buy;
  logic [1:0] old_sell;

  always_comb begin
    old_row = rs_exp_rdata;
    old_buy = ram_buy[rs_dr_index_s1];
    old_sell = ram_sell[rs_dr_index_s1];
    if (wb_n != 2'd0 && wb_index[0] == rs_dr_index_s1) begin
      old_row = wb_row[0];
      old_buy = wb_buy[0];
      old_sell = wb_sell[0];
    end
    if (wb_n == 2'd2 && wb_index[1] == rs_dr_index_s1) begin
      old_row = wb_row[1];
      old_buy = wb_buy[1];
      old_sell = wb_sell[1];
    end
  end

  logic [1:0] new_buy;
  logic [1:0] new_sell;

  always_comb begin
    new_buy = old_buy;
    new_sell = old_sell;
    if (rs_host_write_s1) begin
      new_buy = 2'd0;
      new_sell = 2'd0;
    end else if (t_s1 && rs_side_buy_s1) begin
      if (new_buy != 2'd3) new_buy = new_buy + 2'd1;
    end else if (t_s1) begin
      if (new_sell != 2'd3) new_sell = new_sell + 2'd1;
    end
  end

  wire [1:0] wb_in = wb_n - {1'b0, rs_wb_write};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_n <= 2'd0;
    end else begin
      wb_n <= wb_n + {1'b0, rs_wb_push} - {1'b0, rs_wb_write};
    end
  end

  always_ff @(posedge clk) begin
    if (rs_wb_write) begin
      wb_index[0] <= wb_index[1];
      wb_row[0] <= wb_row[1];
      wb_buy[0] <= wb_buy[1];
      wb_sell[0] <= wb_sell[1];
    end
    if (rs_wb_push) begin
      wb_index[wb_in[0]] <= rs_dr_index_s1;
      wb_row[wb_in[0]] <= rs_new_row_s1;
      wb_buy[wb_in[0]] <= new_buy;
      wb_sell[wb_in[0]] <= new_sell;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_born <= 1'b0;
      t_state <= PEND;
      t_left <= 1'b0;
      t_over <= 1'b0;
      t_s1 <= 1'b0;
      t_table_s7 <= 1'b0;
      t_idle <= 4'd0;
      for (int row = 0; row < ROWS; row++) begin
        ram_buy[row] <= 2'd0;
        ram_sell[row] <= 2'd0;
      end
    end else begin
      if (t_retire) begin
        t_born <= 1'b0;
        for (int row = 0; row < ROWS; row++) begin
          ram_buy[row] <= 2'd0;
          ram_sell[row] <= 2'd0;
        end
      end else begin
        if (rs_insert_s6 && !t_born) begin
          t_born <= 1'b1;
          t_slot <= rs_free_slot_s6;
          t_tag <= rs_frame_s6;
          t_index <= rs_index_s6;
          t_buy <= rs_buy_s6;
          t_qty <= rs_qty_s6;
          t_state <= PEND;
          t_left <= 1'b0;
          t_over <= 1'b0;
          t_idle <= 4'd0;
        end
        if (t_born && !rs_pend_valid[t_slot]) t_left <= 1'b1;
        if (t_verdict) t_state <= rv_commit_pass ? COMMITTED : DISCARDED;
        if (t_in_record && host_push_write) t_over <= 1'b1;
        if (t_born && !t_busy && t_idle != 4'd8) t_idle <= t_idle + 4'd1;
        if (rs_wb_write && t_born) begin
          ram_buy[wb_index[0]] <= wb_buy[0];
          ram_sell[wb_index[0]] <= wb_sell[0];
        end
      end
      t_s1 <= t_issue;
      t_table_s7 <= rs_check_rd_s6 && t_listed &&
          (rs_match_buy_s6[t_slot] || rs_match_sell_s6[t_slot]);
    end
  end

  logic read_expect;

  always_ff @(posedge clk) if (rs_push_host) read_expect <= t_in_record;

  wire [1:0] ram_side = t_buy ? ram_buy[rs_index_s6] : ram_sell[rs_index_s6];
  wire [1:0] ram_other = t_buy ? ram_sell[rs_index_s6] : ram_buy[rs_index_s6];
  wire table_side = t_listed && (t_buy ? rs_match_buy_s6[t_slot] : rs_match_sell_s6[t_slot]);
  wire table_other = t_listed && (t_buy ? rs_match_sell_s6[t_slot] : rs_match_buy_s6[t_slot]);
  wire [2:0] counted = {1'b0, ram_side} + {2'd0, table_side};
  wire t_own_row = rs_index_s6 == t_index;
  wire t_counts = t_state == PEND || (t_state == COMMITTED && !t_over);
  wire t_check = rs_check_rd_s6 && t_born && !t_retire;

  // Buffer, RAM port and forwarding
  ap_wb_count :
  assert property (@(posedge clk) disable iff (checks_off) rs_wb_count == wb_n);
  ap_wb_head :
  assert property (@(posedge clk) disable iff (checks_off)
      wb_n != 2'd0 |-> rs_wb_index[0] == wb_index[0] && rs_wb_row[0] == wb_row[0]);
  ap_wb_tail :
  assert property (@(posedge clk) disable iff (checks_off)
      wb_n == 2'd2 |-> rs_wb_index[1] == wb_index[1] && rs_wb_row[1] == wb_row[1]);
  ap_forward :
  assert property (@(posedge clk) disable iff (checks_off) rs_dr_valid_s1 |-> rs_old_row_s1 == old_row);
  ap_ram_write :
  assert property (@(posedge clk) disable iff (checks_off)
      (rs_init_done && rs_exp_en && rs_exp_we) == rs_wb_write);
  ap_write_row :
  assert property (@(posedge clk) disable iff (checks_off)
      rs_wb_write |-> rs_exp_addr == wb_index[0] && rs_exp_wdata == wb_row[0]);
  ap_check_read :
  assert property (@(posedge clk) disable iff (checks_off)
      rs_check_rd_s6 |-> rs_exp_en && !rs_exp_we && rs_exp_addr == rs_index_s6);

  // Tracked charge
  ap_t_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      t_listed |-> rs_pend_tag[t_slot] == t_tag && rs_pend_index[t_slot] == t_index &&
      rs_pend_buy[t_slot] == t_buy && rs_pend_qty[t_slot] == t_qty);
  ap_t_qty_summed :
  assert property (@(posedge clk) disable iff (checks_off) t_table_s7 |-> rs_pend_qty[t_slot] == t_qty);
  ap_t_row :
  assert property (@(posedge clk) disable iff (checks_off) t_s1 |-> rs_dr_index_s1 == t_index && !rs_dr_host_s1);
  ap_other_side :
  assert property (@(posedge clk) disable iff (checks_off) t_check |-> ram_other == 2'd0 && !table_other);
  ap_other_row :
  assert property (@(posedge clk) disable iff (checks_off) t_check && !t_own_row |-> counted == 3'd0);
  ap_once :
  assert property (@(posedge clk) disable iff (checks_off) t_check && t_own_row && t_counts |-> counted == 3'd1);
  ap_discarded :
  assert property (@(posedge clk) disable iff (checks_off)
      t_check && t_own_row && t_state == DISCARDED |-> counted == 3'd0);
  ap_overwritten :
  assert property (@(posedge clk) disable iff (checks_off) t_check && t_own_row |-> counted <= 3'd1);
  ap_read_order :
  assert property (@(posedge clk) disable iff (checks_off)
      rs_host_read_s1 && t_born && rs_dr_index_s1 == t_index |->
      (t_buy ? old_buy : old_sell) == {1'b0, read_expect} && (t_buy ? old_sell : old_buy) == 2'd0);

  // Ordered queue shadow
  logic [3:0] q_n;
  logic q_host[ORDER_DEPTH];
  logic [1:0] q_tag[ORDER_DEPTH];
  wire [3:0] q_base = q_n - {3'd0, rs_order_pop};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_n <= 4'd0;
    end else begin
      q_n <= q_base + {3'd0, rs_push_commit} + {3'd0, rs_push_host};
    end
  end

  always_ff @(posedge clk) begin
    if (rs_order_pop) begin
      for (int slot = 0; slot < ORDER_DEPTH - 1; slot++) begin
        q_host[slot] <= q_host[slot+1];
        q_tag[slot] <= q_tag[slot+1];
      end
    end
    if (rs_push_commit) begin
      q_host[q_base[2:0]] <= 1'b0;
      q_tag[q_base[2:0]] <= rv_commit_frame;
    end
    if (rs_push_host) q_host[q_base[2:0]+{2'd0, rs_push_commit}] <= 1'b1;
  end

  function automatic logic queue_matches();
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      if (slot < q_n) begin
        if (rs_order_host[(int'(rs_order_rd_ptr) + slot) % ORDER_DEPTH] != q_host[slot]) return 1'b0;
        if (!q_host[slot] &&
            rs_order_tag[((int'(rs_order_rd_ptr) + slot) % ORDER_DEPTH)*2+:2] != q_tag[slot]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic head_listed();
    for (int entry = 0; entry < PENDING; entry++) begin
      if (rs_pend_valid[entry] && !rs_pend_issued[entry] && rs_pend_tag[entry] == q_tag[0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  ap_q_count :
  assert property (@(posedge clk) disable iff (checks_off) rs_order_count == q_n);
  ap_q_entries :
  assert property (@(posedge clk) disable iff (checks_off) queue_matches());
  ap_charge_head :
  assert property (@(posedge clk) disable iff (checks_off)
      rs_issue_charge |-> q_n != 4'd0 && !q_host[0] && rs_pend_valid[rs_cand_slot] &&
      !rs_pend_issued[rs_cand_slot] && rs_pend_tag[rs_cand_slot] == q_tag[0]);
  ap_commit_done :
  assert property (@(posedge clk) disable iff (checks_off) rs_order_pop && !q_host[0] |-> !head_listed());
  ap_host_head :
  assert property (@(posedge clk) disable iff (checks_off) rs_issue_host |-> q_n != 4'd0 && q_host[0]);
  ap_host_pop :
  assert property (@(posedge clk) disable iff (checks_off) rs_order_pop && q_host[0] |-> rs_issue_host);

  // Exposure command in flight
  logic h_open;
  logic h_limit;
  logic h_issued;
  logic h_done;

  wire h_applied = rs_dr_valid_s1 && rs_dr_host_s1;
  wire h_landed = rs_wb_write && rs_wb_host[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_open <= 1'b0;
      h_limit <= 1'b0;
      h_issued <= 1'b0;
      h_done <= 1'b0;
    end else begin
      if (rs_host_accept) begin
        h_open <= 1'b1;
        h_limit <= rr_tbl_table == AMB_RG_TBL_LIMIT;
        h_issued <= 1'b0;
        h_done <= 1'b0;
      end
      if (rs_issue_host) h_issued <= 1'b1;
      if ((h_applied && rs_host_read_s1) || h_landed) h_done <= 1'b1;
      if (rs_tbl_ack) h_open <= 1'b0;
    end
  end

  ap_host_issue_once :
  assert property (@(posedge clk) disable iff (checks_off)
      rs_issue_host |-> h_open && !h_limit && !h_issued);
  ap_host_applied :
  assert property (@(posedge clk) disable iff (checks_off) h_applied |-> h_open && h_issued && !h_done);
  ap_host_landed :
  assert property (@(posedge clk) disable iff (checks_off) h_landed |-> h_open && h_issued && !h_done);
  ap_host_ack :
  assert property (@(posedge clk) disable iff (checks_off) rs_tbl_ack |-> h_open && (h_limit || h_done));

  // Drain once traffic stops
  logic [7:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= 8'd0;
    end else if (rx_rec_valid || rv_commit_valid || rr_rs_req) begin
      quiet <= 8'd0;
    end else if (quiet != 8'hFF) begin
      quiet <= quiet + 8'd1;
    end
  end

  // Entries whose frame has no verdict yet wait for it, so only committed work must drain
  function automatic logic committed_work();
    for (int entry = 0; entry < PENDING; entry++) begin
      if (rs_pend_valid[entry] && rs_pend_issued[entry]) return 1'b1;
    end
    return rs_order_count != 4'd0 || rs_wb_count != 2'd0 || rs_dr_valid_s1;
  endfunction

  ap_drains :
  assert property (@(posedge clk) disable iff (checks_off) quiet >= DRAIN_MAX |-> !committed_work());

endmodule

bind amb_rg_state amb_rg_state_formal_chk #(
    .PENDING(PENDING),
    .IAW(IAW),
    .ROW_W(ROW_W),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_amb_rg_state_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rs_init_done(rs_init_done),
    .rx_rec_valid(rx_rec_valid),
    .rs_check_rd_s6(rs_check_rd_s6),
    .rs_index_s6(rs_index_s6),
    .rs_insert_s6(rs_insert_s6),
    .rs_free_slot_s6(rs_free_slot_s6),
    .rs_frame_s6(rs_frame_s6),
    .rs_buy_s6(rs_buy_s6),
    .rs_qty_s6(rs_qty_s6),
    .rs_match_buy_s6(rs_match_buy_s6),
    .rs_match_sell_s6(rs_match_sell_s6),
    .rs_pend_valid(rs_pend_valid),
    .rs_pend_issued(rs_pend_issued),
    .rs_pend_buy(rs_pend_buy),
    .rs_pend_tag(rs_pend_tag),
    .rs_pend_index(rs_pend_index),
    .rs_pend_qty(rs_pend_qty),
    .rv_commit_valid(rv_commit_valid),
    .rv_commit_pass(rv_commit_pass),
    .rv_commit_frame(rv_commit_frame),
    .rs_push_commit(rs_push_commit),
    .rs_push_host(rs_push_host),
    .rs_order_count(rs_order_count),
    .rs_order_pop(rs_order_pop),
    .rs_order_host(rs_order_host),
    .rs_order_tag(rs_order_tag),
    .rs_order_rd_ptr(rs_order_rd_ptr),
    .rs_issue_charge(rs_issue_charge),
    .rs_issue_host(rs_issue_host),
    .rs_cand_slot(rs_cand_slot),
    .rs_dr_valid_s1(rs_dr_valid_s1),
    .rs_dr_host_s1(rs_dr_host_s1),
    .rs_dr_index_s1(rs_dr_index_s1),
    .rs_side_buy_s1(rs_side_buy_s1),
    .rs_host_read_s1(rs_host_read_s1),
    .rs_host_write_s1(rs_host_write_s1),
    .rs_old_row_s1(rs_old_row_s1),
    .rs_new_row_s1(rs_new_row_s1),
    .rs_exp_rdata(rs_exp_rdata),
    .rs_wb_count(rs_wb_count),
    .rs_wb_push(rs_wb_push),
    .rs_wb_write(rs_wb_write),
    .rs_wb_index(rs_wb_index),
    .rs_wb_host(rs_wb_host),
    .rs_wb_row(rs_wb_row),
    .rs_exp_en(rs_exp_en),
    .rs_exp_we(rs_exp_we),
    .rs_exp_addr(rs_exp_addr),
    .rs_exp_wdata(rs_exp_wdata),
    .rr_rs_req(rr_rs_req),
    .rr_tbl_we(rr_tbl_we),
    .rr_tbl_table(rr_tbl_table),
    .rr_tbl_index(rr_tbl_index),
    .rs_host_accept(rs_host_accept),
    .rs_tbl_ack(rs_tbl_ack)
);
