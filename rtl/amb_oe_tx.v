// Frame builder of the order-entry engine. A frame command is taken in one cycle while
// otx_idle is high, and the connection's fields are captured with it. From the next cycle
// we build one word a cycle: the Ethernet, IPv4 and TCP header, then the payload read from
// the TX buffer two bytes into a word, then zero padding. A data frame whose group is
// still unresolved when its padding ends keeps padding until the accept unit releases it
// or the frame reaches MAX_FRAME, and amb_oe_tx_xgmii adds the FCS, good or poisoned.
module amb_oe_tx (
    clk,
    rst_n,
    or_max_frame,
    or_mss,
    or_local_mac,
    or_local_ip,
    or_peer_ip,
    or_peer_port,
    or_local_port,
    or_peer_mac,
    or_vlan_en,
    or_tci,
    or_txb_log2,
    or_raw_len,
    or_raw_rdata,
    sch_frm_valid,
    sch_frm_kind,
    sch_frm_conn,
    sch_frm_seq,
    sch_frm_ack,
    sch_frm_wnd,
    sch_frm_flags,
    sch_frm_desc,
    sch_frm_len,
    sch_frm_sum,
    sch_frm_row,
    sch_frm_first,
    acc_txb_rvalid,
    acc_txb_rdata,
    acc_wire_hold,
    acc_wire_poison,
    con_abort_valid,
    con_abort_conn,
    xgmii_txd,
    xgmii_txc,
    otx_idle,
    otx_txb_rd,
    otx_txb_row,
    otx_wire_valid,
    otx_wire_desc,
    otx_raw_pop,
    otx_end_valid,
    otx_end_conn,
    otx_end_kind,
    otx_end_desc,
    otx_end_seq,
    otx_end_poison,
    otx_end_first,
    otx_timeout_valid,
    otx_timeout_desc,
    otx_ev_frames,
    otx_ev_data,
    otx_ev_resend,
    otx_ev_control,
    otx_ev_raw,
    otx_ev_poisoned
);

  `include "amb_oe_defs.vh"

  localparam integer C = AMB_OE_CONNS;
  localparam integer LANE_AW = 2;
  localparam integer WORD_AW = AMB_OE_FLEN_W - LANE_AW;
  localparam integer SUM_ACC_W = 21;
  localparam integer SUM_TERMS = 10;

  // Header sizes in bytes
  localparam [AMB_OE_FLEN_W-1:0] ETH_HDR = 11'd14;
  localparam [AMB_OE_FLEN_W-1:0] VLAN_TAG = 11'd4;
  localparam [AMB_OE_FLEN_W-1:0] IP_HDR = 11'd20;
  localparam [AMB_OE_FLEN_W-1:0] TCP_HDR = 11'd20;
  localparam [AMB_OE_FLEN_W-1:0] TCP_HDR_SYN = 11'd24;
  localparam [AMB_OE_FLEN_W-1:0] MIN_DATA = AMB_OE_MIN_TX_DATA[AMB_OE_FLEN_W-1:0];
  localparam [AMB_OE_FLEN_W-1:0] FCS_BYTES = 11'd4;

  localparam [WORD_AW-1:0] VLAN_WORD = 9'd3;

  // Fixed header words
  localparam [15:0] IP_VER_IHL_TOS = 16'h4500;
  localparam [15:0] IP_FLAGS_DF = 16'h4000;
  localparam [15:0] IP_TTL_PROTO = {AMB_OE_IP_TTL, AMB_OE_IP_PROTO_TCP};
  localparam [15:0] TCP_MSS_OPTION = 16'h0204;
  localparam [15:0] TCP_PROTO_WORD = {8'd0, AMB_OE_IP_PROTO_TCP};
  localparam [3:0] DATA_OFFSET = 4'd5;
  localparam [3:0] DATA_OFFSET_SYN = 4'd6;

  input wire clk;
  input wire rst_n;

  input wire [AMB_OE_FLEN_W-1:0] or_max_frame;
  input wire [AMB_OE_LEN_W-1:0] or_mss;
  input wire [AMB_OE_MAC_W-1:0] or_local_mac;
  input wire [AMB_OE_IP_W-1:0] or_local_ip;
  input wire [C*AMB_OE_IP_W-1:0] or_peer_ip;
  input wire [C*AMB_OE_PORT_W-1:0] or_peer_port;
  input wire [C*AMB_OE_PORT_W-1:0] or_local_port;
  input wire [C*AMB_OE_MAC_W-1:0] or_peer_mac;
  input wire [C-1:0] or_vlan_en;
  input wire [C*AMB_OE_TCI_W-1:0] or_tci;
  input wire [C*AMB_OE_LOG2_W-1:0] or_txb_log2;
  input wire [AMB_OE_LEN_W-1:0] or_raw_len;
  input wire [AMB_OE_DATA_W-1:0] or_raw_rdata;

  input wire sch_frm_valid;
  input wire [AMB_OE_KIND_W-1:0] sch_frm_kind;
  input wire [AMB_OE_CONN_W-1:0] sch_frm_conn;
  input wire [AMB_OE_SEQ_W-1:0] sch_frm_seq;
  input wire [AMB_OE_SEQ_W-1:0] sch_frm_ack;
  input wire [AMB_OE_WND_W-1:0] sch_frm_wnd;
  input wire [AMB_OE_FLAGS_W-1:0] sch_frm_flags;
  input wire [AMB_OE_MDESC_AW-1:0] sch_frm_desc;
  input wire [AMB_OE_LEN_W-1:0] sch_frm_len;
  input wire [AMB_OE_SUM_W-1:0] sch_frm_sum;
  input wire [AMB_OE_TXB_AW-1:0] sch_frm_row;
  input wire sch_frm_first;

  input wire acc_txb_rvalid;
  input wire [AMB_OE_ROW_W-1:0] acc_txb_rdata;
  input wire acc_wire_hold;
  input wire [AMB_OE_POISON_W-1:0] acc_wire_poison;

  input wire con_abort_valid;
  input wire [AMB_OE_CONN_W-1:0] con_abort_conn;

  output wire [AMB_OE_DATA_W-1:0] xgmii_txd;
  output wire [AMB_OE_BE_W-1:0] xgmii_txc;
  output reg otx_idle;
  output wire otx_txb_rd;
  output wire [AMB_OE_TXB_AW-1:0] otx_txb_row;
  output reg otx_wire_valid;
  output wire [AMB_OE_MDESC_AW-1:0] otx_wire_desc;
  output reg otx_raw_pop;
  output reg otx_end_valid;
  output reg [AMB_OE_CONN_W-1:0] otx_end_conn;
  output reg [AMB_OE_KIND_W-1:0] otx_end_kind;
  output reg [AMB_OE_MDESC_AW-1:0] otx_end_desc;
  output reg [AMB_OE_SEQ_W-1:0] otx_end_seq;
  output reg [AMB_OE_POISON_W-1:0] otx_end_poison;
  output reg otx_end_first;
  output reg otx_timeout_valid;
  output wire [AMB_OE_MDESC_AW-1:0] otx_timeout_desc;
  output reg otx_ev_frames;
  output reg otx_ev_data;
  output reg otx_ev_resend;
  output reg otx_ev_control;
  output reg otx_ev_raw;
  output reg otx_ev_poisoned;

  // Byte order helpers: the first byte on the wire goes in bits 7:0
  function automatic [15:0] wire16;
    input [15:0] value;
    begin
      wire16 = {value[7:0], value[15:8]};
    end
  endfunction

  // Ones'-complement terms are added with their carries and folded later
  function automatic [SUM_ACC_W-1:0] word_sum;
    input [16*SUM_TERMS-1:0] words;
    integer term;
    begin
      word_sum = {SUM_ACC_W{1'b0}};
      for (term = 0; term < SUM_TERMS; term = term + 1) begin
        word_sum = word_sum + {{(SUM_ACC_W - 16) {1'b0}}, words[16*term+:16]};
      end
    end
  endfunction

  // Command capture
  wire otx_take = sch_frm_valid && otx_idle;

  reg [AMB_OE_KIND_W-1:0] otx_cap_kind;
  reg [AMB_OE_CONN_W-1:0] otx_cap_conn;
  reg [AMB_OE_SEQ_W-1:0] otx_cap_seq;
  reg [AMB_OE_SEQ_W-1:0] otx_cap_ack;
  reg [AMB_OE_WND_W-1:0] otx_cap_wnd;
  reg [AMB_OE_FLAGS_W-1:0] otx_cap_flags;
  reg [AMB_OE_MDESC_AW-1:0] otx_cap_desc;
  reg [AMB_OE_LEN_W-1:0] otx_cap_len;
  reg [AMB_OE_SUM_W-1:0] otx_cap_sum;
  reg [AMB_OE_TXB_AW-1:0] otx_cap_row;
  reg otx_cap_first;
  reg [AMB_OE_MAC_W-1:0] otx_cap_peer_mac;
  reg [AMB_OE_IP_W-1:0] otx_cap_peer_ip;
  reg [AMB_OE_PORT_W-1:0] otx_cap_peer_port;
  reg [AMB_OE_PORT_W-1:0] otx_cap_local_port;
  reg otx_cap_vlan;
  reg [AMB_OE_TCI_W-1:0] otx_cap_tci;
  reg [AMB_OE_LOG2_W-1:0] otx_cap_log2;
  reg [AMB_OE_MAC_W-1:0] otx_cap_local_mac;
  reg [AMB_OE_IP_W-1:0] otx_cap_local_ip;
  reg [AMB_OE_LEN_W-1:0] otx_cap_mss;
  reg [AMB_OE_FLEN_W-1:0] otx_cap_max_frame;
  reg [AMB_OE_LEN_W-1:0] otx_cap_raw_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_cap_kind  <= AMB_OE_KIND_NONE;
      otx_cap_conn  <= {AMB_OE_CONN_W{1'b0}};
      otx_cap_desc  <= {AMB_OE_MDESC_AW{1'b0}};
      otx_cap_vlan  <= 1'b0;
      otx_cap_first <= 1'b0;
    end else if (otx_take) begin
      otx_cap_kind  <= sch_frm_kind;
      otx_cap_conn  <= sch_frm_conn;
      otx_cap_desc  <= sch_frm_desc;
      otx_cap_vlan  <= or_vlan_en[sch_frm_conn];
      otx_cap_first <= sch_frm_first;
    end
  end

  always @(posedge clk) begin
    if (otx_take) begin
      otx_cap_seq <= sch_frm_seq;
      otx_cap_ack <= sch_frm_ack;
      otx_cap_wnd <= sch_frm_wnd;
      otx_cap_flags <= sch_frm_flags;
      otx_cap_len <= sch_frm_len;
      otx_cap_sum <= sch_frm_sum;
      otx_cap_row <= sch_frm_row;
      otx_cap_peer_mac <= or_peer_mac[sch_frm_conn*AMB_OE_MAC_W+:AMB_OE_MAC_W];
      otx_cap_peer_ip <= or_peer_ip[sch_frm_conn*AMB_OE_IP_W+:AMB_OE_IP_W];
      otx_cap_peer_port <= or_peer_port[sch_frm_conn*AMB_OE_PORT_W+:AMB_OE_PORT_W];
      otx_cap_local_port <= or_local_port[sch_frm_conn*AMB_OE_PORT_W+:AMB_OE_PORT_W];
      otx_cap_tci <= or_tci[sch_frm_conn*AMB_OE_TCI_W+:AMB_OE_TCI_W];
      otx_cap_log2 <= or_txb_log2[sch_frm_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
      otx_cap_local_mac <= or_local_mac;
      otx_cap_local_ip <= or_local_ip;
      otx_cap_mss <= or_mss;
      otx_cap_max_frame <= or_max_frame;
      otx_cap_raw_len <= or_raw_len;
    end
  end

  // Frame class
  wire otx_is_data = otx_cap_kind == AMB_OE_KIND_DATA || otx_cap_kind == AMB_OE_KIND_RESEND;
  wire otx_is_syn = otx_cap_kind == AMB_OE_KIND_SYN;
  wire otx_is_raw = otx_cap_kind == AMB_OE_KIND_RAW;

  // Lengths, from the captured command
  wire [AMB_OE_FLEN_W-1:0] otx_pay_len = otx_is_data ? otx_cap_len : {AMB_OE_FLEN_W{1'b0}};
  wire [AMB_OE_FLEN_W-1:0] otx_tcp_hdr = otx_is_syn ? TCP_HDR_SYN : TCP_HDR;
  wire [AMB_OE_FLEN_W-1:0] otx_eth_hdr = otx_cap_vlan ? ETH_HDR + VLAN_TAG : ETH_HDR;
  wire [AMB_OE_FLEN_W-1:0] otx_tcp_len = otx_tcp_hdr + otx_pay_len;
  wire [AMB_OE_FLEN_W-1:0] otx_pkt_end = otx_is_raw ? otx_cap_raw_len :
      otx_eth_hdr + IP_HDR + otx_tcp_len;
  wire [AMB_OE_FLEN_W-1:0] otx_content_end = (otx_pkt_end < MIN_DATA) ? MIN_DATA : otx_pkt_end;
  wire [AMB_OE_FLEN_W-1:0] otx_limit_end = otx_cap_max_frame - FCS_BYTES;

  // Frame geometry, settled one cycle after the capture and used from the first word
  reg [AMB_OE_FLEN_W-1:0] otx_geo_pkt_end;
  reg [AMB_OE_FLEN_W-1:0] otx_geo_end;
  reg [AMB_OE_FLEN_W-1:0] otx_geo_limit;
  reg otx_geo_limit_hit;
  reg [AMB_OE_FLEN_W-1:0] otx_geo_ip_len;
  reg [AMB_OE_FLEN_W-1:0] otx_geo_tcp_len;

  always @(posedge clk) begin
    otx_geo_pkt_end <= otx_pkt_end;
    otx_geo_end <= otx_content_end;
    otx_geo_limit <= otx_limit_end;
    otx_geo_limit_hit <= otx_limit_end <= otx_content_end;
    otx_geo_ip_len <= IP_HDR + otx_tcp_len;
    otx_geo_tcp_len <= otx_tcp_len;
  end

  // Checksums, in four stages from the captured fields
  wire [15:0] otx_tcp_word7 = {otx_is_syn ? DATA_OFFSET_SYN : DATA_OFFSET, 6'd0, otx_cap_flags};
  wire [15:0] otx_pay_sum = otx_is_data ? otx_cap_sum : 16'd0;
  wire [15:0] otx_mss_word = {{(16 - AMB_OE_LEN_W) {1'b0}}, otx_cap_mss};
  wire [31:0] otx_syn_option = otx_is_syn ? {TCP_MSS_OPTION, otx_mss_word} : 32'd0;
  wire [16*SUM_TERMS-1:0] otx_ip_terms = {
    {(16 * (SUM_TERMS - 7)) {1'b0}},
    otx_cap_local_ip,
    otx_cap_peer_ip,
    IP_VER_IHL_TOS,
    IP_FLAGS_DF,
    IP_TTL_PROTO
  };
  wire [16*SUM_TERMS-1:0] otx_tcp_head_terms = {
    {(16 * (SUM_TERMS - 7)) {1'b0}},
    otx_cap_local_ip,
    otx_cap_peer_ip,
    otx_cap_local_port,
    otx_cap_peer_port,
    TCP_PROTO_WORD
  };
  wire [16*SUM_TERMS-1:0] otx_tcp_body_terms = {
    {(16 * (SUM_TERMS - 9)) {1'b0}},
    otx_cap_seq,
    otx_cap_ack,
    otx_tcp_word7,
    otx_cap_wnd,
    otx_pay_sum,
    otx_syn_option
  };

  wire [SUM_ACC_W-1:0] otx_ip_len_term = {{(SUM_ACC_W - AMB_OE_FLEN_W) {1'b0}}, otx_geo_ip_len};
  wire [SUM_ACC_W-1:0] otx_tcp_len_term = {{(SUM_ACC_W - AMB_OE_FLEN_W) {1'b0}}, otx_geo_tcp_len};

  reg [SUM_ACC_W-1:0] otx_sum_ip_a;
  reg [SUM_ACC_W-1:0] otx_sum_tcp_a;
  reg [SUM_ACC_W-1:0] otx_sum_tcp_b;
  reg [SUM_ACC_W-1:0] otx_sum_ip_c;
  reg [SUM_ACC_W-1:0] otx_sum_tcp_c;
  reg [16:0] otx_sum_ip_d;
  reg [16:0] otx_sum_tcp_d;
  reg [15:0] otx_ip_csum;
  reg [15:0] otx_tcp_csum;

  always @(posedge clk) begin
    otx_sum_ip_a  <= word_sum(otx_ip_terms);
    otx_sum_tcp_a <= word_sum(otx_tcp_head_terms);
    otx_sum_tcp_b <= word_sum(otx_tcp_body_terms);

    otx_sum_ip_c  <= otx_sum_ip_a + otx_ip_len_term;
    otx_sum_tcp_c <= otx_sum_tcp_a + otx_sum_tcp_b + otx_tcp_len_term;

    otx_sum_ip_d  <= {1'b0, otx_sum_ip_c[15:0]} + {12'd0, otx_sum_ip_c[SUM_ACC_W-1:16]};
    otx_sum_tcp_d <= {1'b0, otx_sum_tcp_c[15:0]} + {12'd0, otx_sum_tcp_c[SUM_ACC_W-1:16]};

    otx_ip_csum   <= ~(otx_sum_ip_d[15:0] +{15'd0, otx_sum_ip_d[16]});
    otx_tcp_csum  <= ~(otx_sum_tcp_d[15:0] +{15'd0, otx_sum_tcp_d[16]});
  end

  // Build sequencing
  reg otx_out_start;
  reg otx_out_pre;
  reg otx_bld_active;
  reg otx_bld_hold;
  reg [WORD_AW-1:0] otx_bld_word;

  // Header word of the untagged layout; a tag pushes words 3 and on one word later
  wire otx_after_tag = otx_cap_vlan && otx_bld_word > VLAN_WORD;
  wire otx_at_tag = otx_cap_vlan && otx_bld_word == VLAN_WORD;
  wire [WORD_AW-1:0] otx_hdr_index = otx_after_tag ? otx_bld_word - 1'b1 : otx_bld_word;
  reg [AMB_OE_DATA_W-1:0] otx_hdr_data;

  always @* begin
    case (otx_hdr_index)
      9'd0: otx_hdr_data = otx_cap_peer_mac[31:0];
      9'd1: otx_hdr_data = {otx_cap_local_mac[15:0], otx_cap_peer_mac[47:32]};
      9'd2: otx_hdr_data = otx_cap_local_mac[47:16];
      9'd3: otx_hdr_data = {wire16(IP_VER_IHL_TOS), wire16(AMB_OE_ETH_IPV4)};
      9'd4: otx_hdr_data = {16'd0, wire16({5'd0, otx_geo_ip_len})};
      9'd5: otx_hdr_data = {wire16(IP_TTL_PROTO), wire16(IP_FLAGS_DF)};
      9'd6: otx_hdr_data = {wire16(otx_cap_local_ip[31:16]), wire16(otx_ip_csum)};
      9'd7: otx_hdr_data = {wire16(otx_cap_peer_ip[31:16]), wire16(otx_cap_local_ip[15:0])};
      9'd8: otx_hdr_data = {wire16(otx_cap_local_port), wire16(otx_cap_peer_ip[15:0])};
      9'd9: otx_hdr_data = {wire16(otx_cap_seq[31:16]), wire16(otx_cap_peer_port)};
      9'd10: otx_hdr_data = {wire16(otx_cap_ack[31:16]), wire16(otx_cap_seq[15:0])};
      9'd11: otx_hdr_data = {wire16(otx_tcp_word7), wire16(otx_cap_ack[15:0])};
      9'd12: otx_hdr_data = {wire16(otx_tcp_csum), wire16(otx_cap_wnd)};
      9'd13: otx_hdr_data = {wire16(TCP_MSS_OPTION), 16'd0};
      9'd14: otx_hdr_data = {16'd0, wire16(otx_mss_word)};
      default: otx_hdr_data = {AMB_OE_DATA_W{1'b0}};
    endcase
    if (otx_at_tag) otx_hdr_data = {wire16(otx_cap_tci), wire16(AMB_OE_ETH_VLAN)};
  end

  // Payload from the TX buffer
  wire otx_in_payload;
  wire [AMB_OE_DATA_W-1:0] otx_pay_data;

  amb_oe_tx_payload u_payload (
      .clk(clk),
      .rst_n(rst_n),
      .otx_take(otx_take),
      .otx_out_start(otx_out_start),
      .otx_bld_active(otx_bld_active),
      .otx_bld_word(otx_bld_word),
      .otx_is_data(otx_is_data),
      .otx_cap_vlan(otx_cap_vlan),
      .otx_cap_len(otx_cap_len),
      .otx_cap_row(otx_cap_row),
      .otx_cap_log2(otx_cap_log2),
      .acc_txb_rvalid(acc_txb_rvalid),
      .acc_txb_rdata(acc_txb_rdata),
      .otx_txb_rd(otx_txb_rd),
      .otx_txb_row(otx_txb_row),
      .otx_in_payload(otx_in_payload),
      .otx_pay_data(otx_pay_data)
  );

  // Content word before masking
  reg [AMB_OE_DATA_W-1:0] otx_src_data;

  always @* begin
    if (otx_is_raw) otx_src_data = or_raw_rdata;
    else if (otx_in_payload) otx_src_data = otx_pay_data;
    else otx_src_data = otx_hdr_data;
  end

  // Bytes at or past the packet end are padding
  wire [WORD_AW-1:0] otx_pkt_word = otx_geo_pkt_end[AMB_OE_FLEN_W-1:LANE_AW];
  wire [LANE_AW-1:0] otx_pkt_lane = otx_geo_pkt_end[LANE_AW-1:0];
  reg [AMB_OE_DATA_W-1:0] otx_word;
  integer lane;

  always @* begin
    for (lane = 0; lane < AMB_OE_BE_W; lane = lane + 1) begin
      if (otx_bld_word < otx_pkt_word ||
          (otx_bld_word == otx_pkt_word && lane[LANE_AW-1:0] < otx_pkt_lane)) begin
        otx_word[8*lane+:8] = otx_src_data[8*lane+:8];
      end else begin
        otx_word[8*lane+:8] = 8'd0;
      end
    end
  end

  // End of frame: at the content end unless held, then at a release or at MAX_FRAME
  wire [WORD_AW-1:0] otx_end_word = otx_geo_end[AMB_OE_FLEN_W-1:LANE_AW];
  wire [WORD_AW-1:0] otx_limit_word = otx_geo_limit[AMB_OE_FLEN_W-1:LANE_AW];
  wire otx_aborted;
  wire otx_held = otx_is_data && acc_wire_hold && !otx_aborted;
  wire otx_at_end = otx_bld_active && !otx_bld_hold && otx_bld_word == otx_end_word;

  reg otx_end;
  reg [LANE_AW-1:0] otx_end_lane;
  reg otx_end_timeout;
  reg otx_hold_enter;

  always @* begin
    otx_end = 1'b0;
    otx_end_lane = otx_geo_end[LANE_AW-1:0];
    otx_end_timeout = 1'b0;
    otx_hold_enter = 1'b0;
    if (otx_at_end) begin
      if (!otx_held) begin
        otx_end = 1'b1;
      end else if (otx_geo_limit_hit) begin
        otx_end = 1'b1;
        otx_end_timeout = 1'b1;
      end else if (otx_limit_word == otx_end_word) begin
        otx_end = 1'b1;
        otx_end_lane = otx_geo_limit[LANE_AW-1:0];
        otx_end_timeout = 1'b1;
      end else begin
        otx_hold_enter = 1'b1;
      end
    end else if (otx_bld_active && otx_bld_hold) begin
      if (!otx_held) begin
        otx_end = 1'b1;
        otx_end_lane = {LANE_AW{1'b0}};
      end else if (otx_bld_word == otx_limit_word) begin
        otx_end = 1'b1;
        otx_end_lane = otx_geo_limit[LANE_AW-1:0];
        otx_end_timeout = 1'b1;
      end
    end
  end

  // Abort of the frame's connection
  //
  // We take the abort from the connection unit ourselves, because the accept unit shows it
  // on acc_wire_poison only two cycles later. A data frame whose FCS is decided in that gap
  // would otherwise end good and be queued live for the gate.
  reg  otx_abort_seen;
  wire otx_abort_take = otx_take && con_abort_valid && con_abort_conn == sch_frm_conn;
  wire otx_abort_now = con_abort_valid && con_abort_conn == otx_cap_conn && otx_wire_valid;
  assign otx_aborted = otx_is_data && (otx_abort_seen || otx_abort_now);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) otx_abort_seen <= 1'b0;
    else if (otx_take) otx_abort_seen <= otx_abort_take;
    else if (otx_abort_now) otx_abort_seen <= 1'b1;
  end

  // Poison reason, the accept unit's first. A frame of another kind never reads it.
  wire [AMB_OE_POISON_W-1:0] otx_wire_reason = otx_is_data ? acc_wire_poison : AMB_OE_POISON_NONE;
  reg  [AMB_OE_POISON_W-1:0] otx_end_reason;

  always @* begin
    if (otx_wire_reason != AMB_OE_POISON_NONE) otx_end_reason = otx_wire_reason;
    else if (otx_aborted) otx_end_reason = AMB_OE_POISON_ABORT;
    else if (otx_end_timeout) otx_end_reason = AMB_OE_POISON_TIMEOUT;
    else otx_end_reason = AMB_OE_POISON_NONE;
  end

  // Build stage
  reg otx_bld_valid;
  reg [AMB_OE_DATA_W-1:0] otx_bld_data;
  reg otx_bld_end;
  reg [LANE_AW-1:0] otx_bld_lane;
  reg otx_bld_poison;
  reg [AMB_OE_POISON_W-1:0] otx_bld_reason;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_out_start <= 1'b0;
      otx_out_pre <= 1'b0;
      otx_bld_active <= 1'b0;
      otx_bld_hold <= 1'b0;
      otx_bld_word <= {WORD_AW{1'b0}};
      otx_bld_valid <= 1'b0;
      otx_bld_end <= 1'b0;
      otx_bld_lane <= {LANE_AW{1'b0}};
      otx_bld_poison <= 1'b0;
      otx_bld_reason <= AMB_OE_POISON_NONE;
      otx_timeout_valid <= 1'b0;
      otx_wire_valid <= 1'b0;
    end else begin
      otx_out_start <= otx_take;
      otx_out_pre <= otx_out_start;
      otx_bld_valid <= otx_bld_active;
      otx_bld_end <= otx_end;
      otx_timeout_valid <= otx_end && otx_end_timeout;
      if (otx_out_start) begin
        otx_bld_active <= 1'b1;
        otx_bld_hold   <= 1'b0;
        otx_bld_word   <= {WORD_AW{1'b0}};
      end else if (otx_bld_active) begin
        if (otx_end) otx_bld_active <= 1'b0;
        if (otx_end) otx_bld_hold <= 1'b0;
        else if (otx_hold_enter) otx_bld_hold <= 1'b1;
        otx_bld_word <= otx_bld_word + 1'b1;
      end
      if (otx_end) begin
        otx_bld_lane   <= otx_end_lane;
        otx_bld_poison <= otx_end_reason != AMB_OE_POISON_NONE;
        otx_bld_reason <= otx_end_reason;
      end
      if (otx_take)
        otx_wire_valid <= sch_frm_kind == AMB_OE_KIND_DATA || sch_frm_kind == AMB_OE_KIND_RESEND;
      else if (otx_end) otx_wire_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    otx_bld_data <= otx_word;
  end

  assign otx_wire_desc = otx_cap_desc;
  assign otx_timeout_desc = otx_cap_desc;

  // Raw frame words, one a cycle from the FIFO head
  wire [WORD_AW-1:0] otx_raw_words = otx_cap_raw_len[AMB_OE_LEN_W-1:LANE_AW] +
      {{(WORD_AW - 1) {1'b0}}, otx_cap_raw_len[LANE_AW-1:0] != 2'd0};
  reg [WORD_AW-1:0] otx_raw_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_raw_pop  <= 1'b0;
      otx_raw_left <= {WORD_AW{1'b0}};
    end else if (otx_out_start) begin
      otx_raw_pop  <= otx_is_raw;
      otx_raw_left <= otx_is_raw ? otx_raw_words : {WORD_AW{1'b0}};
    end else if (otx_raw_pop) begin
      otx_raw_pop  <= otx_raw_left > 9'd1;
      otx_raw_left <= otx_raw_left - 1'b1;
    end
  end

  // Output stage
  wire otx_tail;
  wire [LANE_AW-1:0] otx_tail_lane;

  amb_oe_tx_xgmii u_xgmii (
      .clk(clk),
      .rst_n(rst_n),
      .otx_out_start(otx_out_start),
      .otx_out_pre(otx_out_pre),
      .otx_bld_valid(otx_bld_valid),
      .otx_bld_data(otx_bld_data),
      .otx_bld_end(otx_bld_end),
      .otx_bld_lane(otx_bld_lane),
      .otx_bld_poison(otx_bld_poison),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc),
      .otx_tail(otx_tail),
      .otx_tail_lane(otx_tail_lane)
  );

  // The last FCS byte leaves with the FCS word when /T/ falls in lane 0 of the next word,
  // otherwise with the /T/ word.
  wire otx_fcs_done = (otx_bld_valid && otx_bld_end && otx_bld_lane == 2'd0) ||
      (otx_tail && otx_tail_lane != 2'd0);

  // Inter-frame gap. A new frame's /S/ comes three cycles after otx_idle rises, so it
  // rises with the /T/ word in lane 0 (twelve idle bytes) and one cycle later otherwise.
  reg otx_gap_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_idle <= 1'b1;
      otx_gap_wait <= 1'b0;
    end else begin
      otx_gap_wait <= otx_tail && otx_tail_lane != 2'd0;
      if (otx_take) otx_idle <= 1'b0;
      else if ((otx_tail && otx_tail_lane == 2'd0) || otx_gap_wait) otx_idle <= 1'b1;
    end
  end

  // Frame end and counter pulses
  wire otx_kind_control = otx_cap_kind == AMB_OE_KIND_ACK || otx_cap_kind == AMB_OE_KIND_PROBE ||
      otx_cap_kind == AMB_OE_KIND_SYN || otx_cap_kind == AMB_OE_KIND_FIN ||
      otx_cap_kind == AMB_OE_KIND_RST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otx_end_valid <= 1'b0;
      otx_end_conn <= {AMB_OE_CONN_W{1'b0}};
      otx_end_kind <= AMB_OE_KIND_NONE;
      otx_end_desc <= {AMB_OE_MDESC_AW{1'b0}};
      otx_end_seq <= {AMB_OE_SEQ_W{1'b0}};
      otx_end_poison <= AMB_OE_POISON_NONE;
      otx_end_first <= 1'b0;
      otx_ev_frames <= 1'b0;
      otx_ev_data <= 1'b0;
      otx_ev_resend <= 1'b0;
      otx_ev_control <= 1'b0;
      otx_ev_raw <= 1'b0;
      otx_ev_poisoned <= 1'b0;
    end else begin
      otx_end_valid <= otx_fcs_done;
      otx_ev_frames <= otx_fcs_done;
      otx_ev_data <= otx_fcs_done && otx_is_data && otx_cap_first;
      otx_ev_resend <= otx_fcs_done && otx_is_data && !otx_cap_first;
      otx_ev_control <= otx_fcs_done && otx_kind_control;
      otx_ev_raw <= otx_fcs_done && otx_is_raw;
      otx_ev_poisoned <= otx_fcs_done && otx_bld_poison;
      if (otx_fcs_done) begin
        otx_end_conn <= otx_cap_conn;
        otx_end_kind <= otx_cap_kind;
        otx_end_desc <= otx_cap_desc;
        otx_end_seq <= otx_cap_seq;
        otx_end_poison <= otx_bld_reason;
        otx_end_first <= otx_cap_first;
      end
    end
  end

endmodule
