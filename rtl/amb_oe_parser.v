// Receive parser of the order-entry engine.
// The IPv4 header always starts at lane 2 of a MAC word, so we rebuild the stream with the
// IPv4 packet on word boundaries, where every header field, both checksums and the payload
// sit at fixed lanes. Frame facts are gathered as the words pass, and the frame is judged two
// cycles after the MAC verdict. Every frame is also copied to the raw port one word late, so
// that a word holding only FCS bytes is never sent.
module amb_oe_parser (
    clk,
    rst_n,
    rxm_valid,
    rxm_data,
    rxm_be,
    rxm_sof,
    rxm_offset,
    rxm_verdict_valid,
    rxm_verdict_pass,
    con_state,
    or_peer_ip,
    or_peer_port,
    or_local_port,
    prs_hdr_valid,
    prs_conn,
    prs_seq,
    prs_ack,
    prs_flags,
    prs_wnd,
    prs_mss_valid,
    prs_mss,
    prs_len,
    prs_pay_valid,
    prs_pay_data,
    prs_pay_be,
    prs_end_valid,
    prs_end_pass,
    prs_raw_valid,
    prs_raw_data,
    prs_raw_sof,
    prs_raw_end,
    prs_raw_keep,
    prs_raw_kind,
    prs_raw_len,
    prs_ev_ip_csum,
    prs_ev_tcp_csum,
    prs_ev_fragment,
    prs_ev_malformed
);

  `include "amb_defs.vh"
  `include "amb_oe_defs.vh"

  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer BYTE_W = 8;
  localparam integer HALF_W = 16;
  localparam integer WORD_IDX_W = AMB_FOFF_W - 2;
  localparam integer AL_IDX_W = 9;
  localparam integer TCP_IDX_W = 4;
  localparam integer IP_SUM_W = 21;
  localparam integer TCP_SUM_W = 26;
  localparam integer FOLD_W = 18;
  localparam integer LEFT_W = 16;
  localparam integer SKIP_W = 8;

  // MAC words holding the EtherType, untagged and behind one tag
  localparam [WORD_IDX_W-1:0] WORD_ETYPE = 12'd3;
  localparam [WORD_IDX_W-1:0] WORD_INNER = 12'd4;

  // Aligned IPv4 header words
  localparam [AL_IDX_W-1:0] IP_WORD_VERSION = 9'd0;
  localparam [AL_IDX_W-1:0] IP_WORD_FRAG = 9'd1;
  localparam [AL_IDX_W-1:0] IP_WORD_PROTO = 9'd2;
  localparam [AL_IDX_W-1:0] IP_WORD_SRC = 9'd3;
  localparam [AL_IDX_W-1:0] IP_WORD_DST = 9'd4;

  // Aligned TCP header words
  localparam [TCP_IDX_W-1:0] TCP_WORD_PORTS = 4'd0;
  localparam [TCP_IDX_W-1:0] TCP_WORD_SEQ = 4'd1;
  localparam [TCP_IDX_W-1:0] TCP_WORD_ACK = 4'd2;
  localparam [TCP_IDX_W-1:0] TCP_WORD_OFFSET = 4'd3;
  localparam [TCP_IDX_W-1:0] TCP_WORD_SUM = 4'd4;
  localparam [TCP_IDX_W-1:0] TCP_WORD_LAST = 4'd15;

  // Header constants
  localparam [3:0] IP_VERSION = 4'd4;
  localparam [3:0] IHL_MIN = 4'd5;
  localparam [3:0] DOFF_MIN = 4'd5;
  localparam [HALF_W-1:0] SUM_GOOD = 16'hFFFF;
  localparam [13:0] ETH_HDR_BYTES = 14'd14;
  localparam [13:0] FCS_BYTES = 14'd4;
  localparam [13:0] TAG_BYTES = 14'd4;

  // Option walk
  localparam [2:0] OPT_KIND = 3'd0;
  localparam [2:0] OPT_LEN = 3'd1;
  localparam [2:0] OPT_SKIP = 3'd2;
  localparam [2:0] OPT_MSS_HI = 3'd3;
  localparam [2:0] OPT_MSS_LO = 3'd4;
  localparam [2:0] OPT_END = 3'd5;
  localparam [BYTE_W-1:0] OPT_KIND_EOL = 8'd0;
  localparam [BYTE_W-1:0] OPT_KIND_NOP = 8'd1;
  localparam [BYTE_W-1:0] OPT_KIND_MSS = 8'd2;
  localparam [BYTE_W-1:0] OPT_LEN_MSS = 8'd4;
  localparam [BYTE_W-1:0] OPT_LEN_MIN = 8'd2;
  localparam integer OPT_STEP_W = 3 + SKIP_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rxm_valid;
  input wire [AMB_DATA_W-1:0] rxm_data;
  input wire [AMB_BE_W-1:0] rxm_be;
  input wire rxm_sof;
  input wire [AMB_FOFF_W-1:0] rxm_offset;
  input wire rxm_verdict_valid;
  input wire rxm_verdict_pass;
  input wire [CONNS*AMB_OE_STATE_W-1:0] con_state;
  input wire [CONNS*AMB_OE_IP_W-1:0] or_peer_ip;
  input wire [CONNS*AMB_OE_PORT_W-1:0] or_peer_port;
  input wire [CONNS*AMB_OE_PORT_W-1:0] or_local_port;
  output reg prs_hdr_valid;
  output reg [AMB_OE_CONN_W-1:0] prs_conn;
  output reg [AMB_OE_SEQ_W-1:0] prs_seq;
  output reg [AMB_OE_SEQ_W-1:0] prs_ack;
  output reg [AMB_OE_FLAGS_W-1:0] prs_flags;
  output reg [AMB_OE_WND_W-1:0] prs_wnd;
  output reg prs_mss_valid;
  output reg [HALF_W-1:0] prs_mss;
  output reg [AMB_OE_LEN_W-1:0] prs_len;
  output reg prs_pay_valid;
  output reg [AMB_OE_DATA_W-1:0] prs_pay_data;
  output reg [AMB_OE_BE_W-1:0] prs_pay_be;
  output reg prs_end_valid;
  output reg prs_end_pass;
  output reg prs_raw_valid;
  output reg [AMB_OE_DATA_W-1:0] prs_raw_data;
  output reg prs_raw_sof;
  output reg prs_raw_end;
  output reg prs_raw_keep;
  output reg [1:0] prs_raw_kind;
  output reg [AMB_OE_FLEN_W-1:0] prs_raw_len;
  output reg prs_ev_ip_csum;
  output reg prs_ev_tcp_csum;
  output reg prs_ev_fragment;
  output reg prs_ev_malformed;

  // One step of the TCP option walk over one byte: {state, skip, mss kind}
  function [OPT_STEP_W-1:0] opt_step;
    input [OPT_STEP_W-1:0] walk;
    input [BYTE_W-1:0] value;
    reg [2:0] state;
    reg [SKIP_W-1:0] skip;
    reg is_mss;
    begin
      state  = walk[OPT_STEP_W-1-:3];
      skip   = walk[SKIP_W:1];
      is_mss = walk[0];
      case (state)
        OPT_KIND: begin
          if (value == OPT_KIND_EOL) begin
            state = OPT_END;
          end else if (value != OPT_KIND_NOP) begin
            state  = OPT_LEN;
            is_mss = value == OPT_KIND_MSS;
          end
        end
        OPT_LEN: begin
          if (value < OPT_LEN_MIN) begin
            state = OPT_END;
          end else if (is_mss && (value == OPT_LEN_MSS)) begin
            state = OPT_MSS_HI;
          end else if (value == OPT_LEN_MIN) begin
            state = OPT_KIND;
          end else begin
            state = OPT_SKIP;
            skip  = value - OPT_LEN_MIN;
          end
        end
        OPT_SKIP: begin
          skip = skip - 1'b1;
          if (skip == {SKIP_W{1'b0}}) begin
            state = OPT_KIND;
          end
        end
        OPT_MSS_HI: state = OPT_MSS_LO;
        OPT_MSS_LO: state = OPT_KIND;
        default: state = OPT_END;
      endcase
      opt_step = {state, skip, is_mss};
    end
  endfunction

  function [AMB_OE_CONN_W-1:0] lowest_conn;
    input [CONNS-1:0] hits;
    integer index;
    begin
      lowest_conn = {AMB_OE_CONN_W{1'b0}};
      for (index = CONNS - 1; index >= 0; index = index - 1) begin
        if (hits[index]) begin
          lowest_conn = index[AMB_OE_CONN_W-1:0];
        end
      end
    end
  endfunction

  // MAC words: EtherType, the aligned stream and the raw copy

  wire [WORD_IDX_W-1:0] mac_word = rxm_offset[AMB_FOFF_W-1:2];
  wire [HALF_W-1:0] mac_etype = {rxm_data[7:0], rxm_data[15:8]};
  wire [2:0] mac_bytes = {2'b00, rxm_be[0]} + {2'b00, rxm_be[1]} + {2'b00, rxm_be[2]} +
      {2'b00, rxm_be[3]};

  reg prs_open_s1;
  reg prs_tag_s1;
  reg prs_ipv4_s1;
  reg prs_align_s1;
  reg prs_raw_first_s1;
  reg prs_raw_seen_s1;
  reg [AMB_OE_DATA_W-1:0] prs_hold_s1;
  reg [AMB_FOFF_W-1:0] prs_bytes_s1;
  reg [AL_IDX_W-1:0] prs_al_count_s1;

  reg prs_al_valid_s2;
  reg [AMB_OE_DATA_W-1:0] prs_al_data_s2;
  reg [AL_IDX_W-1:0] prs_al_idx_s2;

  wire mac_word_in = rxm_valid && (rxm_sof || prs_open_s1);
  wire mac_raw = mac_word_in && !rxm_sof;
  wire mac_align = mac_raw && prs_align_s1 && (prs_al_count_s1 != {AL_IDX_W{1'b1}});
  wire frame_close = rxm_verdict_valid && prs_open_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_open_s1 <= 1'b0;
      prs_tag_s1 <= 1'b0;
      prs_ipv4_s1 <= 1'b0;
      prs_align_s1 <= 1'b0;
      prs_raw_first_s1 <= 1'b0;
      prs_raw_seen_s1 <= 1'b0;
      prs_bytes_s1 <= {AMB_FOFF_W{1'b0}};
      prs_al_count_s1 <= {AL_IDX_W{1'b0}};
      prs_al_valid_s2 <= 1'b0;
      prs_al_idx_s2 <= {AL_IDX_W{1'b0}};
      prs_raw_valid <= 1'b0;
      prs_raw_sof <= 1'b0;
    end else begin
      prs_al_valid_s2 <= mac_align;
      prs_raw_valid   <= mac_raw;
      if (mac_raw) begin
        prs_raw_sof <= prs_raw_first_s1;
      end

      if (mac_word_in && rxm_sof) begin
        prs_open_s1 <= 1'b1;
        prs_tag_s1 <= 1'b0;
        prs_ipv4_s1 <= 1'b0;
        prs_align_s1 <= 1'b0;
        prs_raw_first_s1 <= 1'b1;
        prs_raw_seen_s1 <= 1'b0;
        prs_al_count_s1 <= {AL_IDX_W{1'b0}};
      end else if (frame_close) begin
        prs_open_s1 <= 1'b0;
      end else if (mac_word_in) begin
        prs_raw_first_s1 <= 1'b0;
        prs_raw_seen_s1  <= 1'b1;
        if (mac_word == WORD_ETYPE) begin
          prs_tag_s1   <= mac_etype == AMB_OE_ETH_VLAN;
          prs_ipv4_s1  <= mac_etype == AMB_OE_ETH_IPV4;
          prs_align_s1 <= mac_etype != AMB_OE_ETH_VLAN;
        end
        if ((mac_word == WORD_INNER) && prs_tag_s1) begin
          prs_ipv4_s1  <= mac_etype == AMB_OE_ETH_IPV4;
          prs_align_s1 <= 1'b1;
        end
        if (mac_align) begin
          prs_al_count_s1 <= prs_al_count_s1 + 1'b1;
          prs_al_idx_s2   <= prs_al_count_s1;
        end
      end
      if (mac_word_in) begin
        prs_bytes_s1 <= rxm_offset + {{(AMB_FOFF_W - 3) {1'b0}}, mac_bytes};
      end
    end
  end

  always @(posedge clk) begin
    if (mac_word_in) begin
      prs_hold_s1 <= rxm_data;
    end
    if (mac_align) begin
      prs_al_data_s2 <= {rxm_data[15:0], prs_hold_s1[31:16]};
    end
    if (mac_raw) begin
      prs_raw_data <= prs_hold_s1;
    end
  end

  // Aligned words: IPv4 and TCP headers

  wire [BYTE_W-1:0] al_b0 = prs_al_data_s2[7:0];
  wire [BYTE_W-1:0] al_b1 = prs_al_data_s2[15:8];
  wire [BYTE_W-1:0] al_b2 = prs_al_data_s2[23:16];
  wire [BYTE_W-1:0] al_b3 = prs_al_data_s2[31:24];
  wire [HALF_W-1:0] al_h0 = {al_b0, al_b1};
  wire [HALF_W-1:0] al_h1 = {al_b2, al_b3};
  wire [AMB_OE_DATA_W-1:0] al_word = {al_b0, al_b1, al_b2, al_b3};

  // Header facts of the frame
  reg [3:0] prs_version;
  reg [3:0] prs_ihl;
  reg [LEFT_W-1:0] prs_total;
  reg [LEFT_W-1:0] prs_left;
  reg [LEFT_W-1:0] prs_tcp_total;
  reg prs_len_bad;
  reg prs_frag;
  reg [BYTE_W-1:0] prs_proto;
  reg [IP_SUM_W-1:0] prs_ip_sum;
  reg prs_ip_last;
  reg prs_ip_done;
  reg prs_ip_sum_ok;
  reg [TCP_SUM_W-1:0] prs_tcp_sum;
  reg prs_in_tcp;
  reg [TCP_IDX_W-1:0] prs_tcp_word;
  reg [3:0] prs_doff;
  reg prs_doff_ok;
  reg [CONNS-1:0] prs_ip_hit;
  reg [CONNS-1:0] prs_hit;
  reg prs_hit_any;
  reg prs_hdr_sent;
  reg [OPT_STEP_W-1:0] prs_opt;
  reg prs_mss_seen;

  wire al_first = prs_al_idx_s2 == IP_WORD_VERSION;
  wire [3:0] ihl_now = al_first ? al_b0[3:0] : prs_ihl;
  wire [3:0] ihl_eff = (ihl_now < IHL_MIN) ? IHL_MIN : ihl_now;
  wire [AL_IDX_W-1:0] ihl_words = {{(AL_IDX_W - 4) {1'b0}}, ihl_eff};
  wire al_ip = prs_al_idx_s2 < ihl_words;
  wire al_ip_last = prs_al_idx_s2 == ihl_words - 1'b1;
  wire [LEFT_W-1:0] left_now = al_first ? al_h1 : prs_left;
  wire [LEFT_W-1:0] left_next = (left_now > 16'd4) ? left_now - 16'd4 : {LEFT_W{1'b0}};
  wire [2:0] al_count = (left_now >= 16'd4) ? 3'd4 : left_now[2:0];
  wire [AMB_OE_BE_W-1:0] al_be = {
    al_count >= 3'd4, al_count >= 3'd3, al_count >= 3'd2, al_count >= 3'd1
  };
  wire [HALF_W-1:0] al_h0_masked = {al_be[0] ? al_b0 : 8'h00, al_be[1] ? al_b1 : 8'h00};
  wire [HALF_W-1:0] al_h1_masked = {al_be[2] ? al_b2 : 8'h00, al_be[3] ? al_b3 : 8'h00};

  wire tcp_at_ports = prs_in_tcp && (prs_tcp_word == TCP_WORD_PORTS);
  wire tcp_at_seq = prs_in_tcp && (prs_tcp_word == TCP_WORD_SEQ);
  wire tcp_at_ack = prs_in_tcp && (prs_tcp_word == TCP_WORD_ACK);
  wire tcp_at_offset = prs_in_tcp && (prs_tcp_word == TCP_WORD_OFFSET);
  wire tcp_at_sum = prs_in_tcp && (prs_tcp_word == TCP_WORD_SUM);
  wire tcp_in_options = prs_in_tcp && (prs_tcp_word > TCP_WORD_SUM) && (prs_tcp_word < prs_doff);
  wire tcp_hdr_last = prs_in_tcp && prs_doff_ok && (prs_tcp_word == prs_doff - 1'b1);
  wire tcp_in_payload = prs_in_tcp && prs_doff_ok && (prs_tcp_word >= prs_doff);

  // Connections that are open, and the port compare of every one
  reg [CONNS-1:0] conn_open;
  reg [CONNS-1:0] ip_hit_now;
  reg [CONNS-1:0] port_hit_now;
  integer conn;
  always @* begin
    for (conn = 0; conn < CONNS; conn = conn + 1) begin
      conn_open[conn] = con_state[conn*AMB_OE_STATE_W+:AMB_OE_STATE_W] != AMB_OE_ST_CLOSED;
      ip_hit_now[conn] = al_word == or_peer_ip[conn*AMB_OE_IP_W+:AMB_OE_IP_W];
      port_hit_now[conn] = (al_h0 == or_peer_port[conn*AMB_OE_PORT_W+:AMB_OE_PORT_W]) &&
          (al_h1 == or_local_port[conn*AMB_OE_PORT_W+:AMB_OE_PORT_W]);
    end
  end

  // Option walk over the four bytes of a word, lane 0 first
  wire [OPT_STEP_W-1:0] opt_0 = prs_opt;
  wire [OPT_STEP_W-1:0] opt_1 = opt_step(opt_0, al_b0);
  wire [OPT_STEP_W-1:0] opt_2 = opt_step(opt_1, al_b1);
  wire [OPT_STEP_W-1:0] opt_3 = opt_step(opt_2, al_b2);
  wire [OPT_STEP_W-1:0] opt_4 = opt_step(opt_3, al_b3);
  wire [3:0] opt_hi = {
    opt_3[OPT_STEP_W-1-:3] == OPT_MSS_HI,
    opt_2[OPT_STEP_W-1-:3] == OPT_MSS_HI,
    opt_1[OPT_STEP_W-1-:3] == OPT_MSS_HI,
    opt_0[OPT_STEP_W-1-:3] == OPT_MSS_HI
  };
  wire [3:0] opt_lo = {
    opt_3[OPT_STEP_W-1-:3] == OPT_MSS_LO,
    opt_2[OPT_STEP_W-1-:3] == OPT_MSS_LO,
    opt_1[OPT_STEP_W-1-:3] == OPT_MSS_LO,
    opt_0[OPT_STEP_W-1-:3] == OPT_MSS_LO
  };
  wire opt_found = tcp_in_options && (|opt_lo);

  wire ip_header_ok = prs_ipv4_s1 && (prs_version == IP_VERSION) && (prs_ihl >= IHL_MIN) &&
      !prs_len_bad && prs_ip_done && prs_ip_sum_ok;
  wire is_tcp = prs_proto == AMB_OE_IP_PROTO_TCP;
  wire hdr_take = prs_al_valid_s2 && tcp_hdr_last && ip_header_ok && !prs_frag && is_tcp &&
      prs_hit_any;

  // The second fold cannot carry, since a carry out of the first leaves a small remainder
  wire [HALF_W:0] ip_fold_1 = {1'b0, prs_ip_sum[15:0]} + {12'd0, prs_ip_sum[20:16]};
  wire [HALF_W-1:0] ip_fold_2 = ip_fold_1[15:0] + {15'd0, ip_fold_1[16]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_ip_last <= 1'b0;
      prs_ip_done <= 1'b0;
      prs_ip_sum_ok <= 1'b0;
      prs_in_tcp <= 1'b0;
      prs_tcp_word <= {TCP_IDX_W{1'b0}};
      prs_doff_ok <= 1'b0;
      prs_hit <= {CONNS{1'b0}};
      prs_hit_any <= 1'b0;
      prs_hdr_sent <= 1'b0;
      prs_mss_seen <= 1'b0;
      prs_opt <= {OPT_END, {SKIP_W{1'b0}}, 1'b0};
      prs_hdr_valid <= 1'b0;
      prs_mss_valid <= 1'b0;
      prs_pay_valid <= 1'b0;
    end else begin
      prs_hdr_valid <= hdr_take;
      prs_pay_valid <= prs_al_valid_s2 && prs_hdr_sent && tcp_in_payload && (al_count != 3'd0);
      prs_ip_last   <= prs_al_valid_s2 && al_ip_last;
      if (prs_ip_last) begin
        prs_ip_done   <= 1'b1;
        prs_ip_sum_ok <= ip_fold_2 == SUM_GOOD;
      end

      if (mac_word_in && rxm_sof) begin
        prs_ip_done <= 1'b0;
        prs_in_tcp <= 1'b0;
        prs_doff_ok <= 1'b0;
        prs_hit_any <= 1'b0;
        prs_hdr_sent <= 1'b0;
        prs_mss_seen <= 1'b0;
        prs_opt <= {OPT_END, {SKIP_W{1'b0}}, 1'b0};
      end else if (prs_al_valid_s2) begin
        if (al_ip_last) begin
          prs_in_tcp   <= 1'b1;
          prs_tcp_word <= {TCP_IDX_W{1'b0}};
        end else if (prs_in_tcp && (prs_tcp_word != TCP_WORD_LAST)) begin
          prs_tcp_word <= prs_tcp_word + 1'b1;
        end
        if (tcp_at_ports) begin
          prs_hit <= prs_ip_hit & port_hit_now & conn_open;
        end
        if (tcp_at_seq) begin
          prs_hit_any <= |prs_hit;
        end
        if (tcp_at_offset) begin
          prs_doff_ok <= (al_b0[7:4] >= DOFF_MIN) && ({10'd0, al_b0[7:4], 2'b00} <= prs_tcp_total);
        end
        if (tcp_at_sum) begin
          prs_opt <= {OPT_KIND, {SKIP_W{1'b0}}, 1'b0};
        end else if (tcp_in_options) begin
          prs_opt <= opt_4;
        end
        if (opt_found) begin
          prs_mss_seen <= 1'b1;
        end
        if (hdr_take) begin
          prs_hdr_sent  <= 1'b1;
          prs_mss_valid <= prs_flags[AMB_OE_FLAG_SYN] && (prs_mss_seen || opt_found);
        end
      end
    end
  end

  // Header fields, no reset
  always @(posedge clk) begin
    if (prs_al_valid_s2) begin
      if (al_first) begin
        prs_version <= al_b0[7:4];
        prs_ihl <= al_b0[3:0];
        prs_total <= al_h1;
        prs_ip_sum <= {5'd0, al_h0} + {5'd0, al_h1};
        prs_tcp_sum <= {TCP_SUM_W{1'b0}};
      end else begin
        if (al_ip) begin
          prs_ip_sum <= prs_ip_sum + {5'd0, al_h0} + {5'd0, al_h1};
        end
        if ((prs_al_idx_s2 == IP_WORD_SRC) || (prs_al_idx_s2 == IP_WORD_DST) || !al_ip) begin
          prs_tcp_sum <= prs_tcp_sum + {10'd0, al_h0_masked} + {10'd0, al_h1_masked};
        end
      end
      prs_left <= left_next;
      if (prs_al_idx_s2 == IP_WORD_FRAG) begin
        prs_frag <= al_b2[5] || ({al_b2[4:0], al_b3} != 13'd0);
        prs_len_bad <= prs_total < {10'd0, ihl_eff, 2'b00};
        prs_tcp_total <= prs_total - {10'd0, ihl_eff, 2'b00};
      end
      if (prs_al_idx_s2 == IP_WORD_PROTO) begin
        prs_proto <= al_b1;
      end
      if (prs_al_idx_s2 == IP_WORD_SRC) begin
        prs_ip_hit <= ip_hit_now;
      end
      if (tcp_at_seq) begin
        prs_seq  <= al_word;
        prs_conn <= lowest_conn(prs_hit);
      end
      if (tcp_at_ack) begin
        prs_ack <= al_word;
      end
      if (tcp_at_offset) begin
        prs_doff <= al_b0[7:4];
        prs_flags <= al_b1[AMB_OE_FLAGS_W-1:0];
        prs_wnd <= al_h1;
        prs_len <= prs_tcp_total[AMB_OE_LEN_W-1:0] - {{(AMB_OE_LEN_W - 6) {1'b0}}, al_b0[7:4], 2'b00};
      end
      if (tcp_in_options) begin
        if (opt_hi[0]) prs_mss[15:8] <= al_b0;
        if (opt_hi[1]) prs_mss[15:8] <= al_b1;
        if (opt_hi[2]) prs_mss[15:8] <= al_b2;
        if (opt_hi[3]) prs_mss[15:8] <= al_b3;
        if (opt_lo[0]) prs_mss[7:0] <= al_b0;
        if (opt_lo[1]) prs_mss[7:0] <= al_b1;
        if (opt_lo[2]) prs_mss[7:0] <= al_b2;
        if (opt_lo[3]) prs_mss[7:0] <= al_b3;
      end
    end
    prs_pay_data <= prs_al_data_s2;
    prs_pay_be   <= al_be;
  end

  // Frame end: judged two cycles after the verdict

  reg prs_end_e1;
  reg prs_pass_e1;
  reg prs_end_e2;
  reg prs_pass_e2;
  reg prs_short_e2;
  reg [FOLD_W-1:0] prs_fold_e2;
  reg [AMB_OE_FLEN_W-1:0] prs_raw_len_e2;

  wire [13:0] ip_avail = prs_bytes_s1 - FCS_BYTES - ETH_HDR_BYTES - (prs_tag_s1 ? TAG_BYTES : 14'd0);
  wire [FOLD_W-1:0] tcp_fold_1 = {8'd0, prs_tcp_sum[25:16]} + {2'b00, prs_tcp_sum[15:0]} +
      {10'd0, AMB_OE_IP_PROTO_TCP} + {2'b00, prs_tcp_total};
  wire [HALF_W:0] tcp_fold_2 = {1'b0, prs_fold_e2[15:0]} + {15'd0, prs_fold_e2[17:16]};
  wire [HALF_W-1:0] tcp_fold_3 = tcp_fold_2[15:0] + {15'd0, tcp_fold_2[16]};

  wire end_ip_err = prs_ipv4_s1 && !ip_header_ok;
  wire end_frag = prs_ipv4_s1 && !end_ip_err && prs_frag;
  wire end_tcp = prs_ipv4_s1 && !end_ip_err && !end_frag && is_tcp;
  wire end_malformed = end_tcp && (!prs_doff_ok || prs_short_e2);
  wire end_tcp_bad = end_tcp && !end_malformed && (tcp_fold_3 != SUM_GOOD);
  wire end_checks_ok = !end_ip_err && !end_frag && !end_malformed && !end_tcp_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_end_e1 <= 1'b0;
      prs_pass_e1 <= 1'b0;
      prs_end_e2 <= 1'b0;
      prs_pass_e2 <= 1'b0;
      prs_end_valid <= 1'b0;
      prs_end_pass <= 1'b0;
      prs_raw_end <= 1'b0;
      prs_raw_keep <= 1'b0;
      prs_raw_kind <= AMB_OE_RAW_NOT_TCP;
      prs_ev_ip_csum <= 1'b0;
      prs_ev_tcp_csum <= 1'b0;
      prs_ev_fragment <= 1'b0;
      prs_ev_malformed <= 1'b0;
    end else begin
      prs_end_e1 <= frame_close;
      prs_pass_e1 <= rxm_verdict_pass;
      prs_end_e2 <= prs_end_e1;
      prs_pass_e2 <= prs_pass_e1;

      prs_end_valid <= prs_end_e2 && prs_hdr_sent;
      prs_end_pass <= prs_pass_e2 && end_checks_ok;
      prs_raw_end <= prs_end_e2 && prs_raw_seen_s1;
      prs_raw_keep <= prs_pass_e2 && end_checks_ok && !(end_tcp && prs_hit_any);
      prs_raw_kind <= end_tcp ? AMB_OE_RAW_NO_CONN : AMB_OE_RAW_NOT_TCP;
      prs_ev_ip_csum <= prs_end_e2 && prs_pass_e2 && end_ip_err;
      prs_ev_fragment <= prs_end_e2 && prs_pass_e2 && end_frag;
      prs_ev_malformed <= prs_end_e2 && prs_pass_e2 && end_malformed;
      prs_ev_tcp_csum <= prs_end_e2 && prs_pass_e2 && end_tcp_bad;
    end
  end

  always @(posedge clk) begin
    if (prs_end_e1) begin
      prs_short_e2 <= {2'b00, ip_avail} < prs_total;
      prs_fold_e2 <= tcp_fold_1;
      prs_raw_len_e2 <= prs_bytes_s1[AMB_OE_FLEN_W-1:0] - FCS_BYTES[AMB_OE_FLEN_W-1:0];
    end
    prs_raw_len <= prs_raw_len_e2;
  end

endmodule
