// Transmit MAC.
// Frames start only from idle once the inter-frame gap is met, and an order from the
// builder always wins over a waiting host frame there. Each frame gets the preamble, its
// data, zero padding to 60 bytes and the FCS, which we compute over the word going into
// the output register so that it can follow the last data byte in the same word. An
// order whose verdict is still pending at the end of its data is padded with zero words
// until the verdict arrives or the frame reaches 1,518 bytes.
module amb_tx_mac (
    clk,
    rst_n,
    xgmii_txd,
    xgmii_txc,
    cc_ord_valid,
    tx_ord_ready,
    ob_valid,
    ob_data,
    ob_be,
    ob_last,
    cc_inflight_known,
    cc_inflight_pass,
    tx_ord_done,
    rg_htx_send,
    rg_htx_len,
    tx_htx_busy,
    tx_ts_valid,
    ta_tx_req,
    ta_we,
    ta_index,
    ta_wdata,
    tx_ta_ack,
    tx_ta_rdata,
    tx_ev_sent,
    tx_ev_poisoned,
    tx_ev_host
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  input wire clk;
  input wire rst_n;

  output reg [AMB_DATA_W-1:0] xgmii_txd;
  output reg [AMB_BE_W-1:0] xgmii_txc;

  input wire cc_ord_valid;
  output reg tx_ord_ready;
  // The MAC takes the builder's words by position, and the checker watches ob_valid
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ob_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [AMB_DATA_W-1:0] ob_data;
  input wire [AMB_BE_W-1:0] ob_be;
  input wire ob_last;

  input wire cc_inflight_known;
  input wire cc_inflight_pass;
  output reg tx_ord_done;

  input wire rg_htx_send;
  // A length of 2,048 is held as 0 and still ends on the last buffer word
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_HTX_LEN_W-1:0] rg_htx_len;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg tx_htx_busy;

  output reg tx_ts_valid;

  input wire ta_tx_req;
  input wire ta_we;
  // Shared table bus, of which the host buffer uses a word and a 9-bit index
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg tx_ta_ack;
  output wire [AMB_TBL_DATA_W-1:0] tx_ta_rdata;

  output reg tx_ev_sent;
  output reg tx_ev_poisoned;
  output reg tx_ev_host;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PRE = 3'd1;
  localparam [2:0] ST_DATA = 3'd2;
  localparam [2:0] ST_PAD = 3'd3;
  localparam [2:0] ST_VERDICT = 3'd4;
  localparam [2:0] ST_TAIL = 3'd5;

  localparam integer LANE_AW = 2;
  localparam integer BYTE_COUNT_W = 3;
  localparam integer GAP_W = 2;
  localparam integer CRC_W = 32;
  localparam integer TAIL_FCS_W = CRC_W - 8;

  localparam [AMB_DATA_W-1:0] START_WORD = {{3{AMB_XGMII_PREAMBLE}}, AMB_XGMII_START};
  localparam [AMB_DATA_W-1:0] PREAMBLE_WORD = {AMB_XGMII_SFD, {3{AMB_XGMII_PREAMBLE}}};
  localparam [AMB_BE_W-1:0] START_CTL = 4'b0001;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam [AMB_FOFF_W-1:0] MIN_DATA = AMB_MIN_TX_DATA[AMB_FOFF_W-1:0];
  localparam [AMB_FOFF_W-1:0] WORD_BYTES = AMB_BE_W[AMB_FOFF_W-1:0];
  localparam [BYTE_COUNT_W-1:0] FULL_WORD_BYTES = AMB_BE_W[BYTE_COUNT_W-1:0];

  // The capped frame ends with two zero bytes and the FCS in the word from byte 1,512
  localparam integer CAP_TAIL_BYTES = 6;
  localparam [AMB_FOFF_W-1:0] CAP_WORD_START =
      AMB_ORDER_CAP_BYTES[AMB_FOFF_W-1:0] - CAP_TAIL_BYTES[AMB_FOFF_W-1:0];
  localparam [LANE_AW-1:0] CAP_END_LANE = 2'd2;

  // Idle words after the tail word. A /T/ in lane 0 leaves four gap bytes in the tail
  // word, so two more words make the twelve, and a /T/ in any other lane needs three.
  localparam [GAP_W-1:0] GAP_RESET = 2'd3;
  localparam [GAP_W-1:0] GAP_AFTER_LANE0 = 2'd2;
  localparam [GAP_W-1:0] GAP_AFTER_LANE = 2'd3;

  // Reflected CRC-32, one byte
  function automatic [CRC_W-1:0] crc_byte;
    input [CRC_W-1:0] crc;
    input [7:0] data;
    integer bit_idx;
    begin
      crc_byte = crc;
      for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
        crc_byte = (crc_byte >> 1) ^ ((crc_byte[0] ^ data[bit_idx]) ? CRC_POLY : 32'd0);
      end
    end
  endfunction

  reg [2:0] tx_state;
  reg tx_order;
  reg [GAP_W-1:0] tx_gap;
  reg [AMB_FOFF_W-1:0] tx_count;
  reg [CRC_W-1:0] tx_crc;
  reg [TAIL_FCS_W-1:0] tx_tail_fcs;
  reg [LANE_AW-1:0] tx_tail_lane;
  reg tx_tail_poison;

  // Host frame
  reg tx_htx_pending;
  reg [AMB_HTX_LEN_W-2:0] tx_htx_len_q;
  reg [AMB_HTX_AW-1:0] tx_htx_word;
  wire [AMB_HTXE_ENTRY_W-1:0] tx_htx_rdata;
  wire [AMB_HTX_LEN_W-2:0] tx_htx_len_m1 = tx_htx_len_q - 1'b1;
  wire tx_htx_last = tx_htx_word == tx_htx_len_m1[AMB_HTX_LEN_W-2:LANE_AW];
  reg [AMB_BE_W-1:0] tx_htx_be;

  always @* begin
    case (tx_htx_len_m1[LANE_AW-1:0])
      2'd0: tx_htx_be = 4'b0001;
      2'd1: tx_htx_be = 4'b0011;
      2'd2: tx_htx_be = 4'b0111;
      default: tx_htx_be = 4'b1111;
    endcase
  end

  // Commit control and the builder form the same handover from these two signals
  wire tx_start_order = tx_ord_ready && cc_ord_valid;
  wire tx_start_host = tx_ord_ready && !cc_ord_valid && tx_htx_pending;

  // Source word
  wire tx_in_data = tx_state == ST_DATA;
  wire [AMB_DATA_W-1:0] tx_src_data = tx_order ? ob_data : tx_htx_rdata;
  wire tx_src_last = tx_order ? ob_last : tx_htx_last;
  wire [AMB_BE_W-1:0] tx_src_mask = !tx_src_last ? {AMB_BE_W{1'b1}} : tx_order ? ob_be : tx_htx_be;
  reg [BYTE_COUNT_W-1:0] tx_src_bytes;

  always @* begin
    case (tx_src_mask)
      4'b0001: tx_src_bytes = 3'd1;
      4'b0011: tx_src_bytes = 3'd2;
      4'b0111: tx_src_bytes = 3'd3;
      default: tx_src_bytes = 3'd4;
    endcase
  end

  // Padding bytes are zero, so the word is masked before it reaches the CRC
  reg [AMB_DATA_W-1:0] tx_word;
  integer lane;

  always @* begin
    tx_word = {AMB_DATA_W{1'b0}};
    for (lane = 0; lane < AMB_BE_W; lane = lane + 1) begin
      if (tx_in_data && tx_src_mask[lane]) tx_word[8*lane+:8] = tx_src_data[8*lane+:8];
    end
  end

  wire [CRC_W-1:0] tx_crc1 = crc_byte(tx_crc, tx_word[7:0]);
  wire [CRC_W-1:0] tx_crc2 = crc_byte(tx_crc1, tx_word[15:8]);
  wire [CRC_W-1:0] tx_crc3 = crc_byte(tx_crc2, tx_word[23:16]);
  wire [CRC_W-1:0] tx_crc4 = crc_byte(tx_crc3, tx_word[31:24]);

  // End of frame decision
  wire tx_can_end = !tx_order || cc_inflight_known;
  wire [AMB_FOFF_W-1:0] tx_count_next = tx_count + WORD_BYTES;
  wire [AMB_FOFF_W-1:0] tx_content_end = tx_count + {{(AMB_FOFF_W - BYTE_COUNT_W) {1'b0}}, tx_src_bytes};
  wire tx_cap = tx_order && (tx_count >= CAP_WORD_START);

  reg tx_end;
  reg [LANE_AW-1:0] tx_end_lane;
  reg tx_end_poison;
  reg [2:0] tx_state_next;

  always @* begin
    tx_end = 1'b0;
    tx_end_lane = {LANE_AW{1'b0}};
    tx_end_poison = 1'b0;
    tx_state_next = tx_state;
    case (tx_state)
      ST_IDLE: begin
        if (tx_start_order || tx_start_host) tx_state_next = ST_PRE;
      end
      ST_PRE:  tx_state_next = ST_DATA;
      ST_DATA: begin
        if (tx_src_last) begin
          if (tx_content_end < MIN_DATA) begin
            tx_state_next = (tx_count_next >= MIN_DATA) ? ST_VERDICT : ST_PAD;
          end else if (tx_src_bytes != FULL_WORD_BYTES && tx_can_end) begin
            tx_end = 1'b1;
            tx_end_lane = tx_src_bytes[LANE_AW-1:0];
            tx_end_poison = tx_order && !cc_inflight_pass;
          end else begin
            tx_state_next = ST_VERDICT;
          end
        end
      end
      ST_PAD: begin
        if (tx_count_next >= MIN_DATA) tx_state_next = ST_VERDICT;
      end
      ST_VERDICT: begin
        if (tx_can_end) begin
          tx_end = 1'b1;
          tx_end_poison = tx_order && !cc_inflight_pass;
        end else if (tx_cap) begin
          tx_end = 1'b1;
          tx_end_lane = CAP_END_LANE;
          tx_end_poison = 1'b1;
        end
      end
      ST_TAIL: tx_state_next = ST_IDLE;
      default: tx_state_next = ST_IDLE;
    endcase
    if (tx_end) tx_state_next = ST_TAIL;
  end

  // FCS placement
  reg [CRC_W-1:0] tx_crc_end;

  always @* begin
    case (tx_end_lane)
      2'd0: tx_crc_end = tx_crc;
      2'd1: tx_crc_end = tx_crc1;
      2'd2: tx_crc_end = tx_crc2;
      default: tx_crc_end = tx_crc3;
    endcase
  end

  // A poisoned frame carries the CRC register itself, the complement of the good FCS
  wire [CRC_W-1:0] tx_fcs = tx_end_poison ? tx_crc_end : ~tx_crc_end;
  wire [LANE_AW-1:0] tx_end_rest = {LANE_AW{1'b1}} - tx_end_lane;
  wire [AMB_DATA_W-1:0] tx_fcs_placed = tx_fcs << (8 * tx_end_lane);

  // Tail word: rest of the FCS, then /T/ and idles
  reg [AMB_DATA_W-1:0] tx_tail_data;
  reg [AMB_BE_W-1:0] tx_tail_ctl;

  integer out_lane;

  always @* begin
    for (out_lane = 0; out_lane < AMB_BE_W; out_lane = out_lane + 1) begin
      if (out_lane[LANE_AW-1:0] < tx_tail_lane) begin
        tx_tail_data[8*out_lane+:8] = tx_tail_fcs[8*out_lane+:8];
        tx_tail_ctl[out_lane] = 1'b0;
      end else if (out_lane[LANE_AW-1:0] == tx_tail_lane) begin
        tx_tail_data[8*out_lane+:8] = AMB_XGMII_TERM;
        tx_tail_ctl[out_lane] = 1'b1;
      end else begin
        tx_tail_data[8*out_lane+:8] = AMB_XGMII_IDLE;
        tx_tail_ctl[out_lane] = 1'b1;
      end
    end
  end

  // Output word
  reg [AMB_DATA_W-1:0] tx_txd_next;
  reg [  AMB_BE_W-1:0] tx_txc_next;

  always @* begin
    tx_txd_next = AMB_XGMII_IDLE_WORD;
    tx_txc_next = {AMB_BE_W{1'b1}};
    case (tx_state)
      ST_IDLE: begin
        if (tx_start_order || tx_start_host) begin
          tx_txd_next = START_WORD;
          tx_txc_next = START_CTL;
        end
      end
      ST_PRE: begin
        tx_txd_next = PREAMBLE_WORD;
        tx_txc_next = {AMB_BE_W{1'b0}};
      end
      ST_DATA, ST_PAD, ST_VERDICT: begin
        tx_txd_next = tx_end ? (tx_word | tx_fcs_placed) : tx_word;
        tx_txc_next = {AMB_BE_W{1'b0}};
      end
      ST_TAIL: begin
        tx_txd_next = tx_tail_data;
        tx_txc_next = tx_tail_ctl;
      end
      default: ;
    endcase
  end

  // Inter-frame gap
  reg [GAP_W-1:0] tx_gap_next;

  always @* begin
    tx_gap_next = tx_gap;
    if (tx_state == ST_TAIL) begin
      tx_gap_next = (tx_tail_lane == {LANE_AW{1'b0}}) ? GAP_AFTER_LANE0 : GAP_AFTER_LANE;
    end else if (tx_state == ST_IDLE && tx_gap != {GAP_W{1'b0}}) begin
      tx_gap_next = tx_gap - 1'b1;
    end
  end

  // Frame state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xgmii_txd <= AMB_XGMII_IDLE_WORD;
      xgmii_txc <= {AMB_BE_W{1'b1}};
      tx_state <= ST_IDLE;
      tx_ord_ready <= 1'b0;
      tx_order <= 1'b0;
      tx_gap <= GAP_RESET;
      tx_count <= {AMB_FOFF_W{1'b0}};
      tx_tail_lane <= {LANE_AW{1'b0}};
      tx_tail_poison <= 1'b0;
      tx_ts_valid <= 1'b0;
      tx_ord_done <= 1'b0;
      tx_ev_sent <= 1'b0;
      tx_ev_poisoned <= 1'b0;
      tx_ev_host <= 1'b0;
    end else begin
      xgmii_txd <= tx_txd_next;
      xgmii_txc <= tx_txc_next;
      tx_state <= tx_state_next;
      tx_gap <= tx_gap_next;
      // Ready comes from the next state so that it leaves the unit from a flop
      tx_ord_ready <= (tx_state_next == ST_IDLE) && (tx_gap_next == {GAP_W{1'b0}});
      tx_ts_valid <= tx_start_order;
      tx_ord_done <= 1'b0;
      tx_ev_sent <= 1'b0;
      tx_ev_poisoned <= 1'b0;
      tx_ev_host <= 1'b0;

      if (tx_start_order || tx_start_host) tx_order <= tx_start_order;
      if (tx_state == ST_PRE) tx_count <= {AMB_FOFF_W{1'b0}};
      else if (!tx_end && (tx_state == ST_DATA || tx_state == ST_PAD || tx_state == ST_VERDICT))
        tx_count <= tx_count_next;

      if (tx_end) begin
        tx_tail_lane   <= tx_end_lane;
        tx_tail_poison <= tx_end_poison;
      end

      if (tx_state == ST_TAIL) begin
        tx_ord_done <= tx_order;
        tx_ev_sent <= tx_order && !tx_tail_poison;
        tx_ev_poisoned <= tx_order && tx_tail_poison;
        tx_ev_host <= !tx_order;
      end
    end
  end

  always @(posedge clk) begin
    if (tx_state == ST_PRE) tx_crc <= CRC_INIT;
    else tx_crc <= tx_crc4;
    if (tx_end) tx_tail_fcs <= tx_fcs[CRC_W-1:8] >> (8 * tx_end_rest);
  end

  // Host frame control
  wire tx_htx_rd = !tx_order && (tx_state == ST_PRE || (tx_in_data && !tx_htx_last));
  wire [AMB_HTX_AW-1:0] tx_htx_rd_addr = (tx_state == ST_PRE) ? {AMB_HTX_AW{1'b0}} :
      tx_htx_word + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_htx_pending <= 1'b0;
      tx_htx_busy <= 1'b0;
      tx_htx_len_q <= {(AMB_HTX_LEN_W - 1) {1'b0}};
      tx_htx_word <= {AMB_HTX_AW{1'b0}};
    end else begin
      if (rg_htx_send && !tx_htx_busy) begin
        tx_htx_pending <= 1'b1;
        tx_htx_busy <= 1'b1;
        tx_htx_len_q <= rg_htx_len[AMB_HTX_LEN_W-2:0];
      end
      if (tx_start_host) tx_htx_pending <= 1'b0;
      if (tx_state == ST_TAIL && !tx_order) tx_htx_busy <= 1'b0;
      if (tx_state == ST_PRE) tx_htx_word <= {AMB_HTX_AW{1'b0}};
      else if (tx_htx_rd) tx_htx_word <= tx_htx_rd_addr;
    end
  end

  // Host buffer and its host port
  wire tx_ta_go = ta_tx_req && !tx_ta_ack && !tx_htx_rd;

  amb_ram_sp #(
      .WIDTH(AMB_HTXE_ENTRY_W),
      .DEPTH(1 << AMB_HTX_AW),
      .AW(AMB_HTX_AW)
  ) u_htx_ram (
      .clk(clk),
      .ram_en(tx_htx_rd || tx_ta_go),
      .ram_we(!tx_htx_rd && ta_we),
      .ram_addr(tx_htx_rd ? tx_htx_rd_addr : ta_index[AMB_HTX_AW-1:0]),
      .ram_wdata(ta_wdata[AMB_HTXE_ENTRY_W-1:0]),
      .ram_rdata(tx_htx_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_ta_ack <= 1'b0;
    else tx_ta_ack <= tx_ta_go;
  end

  assign tx_ta_rdata = {{(AMB_TBL_DATA_W - AMB_HTXE_ENTRY_W) {1'b0}}, tx_htx_rdata};

endmodule
