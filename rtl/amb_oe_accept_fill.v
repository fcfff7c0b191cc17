// TX buffer writer and reader of the accept unit.
// Payload words of the message port fill a row in flops, and whole rows are written in the
// write cycles of the phase flop. The read cycles serve the transmitter, which gets a row
// still in flops from the flops. The payload sum and the deadline are kept as words arrive.
// A message ended early by the next first beat has its remaining rows zeroed by a pad
// engine, and host messages are copied from the staging buffer, both in write cycles that
// the message port leaves free.
module amb_oe_accept_fill (
    clk,
    rst_n,
    pw_valid,
    pw_data,
    fs_first,
    fs_start,
    fs_desc,
    fs_row,
    fs_mask,
    fs_len,
    fs_cut,
    fs_sum,
    fh_start,
    fh_desc,
    fh_row,
    fh_mask,
    fh_len,
    acc_hmsg_rd_en,
    acc_hmsg_rd_addr,
    or_hmsg_rdata,
    fh_busy,
    fh_copied,
    otx_txb_rd,
    otx_txb_row,
    acc_txb_rvalid,
    acc_txb_rdata,
    dlt_valid,
    dlt_desc,
    dsb_valid,
    dsb_desc,
    ddn_valid,
    ddn_desc,
    sw_valid,
    sw_desc,
    sw_sum,
    pq_count,
    pad_count,
    pq_overflow,
    pad_overflow
);

  `include "amb_oe_defs.vh"

  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer ROW_AW = AMB_OE_TXB_AW;
  localparam integer LEN_W = AMB_OE_LEN_W;
  localparam integer WORDS_W = LEN_W - 2;
  localparam integer ROWS_W = LEN_W - 3;
  localparam integer HMSG_AW = AMB_OE_HMSG_AW;
  localparam integer DATA_W = AMB_OE_DATA_W;
  localparam integer ROW_W = AMB_OE_ROW_W;
  localparam integer SUM_W = AMB_OE_SUM_W;
  localparam integer PQ_DEPTH = 4;
  localparam integer PAD_DEPTH = 4;
  localparam integer PAD_W = AW + ROW_AW + ROW_AW + ROWS_W;
  localparam [4:0] LATE_LAG = 5'd9;

  input wire clk;
  input wire rst_n;

  // Payload beats, registered
  input wire pw_valid;
  input wire [DATA_W-1:0] pw_data;

  // First beat in the admission cycle, and the admitted source message
  input wire fs_first;
  input wire fs_start;
  input wire [AW-1:0] fs_desc;
  input wire [ROW_AW-1:0] fs_row;
  input wire [ROW_AW-1:0] fs_mask;
  input wire [LEN_W-1:0] fs_len;
  input wire fs_cut;
  input wire [SUM_W-1:0] fs_sum;

  // Admitted host message and the staging buffer. The copy compares the staging address
  // with the message's word count, so AMB_OE_HMSG_AW must equal AMB_OE_LEN_W - 2.
  input wire fh_start;
  input wire [AW-1:0] fh_desc;
  input wire [ROW_AW-1:0] fh_row;
  input wire [ROW_AW-1:0] fh_mask;
  input wire [LEN_W-1:0] fh_len;
  output reg acc_hmsg_rd_en;
  output reg [HMSG_AW-1:0] acc_hmsg_rd_addr;
  input wire [DATA_W-1:0] or_hmsg_rdata;
  output wire fh_busy;
  output wire fh_copied;

  // Transmitter reads
  input wire otx_txb_rd;
  input wire [ROW_AW-1:0] otx_txb_row;
  output reg acc_txb_rvalid;
  output reg [ROW_W-1:0] acc_txb_rdata;

  // Descriptor events
  output wire dlt_valid;
  output wire [AW-1:0] dlt_desc;
  output wire dsb_valid;
  output wire [AW-1:0] dsb_desc;
  output wire ddn_valid;
  output wire [AW-1:0] ddn_desc;
  output wire sw_valid;
  output wire [AW-1:0] sw_desc;
  output wire [SUM_W-1:0] sw_sum;

  // For the checker
  output wire [2:0] pq_count;
  output wire [2:0] pad_count;
  output wire pq_overflow;
  output wire pad_overflow;

  function [ROW_AW-1:0] next_row;
    input [ROW_AW-1:0] row;
    input [ROW_AW-1:0] mask;
    begin
      next_row = (row & ~mask) | ((row + 1'b1) & mask);
    end
  endfunction

  // Bytes past the length are zero
  function [31:0] last_word;
    input [31:0] data;
    input [1:0] bytes;
    begin
      case (bytes)
        2'd1: last_word = {24'd0, data[7:0]};
        2'd2: last_word = {16'd0, data[15:0]};
        2'd3: last_word = {8'd0, data[23:0]};
        default: last_word = data;
      endcase
    end
  endfunction

  // Two big-endian 16-bit words of one beat
  function [16:0] word_sum;
    input [31:0] data;
    begin
      word_sum = {1'b0, data[7:0], data[15:8]} + {1'b0, data[23:16], data[31:24]};
    end
  endfunction

  function [15:0] fold;
    input [25:0] acc;
    reg [16:0] once;
    begin
      once = {1'b0, acc[15:0]} + {7'd0, acc[25:16]};
      fold = once[15:0] + {15'd0, once[16]};
    end
  endfunction

  // Phase: 1 in a write cycle
  reg phase_q;

  // TX buffer port
  reg ram_en;
  reg ram_we;
  reg [ROW_AW-1:0] ram_addr;
  reg [ROW_W-1:0] ram_wdata;
  wire [ROW_W-1:0] ram_rdata;

  amb_ram_sp #(
      .WIDTH(AMB_OE_ROW_W),
      .DEPTH(AMB_OE_TXB_ROWS),
      .AW(AMB_OE_TXB_AW)
  ) u_txb (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // Source message context
  reg sc_act_q;
  reg [AW-1:0] sc_desc_q;
  reg [ROW_AW-1:0] sc_row_q;
  reg [ROW_AW-1:0] sc_mask_q;
  reg [WORDS_W-1:0] sc_left_q;
  reg [ROWS_W-1:0] sc_rows_q;
  reg [1:0] sc_bytes_q;
  reg sc_half_q;
  reg [31:0] sc_fill_q;
  reg [25:0] sc_acc_q;
  reg sc_cut_q;
  reg [SUM_W-1:0] sc_sum_q;
  reg [4:0] sc_lag_q;
  reg sc_late_q;

  wire sc_word = pw_valid && sc_act_q;
  wire sc_last = sc_left_q == {{(WORDS_W - 1) {1'b0}}, 1'b1};
  wire [31:0] sc_data = sc_last ? last_word(pw_data, sc_bytes_q) : pw_data;
  wire [25:0] sc_acc_d = sc_acc_q + {9'd0, word_sum(sc_data)};
  wire sc_row_done = sc_word && (sc_half_q || sc_last);
  wire [63:0] sc_row_data = sc_half_q ? {sc_data, sc_fill_q} : {32'd0, sc_data};
  wire sc_early = fs_first && sc_act_q;
  wire sc_flush = sc_early && sc_half_q;
  wire [ROWS_W-1:0] sc_pad_rows = sc_rows_q - {{(ROWS_W - 1) {1'b0}}, sc_flush};
  wire [ROW_AW-1:0] sc_pad_row = sc_flush ? next_row(sc_row_q, sc_mask_q) : sc_row_q;
  wire sc_deadline = sc_act_q && sc_cut_q && !sc_late_q &&
      (sc_word ? sc_lag_q > LATE_LAG : sc_lag_q >= LATE_LAG);

  assign dlt_valid = sc_deadline || sc_early;
  assign dlt_desc  = sc_desc_q;

  // Sum stage after the last word or an early end
  reg fin_valid_q;
  reg [AW-1:0] fin_desc_q;
  reg [25:0] fin_acc_q;
  reg fin_cut_q;
  reg [SUM_W-1:0] fin_sum_q;
  reg fin_wait_q;

  wire [15:0] fin_fold = fold(fin_acc_q);
  wire fin_zero = fin_fold == 16'h0000 || fin_fold == 16'hFFFF;
  wire sup_zero = fin_sum_q == 16'h0000 || fin_sum_q == 16'hFFFF;
  wire fin_bad = fin_cut_q && fin_fold != fin_sum_q && !(fin_zero && sup_zero);
  wire fin_done = fin_valid_q && !fin_wait_q;

  // Port rows waiting for a write cycle, oldest in entry 0
  reg [2:0] pq_count_q;
  reg [ROW_AW-1:0] pq_row_q[0:PQ_DEPTH-1];
  reg [63:0] pq_data_q[0:PQ_DEPTH-1];

  wire pq_push = sc_row_done || sc_flush;
  wire [63:0] pq_push_data = sc_flush ? {32'd0, sc_fill_q} : sc_row_data;
  wire pq_pop = phase_q && pq_count_q != 3'd0;
  wire [2:0] pq_at = pq_count_q - {2'd0, pq_pop};
  assign pq_overflow = pq_push && pq_at == PQ_DEPTH[2:0];
  assign pq_count = pq_count_q;

  // Pad jobs: descriptor, first row, mask, rows
  reg pd_act_q;
  reg [AW-1:0] pd_desc_q;
  reg [ROW_AW-1:0] pd_row_q;
  reg [ROW_AW-1:0] pd_mask_q;
  reg [ROWS_W-1:0] pd_rows_q;
  wire pad_push = sc_early && sc_pad_rows != {ROWS_W{1'b0}};
  wire [PAD_W-1:0] pad_head;
  wire pad_empty;
  wire pad_full;
  wire [2:0] pad_fifo_count;
  wire pd_load = !pd_act_q && !pad_empty;
  wire pd_write = phase_q && !pq_pop && pd_act_q && pd_rows_q != {ROWS_W{1'b0}};
  wire pd_done_req = pd_act_q && pd_rows_q == {ROWS_W{1'b0}};
  wire pd_done = pd_done_req && !fin_done;
  assign pad_count = pad_fifo_count;
  assign pad_overflow = pad_push && pad_full;

  amb_fifo #(
      .WIDTH(PAD_W),
      .DEPTH(PAD_DEPTH),
      .AW(2)
  ) u_pad (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(pad_push && !pad_full),
      .fifo_wdata({sc_desc_q, sc_pad_row, sc_mask_q, sc_pad_rows}),
      .fifo_pop(pd_load),
      .fifo_rdata(pad_head),
      .fifo_empty(pad_empty),
      .fifo_full(pad_full),
      .fifo_count(pad_fifo_count)
  );

  // Host copy
  reg hc_act_q;
  reg [AW-1:0] hc_desc_q;
  reg [ROW_AW-1:0] hc_row_q;
  reg [ROW_AW-1:0] hc_mask_q;
  reg [WORDS_W-1:0] hc_words_q;
  reg [WORDS_W-1:0] hc_left_q;
  reg [1:0] hc_bytes_q;
  reg hc_half_q;
  reg [31:0] hc_fill_q;
  reg [25:0] hc_acc_q;
  reg hc_data_q;
  reg hp_valid_q;
  reg [ROW_AW-1:0] hp_row_q;
  reg [ROW_W-1:0] hp_data_q;

  wire hc_last = hc_left_q == {{(WORDS_W - 1) {1'b0}}, 1'b1};
  wire [31:0] hc_data = hc_last ? last_word(or_hmsg_rdata, hc_bytes_q) : or_hmsg_rdata;
  wire hc_row_done = hc_data_q && (hc_half_q || hc_last);
  wire hc_read = hc_act_q && acc_hmsg_rd_addr != hc_words_q && !hp_valid_q &&
      !acc_hmsg_rd_en && !hc_data_q;
  wire hp_write = phase_q && !pq_pop && !pd_write && hp_valid_q;
  wire hc_finish = hc_act_q && hc_left_q == {WORDS_W{1'b0}} && !hp_valid_q && !hc_data_q;
  wire hc_grant = hc_finish && !fin_valid_q && !pd_done_req;
  assign fh_busy = hc_act_q;
  assign fh_copied = hc_grant;

  // Events
  assign dsb_valid = fin_valid_q && fin_bad;
  assign dsb_desc = fin_desc_q;
  assign ddn_valid = fin_done || pd_done || hc_grant;
  assign ddn_desc = fin_done ? fin_desc_q : pd_done ? pd_desc_q : hc_desc_q;
  assign sw_valid = fin_valid_q || hc_grant;
  assign sw_desc = fin_valid_q ? fin_desc_q : hc_desc_q;
  assign sw_sum = fin_valid_q ? fin_fold : fold(hc_acc_q);

  // Transmitter read, in the next read cycle
  reg rq_valid_q;
  reg [ROW_AW-1:0] rq_row_q;
  wire rd_issue = !phase_q && (rq_valid_q || otx_txb_rd);
  wire [ROW_AW-1:0] rd_row = rq_valid_q ? rq_row_q : otx_txb_row;

  // Rows still in flops, the newest copy last
  reg bp_hit;
  reg [63:0] bp_data;
  integer k;
  always @(*) begin
    bp_hit  = 1'b0;
    bp_data = 64'd0;
    if (hp_valid_q && hp_row_q == rd_row) begin
      bp_hit  = 1'b1;
      bp_data = hp_data_q;
    end
    if (hc_act_q && hc_half_q && hc_row_q == rd_row) begin
      bp_hit  = 1'b1;
      bp_data = {32'd0, hc_fill_q};
    end
    for (k = 0; k < PQ_DEPTH; k = k + 1) begin
      if (k < pq_count_q && pq_row_q[k] == rd_row) begin
        bp_hit  = 1'b1;
        bp_data = pq_data_q[k];
      end
    end
    if (sc_act_q && sc_row_q == rd_row && (sc_half_q || sc_word)) begin
      bp_hit  = 1'b1;
      bp_data = sc_word ? sc_row_data : {32'd0, sc_fill_q};
    end
  end

  reg rd_data_q;
  reg bp_hit_q;
  reg [63:0] bp_data_q;

  // RAM port
  always @(*) begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = rd_row;
    ram_wdata = 64'd0;
    if (rd_issue) begin
      ram_en = 1'b1;
    end else if (pq_pop) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = pq_row_q[0];
      ram_wdata = pq_data_q[0];
    end else if (pd_write) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = pd_row_q;
    end else if (hp_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = hp_row_q;
      ram_wdata = hp_data_q;
    end
  end

  // Phase, read port and output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      rq_valid_q <= 1'b0;
      rq_row_q <= {ROW_AW{1'b0}};
      rd_data_q <= 1'b0;
      bp_hit_q <= 1'b0;
      bp_data_q <= 64'd0;
      acc_txb_rvalid <= 1'b0;
      acc_txb_rdata <= 64'd0;
    end else begin
      phase_q <= !phase_q;
      rq_valid_q <= phase_q && otx_txb_rd;
      if (phase_q && otx_txb_rd) begin
        rq_row_q <= otx_txb_row;
      end
      rd_data_q <= rd_issue;
      if (rd_issue) begin
        bp_hit_q  <= bp_hit;
        bp_data_q <= bp_data;
      end
      acc_txb_rvalid <= rd_data_q;
      if (rd_data_q) begin
        acc_txb_rdata <= bp_hit_q ? bp_data_q : ram_rdata;
      end
    end
  end

  // Source context, sum stage and port row queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_act_q <= 1'b0;
      sc_desc_q <= {AW{1'b0}};
      sc_row_q <= {ROW_AW{1'b0}};
      sc_mask_q <= {ROW_AW{1'b0}};
      sc_left_q <= {WORDS_W{1'b0}};
      sc_rows_q <= {ROWS_W{1'b0}};
      sc_bytes_q <= 2'd0;
      sc_half_q <= 1'b0;
      sc_fill_q <= 32'd0;
      sc_acc_q <= 26'd0;
      sc_cut_q <= 1'b0;
      sc_sum_q <= {SUM_W{1'b0}};
      sc_lag_q <= 5'd0;
      sc_late_q <= 1'b0;
      fin_valid_q <= 1'b0;
      fin_desc_q <= {AW{1'b0}};
      fin_acc_q <= 26'd0;
      fin_cut_q <= 1'b0;
      fin_sum_q <= {SUM_W{1'b0}};
      fin_wait_q <= 1'b0;
      pq_count_q <= 3'd0;
      for (k = 0; k < PQ_DEPTH; k = k + 1) begin
        pq_row_q[k]  <= {ROW_AW{1'b0}};
        pq_data_q[k] <= 64'd0;
      end
    end else begin
      // Deadline count: cycles since the first beat less the words taken
      if (sc_act_q) begin
        if (!sc_word && sc_lag_q != 5'd31) begin
          sc_lag_q <= sc_lag_q + 5'd1;
        end
        if (sc_deadline) begin
          sc_late_q <= 1'b1;
        end
      end

      // Words
      fin_valid_q <= 1'b0;
      if (sc_word) begin
        sc_acc_q  <= sc_acc_d;
        sc_left_q <= sc_left_q - 1'b1;
        if (sc_row_done) begin
          sc_half_q <= 1'b0;
          sc_row_q  <= next_row(sc_row_q, sc_mask_q);
          sc_rows_q <= sc_rows_q - 1'b1;
        end else begin
          sc_half_q <= 1'b1;
          sc_fill_q <= sc_data;
        end
        if (sc_last) begin
          sc_act_q <= 1'b0;
          fin_valid_q <= 1'b1;
          fin_desc_q <= sc_desc_q;
          fin_acc_q <= sc_acc_d;
          fin_cut_q <= sc_cut_q;
          fin_sum_q <= sc_sum_q;
          fin_wait_q <= 1'b0;
        end
      end

      // Early end: flush the partial row and leave the rest to the pad engine
      if (sc_early) begin
        sc_act_q <= 1'b0;
        fin_valid_q <= 1'b1;
        fin_desc_q <= sc_desc_q;
        fin_acc_q <= sc_acc_q;
        fin_cut_q <= sc_cut_q;
        fin_sum_q <= sc_sum_q;
        fin_wait_q <= sc_pad_rows != {ROWS_W{1'b0}};
      end

      // Next message
      if (fs_start) begin
        sc_act_q   <= 1'b1;
        sc_desc_q  <= fs_desc;
        sc_row_q   <= fs_row;
        sc_mask_q  <= fs_mask;
        sc_left_q  <= fs_len[LEN_W-1:2] + {{(WORDS_W - 1) {1'b0}}, fs_len[1:0] != 2'd0};
        sc_rows_q  <= fs_len[LEN_W-1:3] + {{(ROWS_W - 1) {1'b0}}, fs_len[2:0] != 3'd0};
        sc_bytes_q <= fs_len[1:0];
        sc_half_q  <= 1'b0;
        sc_acc_q   <= 26'd0;
        sc_cut_q   <= fs_cut;
        sc_sum_q   <= fs_sum;
        sc_lag_q   <= 5'd1;
        sc_late_q  <= 1'b0;
      end

      // Row queue
      pq_count_q <= pq_at + {2'd0, pq_push && !pq_overflow};
      if (pq_pop) begin
        for (k = 0; k < PQ_DEPTH - 1; k = k + 1) begin
          pq_row_q[k]  <= pq_row_q[k+1];
          pq_data_q[k] <= pq_data_q[k+1];
        end
      end
      if (pq_push && !pq_overflow) begin
        pq_row_q[pq_at[1:0]]  <= sc_row_q;
        pq_data_q[pq_at[1:0]] <= pq_push_data;
      end
    end
  end

  // Pad engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_act_q  <= 1'b0;
      pd_desc_q <= {AW{1'b0}};
      pd_row_q  <= {ROW_AW{1'b0}};
      pd_mask_q <= {ROW_AW{1'b0}};
      pd_rows_q <= {ROWS_W{1'b0}};
    end else begin
      if (pd_load) begin
        pd_act_q <= 1'b1;
        {pd_desc_q, pd_row_q, pd_mask_q, pd_rows_q} <= pad_head;
      end else if (pd_write) begin
        pd_row_q  <= next_row(pd_row_q, pd_mask_q);
        pd_rows_q <= pd_rows_q - 1'b1;
      end else if (pd_done) begin
        pd_act_q <= 1'b0;
      end
    end
  end

  // Host copy, one staging word in flight at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hc_act_q <= 1'b0;
      hc_desc_q <= {AW{1'b0}};
      hc_row_q <= {ROW_AW{1'b0}};
      hc_mask_q <= {ROW_AW{1'b0}};
      hc_words_q <= {WORDS_W{1'b0}};
      hc_left_q <= {WORDS_W{1'b0}};
      hc_bytes_q <= 2'd0;
      hc_half_q <= 1'b0;
      hc_fill_q <= 32'd0;
      hc_acc_q <= 26'd0;
      hc_data_q <= 1'b0;
      hp_valid_q <= 1'b0;
      hp_row_q <= {ROW_AW{1'b0}};
      hp_data_q <= 64'd0;
      acc_hmsg_rd_en <= 1'b0;
      acc_hmsg_rd_addr <= {HMSG_AW{1'b0}};
    end else begin
      acc_hmsg_rd_en <= hc_read;
      if (acc_hmsg_rd_en) begin
        acc_hmsg_rd_addr <= acc_hmsg_rd_addr + 1'b1;
      end
      hc_data_q <= acc_hmsg_rd_en;

      if (hc_data_q) begin
        hc_acc_q  <= hc_acc_q + {9'd0, word_sum(hc_data)};
        hc_left_q <= hc_left_q - 1'b1;
        if (hc_row_done) begin
          hc_half_q  <= 1'b0;
          hc_row_q   <= next_row(hc_row_q, hc_mask_q);
          hp_valid_q <= 1'b1;
          hp_row_q   <= hc_row_q;
          hp_data_q  <= hc_half_q ? {hc_data, hc_fill_q} : {32'd0, hc_data};
        end else begin
          hc_half_q <= 1'b1;
          hc_fill_q <= hc_data;
        end
      end
      if (hp_write) begin
        hp_valid_q <= 1'b0;
      end
      if (hc_grant) begin
        hc_act_q <= 1'b0;
      end

      if (fh_start) begin
        hc_act_q <= 1'b1;
        hc_desc_q <= fh_desc;
        hc_row_q <= fh_row;
        hc_mask_q <= fh_mask;
        hc_words_q <= fh_len[LEN_W-1:2] + {{(WORDS_W - 1) {1'b0}}, fh_len[1:0] != 2'd0};
        hc_left_q <= fh_len[LEN_W-1:2] + {{(WORDS_W - 1) {1'b0}}, fh_len[1:0] != 2'd0};
        hc_bytes_q <= fh_len[1:0];
        hc_half_q <= 1'b0;
        hc_acc_q <= 26'd0;
        acc_hmsg_rd_addr <= {HMSG_AW{1'b0}};
      end
    end
  end

endmodule
