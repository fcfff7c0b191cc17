// Descriptor RAMs of the accept unit and the scheduler's read port.
// One RAM holds the fields written at admission, the other the computed sum. The
// scheduler's read takes the port in the cycle it is asked for, so writes wait in short
// queues, and a read of a descriptor whose write still waits is served from the queue.
module amb_oe_accept_store (
    clk,
    rst_n,
    dw_valid,
    dw_desc,
    dw_seq,
    dw_len,
    dw_row,
    dw_sum,
    sw_valid,
    sw_desc,
    sw_sum,
    sch_desc_rd,
    sch_desc_idx,
    lk_sched_desc,
    lk_sched_live,
    lk_sched_ready,
    lk_sched_sent,
    lk_sched_done,
    acc_desc_valid,
    acc_desc_live,
    acc_desc_seq,
    acc_desc_len,
    acc_desc_sum,
    acc_desc_row,
    acc_desc_ready,
    acc_desc_sent,
    dq_count,
    sq_count,
    store_overflow
);

  `include "amb_oe_defs.vh"

  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer SEQ_W = AMB_OE_SEQ_W;
  localparam integer LEN_W = AMB_OE_LEN_W;
  localparam integer ROW_AW = AMB_OE_TXB_AW;
  localparam integer SUM_W = AMB_OE_SUM_W;
  localparam integer DEPTH = 4;
  localparam integer DW = SEQ_W + LEN_W + ROW_AW + SUM_W;

  input wire clk;
  input wire rst_n;

  // Admission fields
  input wire dw_valid;
  input wire [AW-1:0] dw_desc;
  input wire [SEQ_W-1:0] dw_seq;
  input wire [LEN_W-1:0] dw_len;
  input wire [ROW_AW-1:0] dw_row;
  input wire [SUM_W-1:0] dw_sum;

  // Computed sums
  input wire sw_valid;
  input wire [AW-1:0] sw_desc;
  input wire [SUM_W-1:0] sw_sum;

  // Scheduler read
  input wire sch_desc_rd;
  input wire [AW-1:0] sch_desc_idx;
  output wire [AW-1:0] lk_sched_desc;
  input wire lk_sched_live;
  input wire lk_sched_ready;
  input wire lk_sched_sent;
  input wire lk_sched_done;
  output reg acc_desc_valid;
  output reg acc_desc_live;
  output reg [SEQ_W-1:0] acc_desc_seq;
  output reg [LEN_W-1:0] acc_desc_len;
  output reg [SUM_W-1:0] acc_desc_sum;
  output reg [ROW_AW-1:0] acc_desc_row;
  output reg acc_desc_ready;
  output reg acc_desc_sent;

  // For the checker
  output wire [2:0] dq_count;
  output wire [2:0] sq_count;
  output wire store_overflow;

  // Write queues, oldest in entry 0
  reg [2:0] dq_count_q;
  reg [AW-1:0] dq_desc_q[0:DEPTH-1];
  reg [DW-1:0] dq_data_q[0:DEPTH-1];
  reg [2:0] sq_count_q;
  reg [AW-1:0] sq_desc_q[0:DEPTH-1];
  reg [SUM_W-1:0] sq_data_q[0:DEPTH-1];

  wire [DW-1:0] dw_data = {dw_seq, dw_len, dw_row, dw_sum};
  wire dq_pop = !sch_desc_rd && dq_count_q != 3'd0;
  wire sq_pop = !sch_desc_rd && sq_count_q != 3'd0;
  wire [2:0] dq_at = dq_count_q - {2'd0, dq_pop};
  wire [2:0] sq_at = sq_count_q - {2'd0, sq_pop};
  wire dq_over = dw_valid && dq_at == DEPTH[2:0];
  wire sq_over = sw_valid && sq_at == DEPTH[2:0];

  assign dq_count = dq_count_q;
  assign sq_count = sq_count_q;
  assign store_overflow = dq_over || sq_over;

  wire [DW-1:0] dram_rdata;
  wire [SUM_W-1:0] sram_rdata;

  amb_ram_sp #(
      .WIDTH(DW),
      .DEPTH(AMB_OE_MDESC),
      .AW(AMB_OE_MDESC_AW)
  ) u_dram (
      .clk(clk),
      .ram_en(sch_desc_rd || dq_pop),
      .ram_we(!sch_desc_rd),
      .ram_addr(sch_desc_rd ? sch_desc_idx : dq_desc_q[0]),
      .ram_wdata(dq_data_q[0]),
      .ram_rdata(dram_rdata)
  );

  amb_ram_sp #(
      .WIDTH(AMB_OE_SUM_W),
      .DEPTH(AMB_OE_MDESC),
      .AW(AMB_OE_MDESC_AW)
  ) u_sram (
      .clk(clk),
      .ram_en(sch_desc_rd || sq_pop),
      .ram_we(!sch_desc_rd),
      .ram_addr(sch_desc_rd ? sch_desc_idx : sq_desc_q[0]),
      .ram_wdata(sq_data_q[0]),
      .ram_rdata(sram_rdata)
  );

  // Writes not yet in the RAMs, the newest last
  reg d_hit;
  reg [DW-1:0] d_snap;
  reg s_hit;
  reg [SUM_W-1:0] s_snap;
  integer k;
  always @(*) begin
    d_hit  = 1'b0;
    d_snap = dw_data;
    s_hit  = 1'b0;
    s_snap = sw_sum;
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (k < dq_count_q && dq_desc_q[k] == sch_desc_idx) begin
        d_hit  = 1'b1;
        d_snap = dq_data_q[k];
      end
      if (k < sq_count_q && sq_desc_q[k] == sch_desc_idx) begin
        s_hit  = 1'b1;
        s_snap = sq_data_q[k];
      end
    end
    if (dw_valid && dw_desc == sch_desc_idx) begin
      d_hit  = 1'b1;
      d_snap = dw_data;
    end
    if (sw_valid && sw_desc == sch_desc_idx) begin
      s_hit  = 1'b1;
      s_snap = sw_sum;
    end
  end

  reg rd_q;
  reg [AW-1:0] rd_desc_q;
  reg d_hit_q;
  reg [DW-1:0] d_snap_q;
  reg s_hit_q;
  reg [SUM_W-1:0] s_snap_q;

  assign lk_sched_desc = rd_desc_q;
  wire [DW-1:0] d_data = d_hit_q ? d_snap_q : dram_rdata;
  wire [SUM_W-1:0] s_data = s_hit_q ? s_snap_q : sram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_count_q <= 3'd0;
      sq_count_q <= 3'd0;
      for (k = 0; k < DEPTH; k = k + 1) begin
        dq_desc_q[k] <= {AW{1'b0}};
        dq_data_q[k] <= {DW{1'b0}};
        sq_desc_q[k] <= {AW{1'b0}};
        sq_data_q[k] <= {SUM_W{1'b0}};
      end
      rd_q <= 1'b0;
      rd_desc_q <= {AW{1'b0}};
      d_hit_q <= 1'b0;
      d_snap_q <= {DW{1'b0}};
      s_hit_q <= 1'b0;
      s_snap_q <= {SUM_W{1'b0}};
      acc_desc_valid <= 1'b0;
      acc_desc_live <= 1'b0;
      acc_desc_seq <= {SEQ_W{1'b0}};
      acc_desc_len <= {LEN_W{1'b0}};
      acc_desc_sum <= {SUM_W{1'b0}};
      acc_desc_row <= {ROW_AW{1'b0}};
      acc_desc_ready <= 1'b0;
      acc_desc_sent <= 1'b0;
    end else begin
      // Queues
      dq_count_q <= dq_at + {2'd0, dw_valid && !dq_over};
      sq_count_q <= sq_at + {2'd0, sw_valid && !sq_over};
      for (k = 0; k < DEPTH - 1; k = k + 1) begin
        if (dq_pop) begin
          dq_desc_q[k] <= dq_desc_q[k+1];
          dq_data_q[k] <= dq_data_q[k+1];
        end
        if (sq_pop) begin
          sq_desc_q[k] <= sq_desc_q[k+1];
          sq_data_q[k] <= sq_data_q[k+1];
        end
      end
      if (dw_valid && !dq_over) begin
        dq_desc_q[dq_at[1:0]] <= dw_desc;
        dq_data_q[dq_at[1:0]] <= dw_data;
      end
      if (sw_valid && !sq_over) begin
        sq_desc_q[sq_at[1:0]] <= sw_desc;
        sq_data_q[sq_at[1:0]] <= sw_sum;
      end

      // Read pipeline
      rd_q <= sch_desc_rd;
      if (sch_desc_rd) begin
        rd_desc_q <= sch_desc_idx;
        d_hit_q   <= d_hit;
        d_snap_q  <= d_snap;
        s_hit_q   <= s_hit;
        s_snap_q  <= s_snap;
      end
      acc_desc_valid <= rd_q;
      if (rd_q) begin
        acc_desc_live <= lk_sched_live;
        {acc_desc_seq, acc_desc_len, acc_desc_row} <= d_data[DW-1:SUM_W];
        acc_desc_sum <= lk_sched_done ? s_data : d_data[SUM_W-1:0];
        acc_desc_ready <= lk_sched_ready;
        acc_desc_sent <= lk_sched_sent;
      end
    end
  end

endmodule
