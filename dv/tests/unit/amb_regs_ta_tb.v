// Registers and table access with a memory-backed responder on every host port
module amb_regs_ta_tb (
    input wire clk,
    input wire rst_n,

    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [15:0] paddr,
    input wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire pready,
    output wire pslverr,

    input wire kill_sync,
    input wire init_done,
    input wire [63:0] cc_next_oid,
    input wire tx_htx_busy,
    input wire rxm_frame_start,
    input wire rxm_frame_bank,
    input wire cc_frame_retire,
    input wire cc_frame_retire_bank,
    input wire [1:0] cc_bank_busy,
    input wire tx_ts_valid,
    input wire [63:0] tx_ts_rx,
    input wire [57:0] cnt_inc,
    input wire [6:0] tb_hold,

    output wire [13:0] rg_max_frame,
    output wire rg_active_bank,
    output wire [63:0] rg_now,
    output wire [31:0] rg_hash_seed0,
    output wire [31:0] rg_hash_seed1,
    output wire rg_kill,
    output wire [15:0] rg_rate_refill,
    output wire [15:0] rg_rate_burst,
    output wire rg_rate_load,
    output wire rg_oid_load,
    output wire [63:0] rg_oid_value,
    output wire rg_htx_send,
    output wire [11:0] rg_htx_len,
    output wire rg_swap_pending,
    output wire ta_busy,

    output wire ta_we,
    output wire [3:0] ta_table,
    output wire ta_bank,
    output wire [12:0] ta_index,
    output wire [511:0] ta_wdata,
    output wire [6:0] tb_req,
    output wire [6:0] tb_ack
);

  wire rg_tbl_wr;
  wire [7:0] rg_tbl_addr;
  wire [31:0] rg_tbl_wdata;
  wire [1:0] ta_err;
  wire [511:0] tb_rdata[7];

  amb_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .kill_sync(kill_sync),
      .init_done(init_done),
      .rg_max_frame(rg_max_frame),
      .rg_active_bank(rg_active_bank),
      .rg_now(rg_now),
      .rg_hash_seed0(rg_hash_seed0),
      .rg_hash_seed1(rg_hash_seed1),
      .rg_kill(rg_kill),
      .rg_rate_refill(rg_rate_refill),
      .rg_rate_burst(rg_rate_burst),
      .rg_rate_load(rg_rate_load),
      .rg_oid_load(rg_oid_load),
      .rg_oid_value(rg_oid_value),
      .rg_htx_send(rg_htx_send),
      .rg_htx_len(rg_htx_len),
      .cc_next_oid(cc_next_oid),
      .tx_htx_busy(tx_htx_busy),
      .rxm_frame_start(rxm_frame_start),
      .rxm_frame_bank(rxm_frame_bank),
      .cc_frame_retire(cc_frame_retire),
      .cc_frame_retire_bank(cc_frame_retire_bank),
      .cc_bank_busy(cc_bank_busy),
      .tx_ts_valid(tx_ts_valid),
      .tx_ts_rx(tx_ts_rx),
      .cnt_inc(cnt_inc),
      .rg_tbl_wr(rg_tbl_wr),
      .rg_tbl_addr(rg_tbl_addr),
      .rg_tbl_wdata(rg_tbl_wdata),
      .rg_swap_pending(rg_swap_pending),
      .ta_busy(ta_busy),
      .ta_err(ta_err),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata)
  );

  amb_table_access u_table_access (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .rg_tbl_wr(rg_tbl_wr),
      .rg_tbl_addr(rg_tbl_addr),
      .rg_tbl_wdata(rg_tbl_wdata),
      .rg_active_bank(rg_active_bank),
      .rg_swap_pending(rg_swap_pending),
      .tx_htx_busy(tx_htx_busy),
      .ta_busy(ta_busy),
      .ta_err(ta_err),
      .ta_we(ta_we),
      .ta_table(ta_table),
      .ta_bank(ta_bank),
      .ta_index(ta_index),
      .ta_wdata(ta_wdata),
      .ta_hp_req(tb_req[0]),
      .ta_fx_req(tb_req[1]),
      .ta_lk_req(tb_req[2]),
      .ta_st_req(tb_req[3]),
      .ta_re_req(tb_req[4]),
      .ta_ob_req(tb_req[5]),
      .ta_tx_req(tb_req[6]),
      .hp_ta_ack(tb_ack[0]),
      .fx_ta_ack(tb_ack[1]),
      .lk_ta_ack(tb_ack[2]),
      .st_ta_ack(tb_ack[3]),
      .re_ta_ack(tb_ack[4]),
      .ob_ta_ack(tb_ack[5]),
      .tx_ta_ack(tb_ack[6]),
      .hp_ta_rdata(tb_rdata[0]),
      .fx_ta_rdata(tb_rdata[1]),
      .lk_ta_rdata(tb_rdata[2]),
      .st_ta_rdata(tb_rdata[3]),
      .re_ta_rdata(tb_rdata[4]),
      .ob_ta_rdata(tb_rdata[5]),
      .tx_ta_rdata(tb_rdata[6])
  );

  // Host port responders, 16 rows each at {table[0], bank, index[1:0]}
  genvar port;
  generate
    for (port = 0; port < 7; port = port + 1) begin : g_port
      reg [511:0] mem[16];
      reg ack_q;
      reg [511:0] rdata_q;
      wire [3:0] row = {ta_table[0], ta_bank, ta_index[1:0]};
      wire take = tb_req[port] & ~ack_q & ~tb_hold[port];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ack_q <= 1'b0;
        end else begin
          ack_q <= take;
        end
      end

      always @(posedge clk) begin
        if (take) begin
          if (ta_we) begin
            mem[row] <= ta_wdata;
          end
          rdata_q <= mem[row];
        end
      end

      assign tb_ack[port]   = ack_q;
      assign tb_rdata[port] = rdata_q;
    end
  endgenerate

endmodule
