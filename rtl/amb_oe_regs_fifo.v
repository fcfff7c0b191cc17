// Word FIFO of the raw frame paths, 512 words on two single-port RAMs split by word
// parity. Consecutive words alternate banks, so a reader and a writer that both move one
// word a cycle meet on one bank at most every other cycle. READ_FIRST gives the bank to
// the reader and parks a push in a one-word hold, otherwise the writer wins and the
// reader waits. Words pushed since the last keep stay invisible to the reader until keep,
// and drop rolls them back. The head word sits in a two-word prefetch queue of flops.
module amb_oe_regs_fifo #(
    parameter integer READ_FIRST = 1
) (
    clk,
    rst_n,
    fifo_push,
    fifo_push_data,
    fifo_restart,
    fifo_keep,
    fifo_drop,
    fifo_pop,
    fifo_skip,
    fifo_skip_words,
    fifo_head_valid,
    fifo_head_data,
    fifo_used,
    fifo_full
);

  `include "amb_oe_defs.vh"

  localparam integer DW = AMB_OE_DATA_W;
  localparam integer AW = AMB_OE_RAW_AW;
  localparam integer PW = AW + 1;
  localparam integer BANK_AW = AW - 1;
  localparam integer BANK_DEPTH = AMB_OE_RAW_WORDS / 2;
  localparam [PW-1:0] WORDS = AMB_OE_RAW_WORDS[PW-1:0];
  localparam [1:0] QUEUE_DEPTH = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire fifo_push;
  input wire [DW-1:0] fifo_push_data;
  input wire fifo_restart;
  input wire fifo_keep;
  input wire fifo_drop;
  input wire fifo_pop;
  input wire fifo_skip;
  input wire [PW-1:0] fifo_skip_words;
  output wire fifo_head_valid;
  output wire [DW-1:0] fifo_head_data;
  output wire [PW-1:0] fifo_used;
  output wire fifo_full;

  // Pointers: written, visible to the reader, fetched and popped
  reg [PW-1:0] fifo_wr_q;
  reg [PW-1:0] fifo_vis_q;
  reg [PW-1:0] fifo_fetch_q;
  reg [PW-1:0] fifo_rd_q;

  // Push hold of the read-first form
  reg fifo_hold_q;
  reg [DW-1:0] fifo_hold_data_q;

  // Prefetch queue and the read in flight
  reg fifo_q0_valid_q;
  reg [DW-1:0] fifo_q0_data_q;
  reg fifo_q1_valid_q;
  reg [DW-1:0] fifo_q1_data_q;
  reg fifo_fly_q;
  reg fifo_fly_bank_q;

  wire [DW-1:0] fifo_bank0_rdata;
  wire [DW-1:0] fifo_bank1_rdata;

  // Write request of this cycle. A restart word begins a new frame, after the end of the
  // last one has been applied in the same cycle.
  wire [PW-1:0] fifo_wr_base = (fifo_restart && !fifo_keep) ? fifo_vis_q : fifo_wr_q;
  wire fifo_wr_req = (READ_FIRST != 0) ? fifo_hold_q : fifo_push;
  wire [DW-1:0] fifo_wr_data = (READ_FIRST != 0) ? fifo_hold_data_q : fifo_push_data;
  wire fifo_wr_bank = fifo_wr_base[0];

  // Read request of this cycle
  wire [1:0] fifo_queued = {1'b0, fifo_q0_valid_q} + {1'b0, fifo_q1_valid_q} + {1'b0, fifo_fly_q};
  wire [1:0] fifo_queued_after = fifo_queued - {1'b0, fifo_pop && fifo_q0_valid_q};
  wire fifo_rd_want = (fifo_fetch_q != fifo_vis_q) && (fifo_queued_after < QUEUE_DEPTH) &&
      !fifo_skip;
  wire fifo_rd_bank = fifo_fetch_q[0];
  wire fifo_clash = fifo_wr_req && fifo_rd_want && (fifo_wr_bank == fifo_rd_bank);
  wire fifo_rd_go = fifo_rd_want && ((READ_FIRST != 0) || !fifo_clash);
  wire fifo_wr_go = fifo_wr_req && ((READ_FIRST == 0) || !fifo_clash);

  // Banks
  wire [BANK_AW-1:0] fifo_wr_row = fifo_wr_base[AW-1:1];
  wire [BANK_AW-1:0] fifo_rd_row = fifo_fetch_q[AW-1:1];
  wire fifo_bank0_wr = fifo_wr_go && !fifo_wr_bank;
  wire fifo_bank1_wr = fifo_wr_go && fifo_wr_bank;
  wire fifo_bank0_rd = fifo_rd_go && !fifo_rd_bank;
  wire fifo_bank1_rd = fifo_rd_go && fifo_rd_bank;

  amb_ram_sp #(
      .WIDTH(DW),
      .DEPTH(BANK_DEPTH),
      .AW(BANK_AW)
  ) u_bank0 (
      .clk(clk),
      .ram_en(fifo_bank0_wr || fifo_bank0_rd),
      .ram_we(fifo_bank0_wr),
      .ram_addr(fifo_bank0_wr ? fifo_wr_row : fifo_rd_row),
      .ram_wdata(fifo_wr_data),
      .ram_rdata(fifo_bank0_rdata)
  );

  amb_ram_sp #(
      .WIDTH(DW),
      .DEPTH(BANK_DEPTH),
      .AW(BANK_AW)
  ) u_bank1 (
      .clk(clk),
      .ram_en(fifo_bank1_wr || fifo_bank1_rd),
      .ram_we(fifo_bank1_wr),
      .ram_addr(fifo_bank1_wr ? fifo_wr_row : fifo_rd_row),
      .ram_wdata(fifo_wr_data),
      .ram_rdata(fifo_bank1_rdata)
  );

  // Write side. A read-first FIFO shows each word once it is in its bank.
  wire [PW-1:0] fifo_wr_next = fifo_wr_base + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= {PW{1'b0}};
      fifo_vis_q <= {PW{1'b0}};
      fifo_hold_q <= 1'b0;
      fifo_hold_data_q <= {DW{1'b0}};
    end else begin
      if (READ_FIRST != 0) begin
        if (fifo_push) begin
          fifo_hold_q <= 1'b1;
          fifo_hold_data_q <= fifo_push_data;
        end else if (fifo_wr_go) begin
          fifo_hold_q <= 1'b0;
        end
        if (fifo_wr_go) begin
          fifo_wr_q  <= fifo_wr_next;
          fifo_vis_q <= fifo_wr_next;
        end
      end else begin
        if (fifo_wr_go && !(fifo_drop && !fifo_restart)) begin
          fifo_wr_q <= fifo_wr_next;
        end else if (fifo_drop) begin
          fifo_wr_q <= fifo_vis_q;
        end
        if (fifo_keep) begin
          fifo_vis_q <= (fifo_wr_go && !fifo_restart) ? fifo_wr_next : fifo_wr_q;
        end

        // This form never holds a word, yet the hold is written on every edge. The slang
        // frontend reads a flop that only its reset writes as a constant X, and fifo_used
        // adds the hold flag.
        fifo_hold_q <= 1'b0;
        fifo_hold_data_q <= fifo_push_data;
      end
    end
  end

  // Read data of the bank read last cycle
  wire [DW-1:0] fifo_fly_data = fifo_fly_bank_q ? fifo_bank1_rdata : fifo_bank0_rdata;
  wire fifo_land = fifo_fly_q && !fifo_skip;
  wire fifo_popped = fifo_pop && fifo_q0_valid_q;

  // Prefetch queue, popped before the landing word is placed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_q0_valid_q <= 1'b0;
      fifo_q1_valid_q <= 1'b0;
      fifo_fly_q <= 1'b0;
      fifo_fly_bank_q <= 1'b0;
      fifo_fetch_q <= {PW{1'b0}};
      fifo_rd_q <= {PW{1'b0}};
    end else begin
      fifo_fly_q <= fifo_rd_go;
      fifo_fly_bank_q <= fifo_rd_bank;
      if (fifo_skip) begin
        fifo_q0_valid_q <= 1'b0;
        fifo_q1_valid_q <= 1'b0;
        fifo_fetch_q <= fifo_rd_q + fifo_skip_words;
        fifo_rd_q <= fifo_rd_q + fifo_skip_words;
      end else begin
        if (fifo_rd_go) begin
          fifo_fetch_q <= fifo_fetch_q + 1'b1;
        end
        if (fifo_popped) begin
          fifo_rd_q <= fifo_rd_q + 1'b1;
        end
        if (fifo_popped) begin
          fifo_q0_valid_q <= fifo_q1_valid_q || fifo_land;
          fifo_q1_valid_q <= fifo_q1_valid_q && fifo_land;
        end else begin
          fifo_q0_valid_q <= fifo_q0_valid_q || fifo_land;
          fifo_q1_valid_q <= fifo_q1_valid_q || (fifo_q0_valid_q && fifo_land);
        end
      end
    end
  end

  // Queue data
  always @(posedge clk) begin
    if (fifo_popped) begin
      fifo_q0_data_q <= fifo_q1_valid_q ? fifo_q1_data_q : fifo_fly_data;
      fifo_q1_data_q <= fifo_fly_data;
    end else begin
      if (!fifo_q0_valid_q) begin
        fifo_q0_data_q <= fifo_fly_data;
      end
      if (fifo_q0_valid_q && !fifo_q1_valid_q) begin
        fifo_q1_data_q <= fifo_fly_data;
      end
    end
  end

  assign fifo_head_valid = fifo_q0_valid_q;
  assign fifo_head_data = fifo_q0_data_q;
  assign fifo_used = fifo_wr_q - fifo_rd_q + {{(PW - 1) {1'b0}}, fifo_hold_q};
  assign fifo_full = (READ_FIRST != 0) ? (fifo_used == WORDS) : (fifo_wr_base - fifo_rd_q == WORDS);

endmodule
