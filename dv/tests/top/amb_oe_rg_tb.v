// Order-entry engine with the risk gate on its transmit path, for the system test
module amb_oe_rg_tb #(
    parameter integer RG_DELAY = 14
) (
    input wire clk,
    input wire rst_n,

    // Peer side
    input  wire [31:0] xgmii_rxd,
    input  wire [ 3:0] xgmii_rxc,
    output wire [31:0] xgmii_txd,
    output wire [ 3:0] xgmii_txc,

    // Engine to gate link, observed
    output wire [31:0] link_xgmii_d,
    output wire [ 3:0] link_xgmii_c,

    // Engine APB
    input  wire        oe_psel,
    input  wire        oe_penable,
    input  wire        oe_pwrite,
    input  wire [15:0] oe_paddr,
    input  wire [31:0] oe_pwdata,
    output wire [31:0] oe_prdata,
    output wire        oe_pready,
    output wire        oe_pslverr,
    output wire        oe_irq,

    // Gate APB
    input  wire        rg_psel,
    input  wire        rg_penable,
    input  wire        rg_pwrite,
    input  wire [15:0] rg_paddr,
    input  wire [31:0] rg_pwdata,
    output wire [31:0] rg_prdata,
    output wire        rg_pready,
    output wire        rg_pslverr,
    input  wire        rg_kill,
    output wire        rg_irq,

    // Message source
    input  wire        msg_valid,
    input  wire        msg_first,
    output wire        msg_ready,
    input  wire [31:0] msg_data,
    input  wire [ 3:0] msg_conn,
    input  wire [10:0] msg_len,
    input  wire [15:0] msg_tag,
    input  wire        msg_spec,
    input  wire [ 3:0] msg_group,
    input  wire        msg_sum_valid,
    input  wire [15:0] msg_sum,
    input  wire        res_valid,
    input  wire [ 3:0] res_group,
    input  wire        res_commit,

    // Reports
    output wire        rep_valid,
    input  wire        rep_ready,
    output wire [ 3:0] rep_conn,
    output wire [15:0] rep_tag,
    output wire [ 3:0] rep_reason,

    // Consumer
    output wire        cons_valid,
    input  wire        cons_ready,
    output wire [ 3:0] cons_conn,
    output wire [31:0] cons_data,
    output wire [ 2:0] cons_bytes,
    output wire        cons_last,
    output wire        cons_eos,

    // Gate rejects, observed
    output wire        rg_rej_valid,
    output wire [ 4:0] rg_rej_reason,
    output wire [ 2:0] rg_rej_class,
    output wire [ 8:0] rg_rej_msg_index,
    output wire        rg_rej_msg_valid,
    output wire [ 4:0] rg_rej_session,
    output wire        rg_rej_session_valid,
    output wire [11:0] rg_rej_instr,
    output wire        rg_rej_instr_valid,
    output wire        rg_rej_tcp,
    output wire [31:0] rg_rej_seq,
    output wire [63:0] rg_rej_ts
);

  amb_oe u_oe (
      .clk             (clk),
      .rst_n           (rst_n),
      .xgmii_rxd       (xgmii_rxd),
      .xgmii_rxc       (xgmii_rxc),
      .xgmii_txd       (link_xgmii_d),
      .xgmii_txc       (link_xgmii_c),
      .psel            (oe_psel),
      .penable         (oe_penable),
      .pwrite          (oe_pwrite),
      .paddr           (oe_paddr),
      .pwdata          (oe_pwdata),
      .prdata          (oe_prdata),
      .pready          (oe_pready),
      .pslverr         (oe_pslverr),
      .msg_valid       (msg_valid),
      .msg_first       (msg_first),
      .msg_ready       (msg_ready),
      .msg_data        (msg_data),
      .msg_conn        (msg_conn),
      .msg_len         (msg_len),
      .msg_tag         (msg_tag),
      .msg_spec        (msg_spec),
      .msg_group       (msg_group),
      .msg_sum_valid   (msg_sum_valid),
      .msg_sum         (msg_sum),
      .res_valid       (res_valid),
      .res_group       (res_group),
      .res_commit      (res_commit),
      .rep_valid       (rep_valid),
      .rep_ready       (rep_ready),
      .rep_conn        (rep_conn),
      .rep_tag         (rep_tag),
      .rep_reason      (rep_reason),
      .gate_rej_valid  (rg_rej_valid),
      .gate_rej_session(rg_rej_session),
      .gate_rej_tcp    (rg_rej_tcp),
      .gate_rej_seq    (rg_rej_seq),
      .cons_valid      (cons_valid),
      .cons_ready      (cons_ready),
      .cons_conn       (cons_conn),
      .cons_data       (cons_data),
      .cons_bytes      (cons_bytes),
      .cons_last       (cons_last),
      .cons_eos        (cons_eos),
      .irq             (oe_irq)
  );

  amb_rg #(
      .DELAY(RG_DELAY)
  ) u_rg (
      .clk              (clk),
      .rst_n            (rst_n),
      .xgmii_rxd        (link_xgmii_d),
      .xgmii_rxc        (link_xgmii_c),
      .xgmii_txd        (xgmii_txd),
      .xgmii_txc        (xgmii_txc),
      .psel             (rg_psel),
      .penable          (rg_penable),
      .pwrite           (rg_pwrite),
      .paddr            (rg_paddr),
      .pwdata           (rg_pwdata),
      .prdata           (rg_prdata),
      .pready           (rg_pready),
      .pslverr          (rg_pslverr),
      .kill             (rg_kill),
      .irq              (rg_irq),
      .rej_valid        (rg_rej_valid),
      .rej_reason       (rg_rej_reason),
      .rej_class        (rg_rej_class),
      .rej_msg_index    (rg_rej_msg_index),
      .rej_msg_valid    (rg_rej_msg_valid),
      .rej_session      (rg_rej_session),
      .rej_session_valid(rg_rej_session_valid),
      .rej_instr        (rg_rej_instr),
      .rej_instr_valid  (rg_rej_instr_valid),
      .rej_tcp          (rg_rej_tcp),
      .rej_seq          (rg_rej_seq),
      .rej_ts           (rg_rej_ts)
  );

endmodule
