// Receive MAC, parser, receive and delivery units, wired as in the top level
module amb_oe_rx_path_tb (
    input wire clk,
    input wire rst_n,
    input wire [31:0] xgmii_rxd,
    input wire [3:0] xgmii_rxc,
    input wire init_done,
    input wire [16*4-1:0] con_state,
    input wire [16*32-1:0] con_rcv_nxt,
    input wire [16*32-1:0] con_snd_max,
    input wire [16*11-1:0] con_send_limit,
    input wire [16*32-1:0] or_peer_ip,
    input wire [16*16-1:0] or_peer_port,
    input wire [16*16-1:0] or_local_port,
    input wire [16*13-1:0] or_rxb_base,
    input wire [16*4-1:0] or_rxb_log2,
    input wire [16*9-1:0] or_rseg_base,
    input wire [16*4-1:0] or_rseg_log2,
    input wire cons_ready,
    output wire cons_valid,
    output wire [3:0] cons_conn,
    output wire [31:0] cons_data,
    output wire [2:0] cons_bytes,
    output wire cons_last,
    output wire cons_eos,
    output wire rcv_ev_valid,
    output wire [3:0] rcv_ev_conn,
    output wire [10:0] rcv_ev_taken,
    output wire [1:0] rcv_ev_data,
    output wire rcv_ev_fin,
    output wire rcv_ev_drop,
    output wire [16*16-1:0] rcv_wnd,
    output wire prs_raw_end,
    output wire prs_raw_keep,
    output wire [15:0] dlv_conn_idle
);

  localparam [13:0] MAX_FRAME = 14'd1522;

  wire rxm_valid;
  wire [31:0] rxm_data;
  wire [3:0] rxm_be;
  wire rxm_sof;
  wire [13:0] rxm_offset;
  wire rxm_verdict_valid;
  wire rxm_verdict_pass;

  amb_rx_mac u_rx_mac (
      .clk(clk),
      .rst_n(rst_n),
      .xgmii_rxd(xgmii_rxd),
      .xgmii_rxc(xgmii_rxc),
      .rg_max_frame(MAX_FRAME),
      .rg_active_bank(1'b0),
      .rg_now(64'd0),
      .init_done(init_done),
      .rxm_valid(rxm_valid),
      .rxm_data(rxm_data),
      .rxm_be(rxm_be),
      .rxm_sof(rxm_sof),
      .rxm_offset(rxm_offset),
      .rxm_bank(),
      .rxm_ts(),
      .rxm_verdict_valid(rxm_verdict_valid),
      .rxm_verdict_pass(rxm_verdict_pass),
      .rxm_verdict_bank(),
      .rxm_frame_start(),
      .rxm_frame_bank(),
      .rxm_ev_frame(),
      .rxm_ev_ok(),
      .rxm_ev_preamble_err(),
      .rxm_ev_abort(),
      .rxm_ev_runt(),
      .rxm_ev_oversize(),
      .rxm_ev_fcs_err(),
      .rxm_ev_init_drop()
  );

  wire prs_hdr_valid;
  wire [3:0] prs_conn;
  wire [31:0] prs_seq;
  wire [31:0] prs_ack;
  wire [5:0] prs_flags;
  wire [15:0] prs_wnd;
  wire prs_mss_valid;
  wire [15:0] prs_mss;
  wire [10:0] prs_len;
  wire prs_pay_valid;
  wire [31:0] prs_pay_data;
  wire [3:0] prs_pay_be;
  wire prs_end_valid;
  wire prs_end_pass;

  amb_oe_parser u_parser (
      .clk(clk),
      .rst_n(rst_n),
      .rxm_valid(rxm_valid),
      .rxm_data(rxm_data),
      .rxm_be(rxm_be),
      .rxm_sof(rxm_sof),
      .rxm_offset(rxm_offset),
      .rxm_verdict_valid(rxm_verdict_valid),
      .rxm_verdict_pass(rxm_verdict_pass),
      .con_state(con_state),
      .or_peer_ip(or_peer_ip),
      .or_peer_port(or_peer_port),
      .or_local_port(or_local_port),
      .prs_hdr_valid(prs_hdr_valid),
      .prs_conn(prs_conn),
      .prs_seq(prs_seq),
      .prs_ack(prs_ack),
      .prs_flags(prs_flags),
      .prs_wnd(prs_wnd),
      .prs_mss_valid(prs_mss_valid),
      .prs_mss(prs_mss),
      .prs_len(prs_len),
      .prs_pay_valid(prs_pay_valid),
      .prs_pay_data(prs_pay_data),
      .prs_pay_be(prs_pay_be),
      .prs_end_valid(prs_end_valid),
      .prs_end_pass(prs_end_pass),
      .prs_raw_valid(),
      .prs_raw_data(),
      .prs_raw_sof(),
      .prs_raw_end(prs_raw_end),
      .prs_raw_keep(prs_raw_keep),
      .prs_raw_kind(),
      .prs_raw_len(),
      .prs_ev_ip_csum(),
      .prs_ev_tcp_csum(),
      .prs_ev_fragment(),
      .prs_ev_malformed()
  );

  wire [16*10-1:0] rcv_seg_tail;
  wire [63:0] rcv_rxb_rdata;
  wire [24:0] rcv_rseg_rdata;
  wire rcv_phase;
  wire rcv_seg_busy;
  wire dlv_rxb_rd_en;
  wire [12:0] dlv_rxb_rd_row;
  wire dlv_rseg_rd_en;
  wire [8:0] dlv_rseg_rd_idx;
  wire [16*10-1:0] dlv_seg_head;
  wire [16*14-1:0] dlv_row_head;

  amb_oe_receive u_receive (
      .clk(clk),
      .rst_n(rst_n),
      .prs_hdr_valid(prs_hdr_valid),
      .prs_conn(prs_conn),
      .prs_seq(prs_seq),
      .prs_ack(prs_ack),
      .prs_flags(prs_flags),
      .prs_wnd(prs_wnd),
      .prs_mss_valid(prs_mss_valid),
      .prs_mss(prs_mss),
      .prs_len(prs_len),
      .prs_pay_valid(prs_pay_valid),
      .prs_pay_data(prs_pay_data),
      .prs_end_valid(prs_end_valid),
      .prs_end_pass(prs_end_pass),
      .con_state(con_state),
      .con_rcv_nxt(con_rcv_nxt),
      .con_snd_max(con_snd_max),
      .con_send_limit(con_send_limit),
      .or_rxb_base(or_rxb_base),
      .or_rxb_log2(or_rxb_log2),
      .or_rseg_base(or_rseg_base),
      .or_rseg_log2(or_rseg_log2),
      .dlv_row_head(dlv_row_head),
      .dlv_seg_head(dlv_seg_head),
      .dlv_rxb_rd_en(dlv_rxb_rd_en),
      .dlv_rxb_rd_row(dlv_rxb_rd_row),
      .dlv_rseg_rd_en(dlv_rseg_rd_en),
      .dlv_rseg_rd_idx(dlv_rseg_rd_idx),
      .rcv_ev_valid(rcv_ev_valid),
      .rcv_ev_conn(rcv_ev_conn),
      .rcv_ev_seq(),
      .rcv_ev_ack(),
      .rcv_ev_flags(),
      .rcv_ev_wnd(),
      .rcv_ev_mss_valid(),
      .rcv_ev_mss(),
      .rcv_ev_len(),
      .rcv_ev_taken(rcv_ev_taken),
      .rcv_ev_data(rcv_ev_data),
      .rcv_ev_fin(rcv_ev_fin),
      .rcv_ev_drop(rcv_ev_drop),
      .rcv_wnd(rcv_wnd),
      .rcv_wnd_open(),
      .rcv_wnd_open_conn(),
      .rcv_seg_tail(rcv_seg_tail),
      .rcv_rxb_rdata(rcv_rxb_rdata),
      .rcv_rseg_rdata(rcv_rseg_rdata),
      .rcv_phase(rcv_phase),
      .rcv_ev_segments(),
      .rcv_ev_out_of_order(),
      .rcv_ev_duplicate(),
      .rcv_seg_busy(rcv_seg_busy),
      .rcv_init_done()
  );

  amb_oe_deliver u_deliver (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_seg_tail(rcv_seg_tail),
      .rcv_rxb_rdata(rcv_rxb_rdata),
      .rcv_rseg_rdata(rcv_rseg_rdata),
      .rcv_phase(rcv_phase),
      .rcv_seg_busy(rcv_seg_busy),
      .rcv_ev_conn(rcv_ev_conn),
      .or_rxb_log2(or_rxb_log2),
      .or_rseg_base(or_rseg_base),
      .or_rseg_log2(or_rseg_log2),
      .cons_ready(cons_ready),
      .cons_valid(cons_valid),
      .cons_conn(cons_conn),
      .cons_data(cons_data),
      .cons_bytes(cons_bytes),
      .cons_last(cons_last),
      .cons_eos(cons_eos),
      .dlv_rxb_rd_en(dlv_rxb_rd_en),
      .dlv_rxb_rd_row(dlv_rxb_rd_row),
      .dlv_rseg_rd_en(dlv_rseg_rd_en),
      .dlv_rseg_rd_idx(dlv_rseg_rd_idx),
      .dlv_seg_head(dlv_seg_head),
      .dlv_row_head(dlv_row_head),
      .dlv_conn_idle(dlv_conn_idle)
  );

endmodule
