// Event counters of the order-entry engine, 32 bits and wrapping, one per index of the
// register map. A clear wins over an event in the same cycle.
module amb_oe_regs_counters (
    clk,
    rst_n,
    cnt_clear,
    cnt_index,
    cnt_value,
    otx_ev_frames,
    otx_ev_data,
    otx_ev_resend,
    otx_ev_control,
    otx_ev_raw,
    otx_ev_poisoned,
    con_ev_rto,
    con_ev_fast_retransmit,
    acc_ev_cancelled,
    acc_ev_resolve_timeout,
    acc_ev_gate_reject,
    acc_ev_gate_ignored,
    acc_ev_underrun,
    acc_ev_sum_mismatch,
    rxm_ev_ok,
    rxm_ev_preamble_err,
    rxm_ev_abort,
    rxm_ev_runt,
    rxm_ev_oversize,
    rxm_ev_fcs_err,
    rxm_ev_init_drop,
    prs_ev_ip_csum,
    prs_ev_tcp_csum,
    prs_ev_fragment,
    prs_ev_malformed,
    or_ev_raw,
    or_ev_raw_drop,
    rcv_ev_segments,
    rcv_ev_out_of_order,
    rcv_ev_duplicate,
    con_ev_ack_unsent,
    con_ev_rst_drop,
    con_ev_syn_drop,
    acc_ev_drop_state,
    acc_ev_drop_length,
    acc_ev_drop_buffer,
    acc_ev_drop_desc,
    acc_ev_drop_spec_busy,
    con_ev_aborts,
    con_ev_dup_acks
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_regmap.vh"

  localparam integer CNT_W = AMB_OE_CNT_W;
  localparam integer CNT_INDEX_W = 6;
  localparam integer INC_W = 3;
  localparam [CNT_INDEX_W-1:0] CNT_COUNT = AMB_OE_COUNTERS[CNT_INDEX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [CNT_INDEX_W-1:0] cnt_index;
  output wire [CNT_W-1:0] cnt_value;
  input wire otx_ev_frames;
  input wire otx_ev_data;
  input wire otx_ev_resend;
  input wire otx_ev_control;
  input wire otx_ev_raw;
  input wire otx_ev_poisoned;
  input wire con_ev_rto;
  input wire con_ev_fast_retransmit;
  input wire acc_ev_cancelled;
  input wire acc_ev_resolve_timeout;
  input wire acc_ev_gate_reject;
  input wire acc_ev_gate_ignored;
  input wire acc_ev_underrun;
  input wire acc_ev_sum_mismatch;
  input wire rxm_ev_ok;
  input wire rxm_ev_preamble_err;
  input wire rxm_ev_abort;
  input wire rxm_ev_runt;
  input wire rxm_ev_oversize;
  input wire rxm_ev_fcs_err;
  input wire rxm_ev_init_drop;
  input wire prs_ev_ip_csum;
  input wire prs_ev_tcp_csum;
  input wire prs_ev_fragment;
  input wire prs_ev_malformed;
  input wire or_ev_raw;
  input wire or_ev_raw_drop;
  input wire rcv_ev_segments;
  input wire rcv_ev_out_of_order;
  input wire rcv_ev_duplicate;
  input wire con_ev_ack_unsent;
  input wire con_ev_rst_drop;
  input wire con_ev_syn_drop;
  input wire acc_ev_drop_state;
  input wire acc_ev_drop_length;
  input wire acc_ev_drop_buffer;
  input wire acc_ev_drop_desc;
  input wire acc_ev_drop_spec_busy;
  input wire con_ev_aborts;
  input wire con_ev_dup_acks;

  reg [CNT_W-1:0] cnt_q[0:AMB_OE_COUNTERS-1];
  wire [INC_W-1:0] cnt_inc[0:AMB_OE_COUNTERS-1];

  // Receive MAC failures, which name one reason each
  wire [INC_W-1:0] cnt_mac_fail = {2'b00, rxm_ev_preamble_err} + {2'b00, rxm_ev_abort} +
      {2'b00, rxm_ev_runt} + {2'b00, rxm_ev_oversize} + {2'b00, rxm_ev_fcs_err} +
      {2'b00, rxm_ev_init_drop};

  // Increments by index
  assign cnt_inc[AMB_OE_CNT_TX_FRAMES] = {2'b00, otx_ev_frames};
  assign cnt_inc[AMB_OE_CNT_TX_DATA] = {2'b00, otx_ev_data};
  assign cnt_inc[AMB_OE_CNT_TX_RESEND] = {2'b00, otx_ev_resend};
  assign cnt_inc[AMB_OE_CNT_TX_CONTROL] = {2'b00, otx_ev_control};
  assign cnt_inc[AMB_OE_CNT_TX_RAW] = {2'b00, otx_ev_raw};
  assign cnt_inc[AMB_OE_CNT_TX_POISONED] = {2'b00, otx_ev_poisoned};
  assign cnt_inc[AMB_OE_CNT_RTO] = {2'b00, con_ev_rto};
  assign cnt_inc[AMB_OE_CNT_FAST_RETRANSMIT] = {2'b00, con_ev_fast_retransmit};
  assign cnt_inc[AMB_OE_CNT_CANCELLED] = {2'b00, acc_ev_cancelled};
  assign cnt_inc[AMB_OE_CNT_RESOLVE_TIMEOUT] = {2'b00, acc_ev_resolve_timeout};
  assign cnt_inc[AMB_OE_CNT_GATE_REJECT] = {2'b00, acc_ev_gate_reject};
  assign cnt_inc[AMB_OE_CNT_GATE_IGNORED] = {2'b00, acc_ev_gate_ignored};
  assign cnt_inc[AMB_OE_CNT_UNDERRUN] = {2'b00, acc_ev_underrun};
  assign cnt_inc[AMB_OE_CNT_SUM_MISMATCH] = {2'b00, acc_ev_sum_mismatch};
  assign cnt_inc[AMB_OE_CNT_RX_FRAMES] = {2'b00, rxm_ev_ok};
  assign cnt_inc[AMB_OE_CNT_RX_MAC_FAIL] = cnt_mac_fail;
  assign cnt_inc[AMB_OE_CNT_RX_IP_CSUM] = {2'b00, prs_ev_ip_csum};
  assign cnt_inc[AMB_OE_CNT_RX_TCP_CSUM] = {2'b00, prs_ev_tcp_csum};
  assign cnt_inc[AMB_OE_CNT_RX_FRAGMENT] = {2'b00, prs_ev_fragment};
  assign cnt_inc[AMB_OE_CNT_RX_MALFORMED] = {2'b00, prs_ev_malformed};
  assign cnt_inc[AMB_OE_CNT_RX_RAW] = {2'b00, or_ev_raw};
  assign cnt_inc[AMB_OE_CNT_RX_RAW_DROP] = {2'b00, or_ev_raw_drop};
  assign cnt_inc[AMB_OE_CNT_RX_SEGMENTS] = {2'b00, rcv_ev_segments};
  assign cnt_inc[AMB_OE_CNT_RX_OUT_OF_ORDER] = {2'b00, rcv_ev_out_of_order};
  assign cnt_inc[AMB_OE_CNT_RX_DUPLICATE] = {2'b00, rcv_ev_duplicate};
  assign cnt_inc[AMB_OE_CNT_RX_ACK_UNSENT] = {2'b00, con_ev_ack_unsent};
  assign cnt_inc[AMB_OE_CNT_RX_RST_DROP] = {2'b00, con_ev_rst_drop};
  assign cnt_inc[AMB_OE_CNT_RX_SYN_DROP] = {2'b00, con_ev_syn_drop};
  assign cnt_inc[AMB_OE_CNT_DROP_STATE] = {2'b00, acc_ev_drop_state};
  assign cnt_inc[AMB_OE_CNT_DROP_LENGTH] = {2'b00, acc_ev_drop_length};
  assign cnt_inc[AMB_OE_CNT_DROP_BUFFER] = {2'b00, acc_ev_drop_buffer};
  assign cnt_inc[AMB_OE_CNT_DROP_DESC] = {2'b00, acc_ev_drop_desc};
  assign cnt_inc[AMB_OE_CNT_DROP_SPEC_BUSY] = {2'b00, acc_ev_drop_spec_busy};
  assign cnt_inc[AMB_OE_CNT_ABORTS] = {2'b00, con_ev_aborts};
  assign cnt_inc[AMB_OE_CNT_DUP_ACKS] = {2'b00, con_ev_dup_acks};

  genvar cnt_g;
  generate
    for (cnt_g = 0; cnt_g < AMB_OE_COUNTERS; cnt_g = cnt_g + 1) begin : g_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q[cnt_g] <= {CNT_W{1'b0}};
        end else if (cnt_clear) begin
          cnt_q[cnt_g] <= {CNT_W{1'b0}};
        end else begin
          cnt_q[cnt_g] <= cnt_q[cnt_g] + {{(CNT_W - INC_W) {1'b0}}, cnt_inc[cnt_g]};
        end
      end
    end
  endgenerate

  // Read selection, indices past the last counter read zero
  assign cnt_value = (cnt_index < CNT_COUNT) ? cnt_q[cnt_index] : {CNT_W{1'b0}};

endmodule
