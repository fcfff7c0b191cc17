// Formal harness for amb_table_access, bound into the unit
module amb_table_access_fv (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire rg_tbl_wr,
    input wire [7:0] rg_tbl_addr,
    input wire ta_busy,
    input wire [1:0] ta_err,
    input wire ta_we,
    input wire [3:0] ta_table,
    input wire ta_bank,
    input wire [12:0] ta_index,
    input wire [511:0] ta_wdata,
    input wire [6:0] ta_reqs,
    input wire [6:0] ta_acks
);

  `include "amb_regmap.vh"

  // Cycles from a request to its ack that the units are allowed
  localparam integer ACK_MAX = 3;

  // Busy cycles with initialization done, from the TBL_CMD write to the end of a command
  localparam integer BUSY_MAX = ACK_MAX + 2;

  // Reset in the first cycle only
  reg fv_started = 1'b0;

  always @(posedge clk) fv_started <= 1'b1;

  always @(*) assume (fv_started ? rst_n : !rst_n);

  wire fv_live = fv_started && rst_n;

  // Unit behaviour
  // A unit acks only its own request, with a one-cycle pulse, and at most ACK_MAX cycles
  // after the request rises. Initialization runs once after reset, so init_done never falls.
  reg [2:0] fv_req_age;
  reg fv_init_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_req_age   <= 3'd0;
      fv_init_seen <= 1'b0;
    end else begin
      if (ta_reqs == 7'd0 || (ta_reqs & ta_acks) != 7'd0) fv_req_age <= 3'd0;
      else fv_req_age <= fv_req_age + 3'd1;
      if (init_done) fv_init_seen <= 1'b1;
    end
  end

  always @(*) begin
    assume ((ta_acks & ~ta_reqs) == 7'd0);
    if (ta_reqs != 7'd0 && fv_req_age >= ACK_MAX[2:0]) assume ((ta_acks & ta_reqs) != 7'd0);
    if (fv_init_seen) assume (init_done);
  end

  // Previous cycle
  reg fv_busy_s1;
  reg fv_held_s1;
  reg fv_acked_s1;
  reg fv_check_s1;
  reg fv_start_s1;
  reg [6:0] fv_reqs_s1;
  reg fv_we_s1;
  reg [3:0] fv_table_s1;
  reg fv_bank_s1;
  reg [12:0] fv_index_s1;
  reg [511:0] fv_wdata_s1;

  wire fv_acked = (ta_reqs & ta_acks) != 7'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_busy_s1 <= 1'b0;
      fv_held_s1 <= 1'b0;
      fv_acked_s1 <= 1'b0;
      fv_check_s1 <= 1'b0;
      fv_start_s1 <= 1'b0;
      fv_reqs_s1 <= 7'd0;
      fv_we_s1 <= 1'b0;
      fv_table_s1 <= 4'd0;
      fv_bank_s1 <= 1'b0;
      fv_index_s1 <= 13'd0;
      fv_wdata_s1 <= 512'd0;
    end else begin
      fv_busy_s1 <= ta_busy;
      fv_held_s1 <= (ta_reqs != 7'd0) && !fv_acked;
      fv_acked_s1 <= fv_acked;
      fv_check_s1 <= ta_busy && (ta_reqs == 7'd0) && init_done;
      fv_start_s1 <= rg_tbl_wr && !ta_busy && (rg_tbl_addr == AMB_REG_TBL_CMD[7:0]);
      fv_reqs_s1 <= ta_reqs;
      fv_we_s1 <= ta_we;
      fv_table_s1 <= ta_table;
      fv_bank_s1 <= ta_bank;
      fv_index_s1 <= ta_index;
      fv_wdata_s1 <= ta_wdata;
    end
  end

  // Busy cycles since initialization was done
  reg [3:0] fv_busy_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_busy_age <= 4'd0;
    end else if (!ta_busy) begin
      fv_busy_age <= 4'd0;
    end else if (init_done) begin
      fv_busy_age <= fv_busy_age + 4'd1;
    end
  end

  wire fv_cmd_same = (ta_we == fv_we_s1) && (ta_table == fv_table_s1) &&
      (ta_bank == fv_bank_s1) && (ta_index == fv_index_s1);

  always @(*) begin
    if (fv_live) begin
      // One request at a time, only while busy
      a_req_onehot : assert ((ta_reqs & (ta_reqs - 7'd1)) == 7'd0);
      a_req_busy : assert (ta_reqs == 7'd0 || ta_busy);

      // A request holds with its command until its ack, then drops
      a_req_hold : assert (!fv_held_s1 || (ta_reqs == fv_reqs_s1 && fv_cmd_same));
      a_req_drop : assert (!fv_acked_s1 || (ta_reqs == 7'd0 && !ta_busy));

      // Command and staging words never change while busy
      a_cmd_stable : assert (!(fv_busy_s1 && ta_busy) || fv_cmd_same);
      a_stage_stable : assert (!ta_busy || ta_wdata == fv_wdata_s1);

      // A TBL_CMD write while idle starts a command, and ERR reads 0 until it ends
      a_cmd_starts : assert (!fv_start_s1 || ta_busy);
      a_err_clear_busy : assert (!ta_busy || ta_err == 2'd0);

      // A command ends within the bound once initialization is done
      a_check_moves : assert (!fv_check_s1 || !ta_busy || ta_reqs != 7'd0);
      a_busy_bound : assert (fv_busy_age <= BUSY_MAX[3:0]);
    end
  end

`ifdef FV_COVER
  // The bound is met, so it is exact, and a read and a write both complete
  always @(*) begin
    if (fv_live) begin
      c_bound_met : cover (fv_busy_age == BUSY_MAX[3:0]);
      c_read_done : cover (fv_acked && !ta_we);
      c_write_done : cover (fv_acked && ta_we);
    end
  end
`endif

endmodule

bind amb_table_access amb_table_access_fv u_table_access_fv (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .rg_tbl_wr(rg_tbl_wr),
    .rg_tbl_addr(rg_tbl_addr),
    .ta_busy(ta_busy),
    .ta_err(ta_err),
    .ta_we(ta_we),
    .ta_table(ta_table),
    .ta_bank(ta_bank),
    .ta_index(ta_index),
    .ta_wdata(ta_wdata),
    .ta_reqs({ta_tx_req, ta_ob_req, ta_re_req, ta_st_req, ta_lk_req, ta_fx_req, ta_hp_req}),
    .ta_acks({tx_ta_ack, ob_ta_ack, re_ta_ack, st_ta_ack, lk_ta_ack, fx_ta_ack, hp_ta_ack})
);
