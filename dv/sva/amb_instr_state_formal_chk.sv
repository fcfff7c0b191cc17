// Simulation twins of the instrument state formal properties
module amb_instr_state_formal_chk #(
    parameter int FEED_AW  = 6,
    parameter int INSTR_AW = 12
) (
    input logic clk,
    input logic rst_n,
    input logic lk_valid,
    input logic [3:0] lk_msg,
    input logic lk_hit,
    input logic [INSTR_AW-1:0] lk_index,
    input logic ps_rec_valid,
    input logic [3:0] ps_rec_msg,
    input logic [1:0] ps_rec_kind,
    input logic ps_rec_verdict_valid,
    input logic ps_verdict_pass,
    input logic ps_verdict_bank,
    input logic [366+FEED_AW:0] in_fields,
    input logic st_valid,
    input logic [3:0] st_msg,
    input logic st_hit,
    input logic st_eval,
    input logic [INSTR_AW-1:0] st_index,
    input logic [63:0] st_bid_px,
    input logic [31:0] st_bid_qty,
    input logic st_bid_valid,
    input logic [63:0] st_ask_px,
    input logic [31:0] st_ask_qty,
    input logic st_ask_valid,
    input logic [FEED_AW-1:0] st_feed,
    input logic st_bank,
    input logic st_policy,
    input logic [63:0] st_ts,
    input logic st_verdict_valid,
    input logic st_verdict_pass,
    input logic st_verdict_bank,
    input logic st_init_done,
    input logic ta_st_req,
    input logic ta_we,
    input logic [12:0] ta_index,
    input logic [511:0] ta_wdata,
    input logic st_ta_ack,
    input logic [511:0] st_ta_rdata,
    input logic [2:0] wait_count,
    input logic [1:0] wait_rd_ptr,
    input logic [1:0] wait_wr_ptr,
    input logic [2:0] queue_count,
    input logic [1:0] queue_rd_ptr,
    input logic [1:0] queue_wr_ptr,
    input logic [2:0] wb_count,
    input logic [1:0] wb_rd_ptr,
    input logic [1:0] wb_wr_ptr,
    input logic rec_go,
    input logic verdict_go,
    input logic host_wr_go,
    input logic host_rd_s3,
    input logic host_busy,
    input logic lk_valid_s3,
    input logic [INSTR_AW-1:0] rd_idx_s3,
    input logic [581:0] ram_rdata_s3,
    input logic [290:0] host_rd_copy_s3,
    input logic [366+FEED_AW:0] rec_fields,
    input logic cand_pass,
    input logic cand_bank,
    input logic [3:0] row_msg,
    input logic head_hit,
    input logic [INSTR_AW-1:0] head_idx,
    input logic [290:0] merged_copy,
    input logic [(1<<INSTR_AW)-1:0] committed,
    input logic [(1<<INSTR_AW)-1:0] dirty,
    input logic last_valid,
    input logic [INSTR_AW-1:0] last_idx,
    input logic [581:0] last_row,
    input logic [581:0] wb_row[4],
    input logic [INSTR_AW-1:0] wb_idx[4],
    input logic [581:0] wait_row[4],
    input logic [INSTR_AW-1:0] wait_idx[4],
    input logic [581:0] ram_rd_row,
    input logic [581:0] ram_wait_row0,
    input logic [581:0] ram_wait_row1,
    input logic [581:0] ram_wait_row2,
    input logic [581:0] ram_wait_row3
);

  localparam int ROWS = 1 << INSTR_AW;
  localparam int COPY_W = 291;
  localparam int REC_W = 367 + FEED_AW;
  localparam int DEPTH = 16;

  // Record fields, from the top of the packed record
  localparam int REC_MSG_LSB = REC_W - 4;
  localparam int REC_KIND_LSB = REC_W - 6;
  localparam int REC_EVAL = REC_W - 7;
  localparam int REC_PRES_LSB = REC_W - 13;

  // Registers start random in simulation, so checking starts with the first reset
  logic reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;
  wire checks_off = !rst_n || !reset_seen;

  wire keyed_rec = ps_rec_valid && (ps_rec_kind == 2'd0 || ps_rec_kind == 2'd2);
  wire [3:0] rec_msg = rec_fields[REC_MSG_LSB+:4];
  wire [1:0] rec_kind = rec_fields[REC_KIND_LSB+:2];
  wire [5:0] rec_present = rec_fields[REC_PRES_LSB+:6];

  // A record's update of one copy, in the STATE layout
  function automatic logic [COPY_W-1:0] apply(input logic [COPY_W-1:0] base,
                                              input logic [REC_W-1:0] rec);
    logic [  5:0] present;
    logic [287:0] values;
    present = rec[REC_PRES_LSB+:6];
    values  = rec[REC_PRES_LSB-1-:288];
    apply   = base;
    if (present[0]) apply[63:0] = values[287-:64];
    if (present[1]) apply[95:64] = values[223-:32];
    if (present[2]) apply[159:96] = values[191-:64];
    if (present[3]) apply[191:160] = values[127-:32];
    if (present[4]) apply[255:192] = values[95-:64];
    if (present[5]) apply[287:256] = values[31-:32];
    if (present[0]) apply[288] = 1'b1;
    if (present[2]) apply[289] = 1'b1;
    if (present[4]) apply[290] = 1'b1;
  endfunction

  // Keys whose rows have not merged, in lookup order
  logic [3:0] un_msg[DEPTH];
  logic un_hit[DEPTH];
  logic [INSTR_AW-1:0] un_idx[DEPTH];
  logic [3:0] un_rd;
  logic [3:0] un_wr;
  logic [4:0] un_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      un_rd <= '0;
      un_wr <= '0;
      un_count <= '0;
    end else begin
      if (lk_valid) begin
        un_msg[un_wr] <= lk_msg;
        un_hit[un_wr] <= lk_hit;
        un_idx[un_wr] <= lk_index;
        un_wr <= un_wr + 4'd1;
      end
      if (rec_go) un_rd <= un_rd + 4'd1;
      un_count <= un_count + 5'(lk_valid) - 5'(rec_go);
    end
  end

  // Records and verdicts that have not merged, in arrival order
  logic it_verdict[DEPTH];
  logic it_pass[DEPTH];
  logic it_bank[DEPTH];
  logic [REC_W-1:0] it_fields[DEPTH];
  logic [3:0] it_rd;
  logic [3:0] it_wr;
  logic [4:0] it_count;

  wire it_push = keyed_rec || ps_rec_verdict_valid;
  wire it_pop = rec_go || verdict_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      it_rd <= '0;
      it_wr <= '0;
      it_count <= '0;
    end else begin
      if (it_push) begin
        it_verdict[it_wr] <= ps_rec_verdict_valid;
        it_pass[it_wr] <= ps_verdict_pass;
        it_bank[it_wr] <= ps_verdict_bank;
        it_fields[it_wr] <= in_fields;
        it_wr <= it_wr + 4'd1;
      end
      if (it_pop) it_rd <= it_rd + 4'd1;
      it_count <= it_count + 5'(it_push) - 5'(it_pop);
    end
  end

  wire it_empty = it_count == 5'd0;
  wire head_verdict = it_empty ? ps_rec_verdict_valid : it_verdict[it_rd];
  wire head_pass = it_empty ? ps_verdict_pass : it_pass[it_rd];
  wire head_bank = it_empty ? ps_verdict_bank : it_bank[it_rd];
  wire [REC_W-1:0] head_fields = it_empty ? in_fields : it_fields[it_rd];

  // Specified state of every instrument, stepped at the merge stage in the unit's order
  logic [COPY_W-1:0] model_cmt[ROWS];
  logic [COPY_W-1:0] model_spec[ROWS];
  logic [ROWS-1:0] model_dirty;

  wire [INSTR_AW-1:0] host_idx = ta_index[INSTR_AW-1:0];
  wire [COPY_W-1:0] base = model_dirty[head_idx] ? model_spec[head_idx] : model_cmt[head_idx];
  wire [COPY_W-1:0] merged = (rec_kind == 2'd0) ? apply(base, rec_fields) : base;

  // The sweep leaves every row zero, so the model starts from zero once after reset
  logic model_cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_dirty   <= '0;
      model_cleared <= 1'b0;
    end else if (!model_cleared) begin
      for (int row = 0; row < ROWS; row++) model_cmt[row] <= '0;
      model_cleared <= 1'b1;
    end else if (rec_go && head_hit && rec_kind == 2'd0) begin
      model_spec[head_idx]  <= merged;
      model_dirty[head_idx] <= 1'b1;
    end else if (verdict_go) begin
      for (int row = 0; row < ROWS; row++) begin
        if (cand_pass && model_dirty[row]) model_cmt[row] <= model_spec[row];
      end
      model_dirty <= '0;
    end else if (host_wr_go) begin
      model_cmt[host_idx] <= ta_wdata[COPY_W-1:0];
      if (model_dirty[host_idx]) model_spec[host_idx] <= ta_wdata[COPY_W-1:0];
    end
  end

  // Expected outputs of the next cycle
  logic [COPY_W-1:0] merged_s7;
  logic [COPY_W-1:0] read_s4;
  logic rd_s4;
  logic wr_s7;
  logic [3:0] out_msg;
  logic out_hit;
  logic out_eval;
  logic [INSTR_AW-1:0] out_idx;
  logic [FEED_AW+65:0] out_context;
  logic out_pass;
  logic out_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s4 <= 1'b0;
      wr_s7 <= 1'b0;
    end else begin
      rd_s4 <= host_rd_s3;
      wr_s7 <= host_wr_go;
    end
  end

  always_ff @(posedge clk) begin
    merged_s7 <= merged;
    read_s4 <= model_cmt[rd_idx_s3];
    out_msg <= head_fields[REC_MSG_LSB+:4];
    out_hit <= un_hit[un_rd];
    out_eval <= un_hit[un_rd] && head_fields[REC_KIND_LSB+:2] == 2'd0 && head_fields[REC_EVAL];
    out_idx <= un_idx[un_rd];
    out_context <= head_fields[FEED_AW+65:0];
    out_pass <= head_pass;
    out_bank <= head_bank;
  end

  // Youngest copy of a row below the merge write: write buffer, then RAM
  // The RAM rows come in one port per waiting row, because a port with the whole RAM
  // slows the top-level simulation down several times.
  function automatic logic [581:0] stored(input logic [INSTR_AW-1:0] idx, input logic [581:0] ram);
    logic [1:0] pos;
    stored = ram;
    for (int age = 0; age < 4; age++) begin
      pos = wb_rd_ptr + 2'(age);
      if (age < int'(wb_count) && wb_idx[pos] == idx) stored = wb_row[pos];
    end
  endfunction

  logic [581:0] ram_wait_row[4];

  assign ram_wait_row[0] = ram_wait_row0;
  assign ram_wait_row[1] = ram_wait_row1;
  assign ram_wait_row[2] = ram_wait_row2;
  assign ram_wait_row[3] = ram_wait_row3;

  logic [3:0] wait_ok;

  always_comb begin
    for (int entry = 0; entry < 4; entry++) begin
      wait_ok[entry] = (3'(2'(entry) - wait_rd_ptr) >= wait_count) ||
          wait_row[entry] == stored(wait_idx[entry], ram_wait_row[entry]);
    end
  end

  wire [COPY_W-1:0] last_cmt = committed[last_idx] ? last_row[COPY_W+:COPY_W] : last_row[0+:COPY_W];
  wire [COPY_W-1:0] last_spec = committed[last_idx] ? last_row[0+:COPY_W] :
      last_row[COPY_W+:COPY_W];

  // Queue occupancy
  ap_counts_max :
  assert property (@(posedge clk) disable iff (checks_off)
      wait_count <= 3'd4 && queue_count <= 3'd4 && wb_count <= 3'd4);
  ap_counts_ptr :
  assert property (@(posedge clk) disable iff (checks_off)
      wait_wr_ptr == wait_rd_ptr + wait_count[1:0] &&
          queue_wr_ptr == queue_rd_ptr + queue_count[1:0] &&
          wb_wr_ptr == wb_rd_ptr + wb_count[1:0]);

  // Merges and verdicts in arrival order, one step per cycle
  ap_step_known :
  assert property (@(posedge clk) disable iff (checks_off) it_pop |-> !it_empty || it_push);
  ap_step_kind :
  assert property (@(posedge clk) disable iff (checks_off) it_pop |-> verdict_go == head_verdict);
  ap_step_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      !(rec_go && verdict_go) && !(host_wr_go && it_pop));

  // A record merges with the row of its own lookup and keeps its own fields
  ap_pair_row :
  assert property (@(posedge clk) disable iff (checks_off)
      rec_go |-> un_count != 5'd0 && row_msg == un_msg[un_rd] && rec_msg == un_msg[un_rd] &&
          head_hit == un_hit[un_rd] && head_idx == un_idx[un_rd]);
  ap_pair_fields :
  assert property (@(posedge clk) disable iff (checks_off) rec_go |-> rec_fields == head_fields);
  ap_verdict_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      verdict_go |-> cand_pass == head_pass && cand_bank == head_bank);

  // The rule engine sees every record and verdict once, in arrival order
  ap_out_steps :
  assert property (@(posedge clk) disable iff (checks_off) st_valid == $past(
      rec_go
  ) && st_verdict_valid == $past(
      verdict_go
  ));
  ap_out_record :
  assert property (@(posedge clk) disable iff (checks_off)
      st_valid |-> st_msg == out_msg && st_hit == out_hit && st_eval == out_eval);
  ap_out_context :
  assert property (@(posedge clk) disable iff (checks_off)
      st_valid && st_hit |-> st_index == out_idx &&
          {st_feed, st_bank, st_policy, st_ts} == out_context);
  ap_out_verdict :
  assert property (@(posedge clk) disable iff (checks_off)
      st_verdict_valid |-> st_verdict_pass == out_pass && st_verdict_bank == out_bank);
  ap_write_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      st_ta_ack && ta_we |-> wr_s7 && !st_valid && !st_verdict_valid);

  // Every merge shows the specified state
  ap_merge_state :
  assert property (@(posedge clk) disable iff (checks_off)
      rec_go && head_hit |-> merged_copy == merged);
  ap_merge_out :
  assert property (@(posedge clk) disable iff (checks_off)
      st_valid && st_hit |->
          {st_ask_valid, st_bid_valid, st_ask_qty, st_ask_px, st_bid_qty, st_bid_px} ==
          {merged_s7[289:288], merged_s7[191:0]});

  // Every host read returns the committed state
  ap_read_state :
  assert property (@(posedge clk) disable iff (checks_off)
      host_rd_s3 |-> ta_st_req && !ta_we && rd_idx_s3 == host_idx &&
          host_rd_copy_s3 == model_cmt[rd_idx_s3]);
  ap_write_index :
  assert property (@(posedge clk) disable iff (checks_off) host_wr_go |-> ta_st_req && ta_we);
  ap_read_out :
  assert property (@(posedge clk) disable iff (checks_off)
      st_ta_ack && !ta_we |-> rd_s4 && st_ta_rdata == 512'(read_s4));

  // Rows hold the committed state and the frame's updates, and waiting copies keep up
  ap_rows_dirty :
  assert property (@(posedge clk) disable iff (checks_off) dirty == model_dirty);
  ap_row_written :
  assert property (@(posedge clk) disable iff (checks_off)
      last_valid |-> last_cmt == model_cmt[last_idx] &&
          (!dirty[last_idx] || last_spec == model_spec[last_idx]));
  ap_row_waiting :
  assert property (@(posedge clk) disable iff (checks_off) &wait_ok);
  ap_sweep_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      !st_init_done |-> wait_count == 3'd0 && queue_count == 3'd0 && wb_count == 3'd0 &&
          !last_valid && !lk_valid_s3 && !host_rd_s3 && !host_busy && !st_ta_ack &&
          committed == '0 && dirty == '0);
  ap_row_reading :
  assert property (@(posedge clk) disable iff (checks_off)
      lk_valid_s3 || host_rd_s3 |-> ram_rdata_s3 == ram_rd_row);

endmodule

bind amb_instr_state amb_instr_state_formal_chk #(
    .FEED_AW (FEED_AW),
    .INSTR_AW(INSTR_AW)
) u_instr_state_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(lk_valid),
    .lk_msg(lk_msg),
    .lk_hit(lk_hit),
    .lk_index(lk_index),
    .ps_rec_valid(ps_rec_valid),
    .ps_rec_msg(ps_rec_msg),
    .ps_rec_kind(ps_rec_kind),
    .ps_rec_verdict_valid(ps_verdict_valid),
    .ps_verdict_pass(ps_verdict_pass),
    .ps_verdict_bank(ps_verdict_bank),
    .in_fields(st_in_fields),
    .st_valid(st_valid),
    .st_msg(st_msg),
    .st_hit(st_hit),
    .st_eval(st_eval),
    .st_index(st_index),
    .st_bid_px(st_bid_px),
    .st_bid_qty(st_bid_qty),
    .st_bid_valid(st_bid_valid),
    .st_ask_px(st_ask_px),
    .st_ask_qty(st_ask_qty),
    .st_ask_valid(st_ask_valid),
    .st_feed(st_feed),
    .st_bank(st_bank),
    .st_policy(st_policy),
    .st_ts(st_ts),
    .st_verdict_valid(st_verdict_valid),
    .st_verdict_pass(st_verdict_pass),
    .st_verdict_bank(st_verdict_bank),
    .st_init_done(st_init_done),
    .ta_st_req(ta_st_req),
    .ta_we(ta_we),
    .ta_index(ta_index),
    .ta_wdata(ta_wdata),
    .st_ta_ack(st_ta_ack),
    .st_ta_rdata(st_ta_rdata),
    .wait_count(st_wait_count),
    .wait_rd_ptr(st_wait_rd_ptr),
    .wait_wr_ptr(st_wait_wr_ptr),
    .queue_count(st_queue_count),
    .queue_rd_ptr(st_queue_rd_ptr),
    .queue_wr_ptr(st_queue_wr_ptr),
    .wb_count(st_wb_count),
    .wb_rd_ptr(st_wb_rd_ptr),
    .wb_wr_ptr(st_wb_wr_ptr),
    .rec_go(st_rec_go_s6),
    .verdict_go(st_verdict_go_s6),
    .host_wr_go(st_host_wr_go_s6),
    .host_rd_s3(st_host_rd_s3),
    .host_busy(st_host_busy),
    .lk_valid_s3(st_lk_valid_s3),
    .rd_idx_s3(st_rd_idx_s3),
    .ram_rdata_s3(st_ram_rdata_s3),
    .host_rd_copy_s3(st_host_rd_copy_s3),
    .rec_fields(st_rec_fields_s6),
    .cand_pass(st_cand_pass_s6),
    .cand_bank(st_cand_bank_s6),
    .row_msg(st_wait_msg[st_wait_rd_ptr]),
    .head_hit(st_head_hit_s6),
    .head_idx(st_head_idx_s6),
    .merged_copy(st_new_s6),
    .committed(st_committed),
    .dirty(st_dirty),
    .last_valid(st_last_valid_s7),
    .last_idx(st_last_idx_s7),
    .last_row(st_last_row_s7),
    .wb_row(st_wb_row),
    .wb_idx(st_wb_idx),
    .wait_row(st_wait_row),
    .wait_idx(st_wait_idx),
    .ram_rd_row(u_state_ram.g_flop.mem[st_rd_idx_s3]),
    .ram_wait_row0(u_state_ram.g_flop.mem[st_wait_idx[0]]),
    .ram_wait_row1(u_state_ram.g_flop.mem[st_wait_idx[1]]),
    .ram_wait_row2(u_state_ram.g_flop.mem[st_wait_idx[2]]),
    .ram_wait_row3(u_state_ram.g_flop.mem[st_wait_idx[3]])
);
