// Formal harness for amb_instr_state, bound into the unit
module amb_instr_state_fv #(
    parameter integer FEED_AW  = 2,
    parameter integer INSTR_AW = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lk_valid,
    input wire [3:0] lk_msg,
    input wire lk_hit,
    input wire [INSTR_AW-1:0] lk_index,
    input wire ps_rec_valid,
    input wire [3:0] ps_rec_msg,
    input wire [1:0] ps_rec_kind,
    input wire ps_rec_eval,
    input wire [5:0] ps_rec_present,
    input wire [63:0] ps_rec_bid_px,
    input wire [31:0] ps_rec_bid_qty,
    input wire [63:0] ps_rec_ask_px,
    input wire [31:0] ps_rec_ask_qty,
    input wire [63:0] ps_rec_trade_px,
    input wire [31:0] ps_rec_trade_qty,
    input wire [FEED_AW-1:0] ps_rec_feed,
    input wire ps_rec_bank,
    input wire ps_rec_policy,
    input wire [63:0] ps_rec_ts,
    input wire ps_verdict_valid,
    input wire ps_verdict_pass,
    input wire ps_verdict_bank,
    input wire st_valid,
    input wire [3:0] st_msg,
    input wire st_hit,
    input wire st_eval,
    input wire [INSTR_AW-1:0] st_index,
    input wire [63:0] st_bid_px,
    input wire [31:0] st_bid_qty,
    input wire st_bid_valid,
    input wire [63:0] st_ask_px,
    input wire [31:0] st_ask_qty,
    input wire st_ask_valid,
    input wire [FEED_AW-1:0] st_feed,
    input wire st_bank,
    input wire st_policy,
    input wire [63:0] st_ts,
    input wire st_verdict_valid,
    input wire st_verdict_pass,
    input wire st_verdict_bank,
    input wire st_init_done,
    input wire ta_st_req,
    input wire ta_we,
    input wire [12:0] ta_index,
    input wire [511:0] ta_wdata,
    input wire st_ta_ack,
    input wire [511:0] st_ta_rdata,
    input wire wait_push,
    input wire wait_pop,
    input wire [2:0] wait_count,
    input wire queue_push,
    input wire queue_pop,
    input wire [2:0] queue_count,
    input wire wb_push,
    input wire wb_pop,
    input wire [2:0] wb_count,
    input wire rec_go,
    input wire verdict_go,
    input wire host_wr_go,
    input wire host_rd_s3,
    input wire host_busy,
    input wire lk_valid_s3,
    input wire [INSTR_AW-1:0] rd_idx_s3,
    input wire [581:0] ram_rdata_s3,
    input wire [290:0] host_rd_copy_s3,
    input wire [3:0] rec_msg,
    input wire [1:0] rec_kind,
    input wire rec_eval,
    input wire [5:0] rec_present,
    input wire [63:0] rec_bid_px,
    input wire [31:0] rec_bid_qty,
    input wire [63:0] rec_ask_px,
    input wire [31:0] rec_ask_qty,
    input wire [63:0] rec_trade_px,
    input wire [31:0] rec_trade_qty,
    input wire [FEED_AW-1:0] rec_feed,
    input wire rec_bank,
    input wire rec_policy,
    input wire [63:0] rec_ts,
    input wire cand_pass,
    input wire cand_bank,
    input wire [3:0] row_msg,
    input wire head_hit,
    input wire [INSTR_AW-1:0] head_idx,
    input wire [290:0] merged_copy,
    input wire [(1<<INSTR_AW)-1:0] committed,
    input wire [(1<<INSTR_AW)-1:0] dirty,
    input wire [INSTR_AW-1:0] sweep_addr,
    input wire last_valid,
    input wire [INSTR_AW-1:0] last_idx,
    input wire [581:0] last_row,
    input wire [1:0] wb_rd_ptr,
    input wire [581:0] wb_row[0:3],
    input wire [INSTR_AW-1:0] wb_idx[0:3],
    input wire [3:0] wait_msg[0:3],
    input wire [3:0] wait_hit,
    input wire [3:0] lk_msg_s3,
    input wire lk_hit_s3,
    input wire [366+FEED_AW:0] queue_rec[0:3],
    input wire [3:0] queue_verdict,
    input wire [3:0] queue_pass,
    input wire [3:0] queue_bank,
    input wire [1:0] wait_rd_ptr,
    input wire [1:0] wait_wr_ptr,
    input wire [1:0] queue_rd_ptr,
    input wire [1:0] queue_wr_ptr,
    input wire [1:0] wb_wr_ptr,
    input wire [581:0] wait_row[0:3],
    input wire [INSTR_AW-1:0] wait_idx[0:3],
    input wire [581:0] ram_row[0:(1<<INSTR_AW)-1]
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  localparam integer ROWS = 1 << INSTR_AW;
  localparam integer COPY_W = AMB_STE_TRADE_VALID + 1;

  // Checked bits of a copy: bit 0 and the top bit of each field, then the valid bits.
  // The unit moves every bit of a field the same way, so the other bits stay free.
  localparam integer VIEW_W = 15;
  localparam integer VALS_W = 12;

  // Upstream limits
  // KEYS_MAX keys may wait for their records at once. The rate buckets count half
  // messages: one comes back every cycle, an item takes two, and BUCKET_MAX allows two
  // items in adjacent cycles.
  localparam integer KEYS_MAX = 4;
  localparam [1:0] BUCKET_MAX = 2'd3;

  // Shadow queue sizes
  localparam integer KEY_DEPTH = 8;
  localparam integer EV_DEPTH = 8;

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

  function automatic [VIEW_W-1:0] fv_view(input [COPY_W-1:0] copy);
    fv_view = {
      copy[290],
      copy[289],
      copy[288],
      copy[287],
      copy[256],
      copy[255],
      copy[192],
      copy[191],
      copy[160],
      copy[159],
      copy[96],
      copy[95],
      copy[64],
      copy[63],
      copy[0]
    };
  endfunction

  // A record's present fields, in the order of the presence bits
  function automatic [VIEW_W-1:0] fv_apply(input [VIEW_W-1:0] base, input [5:0] present,
                                           input [VALS_W-1:0] vals);
    integer field;
    begin
      fv_apply = base;
      for (field = 0; field < 6; field = field + 1) begin
        if (present[field]) fv_apply[2*field+:2] = vals[2*field+:2];
      end
      if (present[AMB_PRES_BID_PX]) fv_apply[12] = 1'b1;
      if (present[AMB_PRES_ASK_PX]) fv_apply[13] = 1'b1;
      if (present[AMB_PRES_TRADE_PX]) fv_apply[14] = 1'b1;
    end
  endfunction

  wire [VALS_W-1:0] fv_rec_vals = {
    ps_rec_trade_qty[31],
    ps_rec_trade_qty[0],
    ps_rec_trade_px[63],
    ps_rec_trade_px[0],
    ps_rec_ask_qty[31],
    ps_rec_ask_qty[0],
    ps_rec_ask_px[63],
    ps_rec_ask_px[0],
    ps_rec_bid_qty[31],
    ps_rec_bid_qty[0],
    ps_rec_bid_px[63],
    ps_rec_bid_px[0]
  };

  wire fv_keyed_rec = ps_rec_valid &&
      (ps_rec_kind == AMB_REC_NORMAL || ps_rec_kind == AMB_REC_ABANDON);

  // Keys that wait for their records
  reg [3:0] fv_key_msg[0:KEY_DEPTH-1];
  reg fv_key_hit[0:KEY_DEPTH-1];
  reg [INSTR_AW-1:0] fv_key_idx[0:KEY_DEPTH-1];
  reg [2:0] fv_key_rd;
  reg [2:0] fv_key_wr;
  reg [3:0] fv_key_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_key_rd <= 3'd0;
      fv_key_wr <= 3'd0;
      fv_key_count <= 4'd0;
    end else begin
      if (lk_valid) begin
        fv_key_msg[fv_key_wr] <= lk_msg;
        fv_key_hit[fv_key_wr] <= lk_hit;
        fv_key_idx[fv_key_wr] <= lk_index;
        fv_key_wr <= fv_key_wr + 3'd1;
      end
      if (fv_keyed_rec) fv_key_rd <= fv_key_rd + 3'd1;
      fv_key_count <= fv_key_count + {3'd0, lk_valid} - {3'd0, fv_keyed_rec};
    end
  end

  reg [KEY_DEPTH-1:0] fv_msg_taken;
  integer key;

  always @(*) begin
    for (key = 0; key < KEY_DEPTH; key = key + 1) begin
      fv_msg_taken[key] = (key[3:0] < fv_key_count) && (fv_key_msg[fv_key_rd+key[2:0]] == lk_msg);
    end
  end

  // Rate buckets
  reg [1:0] fv_key_bucket;
  reg [1:0] fv_rec_bucket;
  wire fv_rec_item = ps_rec_valid || ps_verdict_valid;

  function automatic [1:0] fv_refill(input [1:0] level, input take);
    reg [2:0] sum;
    begin
      sum = {1'b0, level} + 3'd1 - (take ? 3'd2 : 3'd0);
      fv_refill = (sum > {1'b0, BUCKET_MAX}) ? BUCKET_MAX : sum[1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_key_bucket <= BUCKET_MAX;
      fv_rec_bucket <= BUCKET_MAX;
    end else begin
      fv_key_bucket <= fv_refill(fv_key_bucket, lk_valid);
      fv_rec_bucket <= fv_refill(fv_rec_bucket, fv_rec_item);
    end
  end

  // Host request held from its rise to its ack
  reg fv_req_s1;
  reg fv_ack_s1;
  reg fv_we_s1;
  reg [12:0] fv_index_s1;
  reg [COPY_W-1:0] fv_wdata_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_req_s1 <= 1'b0;
      fv_ack_s1 <= 1'b0;
    end else begin
      fv_req_s1 <= ta_st_req;
      fv_ack_s1 <= st_ta_ack;
    end
  end

  always @(posedge clk) begin
    fv_we_s1 <= ta_we;
    fv_index_s1 <= ta_index;
    fv_wdata_s1 <= ta_wdata[COPY_W-1:0];
  end

  // Upstream protocol
  always @(*) begin
    if (fv_live) begin
      if (!st_init_done) assume (!lk_valid && !ps_rec_valid);
      assume (ps_rec_kind != 2'd3);
      assume (!(ps_rec_valid && ps_verdict_valid));
      if (lk_valid) assume (fv_key_bucket >= 2'd2);
      if (fv_rec_item) assume (fv_rec_bucket >= 2'd2);
      if (lk_valid) assume (fv_key_count < KEYS_MAX[3:0] && fv_msg_taken == 0);
      if (fv_keyed_rec) assume (fv_key_count != 4'd0 && ps_rec_msg == fv_key_msg[fv_key_rd]);
      if (ps_verdict_valid) assume (fv_key_count == 4'd0 && !lk_valid);
      assume (ta_index[12:INSTR_AW] == 0);
      if (fv_req_s1 && !fv_ack_s1) begin
        assume (ta_st_req && ta_we == fv_we_s1 && ta_index == fv_index_s1);
        if (fv_we_s1) assume (ta_wdata[COPY_W-1:0] == fv_wdata_s1);
      end
      if (fv_ack_s1) assume (!ta_st_req);
    end
  end

  // Fields of the record at the merge, as the checks see them
  wire [VALS_W-1:0] fv_s6_vals = {
    rec_trade_qty[31],
    rec_trade_qty[0],
    rec_trade_px[63],
    rec_trade_px[0],
    rec_ask_qty[31],
    rec_ask_qty[0],
    rec_ask_px[63],
    rec_ask_px[0],
    rec_bid_qty[31],
    rec_bid_qty[0],
    rec_bid_px[63],
    rec_bid_px[0]
  };

  wire fv_wr_done = st_ta_ack && ta_we;
  wire fv_rd_done = st_ta_ack && !ta_we;
  wire [INSTR_AW-1:0] fv_host_idx = ta_index[INSTR_AW-1:0];

  // Host requests in flight
  reg fv_rd_s4;
  reg fv_wr_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_rd_s4 <= 1'b0;
      fv_wr_s7 <= 1'b0;
    end else begin
      fv_rd_s4 <= host_rd_s3;
      fv_wr_s7 <= host_wr_go;
    end
  end

`ifdef FV_ORDER
  always @(*) begin
    if (fv_live) begin
      // One host request at a time, held until its ack
      l_host_busy : assert (!(st_ta_ack || host_rd_s3) || host_busy);
      l_host_one : assert (!(host_rd_s3 && st_ta_ack) && !(fv_rd_s4 && fv_wr_s7));
      l_host_held : assert (!host_busy || (fv_req_s1 && !fv_ack_s1));
      l_host_read : assert (!host_rd_s3 || (!fv_we_s1 && fv_index_s1[INSTR_AW-1:0] == rd_idx_s3));
      l_host_ack :
      assert (st_ta_ack == (fv_rd_s4 || fv_wr_s7) && (!fv_rd_s4 || !fv_we_s1) &&
          (!fv_wr_s7 || fv_we_s1));
    end
  end
`endif

  // Queue occupancy
  // The queues task proves these bounds, and the other tasks take them as given.
  wire fv_counts_max = wait_count <= 3'd4 && queue_count <= 3'd4 && wb_count <= 3'd4;
  wire fv_counts_ptr = wait_wr_ptr == wait_rd_ptr + wait_count[1:0] &&
      queue_wr_ptr == queue_rd_ptr + queue_count[1:0] && wb_wr_ptr == wb_rd_ptr + wb_count[1:0];

`ifdef FV_QUEUES

  always @(*) begin
    if (fv_live) begin
      a_counts_max : assert (fv_counts_max);
      a_counts_ptr : assert (fv_counts_ptr);
      a_wait_room : assert (!wait_push || wait_count < 3'd4 || wait_pop);
      a_wait_taken : assert (!wait_pop || wait_count != 3'd0);
      a_queue_room : assert (!queue_push || queue_count < 3'd4 || queue_pop);
      a_queue_taken : assert (!queue_pop || queue_count != 3'd0);
      a_wb_room : assert (!wb_push || wb_count < 3'd4 || wb_pop);
      a_wb_taken : assert (!wb_pop || wb_count != 3'd0);
    end
  end

`ifdef FV_COVER
  // Full queues, a used record queue, host requests among waiting rows and a long wait
  reg [7:0] fv_wait_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fv_wait_age <= 8'd0;
    else if (wait_count == 3'd0 || wait_pop) fv_wait_age <= 8'd0;
    else if (fv_wait_age != 8'hFF) fv_wait_age <= fv_wait_age + 8'd1;
  end

  always @(*) begin
    if (fv_live) begin
      c_wait_full : cover (wait_count == 3'd4);
      c_queue_used : cover (queue_count == 3'd1 && queue_push);
      c_wb_full : cover (wb_count == 3'd4);
      c_wait_long : cover (fv_wait_age == 8'd12);
      c_read_waits : cover (host_rd_s3 && wait_count != 3'd0);
      c_write_waits : cover (host_wr_go && wait_count != 3'd0);
    end
  end
`endif

`else

  always @(*) begin
    if (fv_live) assume (fv_counts_max && fv_counts_ptr);
  end

`endif

`ifdef FV_ORDER

  // Keys whose rows have not merged yet, in lookup order
  reg [3:0] fv_un_msg[0:KEY_DEPTH-1];
  reg fv_un_hit[0:KEY_DEPTH-1];
  reg [INSTR_AW-1:0] fv_un_idx[0:KEY_DEPTH-1];
  reg [2:0] fv_un_rd;
  reg [2:0] fv_un_wr;
  reg [3:0] fv_un_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_un_rd <= 3'd0;
      fv_un_wr <= 3'd0;
      fv_un_count <= 4'd0;
    end else begin
      if (lk_valid) begin
        fv_un_msg[fv_un_wr] <= lk_msg;
        fv_un_hit[fv_un_wr] <= lk_hit;
        fv_un_idx[fv_un_wr] <= lk_index;
        fv_un_wr <= fv_un_wr + 3'd1;
      end
      if (rec_go) fv_un_rd <= fv_un_rd + 3'd1;
      fv_un_count <= fv_un_count + {3'd0, lk_valid} - {3'd0, rec_go};
    end
  end

  // Records and verdicts that have not merged yet, in arrival order
  reg fv_it_verdict[0:EV_DEPTH-1];
  reg fv_it_pass[0:EV_DEPTH-1];
  reg fv_it_vbank[0:EV_DEPTH-1];
  reg [3:0] fv_it_msg[0:EV_DEPTH-1];
  reg [1:0] fv_it_kind[0:EV_DEPTH-1];
  reg fv_it_eval[0:EV_DEPTH-1];
  reg [5:0] fv_it_present[0:EV_DEPTH-1];
  reg [VALS_W-1:0] fv_it_vals[0:EV_DEPTH-1];
  reg [FEED_AW-1:0] fv_it_feed[0:EV_DEPTH-1];
  reg fv_it_bank[0:EV_DEPTH-1];
  reg fv_it_policy[0:EV_DEPTH-1];
  reg [1:0] fv_it_ts[0:EV_DEPTH-1];
  reg [2:0] fv_it_rd;
  reg [2:0] fv_it_wr;
  reg [3:0] fv_it_count;

  wire fv_it_push = fv_keyed_rec || ps_verdict_valid;
  wire fv_it_pop = rec_go || verdict_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_it_rd <= 3'd0;
      fv_it_wr <= 3'd0;
      fv_it_count <= 4'd0;
    end else begin
      if (fv_it_push) fv_it_wr <= fv_it_wr + 3'd1;
      if (fv_it_pop) fv_it_rd <= fv_it_rd + 3'd1;
      fv_it_count <= fv_it_count + {3'd0, fv_it_push} - {3'd0, fv_it_pop};
    end
  end

  always @(posedge clk) begin
    if (fv_it_push) begin
      fv_it_verdict[fv_it_wr] <= ps_verdict_valid;
      fv_it_pass[fv_it_wr] <= ps_verdict_pass;
      fv_it_vbank[fv_it_wr] <= ps_verdict_bank;
      fv_it_msg[fv_it_wr] <= ps_rec_msg;
      fv_it_kind[fv_it_wr] <= ps_rec_kind;
      fv_it_eval[fv_it_wr] <= ps_rec_eval;
      fv_it_present[fv_it_wr] <= ps_rec_present;
      fv_it_vals[fv_it_wr] <= fv_rec_vals;
      fv_it_feed[fv_it_wr] <= ps_rec_feed;
      fv_it_bank[fv_it_wr] <= ps_rec_bank;
      fv_it_policy[fv_it_wr] <= ps_rec_policy;
      fv_it_ts[fv_it_wr] <= {ps_rec_ts[63], ps_rec_ts[0]};
    end
  end

  // The item at the head is the arriving one when none waits
  wire fv_it_empty = fv_it_count == 4'd0;
  wire fv_head_verdict = fv_it_empty ? ps_verdict_valid : fv_it_verdict[fv_it_rd];
  wire fv_head_pass = fv_it_empty ? ps_verdict_pass : fv_it_pass[fv_it_rd];
  wire fv_head_vbank = fv_it_empty ? ps_verdict_bank : fv_it_vbank[fv_it_rd];
  wire [3:0] fv_head_msg = fv_it_empty ? ps_rec_msg : fv_it_msg[fv_it_rd];
  wire [1:0] fv_head_kind = fv_it_empty ? ps_rec_kind : fv_it_kind[fv_it_rd];
  wire fv_head_rec_eval = fv_it_empty ? ps_rec_eval : fv_it_eval[fv_it_rd];
  wire [5:0] fv_head_present = fv_it_empty ? ps_rec_present : fv_it_present[fv_it_rd];
  wire [VALS_W-1:0] fv_head_vals = fv_it_empty ? fv_rec_vals : fv_it_vals[fv_it_rd];
  wire [FEED_AW-1:0] fv_head_feed = fv_it_empty ? ps_rec_feed : fv_it_feed[fv_it_rd];
  wire fv_head_bank = fv_it_empty ? ps_rec_bank : fv_it_bank[fv_it_rd];
  wire fv_head_policy = fv_it_empty ? ps_rec_policy : fv_it_policy[fv_it_rd];
  wire [1:0] fv_head_ts = fv_it_empty ? {ps_rec_ts[63], ps_rec_ts[0]} : fv_it_ts[fv_it_rd];
  wire fv_head_hit = fv_un_hit[fv_un_rd];
  wire [INSTR_AW-1:0] fv_head_idx = fv_un_idx[fv_un_rd];
  wire fv_head_eval = fv_head_hit && fv_head_kind == AMB_REC_NORMAL && fv_head_rec_eval;

  // What the outputs must show in the next cycle
  reg fv_out_rec;
  reg fv_out_verdict;
  reg fv_out_pass;
  reg fv_out_vbank;
  reg [3:0] fv_out_msg;
  reg fv_out_hit;
  reg fv_out_eval;
  reg [INSTR_AW-1:0] fv_out_idx;
  reg [FEED_AW-1:0] fv_out_feed;
  reg fv_out_bank;
  reg fv_out_policy;
  reg [1:0] fv_out_ts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_out_rec <= 1'b0;
      fv_out_verdict <= 1'b0;
    end else begin
      fv_out_rec <= rec_go;
      fv_out_verdict <= verdict_go;
    end
  end

  always @(posedge clk) begin
    fv_out_pass <= fv_head_pass;
    fv_out_vbank <= fv_head_vbank;
    fv_out_msg <= fv_head_msg;
    fv_out_hit <= fv_head_hit;
    fv_out_eval <= fv_head_eval;
    fv_out_idx <= fv_head_idx;
    fv_out_feed <= fv_head_feed;
    fv_out_bank <= fv_head_bank;
    fv_out_policy <= fv_head_policy;
    fv_out_ts <= fv_head_ts;
  end

  // Record queue entries, unpacked
  wire [3:0] queue_msg[0:3];
  wire [1:0] queue_kind[0:3];
  wire queue_eval[0:3];
  wire [5:0] queue_present[0:3];
  wire [VALS_W-1:0] queue_vals[0:3];
  wire [FEED_AW-1:0] queue_feed[0:3];
  wire queue_rbank[0:3];
  wire queue_policy[0:3];
  wire [1:0] queue_ts[0:3];

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_queue
      wire [366+FEED_AW:0] rec = queue_rec[slot];
      assign queue_ts[slot] = {rec[63], rec[0]};
      assign queue_policy[slot] = rec[64];
      assign queue_rbank[slot] = rec[65];
      assign queue_feed[slot] = rec[66+:FEED_AW];
      assign queue_vals[slot] = {
        rec[97+FEED_AW],
        rec[66+FEED_AW],
        rec[161+FEED_AW],
        rec[98+FEED_AW],
        rec[193+FEED_AW],
        rec[162+FEED_AW],
        rec[257+FEED_AW],
        rec[194+FEED_AW],
        rec[289+FEED_AW],
        rec[258+FEED_AW],
        rec[353+FEED_AW],
        rec[290+FEED_AW]
      };
      assign queue_present[slot] = rec[354+FEED_AW+:6];
      assign queue_eval[slot] = rec[360+FEED_AW];
      assign queue_kind[slot] = rec[361+FEED_AW+:2];
      assign queue_msg[slot] = rec[363+FEED_AW+:4];
    end
  endgenerate

  // Lemmas that tie the unit's queues to the shadow queues
  // Waiting rows and the row being read are the keys not merged yet, records in the record
  // queue are the items not merged yet, and the waiting keys follow the queued records.
  reg [3:0] fv_queue_recs;
  reg [3:0] fv_recs_before;
  reg [7:0] fv_it_ok;
  reg [3:0] fv_wait_ok;
  reg [7:0] fv_key_ok;
  reg [2:0] fv_qpos;
  reg [2:0] fv_ipos;
  reg [2:0] fv_upos;
  integer item;

  always @(*) begin
    fv_queue_recs  = 4'd0;
    fv_recs_before = 4'd0;
    for (item = 0; item < EV_DEPTH; item = item + 1) begin
      fv_ipos = fv_it_rd + item[2:0];
      fv_qpos = {1'b0, queue_rd_ptr + item[1:0]};
      fv_upos = fv_un_rd + fv_recs_before[2:0];
      fv_it_ok[item] = item[3:0] >= fv_it_count ||
          (item < 4 && queue_verdict[fv_qpos[1:0]] == fv_it_verdict[fv_ipos] &&
           (fv_it_verdict[fv_ipos] ?
              (queue_pass[fv_qpos[1:0]] == fv_it_pass[fv_ipos] &&
               queue_bank[fv_qpos[1:0]] == fv_it_vbank[fv_ipos]) :
              ((fv_it_kind[fv_ipos] == AMB_REC_NORMAL || fv_it_kind[fv_ipos] == AMB_REC_ABANDON) &&
               queue_msg[fv_qpos[1:0]] == fv_it_msg[fv_ipos] &&
               queue_kind[fv_qpos[1:0]] == fv_it_kind[fv_ipos] &&
               queue_eval[fv_qpos[1:0]] == fv_it_eval[fv_ipos] &&
               queue_present[fv_qpos[1:0]] == fv_it_present[fv_ipos] &&
               queue_vals[fv_qpos[1:0]] == fv_it_vals[fv_ipos] &&
               queue_feed[fv_qpos[1:0]] == fv_it_feed[fv_ipos] &&
               queue_rbank[fv_qpos[1:0]] == fv_it_bank[fv_ipos] &&
               queue_policy[fv_qpos[1:0]] == fv_it_policy[fv_ipos] &&
               queue_ts[fv_qpos[1:0]] == fv_it_ts[fv_ipos] &&
               fv_un_msg[fv_upos] == fv_it_msg[fv_ipos] &&
               fv_recs_before < fv_un_count)));
      if (item[3:0] < fv_it_count && !fv_it_verdict[fv_ipos]) begin
        fv_recs_before = fv_recs_before + 4'd1;
      end
    end
    fv_queue_recs = fv_recs_before;
    for (item = 0; item < 4; item = item + 1) begin
      fv_upos = fv_un_rd + item[2:0];
      fv_wait_ok[item] = item[2:0] >= wait_count ||
          (wait_msg[wait_rd_ptr+item[1:0]] == fv_un_msg[fv_upos] &&
           wait_hit[wait_rd_ptr+item[1:0]] == fv_un_hit[fv_upos] &&
           wait_idx[wait_rd_ptr+item[1:0]] == fv_un_idx[fv_upos]);
    end
    for (item = 0; item < KEY_DEPTH; item = item + 1) begin
      fv_upos = fv_un_rd + fv_queue_recs[2:0] + item[2:0];
      fv_key_ok[item] = item[3:0] >= fv_key_count ||
          (fv_key_msg[fv_key_rd+item[2:0]] == fv_un_msg[fv_upos] &&
           fv_key_hit[fv_key_rd+item[2:0]] == fv_un_hit[fv_upos] &&
           fv_key_idx[fv_key_rd+item[2:0]] == fv_un_idx[fv_upos]);
    end
  end

  wire [2:0] fv_s3_pos = fv_un_rd + wait_count;

  always @(*) begin
    if (fv_live) begin
      // Merges and verdicts in arrival order, one step per cycle
      a_step_known : assert (!fv_it_pop || !fv_it_empty || fv_it_push);
      a_step_kind : assert (!fv_it_pop || verdict_go == fv_head_verdict);
      a_step_alone : assert (!(rec_go && verdict_go) && !(host_wr_go && fv_it_pop));
      a_step_room : assert (fv_it_count <= 4'd4 && fv_un_count <= 4'd6);

      // A record merges with the row of its own lookup and keeps its own fields
      a_pair_row :
      assert (!rec_go || (fv_un_count != 4'd0 && row_msg == fv_un_msg[fv_un_rd] &&
          rec_msg == fv_un_msg[fv_un_rd] && head_hit == fv_head_hit &&
          head_idx == fv_head_idx));
      a_pair_fields :
      assert (!rec_go ||
          (rec_msg == fv_head_msg && rec_kind == fv_head_kind && rec_eval == fv_head_rec_eval &&
           rec_present == fv_head_present && fv_s6_vals == fv_head_vals &&
           rec_feed == fv_head_feed && rec_bank == fv_head_bank &&
           rec_policy == fv_head_policy && {rec_ts[63], rec_ts[0]} == fv_head_ts));
      a_verdict_fields :
      assert (!verdict_go || (cand_pass == fv_head_pass && cand_bank == fv_head_vbank));

      // The rule engine sees every record and verdict once, in arrival order
      a_out_steps : assert (st_valid == fv_out_rec && st_verdict_valid == fv_out_verdict);
      a_out_record :
      assert (!st_valid ||
          (st_msg == fv_out_msg && st_hit == fv_out_hit && st_eval == fv_out_eval));
      a_out_context :
      assert (!(st_valid && st_hit) ||
          (st_index == fv_out_idx && st_feed == fv_out_feed && st_bank == fv_out_bank &&
           st_policy == fv_out_policy && {st_ts[63], st_ts[0]} == fv_out_ts));
      a_out_verdict :
      assert (!st_verdict_valid ||
          (st_verdict_pass == fv_out_pass && st_verdict_bank == fv_out_vbank));
      a_write_alone : assert (!fv_wr_done || (fv_wr_s7 && !(st_valid || st_verdict_valid)));

      // Lemmas
      l_items : assert (fv_it_count == {1'b0, queue_count} && &fv_it_ok);
      l_rows : assert (fv_un_count == {1'b0, wait_count} + {3'd0, lk_valid_s3} && &fv_wait_ok);
      l_row_read :
      assert (!lk_valid_s3 || (lk_msg_s3 == fv_un_msg[fv_s3_pos] &&
          lk_hit_s3 == fv_un_hit[fv_s3_pos] && rd_idx_s3 == fv_un_idx[fv_s3_pos]));
      l_keys : assert (fv_un_count == fv_queue_recs + fv_key_count && &fv_key_ok);
      l_host : assert (!host_rd_s3 || !lk_valid_s3);
      l_shadow_ptrs :
      assert (fv_it_wr == fv_it_rd + fv_it_count[2:0] && fv_un_wr == fv_un_rd + fv_un_count[2:0] &&
          fv_key_wr == fv_key_rd + fv_key_count[2:0] && fv_key_count <= KEYS_MAX[3:0]);
    end
  end

`endif

`ifdef FV_MODEL

  // Tracked row
  // The row index is taken from a free input in the first cycle and then held, so whatever
  // is proved for it holds for every row. A register that only holds its own value would be
  // dropped by opt_dff, which leaves a value that is free in every cycle.
  reg fv_armed = 1'b0;
  reg [INSTR_AW-1:0] fv_track;
  wire [INSTR_AW-1:0] fv_pick;

  always @(posedge clk) begin
    if (!fv_armed) fv_track <= fv_pick;
    fv_armed <= 1'b1;
  end

  // Specified state of the tracked row, stepped at the unit's merge stage in the unit's order
  reg [VIEW_W-1:0] fv_cmt;
  reg [VIEW_W-1:0] fv_spec;
  reg fv_dirty;

  wire fv_head_tracked = head_idx == fv_track;
  wire fv_host_tracked = fv_host_idx == fv_track;
  wire [VIEW_W-1:0] fv_host_view = fv_view(ta_wdata[COPY_W-1:0]);
  wire [VIEW_W-1:0] fv_base = fv_dirty ? fv_spec : fv_cmt;
  wire fv_apply_go = rec_go && head_hit && rec_kind == AMB_REC_NORMAL && fv_head_tracked;
  wire [VIEW_W-1:0] fv_merged = (rec_kind == AMB_REC_NORMAL) ? fv_apply(
      fv_base, rec_present, fv_s6_vals
  ) : fv_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_cmt   <= {VIEW_W{1'b0}};
      fv_spec  <= {VIEW_W{1'b0}};
      fv_dirty <= 1'b0;
    end else if (fv_apply_go) begin
      fv_spec  <= fv_merged;
      fv_dirty <= 1'b1;
    end else if (verdict_go) begin
      if (cand_pass && fv_dirty) fv_cmt <= fv_spec;
      fv_dirty <= 1'b0;
    end else if (host_wr_go && fv_host_tracked) begin
      fv_cmt <= fv_host_view;
      if (fv_dirty) fv_spec <= fv_host_view;
    end
  end

  // Values the next cycle must show
  reg fv_merged_tracked_s7;
  reg fv_read_tracked_s4;
  reg [VIEW_W-1:0] fv_merged_s7;
  reg [VIEW_W-1:0] fv_read_s4;

  always @(posedge clk) begin
    fv_merged_tracked_s7 <= fv_head_tracked;
    fv_read_tracked_s4 <= rd_idx_s3 == fv_track;
    fv_merged_s7 <= fv_merged;
    fv_read_s4 <= fv_cmt;
  end

  // Youngest copy of the tracked row: merge write, then write buffer, then RAM
  reg [581:0] fv_row_stored;
  reg [1:0] fv_wb_pos;
  integer wb_age;

  always @(*) begin
    fv_row_stored = ram_row[fv_track];
    for (wb_age = 0; wb_age < 4; wb_age = wb_age + 1) begin
      fv_wb_pos = wb_rd_ptr + wb_age[1:0];
      if (wb_age < wb_count && wb_idx[fv_wb_pos] == fv_track) begin
        fv_row_stored = wb_row[fv_wb_pos];
      end
    end
  end

  wire [581:0] fv_row_now = (last_valid && last_idx == fv_track) ? last_row : fv_row_stored;

  function automatic [2*VIEW_W-1:0] fv_row_view(input [581:0] full);
    fv_row_view = {fv_view(full[COPY_W+:COPY_W]), fv_view(full[0+:COPY_W])};
  endfunction

  wire fv_track_cmt = committed[fv_track];
  wire [COPY_W-1:0] fv_copy_cmt = fv_track_cmt ? fv_row_now[COPY_W+:COPY_W] : fv_row_now[0+:COPY_W];
  wire [COPY_W-1:0] fv_copy_spec = fv_track_cmt ? fv_row_now[0+:COPY_W] :
      fv_row_now[COPY_W+:COPY_W];

  reg [3:0] fv_wait_ok;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < 4; entry = entry + 1) begin
      fv_wait_ok[entry] = ({1'b0, entry[1:0] - wait_rd_ptr} >= wait_count) ||
          wait_idx[entry] != fv_track ||
          fv_row_view(wait_row[entry]) == fv_row_view(fv_row_stored);
    end
  end

  wire [3:0] fv_host_bits = {
    st_ta_rdata[AMB_TBL_DATA_W-1], st_ta_rdata[320], st_ta_rdata[300], st_ta_rdata[291]
  };

  // Properties of the model task
  // A task checks the properties in its group and takes the others as proved in the cycles
  // before, which every other task shows. Together they make one induction proof that
  // splits into parts the solver finishes quickly.
  localparam integer PROPS = 19;
`ifdef FV_GROUP
  localparam [PROPS-1:0] GROUP = `FV_GROUP;
`else
  localparam [PROPS-1:0] GROUP = {PROPS{1'b1}};
`endif

  wire [PROPS-1:0] fv_ok;

  // Every merge shows the specified state
  assign fv_ok[0] = !(rec_go && head_hit && fv_head_tracked) || fv_view(merged_copy) == fv_merged;
  assign fv_ok[1] = !(st_valid && st_hit && fv_merged_tracked_s7) ||
      {st_ask_valid, st_bid_valid, st_ask_qty[31], st_ask_qty[0], st_ask_px[63], st_ask_px[0],
       st_bid_qty[31], st_bid_qty[0], st_bid_px[63], st_bid_px[0]} ==
      {fv_merged_s7[13:12], fv_merged_s7[7:0]};

  // Every host read returns the committed state
  assign fv_ok[2] = !host_rd_s3 || (ta_st_req && !ta_we && rd_idx_s3 == fv_host_idx);
  assign fv_ok[3] = !(host_rd_s3 && rd_idx_s3 == fv_track) || fv_view(host_rd_copy_s3) == fv_cmt;
  assign fv_ok[4] = !(fv_rd_done && fv_read_tracked_s4) || (fv_rd_s4 && fv_view(
      st_ta_rdata[COPY_W-1:0]
  ) == fv_read_s4);
  assign fv_ok[5] = !fv_rd_done || fv_host_bits == 4'd0;
  assign fv_ok[6] = !host_wr_go || (ta_st_req && ta_we);

  // The row holds the committed state, and the frame's updates when dirty
  assign fv_ok[7] = !st_init_done || fv_view(fv_copy_cmt) == fv_cmt;
  assign fv_ok[8] = dirty[fv_track] == fv_dirty;
  assign fv_ok[9] = !st_init_done || !fv_dirty || fv_view(fv_copy_spec) == fv_spec;

  // Waiting copies and a copy being read are as current as the stored row
  assign fv_ok[10] = &fv_wait_ok;
  assign fv_ok[11] = !((lk_valid_s3 || host_rd_s3) && rd_idx_s3 == fv_track) || fv_row_view(
      ram_rdata_s3
  ) == fv_row_view(
      ram_row[fv_track]
  );

  // Nothing moves before the sweep ends
  assign fv_ok[12] = st_init_done || fv_track >= sweep_addr || fv_row_view(
      ram_row[fv_track]
  ) == {(2 * VIEW_W) {1'b0}};
  assign fv_ok[13] = st_init_done ||
      (wait_count == 3'd0 && queue_count == 3'd0 && wb_count == 3'd0 && !last_valid &&
       !lk_valid_s3 && !host_rd_s3 && !host_busy && !st_ta_ack && !fv_track_cmt &&
       fv_key_count == 4'd0 && fv_cmt == {VIEW_W{1'b0}} && !fv_dirty);

  // One host request at a time, held until its ack
  assign fv_ok[14] = !(st_ta_ack || host_rd_s3) || host_busy;
  assign fv_ok[15] = !(host_rd_s3 && st_ta_ack) && !(fv_rd_s4 && fv_wr_s7);
  assign fv_ok[16] = !host_busy || (fv_req_s1 && !fv_ack_s1);
  assign fv_ok[17] = !host_rd_s3 || (!fv_we_s1 && fv_index_s1[INSTR_AW-1:0] == rd_idx_s3);
  assign fv_ok[18] = st_ta_ack == (fv_rd_s4 || fv_wr_s7) && (!fv_rd_s4 || !fv_we_s1) &&
      (!fv_wr_s7 || fv_we_s1);

  reg [PROPS-1:0] fv_ok_s1;

  always @(posedge clk) fv_ok_s1 <= fv_ok | {PROPS{!fv_live}};

  always @(*) begin
    if (fv_live) begin
      if (GROUP[0]) a_merge_state : assert (fv_ok[0]);
      if (GROUP[1]) a_merge_out : assert (fv_ok[1]);
      if (GROUP[2]) a_read_index : assert (fv_ok[2]);
      if (GROUP[3]) a_read_state : assert (fv_ok[3]);
      if (GROUP[4]) a_read_out : assert (fv_ok[4]);
      if (GROUP[5]) a_read_clean : assert (fv_ok[5]);
      if (GROUP[6]) a_write_index : assert (fv_ok[6]);
      if (GROUP[7]) a_row_committed : assert (fv_ok[7]);
      if (GROUP[8]) a_row_dirty : assert (fv_ok[8]);
      if (GROUP[9]) a_row_spec : assert (fv_ok[9]);
      if (GROUP[10]) a_row_waiting : assert (fv_ok[10]);
      if (GROUP[11]) a_row_reading : assert (fv_ok[11]);
      if (GROUP[12]) a_sweep_row : assert (fv_ok[12]);
      if (GROUP[13]) a_sweep_idle : assert (fv_ok[13]);
      if (GROUP[14]) l_host_busy : assert (fv_ok[14]);
      if (GROUP[15]) l_host_one : assert (fv_ok[15]);
      if (GROUP[16]) l_host_held : assert (fv_ok[16]);
      if (GROUP[17]) l_host_read : assert (fv_ok[17]);
      if (GROUP[18]) l_host_ack : assert (fv_ok[18]);
      assume (&(fv_ok_s1 | GROUP));
    end
  end

`endif

endmodule

bind amb_instr_state amb_instr_state_fv #(
    .FEED_AW (FEED_AW),
    .INSTR_AW(INSTR_AW)
) u_instr_state_fv (
    .clk(clk),
    .rst_n(rst_n),
    .lk_valid(lk_valid),
    .lk_msg(lk_msg),
    .lk_hit(lk_hit),
    .lk_index(lk_index),
    .ps_rec_valid(ps_rec_valid),
    .ps_rec_msg(ps_rec_msg),
    .ps_rec_kind(ps_rec_kind),
    .ps_rec_eval(ps_rec_eval),
    .ps_rec_present(ps_rec_present),
    .ps_rec_bid_px(ps_rec_bid_px),
    .ps_rec_bid_qty(ps_rec_bid_qty),
    .ps_rec_ask_px(ps_rec_ask_px),
    .ps_rec_ask_qty(ps_rec_ask_qty),
    .ps_rec_trade_px(ps_rec_trade_px),
    .ps_rec_trade_qty(ps_rec_trade_qty),
    .ps_rec_feed(ps_rec_feed),
    .ps_rec_bank(ps_rec_bank),
    .ps_rec_policy(ps_rec_policy),
    .ps_rec_ts(ps_rec_ts),
    .ps_verdict_valid(ps_verdict_valid),
    .ps_verdict_pass(ps_verdict_pass),
    .ps_verdict_bank(ps_verdict_bank),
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
    .wait_push(st_wait_push),
    .wait_pop(st_wait_pop),
    .wait_count(st_wait_count),
    .queue_push(st_queue_push),
    .queue_pop(st_queue_pop),
    .queue_count(st_queue_count),
    .wb_push(st_wb_push),
    .wb_pop(st_wb_pop),
    .wb_count(st_wb_count),
    .rec_go(st_rec_go_s6),
    .verdict_go(st_verdict_go_s6),
    .host_wr_go(st_host_wr_go_s6),
    .host_rd_s3(st_host_rd_s3),
    .host_busy(st_host_busy),
    .lk_valid_s3(st_lk_valid_s3),
    .rd_idx_s3(st_rd_idx_s3),
    .ram_rdata_s3(st_ram_rdata_s3),
    .host_rd_copy_s3(st_host_rd_copy_s3),
    .rec_msg(st_rec_msg_s6),
    .rec_kind(st_rec_kind_s6),
    .rec_eval(st_rec_eval_s6),
    .rec_present(st_rec_present_s6),
    .rec_bid_px(st_rec_bid_px_s6),
    .rec_bid_qty(st_rec_bid_qty_s6),
    .rec_ask_px(st_rec_ask_px_s6),
    .rec_ask_qty(st_rec_ask_qty_s6),
    .rec_trade_px(st_rec_trade_px_s6),
    .rec_trade_qty(st_rec_trade_qty_s6),
    .rec_feed(st_rec_feed_s6),
    .rec_bank(st_rec_bank_s6),
    .rec_policy(st_rec_policy_s6),
    .rec_ts(st_rec_ts_s6),
    .cand_pass(st_cand_pass_s6),
    .cand_bank(st_cand_bank_s6),
    .row_msg(st_wait_msg[st_wait_rd_ptr]),
    .head_hit(st_head_hit_s6),
    .head_idx(st_head_idx_s6),
    .merged_copy(st_new_s6),
    .committed(st_committed),
    .dirty(st_dirty),
    .sweep_addr(st_sweep_addr),
    .last_valid(st_last_valid_s7),
    .last_idx(st_last_idx_s7),
    .last_row(st_last_row_s7),
    .wb_rd_ptr(st_wb_rd_ptr),
    .wb_row(st_wb_row),
    .wb_idx(st_wb_idx),
    .wait_msg(st_wait_msg),
    .wait_hit(st_wait_hit),
    .lk_msg_s3(st_lk_msg_s3),
    .lk_hit_s3(st_lk_hit_s3),
    .queue_rec(st_queue_rec),
    .queue_verdict(st_queue_verdict),
    .queue_pass(st_queue_pass),
    .queue_bank(st_queue_bank),
    .wait_rd_ptr(st_wait_rd_ptr),
    .wait_wr_ptr(st_wait_wr_ptr),
    .queue_rd_ptr(st_queue_rd_ptr),
    .queue_wr_ptr(st_queue_wr_ptr),
    .wb_wr_ptr(st_wb_wr_ptr),
    .wait_row(st_wait_row),
    .wait_idx(st_wait_idx),
    .ram_row(u_state_ram.g_flop.mem)
);

`ifdef FV_RULES

// Instrument state and the rule engine, wired as in amb_t2t, so that the rule FIFO sees the
// lookups and merges that the state harness allows
module amb_instr_state_fv_pair #(
    parameter integer FEED_AW  = 2,
    parameter integer INSTR_AW = 2,
    parameter integer TMPL_AW  = 2
) (
    input wire clk,
    input wire rst_n,
    input wire lk_valid,
    input wire [3:0] lk_msg,
    input wire lk_hit,
    input wire [INSTR_AW-1:0] lk_index,
    input wire lk_bank,
    input wire ps_rec_valid,
    input wire [3:0] ps_rec_msg,
    input wire [1:0] ps_rec_kind,
    input wire ps_rec_eval,
    input wire [5:0] ps_rec_present,
    input wire [63:0] ps_rec_bid_px,
    input wire [31:0] ps_rec_bid_qty,
    input wire [63:0] ps_rec_ask_px,
    input wire [31:0] ps_rec_ask_qty,
    input wire [63:0] ps_rec_trade_px,
    input wire [31:0] ps_rec_trade_qty,
    input wire [FEED_AW-1:0] ps_rec_feed,
    input wire ps_rec_bank,
    input wire ps_rec_policy,
    input wire [63:0] ps_rec_ts,
    input wire ps_verdict_valid,
    input wire ps_verdict_pass,
    input wire ps_verdict_bank,
    input wire ta_st_req,
    input wire ta_re_req,
    input wire ta_we,
    input wire ta_bank,
    input wire [12:0] ta_index,
    input wire [511:0] ta_wdata
);

  wire st_valid;
  wire [3:0] st_msg;
  wire st_hit;
  wire st_eval;
  wire [INSTR_AW-1:0] st_index;
  wire [63:0] st_bid_px;
  wire [31:0] st_bid_qty;
  wire st_bid_valid;
  wire [63:0] st_ask_px;
  wire [31:0] st_ask_qty;
  wire st_ask_valid;
  wire [FEED_AW-1:0] st_feed;
  wire st_bank;
  wire st_policy;
  wire [63:0] st_ts;
  wire st_verdict_valid;
  wire st_verdict_pass;
  wire st_verdict_bank;
  wire st_init_done;
  wire st_ta_ack;
  wire [511:0] st_ta_rdata;

  amb_instr_state #(
      .FEED_AW (FEED_AW),
      .INSTR_AW(INSTR_AW)
  ) u_instr_state (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_msg(lk_msg),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
      .ps_rec_valid(ps_rec_valid),
      .ps_rec_msg(ps_rec_msg),
      .ps_rec_kind(ps_rec_kind),
      .ps_rec_eval(ps_rec_eval),
      .ps_rec_present(ps_rec_present),
      .ps_rec_bid_px(ps_rec_bid_px),
      .ps_rec_bid_qty(ps_rec_bid_qty),
      .ps_rec_ask_px(ps_rec_ask_px),
      .ps_rec_ask_qty(ps_rec_ask_qty),
      .ps_rec_trade_px(ps_rec_trade_px),
      .ps_rec_trade_qty(ps_rec_trade_qty),
      .ps_rec_feed(ps_rec_feed),
      .ps_rec_bank(ps_rec_bank),
      .ps_rec_policy(ps_rec_policy),
      .ps_rec_ts(ps_rec_ts),
      .ps_verdict_valid(ps_verdict_valid),
      .ps_verdict_pass(ps_verdict_pass),
      .ps_verdict_bank(ps_verdict_bank),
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
      .st_ta_rdata(st_ta_rdata)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire re_fire_valid;
  wire re_fire_sell;
  wire [TMPL_AW-1:0] re_fire_tmpl;
  wire re_fire_bank;
  wire [63:0] re_fire_price;
  wire [31:0] re_fire_qty;
  wire re_fire_policy;
  wire [63:0] re_fire_ts;
  wire re_verdict_valid;
  wire re_verdict_pass;
  wire re_verdict_bank;
  wire re_init_done;
  wire re_ta_ack;
  wire [511:0] re_ta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_rule_engine #(
      .FEED_AW (FEED_AW),
      .INSTR_AW(INSTR_AW),
      .TMPL_AW (TMPL_AW)
  ) u_rule_engine (
      .clk(clk),
      .rst_n(rst_n),
      .lk_valid(lk_valid),
      .lk_hit(lk_hit),
      .lk_index(lk_index),
      .lk_bank(lk_bank),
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
      .re_fire_valid(re_fire_valid),
      .re_fire_sell(re_fire_sell),
      .re_fire_tmpl(re_fire_tmpl),
      .re_fire_bank(re_fire_bank),
      .re_fire_price(re_fire_price),
      .re_fire_qty(re_fire_qty),
      .re_fire_policy(re_fire_policy),
      .re_fire_ts(re_fire_ts),
      .re_verdict_valid(re_verdict_valid),
      .re_verdict_pass(re_verdict_pass),
      .re_verdict_bank(re_verdict_bank),
      .re_init_done(re_init_done),
      .ta_re_req(ta_re_req),
      .ta_we(ta_we),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .re_ta_ack(re_ta_ack),
      .re_ta_rdata(re_ta_rdata)
  );

endmodule

// Rule FIFO bounds
module amb_rule_engine_fv (
    input wire clk,
    input wire rst_n,
    input wire re_init_active,
    input wire lk_valid,
    input wire fifo_push,
    input wire fifo_pop,
    input wire [3:0] fifo_count,
    input wire [2:0] fifo_rd_ptr,
    input wire [2:0] fifo_wr_ptr
);

  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  wire fv_live = fv_started && rst_n;

  always @(*) begin
    if (fv_live) begin
      a_fifo_max : assert (fifo_count <= 4'd8);
      a_fifo_ptr : assert (fifo_wr_ptr == fifo_rd_ptr + fifo_count[2:0]);
      a_fifo_room : assert (!fifo_push || fifo_count < 4'd8 || fifo_pop);
      a_fifo_taken : assert (!fifo_pop || fifo_count != 4'd0);
      a_rules_swept : assert (!lk_valid || !re_init_active);
    end
  end

endmodule

bind amb_rule_engine amb_rule_engine_fv u_rule_engine_fv (
    .clk(clk),
    .rst_n(rst_n),
    .re_init_active(re_init_active),
    .lk_valid(lk_valid),
    .fifo_push(re_fifo_push),
    .fifo_pop(re_fifo_pop),
    .fifo_count(re_fifo_count),
    .fifo_rd_ptr(re_fifo_rd_ptr),
    .fifo_wr_ptr(re_fifo_wr_ptr)
);

`endif
