# M73 against the unchanged fill, gate fill beside the gold fill inside the accept unit.
# The mutant writes a queue slot on cycles without a push. Such a write lands past the
# count, which nothing reads, unless four rows are queued with no pop, where it would
# overwrite the oldest row. The proof shows the two fills never differ in the unit, so the
# queue never reaches that state there. Run by hand against two gate copies that do differ:
# one that overflows at one row left after the pop and one that writes inverted row data
# both fail; one that overflows at two rows left passes, so pushes find at most one row.
[options]
mode prove

[engines]
abc scorr; pdr

[script]
# The gate fill runs on the gold fill's inputs inside the unit, and fill_pair asserts that
# every output and TX buffer pin of the two agree. While they agree the rest of the unit
# sees the same values, so a pass holds for the unit built with gate.v. The fill is proved
# inside the unit rather than alone with free inputs because the bound on its row queue is
# argued to come from the inputs the unit gives it (never a payload beat and a first beat
# in one cycle); a bare-fill proof was not run.

# Gate fill, TX buffer pins on its ports
read_slang -I rtl/include --keep-hierarchy --top amb_oe_accept_fill gate.v rtl/common/amb_ram_sp.v rtl/common/amb_fifo.v
blackbox amb_ram_sp*
hierarchy -top amb_oe_accept_fill
proc
flatten
expose -evert -sep _ t:amb_ram_sp*
rename amb_oe_accept_fill fill_gate
hierarchy -top fill_gate
design -stash gate_fill

# Unit with the gold fill
# The RAMs and the descriptor, store, walker and gate queue sub-modules are black boxes.
# Their outputs become free inputs, which covers anything they can drive.
read_slang -I rtl/include --keep-hierarchy --top amb_oe_accept gold.v rtl/amb_oe_accept.v rtl/amb_oe_accept_find.v rtl/amb_oe_accept_desc.v rtl/amb_oe_accept_store.v rtl/amb_oe_accept_walker.v rtl/amb_oe_gate_queue.v rtl/common/amb_ram_sp.v rtl/common/amb_fifo.v
blackbox amb_ram_sp* amb_oe_accept_desc* amb_oe_accept_store* amb_oe_accept_walker* amb_oe_gate_queue*
hierarchy -top amb_oe_accept
proc
flatten amb_oe_accept_fill$amb_oe_accept.u_fill
expose -evert -sep _ amb_oe_accept_fill$amb_oe_accept.u_fill/t:amb_ram_sp*
rename amb_oe_accept_fill$amb_oe_accept.u_fill fill_gold
expose -evert -sep _ amb_oe_accept/t:amb_oe_accept_desc* amb_oe_accept/t:amb_oe_accept_store* amb_oe_accept/t:amb_oe_accept_walker* amb_oe_accept/t:amb_oe_gate_queue*

# Pair in place of u_fill
design -copy-from gate_fill -as fill_gate fill_gate
read_verilog -sv -formal fill_pair.sv
chtype -set fill_pair amb_oe_accept/u_fill
hierarchy -top amb_oe_accept
prep -top amb_oe_accept
flatten
# Map the pad FIFO words to flops first, so that they get an init value too. Both fills
# then start from the same state, all zero, which is their reset state. rst_n stays free.
memory_map
setundef -zero -init
# The AIG flow maps adders with x on unused bits, which abc cannot take
techmap
opt -fast
setundef -zero

[files]
gold.v
gate.v
rtl

[file fill_pair.sv]
module fill_pair (
    input wire clk,
    input wire rst_n,
    input wire pw_valid,
    input wire [31:0] pw_data,
    input wire fs_first,
    input wire fs_start,
    input wire [9:0] fs_desc,
    input wire [12:0] fs_row,
    input wire [12:0] fs_mask,
    input wire [10:0] fs_len,
    input wire fs_cut,
    input wire [15:0] fs_sum,
    input wire fh_start,
    input wire [9:0] fh_desc,
    input wire [12:0] fh_row,
    input wire [12:0] fh_mask,
    input wire [10:0] fh_len,
    output wire acc_hmsg_rd_en,
    output wire [8:0] acc_hmsg_rd_addr,
    input wire [31:0] or_hmsg_rdata,
    output wire fh_busy,
    output wire fh_copied,
    input wire otx_txb_rd,
    input wire [12:0] otx_txb_row,
    output wire acc_txb_rvalid,
    output wire [63:0] acc_txb_rdata,
    output wire dlt_valid,
    output wire [9:0] dlt_desc,
    output wire dsb_valid,
    output wire [9:0] dsb_desc,
    output wire ddn_valid,
    output wire [9:0] ddn_desc,
    output wire sw_valid,
    output wire [9:0] sw_desc,
    output wire [15:0] sw_sum,
    output wire [2:0] pq_count,
    output wire [2:0] pad_count,
    output wire pq_overflow,
    output wire pad_overflow
);
  // Both copies read the same TX buffer data
  wire [63:0] txb_rdata = $anyseq;
  wire gold_en, gate_en, gold_we, gate_we;
  wire [12:0] gold_addr, gate_addr;
  wire [63:0] gold_wdata, gate_wdata;

  fill_gold gold (
      .clk(clk), .rst_n(rst_n), .pw_valid(pw_valid), .pw_data(pw_data), .fs_first(fs_first),
      .fs_start(fs_start), .fs_desc(fs_desc), .fs_row(fs_row), .fs_mask(fs_mask), .fs_len(fs_len),
      .fs_cut(fs_cut), .fs_sum(fs_sum), .fh_start(fh_start), .fh_desc(fh_desc), .fh_row(fh_row),
      .fh_mask(fh_mask), .fh_len(fh_len), .acc_hmsg_rd_en(acc_hmsg_rd_en),
      .acc_hmsg_rd_addr(acc_hmsg_rd_addr), .or_hmsg_rdata(or_hmsg_rdata), .fh_busy(fh_busy),
      .fh_copied(fh_copied), .otx_txb_rd(otx_txb_rd), .otx_txb_row(otx_txb_row),
      .acc_txb_rvalid(acc_txb_rvalid), .acc_txb_rdata(acc_txb_rdata), .dlt_valid(dlt_valid),
      .dlt_desc(dlt_desc), .dsb_valid(dsb_valid), .dsb_desc(dsb_desc), .ddn_valid(ddn_valid),
      .ddn_desc(ddn_desc), .sw_valid(sw_valid), .sw_desc(sw_desc), .sw_sum(sw_sum),
      .pq_count(pq_count), .pad_count(pad_count), .pq_overflow(pq_overflow),
      .pad_overflow(pad_overflow), .u_txb_clk(), .u_txb_ram_en(gold_en), .u_txb_ram_we(gold_we),
      .u_txb_ram_addr(gold_addr), .u_txb_ram_wdata(gold_wdata), .u_txb_ram_rdata(txb_rdata)
  );

  wire g_hmsg_rd_en, g_fh_busy, g_fh_copied, g_txb_rvalid, g_dlt_valid, g_dsb_valid, g_ddn_valid;
  wire g_sw_valid, g_pq_overflow, g_pad_overflow;
  wire [8:0] g_hmsg_rd_addr;
  wire [63:0] g_txb_rdata;
  wire [9:0] g_dlt_desc, g_dsb_desc, g_ddn_desc, g_sw_desc;
  wire [15:0] g_sw_sum;
  wire [2:0] g_pq_count, g_pad_count;

  fill_gate gate (
      .clk(clk), .rst_n(rst_n), .pw_valid(pw_valid), .pw_data(pw_data), .fs_first(fs_first),
      .fs_start(fs_start), .fs_desc(fs_desc), .fs_row(fs_row), .fs_mask(fs_mask), .fs_len(fs_len),
      .fs_cut(fs_cut), .fs_sum(fs_sum), .fh_start(fh_start), .fh_desc(fh_desc), .fh_row(fh_row),
      .fh_mask(fh_mask), .fh_len(fh_len), .acc_hmsg_rd_en(g_hmsg_rd_en),
      .acc_hmsg_rd_addr(g_hmsg_rd_addr), .or_hmsg_rdata(or_hmsg_rdata), .fh_busy(g_fh_busy),
      .fh_copied(g_fh_copied), .otx_txb_rd(otx_txb_rd), .otx_txb_row(otx_txb_row),
      .acc_txb_rvalid(g_txb_rvalid), .acc_txb_rdata(g_txb_rdata), .dlt_valid(g_dlt_valid),
      .dlt_desc(g_dlt_desc), .dsb_valid(g_dsb_valid), .dsb_desc(g_dsb_desc), .ddn_valid(g_ddn_valid),
      .ddn_desc(g_ddn_desc), .sw_valid(g_sw_valid), .sw_desc(g_sw_desc), .sw_sum(g_sw_sum),
      .pq_count(g_pq_count), .pad_count(g_pad_count), .pq_overflow(g_pq_overflow),
      .pad_overflow(g_pad_overflow), .u_txb_clk(), .u_txb_ram_en(gate_en), .u_txb_ram_we(gate_we),
      .u_txb_ram_addr(gate_addr), .u_txb_ram_wdata(gate_wdata), .u_txb_ram_rdata(txb_rdata)
  );

  always @(*) begin
    assert ({gold_en, gold_we, gold_addr, gold_wdata} == {gate_en, gate_we, gate_addr, gate_wdata});
    assert ({acc_hmsg_rd_en, acc_hmsg_rd_addr, fh_busy, fh_copied} ==
            {g_hmsg_rd_en, g_hmsg_rd_addr, g_fh_busy, g_fh_copied});
    assert ({acc_txb_rvalid, acc_txb_rdata} == {g_txb_rvalid, g_txb_rdata});
    assert ({dlt_valid, dlt_desc, dsb_valid, dsb_desc, ddn_valid, ddn_desc} ==
            {g_dlt_valid, g_dlt_desc, g_dsb_valid, g_dsb_desc, g_ddn_valid, g_ddn_desc});
    assert ({sw_valid, sw_desc, sw_sum} == {g_sw_valid, g_sw_desc, g_sw_sum});
    assert ({pq_count, pad_count, pq_overflow, pad_overflow} ==
            {g_pq_count, g_pad_count, g_pq_overflow, g_pad_overflow});
  end
endmodule
