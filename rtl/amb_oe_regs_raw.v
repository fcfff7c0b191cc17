// Raw frame paths of the host registers. The transmit FIFO takes host words and gives
// them to the transmitter at one word a cycle, and a send stays pending until its last
// word has been popped. The receive FIFO takes every raw word as it arrives and keeps or
// rolls back the frame at its end, so a frame that overflows the words or the frame list
// is dropped whole. RAW_RX_DATA pops words of the head frame in order.
module amb_oe_regs_raw (
    clk,
    rst_n,
    raw_tx_push,
    raw_tx_send,
    raw_tx_data,
    raw_tx_send_len,
    raw_tx_send_words,
    raw_tx_used,
    raw_tx_full,
    or_raw_pending,
    or_raw_len,
    or_raw_rdata,
    otx_raw_pop,
    prs_raw_valid,
    prs_raw_data,
    prs_raw_sof,
    prs_raw_end,
    prs_raw_keep,
    prs_raw_kind,
    prs_raw_len,
    raw_rx_pop,
    raw_rx_drop,
    raw_rx_ready,
    raw_rx_head,
    raw_info_len,
    raw_info_kind,
    raw_info_empty,
    raw_rx_kept,
    raw_rx_lost
);

  `include "amb_oe_defs.vh"

  localparam integer DW = AMB_OE_DATA_W;
  localparam integer PW = AMB_OE_RAW_AW + 1;
  localparam integer RAW_INFO_DEPTH = 32;
  localparam integer RAW_INFO_AW = 5;
  localparam integer RAW_INFO_W = AMB_OE_FLEN_W + 2;
  localparam [PW-1:0] RAW_FULL = AMB_OE_RAW_WORDS[PW-1:0];

  input wire clk;
  input wire rst_n;

  // Transmit side
  input wire raw_tx_push;
  input wire raw_tx_send;
  input wire [DW-1:0] raw_tx_data;
  input wire [AMB_OE_FLEN_W-1:0] raw_tx_send_len;
  input wire [PW-1:0] raw_tx_send_words;
  output wire [PW-1:0] raw_tx_used;
  output wire raw_tx_full;
  output wire or_raw_pending;
  output reg [AMB_OE_FLEN_W-1:0] or_raw_len;
  output wire [DW-1:0] or_raw_rdata;
  input wire otx_raw_pop;

  // Receive side
  input wire prs_raw_valid;
  input wire [DW-1:0] prs_raw_data;
  input wire prs_raw_sof;
  input wire prs_raw_end;
  input wire prs_raw_keep;
  input wire [1:0] prs_raw_kind;
  input wire [AMB_OE_FLEN_W-1:0] prs_raw_len;
  input wire raw_rx_pop;
  input wire raw_rx_drop;
  output reg raw_rx_ready;
  output wire [DW-1:0] raw_rx_head;
  output wire [AMB_OE_FLEN_W-1:0] raw_info_len;
  output wire [1:0] raw_info_kind;
  output wire raw_info_empty;
  output wire raw_rx_kept;
  output wire raw_rx_lost;

  reg [AMB_OE_FLEN_W-1:0] or_raw_left_q;
  reg [PW-1:0] or_raw_rx_left_q;
  reg or_raw_rx_over_q;

  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire or_raw_tx_head_valid;
  wire [RAW_INFO_AW:0] or_raw_info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire or_raw_rx_head_valid;
  wire [PW-1:0] or_raw_rx_used;
  wire or_raw_rx_full;
  wire [RAW_INFO_W-1:0] or_raw_info_head;
  wire or_raw_info_full;

  assign raw_info_len  = or_raw_info_head[AMB_OE_FLEN_W-1:0];
  assign raw_info_kind = or_raw_info_head[AMB_OE_FLEN_W+:2];

  // Raw transmit FIFO. A frame stays pending until its last word has been popped.
  amb_oe_regs_fifo #(
      .READ_FIRST(1)
  ) u_raw_tx (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(raw_tx_push),
      .fifo_push_data(raw_tx_data),
      .fifo_restart(1'b0),
      .fifo_keep(1'b0),
      .fifo_drop(1'b0),
      .fifo_pop(otx_raw_pop),
      .fifo_skip(1'b0),
      .fifo_skip_words({PW{1'b0}}),
      .fifo_head_valid(or_raw_tx_head_valid),
      .fifo_head_data(or_raw_rdata),
      .fifo_used(raw_tx_used),
      .fifo_full(raw_tx_full)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_raw_len <= {AMB_OE_FLEN_W{1'b0}};
      or_raw_left_q <= {AMB_OE_FLEN_W{1'b0}};
    end else begin
      if (raw_tx_send) begin
        or_raw_len <= raw_tx_send_len;
        or_raw_left_q <= {1'b0, raw_tx_send_words};
      end else if (otx_raw_pop && or_raw_pending) begin
        or_raw_left_q <= or_raw_left_q - 1'b1;
      end
    end
  end

  assign or_raw_pending = (or_raw_left_q != {AMB_OE_FLEN_W{1'b0}});

  // Raw receive FIFO. Words are written as they arrive and kept or rolled back at the
  // frame's end. A frame that overflows the words or the frame list is dropped whole.
  wire or_raw_rx_full_now = (or_raw_rx_used == RAW_FULL);
  wire or_raw_rx_push = prs_raw_valid &&
      (prs_raw_sof ? !or_raw_rx_full : (!or_raw_rx_over_q && !or_raw_rx_full_now));
  wire or_raw_rx_over_now = prs_raw_valid && !prs_raw_sof && or_raw_rx_full_now;
  wire or_raw_rx_fits = !or_raw_rx_over_q && !or_raw_rx_over_now && !or_raw_info_full;
  assign raw_rx_kept = prs_raw_end && prs_raw_keep && or_raw_rx_fits;
  assign raw_rx_lost = prs_raw_end && prs_raw_keep && !or_raw_rx_fits;
  wire or_raw_rx_back = prs_raw_end && !raw_rx_kept;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      or_raw_rx_over_q <= 1'b0;
    end else if (prs_raw_valid && prs_raw_sof) begin
      or_raw_rx_over_q <= or_raw_rx_full;
    end else if (prs_raw_end) begin
      or_raw_rx_over_q <= 1'b0;
    end else if (prs_raw_valid) begin
      or_raw_rx_over_q <= or_raw_rx_over_q || or_raw_rx_full_now;
    end
  end

  amb_oe_regs_fifo #(
      .READ_FIRST(0)
  ) u_raw_rx (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(or_raw_rx_push),
      .fifo_push_data(prs_raw_data),
      .fifo_restart(prs_raw_sof),
      .fifo_keep(raw_rx_kept),
      .fifo_drop(or_raw_rx_back),
      .fifo_pop(raw_rx_pop),
      .fifo_skip(raw_rx_drop),
      .fifo_skip_words(or_raw_rx_left_q),
      .fifo_head_valid(or_raw_rx_head_valid),
      .fifo_head_data(raw_rx_head),
      .fifo_used(or_raw_rx_used),
      .fifo_full(or_raw_rx_full)
  );

  // Frames kept in the raw receive FIFO, head first
  wire or_raw_info_pop = (raw_rx_pop && (or_raw_rx_left_q == {{(PW - 1) {1'b0}}, 1'b1})) ||
      raw_rx_drop;

  amb_fifo #(
      .WIDTH(RAW_INFO_W),
      .DEPTH(RAW_INFO_DEPTH),
      .AW(RAW_INFO_AW)
  ) u_raw_info (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(raw_rx_kept),
      .fifo_wdata({prs_raw_kind, prs_raw_len}),
      .fifo_pop(or_raw_info_pop),
      .fifo_rdata(or_raw_info_head),
      .fifo_empty(raw_info_empty),
      .fifo_full(or_raw_info_full),
      .fifo_count(or_raw_info_count)
  );

  // Words left of the head frame, loaded when a frame reaches the head
  wire [PW-1:0] or_raw_info_words = raw_info_len[AMB_OE_FLEN_W-1:2] +
      {{(PW - 1) {1'b0}}, |raw_info_len[1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_rx_ready <= 1'b0;
      or_raw_rx_left_q <= {PW{1'b0}};
    end else if (or_raw_info_pop || !raw_rx_ready) begin
      raw_rx_ready <= 1'b0;
      if (!raw_rx_ready && !raw_info_empty && or_raw_rx_head_valid) begin
        raw_rx_ready <= 1'b1;
        or_raw_rx_left_q <= or_raw_info_words;
      end
    end else if (raw_rx_pop) begin
      or_raw_rx_left_q <= or_raw_rx_left_q - 1'b1;
    end
  end

endmodule
