// Delivery unit of the order-entry engine.
// We prefetch the next committed segment descriptor, picked round robin over connections,
// while the rows of the current segment are read, one row in every read-phase cycle. Rows
// land in a four-entry queue and leave it as two consumer beats each, so a consumer that
// is always ready takes 4 bytes a cycle. A segment's ring space is freed once its last row
// has been read, and a FIN becomes a one-beat burst after the segment's data.
module amb_oe_deliver (
    clk,
    rst_n,
    rcv_seg_tail,
    rcv_rxb_rdata,
    rcv_rseg_rdata,
    rcv_phase,
    rcv_seg_busy,
    rcv_ev_conn,
    or_rxb_log2,
    or_rseg_base,
    or_rseg_log2,
    cons_ready,
    cons_valid,
    cons_conn,
    cons_data,
    cons_bytes,
    cons_last,
    cons_eos,
    dlv_rxb_rd_en,
    dlv_rxb_rd_row,
    dlv_rseg_rd_en,
    dlv_rseg_rd_idx,
    dlv_seg_head,
    dlv_row_head,
    dlv_conn_idle
);

  `include "amb_oe_defs.vh"

  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer CONN_W = AMB_OE_CONN_W;
  localparam integer LEN_W = AMB_OE_LEN_W;
  localparam integer ROW_AW = AMB_OE_RXB_AW;
  localparam integer SEG_AW = AMB_OE_RSEG_AW;
  localparam integer ROW_CTR_W = ROW_AW + 1;
  localparam integer SEG_CTR_W = SEG_AW + 1;
  localparam integer DESC_W = 1 + LEN_W + ROW_AW;
  localparam integer ROW_W = AMB_OE_ROW_W;
  localparam integer WORD_W = AMB_OE_DATA_W;
  localparam integer ROWS_W = LEN_W - 2;
  localparam integer BYTES_W = 3;
  localparam integer FLIGHT_W = 4;

  // Row queue entry: connection, row, beat sizes and burst marks
  localparam integer Q_EOS = 0;
  localparam integer Q_SEG_END = 1;
  localparam integer Q_LAST = 2;
  localparam integer Q_BYTES1 = 3;
  localparam integer Q_HAS1 = Q_BYTES1 + BYTES_W;
  localparam integer Q_BYTES0 = Q_HAS1 + 1;
  localparam integer Q_DATA = Q_BYTES0 + BYTES_W;
  localparam integer Q_CONN = Q_DATA + ROW_W;
  localparam integer Q_W = Q_CONN + CONN_W;
  localparam integer Q_DEPTH = 4;
  localparam integer Q_AW = 2;
  // Rows in the queue or on their way, at most, when another read is issued
  localparam [Q_AW:0] Q_ROOM = 3'd2;

  input wire clk;
  input wire rst_n;
  input wire [CONNS*SEG_CTR_W-1:0] rcv_seg_tail;
  input wire [ROW_W-1:0] rcv_rxb_rdata;
  input wire [DESC_W-1:0] rcv_rseg_rdata;
  input wire rcv_phase;
  input wire rcv_seg_busy;
  input wire [CONN_W-1:0] rcv_ev_conn;
  input wire [CONNS*AMB_OE_LOG2_W-1:0] or_rxb_log2;
  input wire [CONNS*SEG_AW-1:0] or_rseg_base;
  input wire [CONNS*AMB_OE_LOG2_W-1:0] or_rseg_log2;
  input wire cons_ready;
  output reg cons_valid;
  output reg [CONN_W-1:0] cons_conn;
  output reg [WORD_W-1:0] cons_data;
  output reg [BYTES_W-1:0] cons_bytes;
  output reg cons_last;
  output reg cons_eos;
  output reg dlv_rxb_rd_en;
  output reg [ROW_AW-1:0] dlv_rxb_rd_row;
  output reg dlv_rseg_rd_en;
  output reg [SEG_AW-1:0] dlv_rseg_rd_idx;
  output reg [CONNS*SEG_CTR_W-1:0] dlv_seg_head;
  output reg [CONNS*ROW_CTR_W-1:0] dlv_row_head;
  output reg [CONNS-1:0] dlv_conn_idle;

  function [ROW_AW-1:0] row_mask;
    input [AMB_OE_LOG2_W-1:0] log2;
    begin
      row_mask = (log2 >= ROW_AW[AMB_OE_LOG2_W-1:0]) ? {ROW_AW{1'b1}} : ~({ROW_AW{1'b1}} << log2);
    end
  endfunction

  function [SEG_AW-1:0] seg_mask;
    input [AMB_OE_LOG2_W-1:0] log2;
    begin
      seg_mask = (log2 >= SEG_AW[AMB_OE_LOG2_W-1:0]) ? {SEG_AW{1'b1}} : ~({SEG_AW{1'b1}} << log2);
    end
  endfunction

  // Round robin: the first request after the last winner, else the lowest
  function [CONN_W-1:0] rr_pick;
    input [CONNS-1:0] requests;
    input [CONN_W-1:0] last;
    reg [CONNS-1:0] upper;
    reg found;
    integer index;
    begin
      upper   = requests & ({CONNS{1'b1}} << ({1'b0, last} + 1'b1));
      rr_pick = {CONN_W{1'b0}};
      found   = 1'b0;
      for (index = 0; index < CONNS; index = index + 1) begin
        if (upper[index] && !found) begin
          rr_pick = index[CONN_W-1:0];
          found   = 1'b1;
        end
      end
      for (index = 0; index < CONNS; index = index + 1) begin
        if (requests[index] && !found) begin
          rr_pick = index[CONN_W-1:0];
          found   = 1'b1;
        end
      end
    end
  endfunction

  // Descriptor prefetch

  reg [CONNS*SEG_CTR_W-1:0] dlv_seg_rd;
  reg [CONNS-1:0] dlv_pend;
  reg [CONN_W-1:0] dlv_rr_last;
  reg dlv_rseg_ret;
  reg dlv_nd_busy;
  reg dlv_nd_valid;
  reg [CONN_W-1:0] dlv_nd_conn;
  reg [DESC_W-1:0] dlv_nd_desc;
  reg [CONNS*FLIGHT_W-1:0] dlv_flight;

  reg [CONNS-1:0] pend_now;
  integer conn;
  always @* begin
    for (conn = 0; conn < CONNS; conn = conn + 1) begin
      pend_now[conn] = dlv_seg_rd[conn*SEG_CTR_W+:SEG_CTR_W] !=
          rcv_seg_tail[conn*SEG_CTR_W+:SEG_CTR_W];
    end
  end

  wire desc_issue = !rcv_phase && !dlv_nd_valid && !dlv_nd_busy && (|dlv_pend);
  wire [CONN_W-1:0] desc_conn = rr_pick(dlv_pend, dlv_rr_last);
  wire [SEG_CTR_W-1:0] desc_ctr = dlv_seg_rd[desc_conn*SEG_CTR_W+:SEG_CTR_W];
  wire [SEG_AW-1:0] desc_mask = seg_mask(or_rseg_log2[desc_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W]);
  wire [SEG_AW-1:0] desc_idx = (or_rseg_base[desc_conn*SEG_AW+:SEG_AW] & ~desc_mask) |
      (desc_ctr[SEG_AW-1:0] & desc_mask);

  // Row reads of the current segment

  reg dlv_cur_valid;
  reg [CONN_W-1:0] dlv_cur_conn;
  reg [ROW_AW-1:0] dlv_cur_row;
  reg [ROW_AW-1:0] dlv_cur_mask;
  reg [ROWS_W-1:0] dlv_cur_rows;
  reg [ROWS_W-1:0] dlv_cur_left;
  reg [LEN_W-1:0] dlv_cur_bytes;
  reg dlv_cur_fin;
  reg dlv_eos_pend;
  reg [CONN_W-1:0] dlv_eos_conn;
  reg dlv_rxb_ret;
  reg [Q_W-ROW_W-1:0] dlv_rd_info;

  wire [Q_AW:0] q_count;
  wire q_empty;
  wire q_full;
  wire [Q_W-1:0] q_head;

  wire [LEN_W-1:0] nd_bytes = dlv_nd_desc[ROW_AW+:LEN_W];
  wire [ROWS_W-1:0] nd_rows = {1'b0, nd_bytes[LEN_W-1:3]} + {{(ROWS_W - 1) {1'b0}}, |nd_bytes[2:0]};
  wire cur_load = !dlv_cur_valid && !dlv_eos_pend && dlv_nd_valid;
  wire nd_empty = nd_rows == {ROWS_W{1'b0}};
  wire row_issue = !rcv_phase && dlv_cur_valid &&
      ((q_count + {{Q_AW{1'b0}}, dlv_rxb_ret}) <= Q_ROOM);
  wire row_final = row_issue && (dlv_cur_left == {{(ROWS_W - 1) {1'b0}}, 1'b1});
  wire eos_push = dlv_eos_pend && !dlv_rxb_rd_en && !dlv_rxb_ret && !q_full;
  wire [ROW_AW-1:0] cur_row_next = (dlv_cur_row & ~dlv_cur_mask) |
      ((dlv_cur_row + 1'b1) & dlv_cur_mask);

  // Beat sizes of the row being read
  wire [BYTES_W-1:0] row_bytes0 = (dlv_cur_bytes >= 11'd4) ? 3'd4 : dlv_cur_bytes[BYTES_W-1:0];
  wire row_has1 = dlv_cur_bytes > 11'd4;
  wire [BYTES_W-1:0] row_bytes1 = (dlv_cur_bytes >= 11'd8) ? 3'd4 :
      (row_has1 ? dlv_cur_bytes[BYTES_W-1:0] - 3'd4 : 3'd0);
  wire [LEN_W-1:0] cur_bytes_next = (dlv_cur_bytes > 11'd8) ? dlv_cur_bytes - 11'd8 : {LEN_W{1'b0}};

  // Segment freed once its last row has been read, in the cycle after the read cycle, or
  // at once for a FIN without data
  reg dlv_free_valid;
  reg [CONN_W-1:0] dlv_free_conn;
  reg [ROWS_W-1:0] dlv_free_rows;
  wire free_valid = row_final || (cur_load && nd_empty);

  wire [SEG_CTR_W-1:0] seg_head_next = dlv_seg_head[dlv_free_conn*SEG_CTR_W+:SEG_CTR_W] + 1'b1;
  wire [ROW_CTR_W-1:0] row_head_next = dlv_row_head[dlv_free_conn*ROW_CTR_W+:ROW_CTR_W] +
      {{(ROW_CTR_W - ROWS_W) {1'b0}}, dlv_free_rows};

  // Burst ends taken by the consumer
  reg dlv_cons_end;
  wire cons_take = cons_valid && cons_ready;
  wire seg_done = cons_take && dlv_cons_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_seg_rd <= {(CONNS * SEG_CTR_W) {1'b0}};
      dlv_pend <= {CONNS{1'b0}};
      dlv_rr_last <= {CONN_W{1'b1}};
      dlv_rseg_rd_en <= 1'b0;
      dlv_rseg_ret <= 1'b0;
      dlv_nd_busy <= 1'b0;
      dlv_nd_valid <= 1'b0;
      dlv_flight <= {(CONNS * FLIGHT_W) {1'b0}};
      dlv_cur_valid <= 1'b0;
      dlv_eos_pend <= 1'b0;
      dlv_rxb_rd_en <= 1'b0;
      dlv_rxb_ret <= 1'b0;
      dlv_seg_head <= {(CONNS * SEG_CTR_W) {1'b0}};
      dlv_row_head <= {(CONNS * ROW_CTR_W) {1'b0}};
      dlv_conn_idle <= {CONNS{1'b1}};
      dlv_free_valid <= 1'b0;
    end else begin
      dlv_pend <= pend_now;
      dlv_rseg_rd_en <= desc_issue;
      dlv_rseg_ret <= dlv_rseg_rd_en;
      dlv_rxb_rd_en <= row_issue;
      dlv_rxb_ret <= dlv_rxb_rd_en;

      if (desc_issue) begin
        dlv_rr_last <= desc_conn;
        dlv_nd_busy <= 1'b1;
      end
      if (dlv_rseg_ret) begin
        dlv_nd_busy  <= 1'b0;
        dlv_nd_valid <= 1'b1;
      end else if (cur_load) begin
        dlv_nd_valid <= 1'b0;
      end

      // Segments in flight per connection, from prefetch to the burst's end taken
      for (conn = 0; conn < CONNS; conn = conn + 1) begin
        if (desc_issue && (desc_conn == conn[CONN_W-1:0])) begin
          dlv_seg_rd[conn*SEG_CTR_W+:SEG_CTR_W] <= desc_ctr + 1'b1;
        end
        if (dlv_free_valid && (dlv_free_conn == conn[CONN_W-1:0])) begin
          dlv_seg_head[conn*SEG_CTR_W+:SEG_CTR_W] <= seg_head_next;
          dlv_row_head[conn*ROW_CTR_W+:ROW_CTR_W] <= row_head_next;
        end
        if ((desc_issue && (desc_conn == conn[CONN_W-1:0])) &&
            !(seg_done && (cons_conn == conn[CONN_W-1:0]))) begin
          dlv_flight[conn*FLIGHT_W+:FLIGHT_W] <= dlv_flight[conn*FLIGHT_W+:FLIGHT_W] + 1'b1;
        end else if (!(desc_issue && (desc_conn == conn[CONN_W-1:0])) &&
                     (seg_done && (cons_conn == conn[CONN_W-1:0]))) begin
          dlv_flight[conn*FLIGHT_W+:FLIGHT_W] <= dlv_flight[conn*FLIGHT_W+:FLIGHT_W] - 1'b1;
        end
        dlv_conn_idle[conn] <= !pend_now[conn] &&
            (dlv_flight[conn*FLIGHT_W+:FLIGHT_W] == {FLIGHT_W{1'b0}}) &&
            !(rcv_seg_busy && (rcv_ev_conn == conn[CONN_W-1:0]));
      end

      if (cur_load) begin
        dlv_cur_valid <= !nd_empty;
        if (nd_empty) begin
          dlv_eos_pend <= 1'b1;
        end
      end else if (row_final) begin
        dlv_cur_valid <= 1'b0;
        dlv_eos_pend  <= dlv_cur_fin;
      end else if (eos_push) begin
        dlv_eos_pend <= 1'b0;
      end

      dlv_free_valid <= free_valid;
    end
  end

  always @(posedge clk) begin
    if (desc_issue) begin
      dlv_rseg_rd_idx <= desc_idx;
      dlv_nd_conn <= desc_conn;
    end
    if (dlv_rseg_ret) begin
      dlv_nd_desc <= rcv_rseg_rdata;
    end
    if (cur_load) begin
      dlv_cur_conn  <= dlv_nd_conn;
      dlv_cur_row   <= dlv_nd_desc[ROW_AW-1:0];
      dlv_cur_mask  <= row_mask(or_rxb_log2[dlv_nd_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W]);
      dlv_cur_rows  <= nd_rows;
      dlv_cur_left  <= nd_rows;
      dlv_cur_bytes <= nd_bytes;
      dlv_cur_fin   <= dlv_nd_desc[DESC_W-1];
      dlv_eos_conn  <= dlv_nd_conn;
    end else if (row_issue) begin
      dlv_cur_row   <= cur_row_next;
      dlv_cur_left  <= dlv_cur_left - 1'b1;
      dlv_cur_bytes <= cur_bytes_next;
    end
    if (free_valid) begin
      dlv_free_conn <= row_final ? dlv_cur_conn : dlv_nd_conn;
      dlv_free_rows <= row_final ? dlv_cur_rows : {ROWS_W{1'b0}};
    end
    if (row_issue) begin
      dlv_rxb_rd_row <= dlv_cur_row;
      dlv_rd_info <= {
        dlv_cur_conn, row_bytes0, row_has1, row_bytes1, row_final, row_final && !dlv_cur_fin, 1'b0
      };
    end
  end

  // Row queue and consumer beats

  reg dlv_sub;
  wire cons_load = !cons_valid || cons_ready;
  wire head_has1 = q_head[Q_HAS1];
  wire q_pop = cons_load && !q_empty && (dlv_sub || !head_has1);
  wire [Q_W-1:0] q_wdata = dlv_rxb_ret ?
      {dlv_rd_info[Q_W-ROW_W-1:Q_DATA], rcv_rxb_rdata, dlv_rd_info[Q_DATA-1:0]} :
      {dlv_eos_conn, {ROW_W{1'b0}}, 3'd0, 1'b0, 3'd0, 1'b1, 1'b1, 1'b1};

  amb_fifo #(
      .WIDTH(Q_W),
      .DEPTH(Q_DEPTH),
      .AW(Q_AW)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(dlv_rxb_ret || eos_push),
      .fifo_wdata(q_wdata),
      .fifo_pop(q_pop),
      .fifo_rdata(q_head),
      .fifo_empty(q_empty),
      .fifo_full(q_full),
      .fifo_count(q_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_valid <= 1'b0;
      cons_last <= 1'b0;
      cons_eos <= 1'b0;
      dlv_cons_end <= 1'b0;
      dlv_sub <= 1'b0;
    end else if (cons_load) begin
      cons_valid <= !q_empty;
      if (!q_empty) begin
        dlv_sub  <= !dlv_sub && head_has1;
        cons_eos <= q_head[Q_EOS];
        if (!dlv_sub && head_has1) begin
          cons_last <= 1'b0;
          dlv_cons_end <= 1'b0;
        end else begin
          cons_last <= q_head[Q_LAST];
          dlv_cons_end <= q_head[Q_SEG_END];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cons_load && !q_empty) begin
      cons_conn  <= q_head[Q_CONN+:CONN_W];
      cons_data  <= dlv_sub ? q_head[Q_DATA+WORD_W+:WORD_W] : q_head[Q_DATA+:WORD_W];
      cons_bytes <= dlv_sub ? q_head[Q_BYTES1+:BYTES_W] : q_head[Q_BYTES0+:BYTES_W];
    end
  end

endmodule
