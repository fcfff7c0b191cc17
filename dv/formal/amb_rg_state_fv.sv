// Formal harness for amb_rg_state, bound into the unit
// We follow one charge, picked at its insert by a free bit, and count it at every check of
// its instrument. Every exposure row and write buffer entry carries a count of the tracked
// charge on each side, so a check can take it from the table, from the RAM, from both or
// from neither, and exactly once is the only legal answer while it counts. Since the pick is
// free, whatever is proved for the tracked charge holds for every charge.
module amb_rg_state_fv #(
    parameter integer PENDING = 12,
    parameter integer IAW = 2,
    parameter integer ROW_W = 144,
    parameter integer ORDER_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,
    input wire rs_init_done,
    input wire lk_valid,
    input wire [3:0] lk_msg,
    input wire rx_rec_valid,
    input wire [1:0] rx_rec_frame,
    input wire rs_rec_valid_s5,
    input wire [3:0] rs_rec_msg_s5,
    input wire [1:0] rs_rec_frame_s5,
    input wire [1:0] rs_lkq_count,
    input wire rs_check_rd_s6,
    input wire [IAW-1:0] rs_index_s6,
    input wire rs_charge_s6,
    input wire rs_insert_s6,
    input wire rs_free_any_s6,
    input wire [4:0] rs_free_slot_s6,
    input wire [1:0] rs_frame_s6,
    input wire rs_buy_s6,
    input wire [31:0] rs_qty_s6,
    input wire [PENDING-1:0] rs_match_buy_s6,
    input wire [PENDING-1:0] rs_match_sell_s6,
    input wire [PENDING-1:0] rs_pend_valid,
    input wire [PENDING-1:0] rs_pend_issued,
    input wire [PENDING-1:0] rs_pend_buy,
    input wire [1:0] rs_pend_tag[0:PENDING-1],
    input wire [IAW-1:0] rs_pend_index[0:PENDING-1],
    input wire [31:0] rs_pend_qty[0:PENDING-1],
    input wire rv_commit_valid,
    input wire rv_commit_pass,
    input wire [1:0] rv_commit_frame,
    input wire rs_push_commit,
    input wire rs_push_host,
    input wire [3:0] rs_order_count,
    input wire rs_order_pop,
    input wire [ORDER_DEPTH-1:0] rs_order_host,
    input wire [2*ORDER_DEPTH-1:0] rs_order_tag,
    input wire [2:0] rs_order_rd_ptr,
    input wire [2:0] rs_order_wr_ptr,
    input wire rs_issue_charge,
    input wire rs_issue_host,
    input wire [4:0] rs_cand_slot,
    input wire rs_dr_read,
    input wire [IAW-1:0] rs_dr_index,
    input wire rs_dr_valid_s1,
    input wire rs_dr_host_s1,
    input wire [4:0] rs_dr_slot_s1,
    input wire [IAW-1:0] rs_dr_index_s1,
    input wire rs_side_buy_s1,
    input wire rs_host_read_s1,
    input wire rs_host_write_s1,
    input wire [ROW_W-1:0] rs_old_row_s1,
    input wire [ROW_W-1:0] rs_new_row_s1,
    input wire [1:0] rs_wb_count,
    input wire rs_wb_push,
    input wire rs_wb_write,
    input wire [IAW-1:0] rs_wb_index[0:1],
    input wire [4:0] rs_wb_slot[0:1],
    input wire rs_wb_charge[0:1],
    input wire rs_wb_host[0:1],
    input wire [ROW_W-1:0] rs_wb_row[0:1],
    input wire rs_exp_en,
    input wire rs_exp_we,
    input wire [IAW-1:0] rs_exp_addr,
    input wire [ROW_W-1:0] rs_exp_wdata,
    input wire [ROW_W-1:0] rs_exp_rdata,
    input wire rr_rs_req,
    input wire rr_tbl_we,
    input wire [3:0] rr_tbl_table,
    input wire [12:0] rr_tbl_index,
    input wire [511:0] rr_tbl_wdata,
    input wire rs_host_accept,
    input wire rs_host_busy,
    input wire rs_lim_wait,
    input wire rs_lim_rd_s1,
    input wire rs_tbl_ack
);

  `include "amb_rg_regmap.vh"

  localparam integer ROWS = 1 << IAW;

  // Records per frame in the pending task, so that three frames need three of the entries
  localparam integer CHARGES = 1;

  // Cycles between the first records of two frames, beyond two per record
  localparam integer FRAME_GAP = 16;

  // Cycles after its verdict by which a frame's charges have left the table
  localparam integer DRAIN_AGE = 12;

  // Quiet cycles with work left that the cover task reaches
  localparam integer DRAIN_COVER = 5;

  // Row bits compared between the unit and the harness
  localparam integer FP_W = 2;

  localparam [1:0] PEND = 2'd0;
  localparam [1:0] COMMITTED = 2'd1;
  localparam [1:0] DISCARDED = 2'd2;

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

  // Frames
  // A frame is open from its first record to its verdict. Records of a frame carry its tag,
  // and the next frame takes the next tag once the verdict is in.
  reg [1:0] fv_tag;
  reg fv_open;
  reg [3:0] fv_records;
  reg [1:0] fv_rec_age;
  reg [5:0] fv_frame_age;

  wire fv_new_frame = rx_rec_valid && !fv_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_tag <= 2'd0;
      fv_open <= 1'b0;
      fv_records <= 4'd0;
      fv_rec_age <= 2'd3;
      fv_frame_age <= 6'd63;
    end else begin
      if (fv_new_frame) begin
        fv_tag <= rx_rec_frame;
        fv_records <= 4'd1;
        fv_frame_age <= 6'd1;
      end else begin
        if (rx_rec_valid && fv_records != 4'd15) fv_records <= fv_records + 4'd1;
        if (fv_frame_age != 6'd63) fv_frame_age <= fv_frame_age + 6'd1;
      end
      if (rx_rec_valid) begin
        fv_open <= 1'b1;
        fv_rec_age <= 2'd1;
      end else if (fv_rec_age != 2'd3) begin
        fv_rec_age <= fv_rec_age + 2'd1;
      end
      if (rv_commit_valid) fv_open <= 1'b0;
    end
  end

  // No valid entry and no queued commit carries the tag of a new frame
  reg fv_tag_in_use;
  integer entry;

  always @(*) begin
    fv_tag_in_use = 1'b0;
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (rs_pend_valid[entry] && rs_pend_tag[entry] == rx_rec_frame) fv_tag_in_use = 1'b1;
    end
    for (entry = 0; entry < ORDER_DEPTH; entry = entry + 1) begin
      if (entry < rs_order_count && !rs_order_host[(rs_order_rd_ptr + entry) % ORDER_DEPTH] &&
          rs_order_tag[((rs_order_rd_ptr + entry) % ORDER_DEPTH)*2+:2] == rx_rec_frame) begin
        fv_tag_in_use = 1'b1;
      end
    end
  end

  // Upstream rules
  // A record reaches the join with its lookup result, so the lookup queue stays empty. A
  // verdict needs three cycles after the frame's last record, so that the record's charge
  // is in the table when a discard clears it.
  always @(*) begin
    if (fv_live) begin
      assume (lk_valid == rs_rec_valid_s5);
      assume (lk_msg == rs_rec_msg_s5);
      if (rx_rec_valid) begin
        assume (rs_init_done);
        if (fv_open) assume (rx_rec_frame == fv_tag);
        else assume (rx_rec_frame == fv_tag + 2'd1);
      end
      if (rv_commit_valid) begin
        assume (fv_open && rv_commit_frame == fv_tag && fv_rec_age == 2'd3 && !rx_rec_valid);
      end
    end
  end

  // Host requests hold with their command until the ack and drop after it
  reg fv_req_q;
  reg fv_ack_q;
  reg fv_we_q;
  reg [3:0] fv_table_q;
  reg [12:0] fv_index_q;
  reg [511:0] fv_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_req_q <= 1'b0;
      fv_ack_q <= 1'b0;
    end else begin
      fv_req_q <= rr_rs_req;
      fv_ack_q <= rs_tbl_ack;
    end
  end

  always @(posedge clk) begin
    fv_we_q <= rr_tbl_we;
    fv_table_q <= rr_tbl_table;
    fv_index_q <= rr_tbl_index;
    fv_wdata_q <= rr_tbl_wdata;
  end

  always @(*) begin
    if (fv_live) begin
      if (rr_rs_req) begin
        assume (rr_tbl_table == AMB_RG_TBL_LIMIT || rr_tbl_table == AMB_RG_TBL_EXPOSURE ||
                rr_tbl_table == AMB_RG_TBL_RELEASE || rr_tbl_table == AMB_RG_TBL_FILL);
      end
      if (fv_req_q && !fv_ack_q) begin
        assume (rr_rs_req && rr_tbl_we == fv_we_q && rr_tbl_table == fv_table_q &&
                rr_tbl_index == fv_index_q && rr_tbl_wdata == fv_wdata_q);
      end
      if (fv_ack_q) assume (!rr_rs_req);
    end
  end

  // Table, queue and pipeline lemmas
  // The lemmas task proves these by induction. The other tasks take them as given, which
  // is sound because a lemma at a cycle rests only on the assumptions of earlier cycles.
  reg [3:0] fv_commit_tags;
  reg fv_tags_distinct;
  reg fv_open_tag_queued;
  reg [PENDING-1:0] fv_listed_ok;
  reg [PENDING-1:0] fv_refs;
  reg [3:0] fv_host_ops;
  reg [3:0] fv_host_queued;
  reg [3:0] fv_position;

  wire fv_ref_s1 = rs_dr_valid_s1 && !rs_dr_host_s1;
  wire fv_ref_wb0 = rs_wb_count != 2'd0 && rs_wb_charge[0];
  wire fv_ref_wb1 = rs_wb_count == 2'd2 && rs_wb_charge[1];

  always @(*) begin
    fv_commit_tags = 4'd0;
    fv_tags_distinct = 1'b1;
    fv_open_tag_queued = 1'b0;
    fv_host_ops = {3'd0, rs_dr_valid_s1 && rs_dr_host_s1};
    fv_host_queued = 4'd0;
    if (rs_wb_count != 2'd0 && rs_wb_host[0]) fv_host_ops = fv_host_ops + 4'd1;
    if (rs_wb_count == 2'd2 && rs_wb_host[1]) fv_host_ops = fv_host_ops + 4'd1;
    for (entry = 0; entry < ORDER_DEPTH; entry = entry + 1) begin
      fv_position = (rs_order_rd_ptr + entry) % ORDER_DEPTH;
      if (entry < rs_order_count) begin
        if (rs_order_host[fv_position[2:0]]) begin
          fv_host_ops = fv_host_ops + 4'd1;
          fv_host_queued = fv_host_queued + 4'd1;
        end else begin
          if (fv_commit_tags[rs_order_tag[fv_position[2:0]*2+:2]]) fv_tags_distinct = 1'b0;
          fv_commit_tags[rs_order_tag[fv_position[2:0]*2+:2]] = 1'b1;
        end
      end
    end
    fv_open_tag_queued = fv_open && fv_commit_tags[fv_tag];
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      fv_refs[entry] = (fv_ref_s1 && rs_dr_slot_s1 == entry) ||
          (fv_ref_wb0 && rs_wb_slot[0] == entry) || (fv_ref_wb1 && rs_wb_slot[1] == entry);
      if (!rs_pend_valid[entry]) begin
        fv_listed_ok[entry] = !rs_pend_issued[entry] && !fv_refs[entry];
      end else if (rs_pend_issued[entry]) begin
        fv_listed_ok[entry] = fv_refs[entry] && !(fv_open && rs_pend_tag[entry] == fv_tag);
      end else begin
        fv_listed_ok[entry] = !fv_refs[entry] && ((fv_open && rs_pend_tag[entry] == fv_tag) ||
                                                  fv_commit_tags[rs_pend_tag[entry]]);
      end
    end
  end

  wire fv_refs_apart = !(fv_ref_s1 && fv_ref_wb0 && rs_dr_slot_s1 == rs_wb_slot[0]) &&
      !(fv_ref_s1 && fv_ref_wb1 && rs_dr_slot_s1 == rs_wb_slot[1]) &&
      !(fv_ref_wb0 && fv_ref_wb1 && rs_wb_slot[0] == rs_wb_slot[1]);
  wire fv_refs_inside = !(fv_ref_s1 && rs_dr_slot_s1 >= PENDING) &&
      !(fv_ref_wb0 && rs_wb_slot[0] >= PENDING) && !(fv_ref_wb1 && rs_wb_slot[1] >= PENDING);
  wire fv_wb_kinds = (rs_wb_count == 2'd0 || rs_wb_charge[0] != rs_wb_host[0]) &&
      (rs_wb_count != 2'd2 || rs_wb_charge[1] != rs_wb_host[1]);
  // A busy command is in exactly one phase: queued or in the pipeline, waiting for the
  // limit port, reading the limit RAM, or acked
  wire [3:0] fv_host_phases = fv_host_ops + {3'd0, rs_tbl_ack} + {3'd0, rs_lim_wait} +
      {3'd0, rs_lim_rd_s1};
  wire fv_host_alone = fv_host_phases == {3'd0, rs_host_busy} &&
      (!rs_host_busy || (fv_req_q && !fv_ack_q)) &&
      (!(rs_dr_valid_s1 && rs_dr_host_s1) || rs_dr_index_s1 == rr_tbl_index[IAW-1:0]) &&
      (!(rs_wb_count != 2'd0 && rs_wb_host[0]) || rs_wb_index[0] == rr_tbl_index[IAW-1:0]) &&
      (!(rs_wb_count == 2'd2 && rs_wb_host[1]) || rs_wb_index[1] == rr_tbl_index[IAW-1:0]);
  wire fv_records_open = (!rs_rec_valid_s5 || (fv_open && rs_rec_frame_s5 == fv_tag &&
                                                fv_rec_age == 2'd1)) &&
      (!rs_charge_s6 || (fv_open && rs_frame_s6 == fv_tag && fv_rec_age != 2'd3)) &&
      (!rs_rec_valid_s5 || rs_init_done);
  wire fv_order_ok = rs_order_count <= 4'd5 &&
      rs_order_wr_ptr - rs_order_rd_ptr == rs_order_count[2:0];

`ifdef FV_LEMMAS
  always @(*) begin
    if (fv_live) begin
      l_lkq_empty : assert (rs_lkq_count == 2'd0);
      l_wb_max : assert (rs_wb_count <= 2'd2);
      l_order : assert (fv_order_ok);
      l_tags_distinct : assert (fv_tags_distinct);
      l_open_tag : assert (!fv_open_tag_queued);
      l_entries : assert (&fv_listed_ok);
      l_refs_apart : assert (fv_refs_apart);
      l_refs_inside : assert (fv_refs_inside);
      l_wb_kinds : assert (fv_wb_kinds);
      l_host_alone : assert (fv_host_alone);
      l_records_open : assert (fv_records_open);
    end
  end
`else
  always @(*) begin
    if (fv_live) begin
      assume (rs_lkq_count == 2'd0 && rs_wb_count <= 2'd2 && fv_order_ok);
      assume (fv_tags_distinct && !fv_open_tag_queued && &fv_listed_ok);
      assume (fv_refs_apart && fv_refs_inside && fv_wb_kinds && fv_host_alone && fv_records_open);
    end
  end
`endif

  always @(*) begin
    if (fv_live) a_insert_free : assert (!rs_insert_s6 || !rs_pend_valid[rs_free_slot_s6]);
  end

`ifdef FV_PENDING

  // Frame pacing
  // A frame of n checked messages of at least 8 bytes has at least 42 header bytes and 24
  // bytes of FCS, gap and preamble, so the next frame's first record comes at least
  // 2n + 16 cycles after its own.
  always @(*) begin
    if (fv_live && fv_new_frame) assume ({2'd0, fv_frame_age} >= {fv_records, 1'b0} + FRAME_GAP);
    if (fv_live && rx_rec_valid && fv_open) assume (fv_records < CHARGES);
  end

  reg [4:0] fv_used;

  always @(*) begin
    fv_used = 5'd0;
    for (entry = 0; entry < PENDING; entry = entry + 1) fv_used = fv_used + rs_pend_valid[entry];
  end

  // Work of a closed frame is gone DRAIN_AGE cycles after its verdict, which is the lemma
  // behind fresh tags, since a tag comes back three frames and at least 54 cycles later
  reg [5:0] fv_tag_age[0:3];
  reg [3:0] fv_tag_busy;
  integer tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tag = 0; tag < 4; tag = tag + 1) fv_tag_age[tag] <= 6'd63;
    end else begin
      for (tag = 0; tag < 4; tag = tag + 1) begin
        if (rv_commit_valid && rv_commit_frame == tag) fv_tag_age[tag] <= 6'd0;
        else if (fv_tag_age[tag] != 6'd63) fv_tag_age[tag] <= fv_tag_age[tag] + 6'd1;
      end
    end
  end

  always @(*) begin
    fv_tag_busy = 4'd0;
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (rs_pend_valid[entry]) fv_tag_busy[rs_pend_tag[entry]] = 1'b1;
    end
    for (entry = 0; entry < ORDER_DEPTH; entry = entry + 1) begin
      if (entry < rs_order_count && !rs_order_host[(rs_order_rd_ptr + entry) % ORDER_DEPTH]) begin
        fv_tag_busy[rs_order_tag[((rs_order_rd_ptr + entry) % ORDER_DEPTH)*2+:2]] = 1'b1;
      end
    end
  end

  reg [3:0] fv_tag_stale;

  always @(*) begin
    for (tag = 0; tag < 4; tag = tag + 1) begin
      fv_tag_stale[tag] = !(fv_open && fv_tag == tag) && fv_tag_age[tag] >= DRAIN_AGE;
    end
  end

  always @(*) begin
    if (fv_live) a_drained : assert ((fv_tag_stale & fv_tag_busy) == 4'd0);
  end

  // Verdict ages against the newest frame's start. The previous frame's verdict came before
  // that start, and the two before it at least 18 cycles earlier.
  function automatic [5:0] fv_sat(input [6:0] value);
    fv_sat = value > 7'd63 ? 6'd63 : value[5:0];
  endfunction

  wire [5:0] fv_age_prev = fv_tag_age[fv_tag-2'd1];
  wire [5:0] fv_age_old2 = fv_tag_age[fv_tag-2'd2];
  wire [5:0] fv_age_old3 = fv_tag_age[fv_tag-2'd3];
  wire [5:0] fv_age_new = fv_tag_age[fv_tag];

  always @(*) begin
    if (fv_live) begin
      a_age_prev : assert (fv_age_prev >= fv_frame_age);
      a_age_old : assert (fv_age_old2 >= fv_sat({1'b0, fv_frame_age} + 7'd16) &&
                          fv_age_old3 >= fv_sat({1'b0, fv_frame_age} + 7'd16));
      a_age_new : assert (fv_open ? fv_age_new >= fv_sat({1'b0, fv_frame_age} + 7'd16) :
                          fv_sat({1'b0, fv_age_new} + 7'd3) <= fv_frame_age);
    end
  end

  // One record per frame leaves at most one entry per tag, none while its record is on the
  // way
  reg fv_tag_single;
  integer first;

  always @(*) begin
    fv_tag_single = 1'b1;
    for (first = 0; first < PENDING; first = first + 1) begin
      for (entry = first + 1; entry < PENDING; entry = entry + 1) begin
        if (rs_pend_valid[first] && rs_pend_valid[entry] &&
            rs_pend_tag[first] == rs_pend_tag[entry]) begin
          fv_tag_single = 1'b0;
        end
      end
      if ((rs_rec_valid_s5 || rs_charge_s6) && rs_pend_valid[first] && rs_pend_tag[first] == fv_tag) begin
        fv_tag_single = 1'b0;
      end
    end
    if (rs_rec_valid_s5 && rs_charge_s6) fv_tag_single = 1'b0;
    if (fv_open && fv_records != 4'd1) fv_tag_single = 1'b0;
  end

  always @(*) begin
    if (fv_live) begin
      a_room : assert (!rs_charge_s6 || rs_free_any_s6);
      a_tag_single : assert (fv_tag_single);
      a_three_frames : assert (fv_used <= 3 * CHARGES);
      a_tag_fresh : assert (!(fv_new_frame && fv_tag_in_use));
      a_order_room : assert ({1'b0, rs_order_count} + rs_push_commit + rs_push_host <=
                             ORDER_DEPTH + rs_order_pop);
      a_wb_room : assert (!rs_wb_push || rs_wb_count < 2'd2 || rs_wb_write);
    end
  end

`ifdef FV_COVER
  always @(*) begin
    if (fv_live) c_two_frames : cover (fv_used == 5'd2 && fv_open);
  end
`endif

`else

  // New frames take a tag that no entry and no queued commit carries, as the pending task
  // proves under frame pacing
  always @(*) begin
    if (fv_live && fv_new_frame) assume (!fv_tag_in_use);
  end

`endif

`ifdef FV_DRAIN

  // Traffic stops
  // Quiet cycles have no record, verdict or host request and no open frame. While quiet,
  // every cycle either issues a read, lands a write or pops the queue, or the one before
  // did, and each step retires work that nothing adds back.
  reg fv_quiet;
  reg fv_stalled;

  wire fv_traffic = rx_rec_valid || rv_commit_valid || rr_rs_req || fv_open;
  wire fv_quiet_now = fv_quiet && !fv_traffic;
  wire fv_work = rs_order_count != 4'd0 || rs_wb_count != 2'd0 || rs_dr_valid_s1;
  wire fv_step = rs_dr_read || rs_wb_write || rs_order_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_quiet <= 1'b0;
      fv_stalled <= 1'b0;
    end else begin
      fv_quiet <= !fv_traffic;
      fv_stalled <= fv_quiet_now && fv_work && !fv_step;
    end
  end

  always @(*) begin
    if (fv_live && fv_quiet_now) begin
      a_steps : assert (!(fv_stalled && fv_work && !fv_step));
      a_no_orphans : assert (fv_work || rs_pend_valid == {PENDING{1'b0}});
    end
  end

`ifdef FV_COVER
  reg [5:0] fv_drain_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_drain_age <= 6'd0;
    end else if (!fv_quiet_now || !fv_work) begin
      fv_drain_age <= 6'd0;
    end else if (fv_drain_age != 6'd63) begin
      fv_drain_age <= fv_drain_age + 6'd1;
    end
  end

  always @(*) begin
    if (fv_live) c_long_drain : cover (fv_drain_age == DRAIN_COVER);
  end
`endif

`endif

`ifdef FV_COUNT

  // Tracked charge
  (* anyseq *) wire fv_pick;

  reg fv_t_born;
  reg [4:0] fv_t_slot;
  reg [1:0] fv_t_tag;
  reg [IAW-1:0] fv_t_index;
  reg fv_t_buy;
  reg [1:0] fv_t_qty;
  reg [1:0] fv_t_state;
  reg fv_t_left;
  reg fv_t_over;
  reg fv_t_s1;
  reg fv_t_table_s7;

  wire fv_t_verdict = rv_commit_valid && fv_t_born && fv_t_state == PEND &&
      rv_commit_frame == fv_t_tag;
  wire fv_t_listed = fv_t_born && !fv_t_left && rs_pend_valid[fv_t_slot];
  wire fv_t_issue = rs_issue_charge && fv_t_listed && rs_cand_slot == fv_t_slot;

  // Committed into the record, as the host sees it
  wire fv_t_in_record = fv_t_born && !fv_t_over &&
      (fv_t_state == COMMITTED || (fv_t_verdict && rv_commit_pass));
  wire fv_host_push_write = rs_push_host && rr_tbl_we && rr_tbl_table == AMB_RG_TBL_EXPOSURE &&
      rr_tbl_index[IAW-1:0] == fv_t_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_t_born <= 1'b0;
      fv_t_state <= PEND;
      fv_t_left <= 1'b0;
      fv_t_over <= 1'b0;
      fv_t_s1 <= 1'b0;
      fv_t_table_s7 <= 1'b0;
    end else begin
      if (rs_insert_s6 && fv_pick && !fv_t_born) fv_t_born <= 1'b1;
      if (fv_t_born && !rs_pend_valid[fv_t_slot]) fv_t_left <= 1'b1;
      if (fv_t_verdict) fv_t_state <= rv_commit_pass ? COMMITTED : DISCARDED;
      if (fv_t_in_record && fv_host_push_write) fv_t_over <= 1'b1;
      fv_t_s1 <= fv_t_issue;
      fv_t_table_s7 <= rs_check_rd_s6 && fv_t_listed &&
          (rs_match_buy_s6[fv_t_slot] || rs_match_sell_s6[fv_t_slot]);
    end
  end

  always @(posedge clk) begin
    if (rs_insert_s6 && !fv_t_born) begin
      fv_t_slot <= rs_free_slot_s6;
      fv_t_tag <= rs_frame_s6;
      fv_t_index <= rs_index_s6;
      fv_t_buy <= rs_buy_s6;
      fv_t_qty <= {rs_qty_s6[31], rs_qty_s6[0]};
    end
  end

  // Exposure rows and write buffer, as counts of the tracked charge and row bits
  reg [1:0] fv_ram_buy[0:ROWS-1];
  reg [1:0] fv_ram_sell[0:ROWS-1];
  reg [1:0] fv_wb_n;
  reg [IAW-1:0] fv_wb_index[0:1];
  reg [1:0] fv_wb_buy[0:1];
  reg [1:0] fv_wb_sell[0:1];
  reg [FP_W-1:0] fv_wb_fp[0:1];

  // Row a read in the previous cycle must see: the newest buffered write of that row, or
  // what the RAM returned
  reg [1:0] fv_old_buy;
  reg [1:0] fv_old_sell;
  reg [FP_W-1:0] fv_old_fp;

  always @(*) begin
    fv_old_buy = fv_ram_buy[rs_dr_index_s1];
    fv_old_sell = fv_ram_sell[rs_dr_index_s1];
    fv_old_fp = rs_exp_rdata[FP_W-1:0];
    if (fv_wb_n != 2'd0 && fv_wb_index[0] == rs_dr_index_s1) begin
      fv_old_buy = fv_wb_buy[0];
      fv_old_sell = fv_wb_sell[0];
      fv_old_fp = fv_wb_fp[0];
    end
    if (fv_wb_n == 2'd2 && fv_wb_index[1] == rs_dr_index_s1) begin
      fv_old_buy = fv_wb_buy[1];
      fv_old_sell = fv_wb_sell[1];
      fv_old_fp = fv_wb_fp[1];
    end
  end

  // Counts after the update, saturating at 3 so that a double count stays visible
  reg [1:0] fv_new_buy;
  reg [1:0] fv_new_sell;

  always @(*) begin
    fv_new_buy = fv_old_buy;
    fv_new_sell = fv_old_sell;
    if (rs_host_write_s1) begin
      fv_new_buy = 2'd0;
      fv_new_sell = 2'd0;
    end else if (fv_t_s1 && rs_side_buy_s1) begin
      if (fv_new_buy != 2'd3) fv_new_buy = fv_new_buy + 2'd1;
    end else if (fv_t_s1) begin
      if (fv_new_sell != 2'd3) fv_new_sell = fv_new_sell + 2'd1;
    end
  end

  wire [1:0] fv_wb_in = fv_wb_n - {1'b0, rs_wb_write};
  integer row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_wb_n <= 2'd0;
    end else begin
      fv_wb_n <= fv_wb_n + {1'b0, rs_wb_push} - {1'b0, rs_wb_write};
    end
  end

  always @(posedge clk) begin
    if (!rs_init_done) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        fv_ram_buy[row] <= 2'd0;
        fv_ram_sell[row] <= 2'd0;
      end
    end else if (rs_wb_write) begin
      fv_ram_buy[fv_wb_index[0]] <= fv_wb_buy[0];
      fv_ram_sell[fv_wb_index[0]] <= fv_wb_sell[0];
    end
    if (rs_wb_write) begin
      fv_wb_index[0] <= fv_wb_index[1];
      fv_wb_buy[0] <= fv_wb_buy[1];
      fv_wb_sell[0] <= fv_wb_sell[1];
      fv_wb_fp[0] <= fv_wb_fp[1];
    end
    if (rs_wb_push) begin
      fv_wb_index[fv_wb_in[0]] <= rs_dr_index_s1;
      fv_wb_buy[fv_wb_in[0]] <= fv_new_buy;
      fv_wb_sell[fv_wb_in[0]] <= fv_new_sell;
      fv_wb_fp[fv_wb_in[0]] <= rs_new_row_s1[FP_W-1:0];
    end
  end

  // Host reads see the record in queue order
  reg fv_read_expect;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_read_expect <= 1'b0;
    else if (rs_push_host) fv_read_expect <= fv_t_in_record;
  end

  // Counts at a check
  wire [1:0] fv_ram_side = fv_t_buy ? fv_ram_buy[rs_index_s6] : fv_ram_sell[rs_index_s6];
  wire [1:0] fv_ram_other = fv_t_buy ? fv_ram_sell[rs_index_s6] : fv_ram_buy[rs_index_s6];
  wire fv_table_side = fv_t_listed &&
      (fv_t_buy ? rs_match_buy_s6[fv_t_slot] : rs_match_sell_s6[fv_t_slot]);
  wire fv_table_other = fv_t_listed &&
      (fv_t_buy ? rs_match_sell_s6[fv_t_slot] : rs_match_buy_s6[fv_t_slot]);
  wire [2:0] fv_counted = {1'b0, fv_ram_side} + {2'd0, fv_table_side};
  wire fv_t_own_row = rs_index_s6 == fv_t_index;
  wire fv_t_counts = fv_t_state == PEND || (fv_t_state == COMMITTED && !fv_t_over);

  // Where the tracked charge is counted
  // Before its write is issued every count is zero. Its write carries count 1 and so do
  // later writes of its row, until a host write ordered after its commit clears the row.
  wire fv_t_issued = fv_t_listed && rs_pend_issued[fv_t_slot];
  wire fv_t_pre = !fv_t_born || fv_t_state != COMMITTED || (fv_t_listed && !fv_t_issued);
  wire fv_t_in_wb0 = fv_t_issued && fv_ref_wb0 && rs_wb_slot[0] == fv_t_slot;
  wire fv_t_in_wb1 = fv_t_issued && fv_ref_wb1 && rs_wb_slot[1] == fv_t_slot;
  wire fv_host_write_t = fv_host_ops != 4'd0 && rr_tbl_we &&
      rr_tbl_table == AMB_RG_TBL_EXPOSURE && rr_tbl_index[IAW-1:0] == fv_t_index;
  wire fv_host_read_t = fv_host_ops != 4'd0 && !rr_tbl_we &&
      rr_tbl_table == AMB_RG_TBL_EXPOSURE && rr_tbl_index[IAW-1:0] == fv_t_index;
  wire [1:0] fv_wb0_side = fv_t_buy ? fv_wb_buy[0] : fv_wb_sell[0];
  wire [1:0] fv_wb1_side = fv_t_buy ? fv_wb_buy[1] : fv_wb_sell[1];
  wire [1:0] fv_ramt_side = fv_t_buy ? fv_ram_buy[fv_t_index] : fv_ram_sell[fv_t_index];
  wire fv_wb0_at_t = fv_wb_n != 2'd0 && fv_wb_index[0] == fv_t_index;
  wire fv_wb1_at_t = fv_wb_n == 2'd2 && fv_wb_index[1] == fv_t_index;
  reg fv_counts_clean;

  // Counts exist only on the tracked charge's own row and side, and never above 1
  always @(*) begin
    fv_counts_clean = 1'b1;
    for (row = 0; row < ROWS; row = row + 1) begin
      if ((fv_t_buy ? fv_ram_sell[row] : fv_ram_buy[row]) != 2'd0) fv_counts_clean = 1'b0;
      if ((fv_t_buy ? fv_ram_buy[row] : fv_ram_sell[row]) > 2'd1) fv_counts_clean = 1'b0;
      if (row != fv_t_index && (fv_ram_buy[row] != 2'd0 || fv_ram_sell[row] != 2'd0)) begin
        fv_counts_clean = 1'b0;
      end
    end
    for (row = 0; row < 2; row = row + 1) begin
      if (row < fv_wb_n) begin
        if ((fv_t_buy ? fv_wb_sell[row] : fv_wb_buy[row]) != 2'd0) fv_counts_clean = 1'b0;
        if ((fv_t_buy ? fv_wb_buy[row] : fv_wb_sell[row]) > 2'd1) fv_counts_clean = 1'b0;
        if (fv_wb_index[row] != fv_t_index && (fv_wb_buy[row] != 2'd0 || fv_wb_sell[row] != 2'd0)) begin
          fv_counts_clean = 1'b0;
        end
      end
    end
  end

  // Queue places of the tracked charge's commit and of the host command
  reg [3:0] fv_t_place;
  reg [3:0] fv_h_place;
  reg [3:0] fv_place;

  always @(*) begin
    fv_t_place = 4'd8;
    fv_h_place = 4'd8;
    for (entry = 0; entry < ORDER_DEPTH; entry = entry + 1) begin
      fv_place = (rs_order_rd_ptr + entry) % ORDER_DEPTH;
      if (entry < rs_order_count) begin
        if (rs_order_host[fv_place[2:0]]) fv_h_place = entry;
        else if (rs_order_tag[fv_place[2:0]*2+:2] == fv_t_tag) fv_t_place = entry;
      end
    end
  end

  wire fv_t_waiting = fv_t_listed && !fv_t_issued && fv_t_state == COMMITTED;
  wire [1:0] fv_t_pipe = fv_t_s1 ? 2'd2 : fv_t_in_wb0 ? 2'd0 : fv_t_in_wb1 ? 2'd1 : 2'd3;
  wire [1:0] fv_h_pipe = (rs_dr_valid_s1 && rs_dr_host_s1) ? 2'd2 :
      (rs_wb_count != 2'd0 && rs_wb_host[0]) ? 2'd0 :
      (rs_wb_count == 2'd2 && rs_wb_host[1]) ? 2'd1 : 2'd3;

  // The tracked charge's commit is ordered before the host command in flight
  wire fv_t_ahead = fv_t_born && fv_t_state == COMMITTED &&
      (fv_h_place != 4'd8 ? (!fv_t_waiting || fv_t_place < fv_h_place) :
       (!fv_t_listed || fv_t_pipe < fv_h_pipe));

  always @(*) begin
    if (fv_live) begin
      l_t_queued : assert (!fv_t_waiting || fv_t_place != 4'd8);
      l_t_read_order : assert (!fv_host_read_t || fv_read_expect == (fv_t_ahead && !fv_t_over));
      l_t_write_order : assert (!fv_host_write_t || !fv_t_born || fv_t_state != COMMITTED ||
                                fv_t_over == fv_t_ahead);
      l_t_slot : assert ((!fv_t_born || fv_t_slot < PENDING) && fv_t_state != 2'd3);
      l_t_clean : assert (fv_counts_clean);
      l_t_pend : assert (!(fv_t_born && fv_t_state == PEND) ||
                         (fv_t_listed && !fv_t_issued && fv_open && fv_t_tag == fv_tag));
      l_t_committed : assert (!(fv_t_listed && fv_t_state == COMMITTED) ||
                              (!(fv_open && fv_t_tag == fv_tag) &&
                               (fv_t_issued || fv_commit_tags[fv_t_tag])));
      l_t_gone : assert (!(fv_t_born && fv_t_state == DISCARDED) || !fv_t_listed);
      l_t_over : assert (!fv_t_over || (fv_t_born && fv_t_state == COMMITTED));
      l_t_s1 : assert (fv_t_s1 == (fv_t_issued && fv_ref_s1 && rs_dr_slot_s1 == fv_t_slot));
      l_t_unborn : assert (fv_t_born || (!fv_t_left && !fv_t_over && fv_t_state == PEND &&
                                         !fv_t_s1 && !fv_t_table_s7 && !fv_read_expect));

      // Nothing counted before the write, and not in the RAM until it lands
      l_t_pre : assert (!fv_t_pre || (fv_ramt_side == 2'd0 &&
                                      (!fv_wb0_at_t || fv_wb0_side == 2'd0) &&
                                      (!fv_wb1_at_t || fv_wb1_side == 2'd0)));
      l_t_listed : assert (!fv_t_listed || fv_ramt_side == 2'd0);
      l_t_wb0 : assert (!fv_t_in_wb0 || (fv_wb0_side == 2'd1 &&
                                         (!fv_wb1_at_t || fv_wb1_side == {1'b0, !fv_t_over || fv_wb1_side[0]})));
      l_t_wb1 : assert (!fv_t_in_wb1 || (fv_wb1_side == 2'd1 && (!fv_wb0_at_t || fv_wb0_side == 2'd0)));
      l_t_s1_old : assert (!fv_t_s1 || ((!fv_wb0_at_t || fv_wb0_side == 2'd0) &&
                                        (!fv_wb1_at_t || fv_wb1_side == 2'd0)));

      // Once written and not overwritten, the row and every buffered write of it count it
      l_t_landed : assert (fv_t_pre || fv_t_listed || fv_t_over ||
                           (fv_ramt_side == 2'd1 && (!fv_wb0_at_t || fv_wb0_side == 2'd1) &&
                            (!fv_wb1_at_t || fv_wb1_side == 2'd1)));
      l_t_host_zero : assert (!(rr_tbl_we && rr_tbl_table == AMB_RG_TBL_EXPOSURE) ||
                              ((fv_h_pipe != 2'd0 || (fv_wb_buy[0] == 2'd0 && fv_wb_sell[0] == 2'd0)) &&
                               (fv_h_pipe != 2'd1 || (fv_wb_buy[1] == 2'd0 && fv_wb_sell[1] == 2'd0))));
      l_t_after_write : assert (!(fv_t_over && fv_host_write_t && fv_h_pipe == 2'd0) ||
                                !fv_wb1_at_t || fv_wb1_side == 2'd0);
      l_t_cleared : assert (!(fv_t_over && !fv_host_write_t) ||
                            (!fv_t_listed && fv_ramt_side == 2'd0 &&
                             (!fv_wb0_at_t || fv_wb0_side == 2'd0) &&
                             (!fv_wb1_at_t || fv_wb1_side == 2'd0)));
    end
  end

  wire [1:0] fv_read_side = fv_t_buy ? fv_old_buy : fv_old_sell;
  wire [1:0] fv_read_other = fv_t_buy ? fv_old_sell : fv_old_buy;

  always @(*) begin
    if (fv_live) begin
      // The unit keeps its RAM, buffer and forwarding as the harness does
      a_wb_count : assert (rs_wb_count == fv_wb_n);
      a_wb_index0 : assert (fv_wb_n == 2'd0 || rs_wb_index[0] == fv_wb_index[0]);
      a_wb_index1 : assert (fv_wb_n != 2'd2 || rs_wb_index[1] == fv_wb_index[1]);
      a_wb_row0 : assert (fv_wb_n == 2'd0 || rs_wb_row[0][FP_W-1:0] == fv_wb_fp[0]);
      a_wb_row1 : assert (fv_wb_n != 2'd2 || rs_wb_row[1][FP_W-1:0] == fv_wb_fp[1]);
      a_forward : assert (!rs_dr_valid_s1 || rs_old_row_s1[FP_W-1:0] == fv_old_fp);
      a_ram_write : assert ((rs_init_done && rs_exp_en && rs_exp_we) == rs_wb_write);
      a_write_row : assert (!rs_wb_write || (rs_exp_addr == fv_wb_index[0] &&
                                             rs_exp_wdata[FP_W-1:0] == fv_wb_fp[0]));
      a_check_read : assert (!rs_check_rd_s6 ||
                             (rs_exp_en && !rs_exp_we && rs_exp_addr == rs_index_s6));
      a_rmw_read : assert (!rs_dr_read || (rs_exp_en && !rs_exp_we && rs_exp_addr == rs_dr_index));

      // The tracked entry holds its own charge
      if (fv_t_listed) begin
        a_t_entry : assert (rs_pend_tag[fv_t_slot] == fv_t_tag &&
                            rs_pend_index[fv_t_slot] == fv_t_index &&
                            rs_pend_buy[fv_t_slot] == fv_t_buy);
        a_t_qty : assert ({rs_pend_qty[fv_t_slot][31], rs_pend_qty[fv_t_slot][0]} == fv_t_qty);
      end
      if (fv_t_table_s7) begin
        a_t_qty_summed : assert ({rs_pend_qty[fv_t_slot][31], rs_pend_qty[fv_t_slot][0]} ==
                                 fv_t_qty);
      end
      if (fv_t_s1) a_t_row : assert (rs_dr_index_s1 == fv_t_index && !rs_dr_host_s1);

      // Exactly once at every check of its instrument and side, never on another
      if (rs_check_rd_s6 && fv_t_born) begin
        a_other_side : assert (fv_ram_other == 2'd0 && !fv_table_other);
        if (!fv_t_own_row) begin
          a_other_row : assert (fv_counted == 3'd0);
        end else if (fv_t_counts) begin
          a_once : assert (fv_counted == 3'd1);
        end else if (fv_t_state == DISCARDED) begin
          a_discarded : assert (fv_counted == 3'd0);
        end else begin
          a_overwritten : assert (fv_counted <= 3'd1);
        end
      end

      // A host read returns the record with the commits ordered before it
      if (rs_host_read_s1 && fv_t_born && rs_dr_index_s1 == fv_t_index) begin
        a_read_order : assert (fv_read_side == {1'b0, fv_read_expect} && fv_read_other == 2'd0);
      end
    end
  end

`ifdef FV_COVER
  // The tracked charge's write landed at the end of the previous cycle
  reg fv_t_landed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_t_landed_q <= 1'b0;
    else fv_t_landed_q <= rs_wb_write && fv_t_in_wb0;
  end

  always @(*) begin
    if (fv_live) c_table_full : cover (&rs_pend_valid);
    if (fv_live && fv_t_born) begin
      c_check_at_merge : cover (rs_check_rd_s6 && fv_t_own_row && fv_t_s1);
      c_check_at_landing : cover (rs_check_rd_s6 && fv_t_own_row && fv_t_landed_q);
      c_check_after_write : cover (rs_check_rd_s6 && fv_t_own_row && fv_ram_side == 2'd1 &&
                                   fv_t_state == COMMITTED && !fv_t_over);
      c_check_in_buffer : cover (rs_check_rd_s6 && fv_t_own_row && fv_table_side &&
                                 fv_t_state == COMMITTED && fv_wb_n != 2'd0);
      c_check_discarded : cover (rs_check_rd_s6 && fv_t_own_row && fv_t_state == DISCARDED);
      c_read_forwarded : cover (rs_host_read_s1 && rs_dr_index_s1 == fv_t_index &&
                                fv_read_expect && fv_wb_n != 2'd0);
    end
  end
`endif

`endif

`ifdef FV_ORDER

  // Shadow of the ordered queue, a commit ahead of a host command of the same cycle
  reg [3:0] fv_q_n;
  reg fv_q_host[0:ORDER_DEPTH-1];
  reg [1:0] fv_q_tag[0:ORDER_DEPTH-1];
  wire [3:0] fv_q_base = fv_q_n - {3'd0, rs_order_pop};
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_q_n <= 4'd0;
    end else begin
      fv_q_n <= fv_q_base + {3'd0, rs_push_commit} + {3'd0, rs_push_host};
    end
  end

  always @(posedge clk) begin
    if (rs_order_pop) begin
      for (slot = 0; slot < ORDER_DEPTH - 1; slot = slot + 1) begin
        fv_q_host[slot] <= fv_q_host[slot+1];
        fv_q_tag[slot] <= fv_q_tag[slot+1];
      end
    end
    if (rs_push_commit) begin
      fv_q_host[fv_q_base[2:0]] <= 1'b0;
      fv_q_tag[fv_q_base[2:0]] <= rv_commit_frame;
    end
    if (rs_push_host) begin
      fv_q_host[fv_q_base[2:0] + {2'd0, rs_push_commit}] <= 1'b1;
    end
  end

  // The one exposure command in flight, from its accept to its ack
  reg fv_h_open;
  reg fv_h_limit;
  reg fv_h_issued;
  reg fv_h_done;

  wire fv_h_applied = rs_dr_valid_s1 && rs_dr_host_s1;
  wire fv_h_landed = rs_wb_write && rs_wb_host[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_h_open <= 1'b0;
      fv_h_limit <= 1'b0;
      fv_h_issued <= 1'b0;
      fv_h_done <= 1'b0;
    end else begin
      if (rs_host_accept) begin
        fv_h_open <= 1'b1;
        fv_h_limit <= rr_tbl_table == AMB_RG_TBL_LIMIT;
        fv_h_issued <= 1'b0;
        fv_h_done <= 1'b0;
      end
      if (rs_issue_host) fv_h_issued <= 1'b1;
      if ((fv_h_applied && rs_host_read_s1) || fv_h_landed) fv_h_done <= 1'b1;
      if (rs_tbl_ack) fv_h_open <= 1'b0;
    end
  end

  reg [ORDER_DEPTH-1:0] fv_q_same;
  reg [3:0] fv_q_position;

  always @(*) begin
    for (slot = 0; slot < ORDER_DEPTH; slot = slot + 1) begin
      fv_q_position = (rs_order_rd_ptr + slot) % ORDER_DEPTH;
      fv_q_same[slot] = slot >= fv_q_n ||
          (rs_order_host[fv_q_position[2:0]] == fv_q_host[slot] &&
           (fv_q_host[slot] || rs_order_tag[fv_q_position[2:0]*2+:2] == fv_q_tag[slot]));
    end
  end

  reg fv_head_listed;

  always @(*) begin
    fv_head_listed = 1'b0;
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (rs_pend_valid[entry] && !rs_pend_issued[entry] && rs_pend_tag[entry] == fv_q_tag[0]) begin
        fv_head_listed = 1'b1;
      end
    end
  end

  always @(*) begin
    if (fv_live) begin
      // The queue holds exactly what entered, in order
      a_q_count : assert (rs_order_count == fv_q_n);
      a_q_entries : assert (&fv_q_same);

      // Only the head moves, and a commit leaves after its last charge
      a_pop_head : assert (!rs_order_pop || fv_q_n != 4'd0);
      a_charge_head : assert (!rs_issue_charge ||
                              (fv_q_n != 4'd0 && !fv_q_host[0] &&
                               rs_pend_valid[rs_cand_slot] && !rs_pend_issued[rs_cand_slot] &&
                               rs_pend_tag[rs_cand_slot] == fv_q_tag[0]));
      a_commit_done : assert (!(rs_order_pop && !fv_q_host[0]) || !fv_head_listed);
      a_host_head : assert (!rs_issue_host || (fv_q_n != 4'd0 && fv_q_host[0]));
      a_host_pop : assert (!(rs_order_pop && fv_q_host[0]) || rs_issue_host);

      // Every exposure command runs once and is acked after it took effect
      a_host_issue_once : assert (!rs_issue_host || (fv_h_open && !fv_h_limit && !fv_h_issued));
      a_host_applied : assert (!fv_h_applied || (fv_h_open && fv_h_issued && !fv_h_done));
      a_host_landed : assert (!fv_h_landed || (fv_h_open && fv_h_issued && !fv_h_done));
      a_host_ack : assert (!rs_tbl_ack || (fv_h_open && (fv_h_limit || fv_h_done)));
      a_host_queued : assert (!(fv_h_open && !fv_h_limit && !fv_h_issued && !rs_host_accept) ||
                              (fv_q_n != 4'd0));

      // The harness view of the command matches the unit
      l_h_open : assert (fv_h_open == rs_host_busy);
      l_h_held : assert (!fv_h_open ||
                         (rr_rs_req && fv_h_limit == (rr_tbl_table == AMB_RG_TBL_LIMIT)));
      l_h_limit : assert (!(fv_h_open && fv_h_limit) || fv_host_ops == 4'd0);
      l_h_phase : assert (!(fv_h_open && !fv_h_limit) ||
                          ((fv_host_queued != 4'd0) == !fv_h_issued &&
                           (fv_host_ops == 4'd0) == fv_h_done));
    end
  end

`endif

endmodule

bind amb_rg_state amb_rg_state_fv #(
    .PENDING(PENDING),
    .IAW(IAW),
    .ROW_W(ROW_W),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_rg_state_fv (
    .clk(clk),
    .rst_n(rst_n),
    .rs_init_done(rs_init_done),
    .lk_valid(lk_valid),
    .lk_msg(lk_msg),
    .rx_rec_valid(rx_rec_valid),
    .rx_rec_frame(rx_rec_frame),
    .rs_rec_valid_s5(rs_rec_valid_s5),
    .rs_rec_msg_s5(rs_rec_msg_s5),
    .rs_rec_frame_s5(rs_rec_frame_s5),
    .rs_lkq_count(rs_lkq_count),
    .rs_check_rd_s6(rs_check_rd_s6),
    .rs_index_s6(rs_index_s6),
    .rs_charge_s6(rs_charge_s6),
    .rs_insert_s6(rs_insert_s6),
    .rs_free_any_s6(rs_free_any_s6),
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
    .rs_order_wr_ptr(rs_order_wr_ptr),
    .rs_issue_charge(rs_issue_charge),
    .rs_issue_host(rs_issue_host),
    .rs_cand_slot(rs_cand_slot),
    .rs_dr_read(rs_dr_read),
    .rs_dr_index(rs_dr_index),
    .rs_dr_valid_s1(rs_dr_valid_s1),
    .rs_dr_host_s1(rs_dr_host_s1),
    .rs_dr_slot_s1(rs_dr_slot_s1),
    .rs_dr_index_s1(rs_dr_index_s1),
    .rs_side_buy_s1(rs_side_buy_s1),
    .rs_host_read_s1(rs_host_read_s1),
    .rs_host_write_s1(rs_host_write_s1),
    .rs_old_row_s1(rs_old_row_s1),
    .rs_new_row_s1(rs_new_row_s1),
    .rs_wb_count(rs_wb_count),
    .rs_wb_push(rs_wb_push),
    .rs_wb_write(rs_wb_write),
    .rs_wb_index(rs_wb_index),
    .rs_wb_slot(rs_wb_slot),
    .rs_wb_charge(rs_wb_charge),
    .rs_wb_host(rs_wb_host),
    .rs_wb_row(rs_wb_row),
    .rs_exp_en(rs_exp_en),
    .rs_exp_we(rs_exp_we),
    .rs_exp_addr(rs_exp_addr),
    .rs_exp_wdata(rs_exp_wdata),
    .rs_exp_rdata(rs_exp_rdata),
    .rr_rs_req(rr_rs_req),
    .rr_tbl_we(rr_tbl_we),
    .rr_tbl_table(rr_tbl_table),
    .rr_tbl_index(rr_tbl_index),
    .rr_tbl_wdata(rr_tbl_wdata),
    .rs_host_accept(rs_host_accept),
    .rs_host_busy(rs_host_busy),
    .rs_lim_wait(rs_lim_wait),
    .rs_lim_rd_s1(rs_lim_rd_s1),
    .rs_tbl_ack(rs_tbl_ack)
);
