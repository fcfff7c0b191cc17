// Header parser for the risk gate.
// We walk the Ethernet, 802.1Q, IPv4 and UDP or TCP headers one MAC word at a time,
// summing the IPv4 header as it passes and comparing the session fields as they arrive,
// so the session is known the cycle after the UDP destination port (or the TCP data
// offset) and payload words follow the MAC by one cycle. Faults that only the frame's
// end can show are decided at the MAC's verdict, and each verdict gets one fact record.
module amb_rg_parser (
    clk,
    rst_n,
    xgmii_rxc,
    rxm_valid,
    rxm_data,
    rxm_be,
    rxm_sof,
    rxm_offset,
    rxm_verdict_valid,
    rxm_verdict_pass,
    rxm_ev_preamble_err,
    rxm_ev_init_drop,
    rxm_ev_abort,
    rxm_ev_runt,
    rxm_ev_oversize,
    rxm_ev_fcs_err,
    rp_pl_valid,
    rp_pl_data,
    rp_pl_be,
    rp_pl_offset,
    rp_pl_last,
    rp_pl_trunc,
    rp_sess_valid,
    rp_sess_index,
    rp_sess_entry,
    rp_sess_pl_len,
    rp_fact_valid,
    rp_fact_inbound,
    rp_fact_reason,
    rp_fact_checked,
    rp_fact_arp,
    rp_fact_session,
    rp_fact_tcp,
    rp_fact_syn,
    rp_fact_rst,
    rp_fact_fin,
    rp_fact_seq,
    rp_fact_pl_len,
    rr_rp_req,
    rr_tbl_we,
    rr_tbl_table,
    rr_tbl_index,
    rr_tbl_wdata,
    rp_tbl_ack,
    rp_tbl_rdata
);

  `include "amb_defs.vh"
  `include "amb_rg_defs.vh"
  `include "amb_rg_regmap.vh"

  localparam integer SESSIONS = AMB_RG_SESSIONS;
  localparam integer ENTRY_W = AMB_RG_SESSION_ENTRY_WIDTH;

  // Walk states
  localparam [2:0] HS_IDLE = 3'd0;
  localparam [2:0] HS_ETH = 3'd1;
  localparam [2:0] HS_TAG = 3'd2;
  localparam [2:0] HS_IP = 3'd3;
  localparam [2:0] HS_PAY = 3'd4;
  localparam [2:0] HS_DONE = 3'd5;

  // Header constants
  localparam [3:0] IP_VERSION = 4'd4;
  localparam [3:0] IHL_MIN = 4'd5;
  localparam [3:0] DOFF_MIN = 4'd5;
  localparam [AMB_FOFF_W-1:0] ETYPE_OFFSET = 14'd12;
  localparam [AMB_FOFF_W-1:0] INNER_OFFSET = 14'd16;
  localparam [15:0] UDP_HDR_BYTES = 16'd8;
  localparam [15:0] TCP_HDR_MIN_BYTES = 16'd20;
  localparam integer FCS_BYTES = 4;
  localparam integer TCP_FIN = 0;
  localparam integer TCP_SYN = 1;
  localparam integer TCP_RST = 2;

  // Widths
  localparam integer CSUM_W = 21;
  localparam integer WORD_W = 5;
  localparam integer END_W = 17;
  localparam integer PORT_W = AMB_RG_PORT_W;
  localparam integer ADDR_W = AMB_RG_IPV4_W;
  localparam integer PRI_GROUP = 8;
  localparam integer PRI_GROUPS = SESSIONS / PRI_GROUP;

  // Words of the IPv4 header, counted from the one with the version in lane 2, and the
  // L4 header words after it, counted from the one whose lanes 2 and 3 start the L4 header
  localparam [WORD_W-1:0] IP_WORD_LENGTH = 5'd1;
  localparam [WORD_W-1:0] IP_WORD_PROTOCOL = 5'd2;
  localparam [WORD_W-1:0] IP_WORD_DST_HIGH = 5'd4;
  localparam [WORD_W-1:0] IP_WORD_DST_LOW = 5'd5;
  localparam [WORD_W-1:0] L4_WORD_PORTS = 5'd1;
  localparam [WORD_W-1:0] L4_WORD_SEQ_LOW = 5'd2;
  localparam [WORD_W-1:0] L4_WORD_OFFSET = 5'd3;

  // Session bits that exist, every other bit reads as zero
  localparam [ENTRY_W-1:0] SESSION_MASK = {
    {16{1'b1}},  // RATE_BURST
    {16{1'b1}},  // RATE_REFILL
    {16{1'b1}},  // SELL_CODE
    {16{1'b1}},  // BUY_CODE
    6'd0,
    {10{1'b1}},  // LEN_ADJUST
    3'd0,
    {5{1'b1}},  // TYPE_LE, TYPE_W2, TYPE_OFFSET
    3'd0,
    {5{1'b1}},  // LEN_LE, LEN_W2, LEN_OFFSET
    7'd0,
    {9{1'b1}},  // FIRST_OFFSET
    {16{1'b1}},  // MULTIPLIER
    {8{1'b1}},  // KEY_SPACE
    4'd0,
    {4{1'b1}},  // UNKNOWN_PASS, ANY_SRC_PORT, TCP, ENABLE
    {16{1'b1}},  // SRC_PORT
    {16{1'b1}},  // DST_PORT
    {32{1'b1}}  // DST_ADDR
  };

  input wire clk;
  input wire rst_n;
  input wire [AMB_BE_W-1:0] xgmii_rxc;
  input wire rxm_valid;
  input wire [AMB_DATA_W-1:0] rxm_data;
  input wire [AMB_BE_W-1:0] rxm_be;
  input wire rxm_sof;
  input wire [AMB_FOFF_W-1:0] rxm_offset;
  input wire rxm_verdict_valid;
  input wire rxm_verdict_pass;
  input wire rxm_ev_preamble_err;
  input wire rxm_ev_init_drop;
  input wire rxm_ev_abort;
  input wire rxm_ev_runt;
  input wire rxm_ev_oversize;
  input wire rxm_ev_fcs_err;
  output reg rp_pl_valid;
  output reg [AMB_DATA_W-1:0] rp_pl_data;
  output reg [AMB_BE_W-1:0] rp_pl_be;
  output reg [AMB_RG_PL_OFF_W-1:0] rp_pl_offset;
  output reg rp_pl_last;
  output reg rp_pl_trunc;
  output reg rp_sess_valid;
  output reg [AMB_RG_SESSION_AW-1:0] rp_sess_index;
  output reg [ENTRY_W-1:0] rp_sess_entry;
  output reg [AMB_RG_PL_OFF_W-1:0] rp_sess_pl_len;
  output reg rp_fact_valid;
  output reg [AMB_RG_INB_W-1:0] rp_fact_inbound;
  output reg [AMB_RG_REASON_W-1:0] rp_fact_reason;
  output reg rp_fact_checked;
  output reg rp_fact_arp;
  output reg [AMB_RG_SESSION_AW-1:0] rp_fact_session;
  output reg rp_fact_tcp;
  output reg rp_fact_syn;
  output reg rp_fact_rst;
  output reg rp_fact_fin;
  output reg [AMB_RG_TCP_SEQ_W-1:0] rp_fact_seq;
  output reg [AMB_RG_PL_OFF_W-1:0] rp_fact_pl_len;
  input wire rr_rp_req;
  input wire rr_tbl_we;
  input wire [AMB_TBL_ID_W-1:0] rr_tbl_table;
  input wire [AMB_TBL_IDX_W-1:0] rr_tbl_index;
  input wire [AMB_TBL_DATA_W-1:0] rr_tbl_wdata;
  output reg rp_tbl_ack;
  output reg [AMB_TBL_DATA_W-1:0] rp_tbl_rdata;

  // Session table, flat so that it stays in flops
  reg [SESSIONS*ENTRY_W-1:0] rp_sessions;

  // Walk
  reg [2:0] rp_state;
  reg [WORD_W-1:0] rp_word;
  reg [3:0] rp_ihl;
  reg [15:0] rp_total;
  reg [15:0] rp_rest;
  reg [CSUM_W-1:0] rp_csum;
  reg [15:0] rp_dst_high;
  reg [AMB_FOFF_W-1:0] rp_ip_start;
  reg [END_W-1:0] rp_pay_start;
  reg [END_W-1:0] rp_pay_end;
  reg [END_W-1:0] rp_frame_bytes;
  reg [SESSIONS-1:0] rp_addr_hit;
  reg [SESSIONS-1:0] rp_src_hit;
  reg [SESSIONS-1:0] rp_hit;
  reg rp_hit_any;
  reg rp_stream;

  // Frame facts gathered on the walk
  reg rp_fr_tag2;
  reg rp_fr_ipv4;
  reg rp_fr_arp;
  reg rp_fr_udp;
  reg rp_fr_tcp;
  reg rp_fr_hdr_bad;
  reg rp_fr_l4_bad;
  reg rp_fr_sent;
  reg [AMB_RG_SESSION_AW-1:0] rp_fr_session;
  reg [7:0] rp_fr_flags;
  reg [AMB_RG_TCP_SEQ_W-1:0] rp_fr_seq;
  reg [AMB_RG_PL_OFF_W-1:0] rp_fr_pl_len;

  // Word fields, 16-bit values big-endian in lanes 0 and 1 or 2 and 3
  wire [15:0] half_lo = {rxm_data[7:0], rxm_data[15:8]};
  wire [15:0] half_hi = {rxm_data[23:16], rxm_data[31:24]};

  // Word classification
  wire word_in = rxm_valid && !rxm_sof;
  wire word_eth = word_in && (rp_state == HS_ETH) && (rxm_offset == ETYPE_OFFSET);
  wire word_tag = word_in && (rp_state == HS_TAG) && (rxm_offset == INNER_OFFSET);
  wire eth_vlan = word_eth && (half_lo == AMB_RG_ETYPE_VLAN);
  wire ip0_word = (word_eth && !eth_vlan) || word_tag;
  wire ip0_ipv4 = ip0_word && (half_lo == AMB_RG_ETYPE_IPV4);
  wire ip0_arp = ip0_word && (half_lo == AMB_RG_ETYPE_ARP);
  wire tag_second = word_tag && (half_lo == AMB_RG_ETYPE_VLAN);
  wire word_ip = word_in && (rp_state == HS_IP);

  wire [3:0] ip0_ihl = rxm_data[19:16];
  wire [3:0] ip0_version = rxm_data[23:20];

  // IPv4 header and L4 header positions
  wire [5:0] hdr_bytes = {rp_ihl, 2'b00};
  wire [WORD_W-1:0] l4_word = rp_word - {1'b0, rp_ihl};
  wire at_l4 = word_ip && (rp_word >= {1'b0, rp_ihl});
  wire at_length = word_ip && (rp_word == IP_WORD_LENGTH);
  wire at_protocol = word_ip && (rp_word == IP_WORD_PROTOCOL);
  wire at_dst_low = word_ip && (rp_word == IP_WORD_DST_LOW);
  wire at_src_port = at_l4 && (l4_word == {WORD_W{1'b0}});
  wire at_ports = at_l4 && (l4_word == L4_WORD_PORTS);
  wire at_seq_low = at_l4 && (l4_word == L4_WORD_SEQ_LOW);
  wire at_offset = at_l4 && (l4_word == L4_WORD_OFFSET);

  // Early IPv4 faults
  wire [7:0] ip_proto = rxm_data[31:24];
  wire frag_bad = half_lo[13] || (half_lo[12:0] != 13'd0);
  wire total_bad = half_lo < {10'd0, hdr_bytes};
  wire [15:0] rest_next = half_lo - {10'd0, hdr_bytes};
  wire proto_udp = ip_proto == AMB_RG_PROTO_UDP;
  wire proto_tcp = ip_proto == AMB_RG_PROTO_TCP;
  wire rest_short = (proto_udp && (rp_rest < UDP_HDR_BYTES)) ||
      (proto_tcp && (rp_rest < TCP_HDR_MIN_BYTES));

  // Header checksum over the halves inside 4 * IHL bytes
  wire sum_lo = rp_word <= {1'b0, rp_ihl};
  wire sum_hi = rp_word < {1'b0, rp_ihl};
  wire [CSUM_W-1:0] csum_next = rp_csum + (sum_lo ? {5'd0, half_lo} : {CSUM_W{1'b0}}) +
      (sum_hi ? {5'd0, half_hi} : {CSUM_W{1'b0}});
  // The folded sum is 0xFFFF exactly when the low half plus the carries is 0xFFFF with no
  // carry out, and the carries are at most 31, so a compare replaces both folding adds.
  wire csum_ok = (rp_csum[15:5] == 11'h7FF) && (rp_csum[4:0] == ~rp_csum[CSUM_W-1:16]);

  // Session fields
  reg [SESSIONS-1:0] sess_enable;
  reg [SESSIONS-1:0] sess_tcp;
  reg [SESSIONS-1:0] sess_any_src;
  reg [SESSIONS*ADDR_W-1:0] sess_addr;
  reg [SESSIONS*PORT_W-1:0] sess_dst_port;
  reg [SESSIONS*PORT_W-1:0] sess_src_port;

  integer field_session;
  always @* begin
    for (field_session = 0; field_session < SESSIONS; field_session = field_session + 1) begin
      sess_enable[field_session] = rp_sessions[field_session*ENTRY_W+AMB_RG_SESSION_ENABLE];
      sess_tcp[field_session] = rp_sessions[field_session*ENTRY_W+AMB_RG_SESSION_TCP];
      sess_any_src[field_session] = rp_sessions[field_session*ENTRY_W+AMB_RG_SESSION_ANY_SRC_PORT];
      sess_addr[field_session*ADDR_W+:ADDR_W] =
          rp_sessions[field_session*ENTRY_W+AMB_RG_SESSION_DST_ADDR_LSB+:ADDR_W];
      sess_dst_port[field_session*PORT_W+:PORT_W] =
          rp_sessions[field_session*ENTRY_W+AMB_RG_SESSION_DST_PORT_LSB+:PORT_W];
      sess_src_port[field_session*PORT_W+:PORT_W] =
          rp_sessions[field_session*ENTRY_W+AMB_RG_SESSION_SRC_PORT_LSB+:PORT_W];
    end
  end

  // Session match, the lowest index first, in groups of eight
  // The source port wildcard counts only for UDP sessions, so a TCP entry never matches
  // more than one connection even if a refused write had got through.
  reg [SESSIONS-1:0] port_hit;
  reg [SESSIONS-1:0] first_hit;
  reg [PRI_GROUPS-1:0] group_any;
  reg [PRI_GROUPS-1:0] group_first;
  reg group_seen;
  reg member_seen;

  integer match_session;
  integer group;
  integer member;
  always @* begin
    for (match_session = 0; match_session < SESSIONS; match_session = match_session + 1) begin
      port_hit[match_session] = sess_enable[match_session] && rp_addr_hit[match_session] &&
          rp_src_hit[match_session] &&
          (sess_tcp[match_session] ? rp_fr_tcp : rp_fr_udp) &&
          (sess_dst_port[match_session*PORT_W+:PORT_W] == half_lo);
    end
    group_seen = 1'b0;
    for (group = 0; group < PRI_GROUPS; group = group + 1) begin
      group_any[group] = |port_hit[group*PRI_GROUP+:PRI_GROUP];
      group_first[group] = group_any[group] && !group_seen;
      group_seen = group_seen || group_any[group];
    end
    for (group = 0; group < PRI_GROUPS; group = group + 1) begin
      member_seen = 1'b0;
      for (member = 0; member < PRI_GROUP; member = member + 1) begin
        first_hit[group*PRI_GROUP+member] = group_first[group] &&
            port_hit[group*PRI_GROUP+member] && !member_seen;
        member_seen = member_seen || port_hit[group*PRI_GROUP+member];
      end
    end
  end

  wire hit_seen = group_seen;

  // Decisions
  wire ip_clean = rp_fr_ipv4 && !rp_fr_hdr_bad && !rp_fr_l4_bad;
  wire udp_len_bad = (half_hi != rp_rest);
  wire [3:0] tcp_doff = rxm_data[23:20];
  wire [5:0] tcp_hdr_bytes = {tcp_doff, 2'b00};
  wire doff_bad = (tcp_doff < DOFF_MIN) || ({10'd0, tcp_hdr_bytes} > rp_rest);
  // A field counts only when the MAC delivered its lanes
  wire udp_len_here = at_ports && rp_fr_udp && rxm_be[3];
  wire doff_here = at_offset && rp_fr_tcp && rxm_be[2];
  wire send_udp = udp_len_here && ip_clean && !udp_len_bad && csum_ok && hit_seen;
  wire send_tcp = doff_here && rxm_be[3] && ip_clean && !doff_bad && csum_ok && rp_hit_any;
  wire send = send_udp || send_tcp;
  // A segment or datagram without payload opens no stream, and the fact ends the frame
  wire send_payload = send_udp ? (rp_rest != UDP_HDR_BYTES) : ({10'd0, tcp_hdr_bytes} != rp_rest);
  // The entry is selected by word position, so the checksum and length tests only gate
  // the load enable
  wire [SESSIONS-1:0] send_hit = at_ports ? first_hit : rp_hit;

  reg [ENTRY_W-1:0] send_entry;
  reg [AMB_RG_SESSION_AW-1:0] send_index;

  integer send_session;
  always @* begin
    send_entry = {ENTRY_W{1'b0}};
    send_index = {AMB_RG_SESSION_AW{1'b0}};
    for (send_session = 0; send_session < SESSIONS; send_session = send_session + 1) begin
      send_entry = send_entry |
          (rp_sessions[send_session*ENTRY_W+:ENTRY_W] & {ENTRY_W{send_hit[send_session]}});
      send_index = send_index |
          (send_session[AMB_RG_SESSION_AW-1:0] & {AMB_RG_SESSION_AW{send_hit[send_session]}});
    end
  end

  // Payload length, saturated to the 11-bit field
  // Only a frame cut short can claim a payload over 2,047 bytes within MAX_FRAME, so the
  // saturated value still lies past its end and the frame fails TRUNCATED.
  wire [15:0] l4_pl_len = at_ports ? half_hi - UDP_HDR_BYTES : rp_rest - {10'd0, tcp_hdr_bytes};
  wire l4_pl_wide = l4_pl_len[15:AMB_RG_PL_OFF_W] != {(16 - AMB_RG_PL_OFF_W) {1'b0}};
  wire [AMB_RG_PL_OFF_W-1:0] send_pl_len = l4_pl_wide ? {AMB_RG_PL_OFF_W{1'b1}} :
      l4_pl_len[AMB_RG_PL_OFF_W-1:0];

  // Walk ends where nothing more can be learnt from the header
  // A TCP walk always goes on to the data offset, because a bad offset is a HEADER fault
  // whether or not the segment matches a session.
  wire ip_stop = (ip0_word && !ip0_ipv4) || tag_second ||
      (ip0_ipv4 && (ip0_ihl < IHL_MIN)) ||
      (at_ports && !rp_fr_tcp) ||
      (at_src_port && !rp_fr_udp && !rp_fr_tcp) || at_offset;

  // Frame end from the pins
  // The MAC passes the FCS on as data and shows the frame's end two cycles after the pins.
  // We find the control character that ends the frame on the pins instead, so that the FCS
  // of a frame cut short never enters the payload and its last word is marked as it
  // leaves. The four bytes before an abort are taken as its FCS in the same way. The MAC
  // word of pins cycle t - 2 is here in cycle t, with the pins of cycle t - 1 in a register
  // and those of t live.
  reg [2:0] pin_ctl_lane;

  integer pin_lane;
  always @* begin
    pin_ctl_lane = 3'd4;
    for (pin_lane = AMB_BE_W - 1; pin_lane >= 0; pin_lane = pin_lane - 1) begin
      if (xgmii_rxc[pin_lane]) begin
        pin_ctl_lane = pin_lane[2:0];
      end
    end
  end

  wire pin_end = pin_ctl_lane != 3'd4;
  reg rp_pin_end;
  reg [1:0] rp_pin_end_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_pin_end <= 1'b0;
      rp_pin_end_lane <= 2'd0;
    end else begin
      rp_pin_end <= pin_end;
      rp_pin_end_lane <= pin_ctl_lane[1:0];
    end
  end

  // The FCS ends the frame in the next word, or fills the next word when the end is in
  // lane 0 of the word after it. A partial MAC word is the /T/ word and holds only FCS.
  wire full_word = rxm_be == {AMB_BE_W{1'b1}};
  wire end_after = pin_end && (pin_ctl_lane == 3'd0) && !rp_pin_end;
  wire frame_end = !full_word || rp_pin_end || end_after;
  reg [AMB_BE_W-1:0] real_lanes;
  reg [2:0] real_count;

  always @* begin
    if (!full_word) begin
      real_lanes = {AMB_BE_W{1'b0}};
      real_count = 3'd0;
    end else if (rp_pin_end) begin
      case (rp_pin_end_lane)
        2'd0: real_lanes = 4'b0000;
        2'd1: real_lanes = 4'b0001;
        2'd2: real_lanes = 4'b0011;
        default: real_lanes = 4'b0111;
      endcase
      real_count = {1'b0, rp_pin_end_lane};
    end else begin
      real_lanes = {AMB_BE_W{1'b1}};
      real_count = 3'd4;
    end
  end

  // Payload lanes
  reg [AMB_BE_W-1:0] pay_lanes;
  reg [END_W-1:0] lane_off;
  reg [2:0] word_count;

  integer lane;
  always @* begin
    pay_lanes = {AMB_BE_W{1'b0}};
    for (lane = 0; lane < AMB_BE_W; lane = lane + 1) begin
      lane_off = {3'd0, rxm_offset} + lane[END_W-1:0];
      pay_lanes[lane] = real_lanes[lane] && (lane_off >= rp_pay_start) && (lane_off < rp_pay_end);
    end
    case (rxm_be)
      4'b0001: word_count = 3'd1;
      4'b0011: word_count = 3'd2;
      4'b0111: word_count = 3'd3;
      default: word_count = 3'd4;
    endcase
  end

  wire [END_W-1:0] word_start = {3'd0, rxm_offset};
  wire [END_W-1:0] word_end = word_start + {14'd0, word_count};
  wire [END_W-1:0] real_end = word_start + {14'd0, real_count};
  wire pay_word = word_in && rp_stream && ((word_start + 17'd4) > rp_pay_start);
  wire pay_last = ((word_start + 17'd4) >= rp_pay_end) || frame_end;
  wire pay_short = real_end < rp_pay_end;
  wire [AMB_RG_PL_OFF_W-1:0] pay_rel =
      word_start[AMB_RG_PL_OFF_W-1:0] - rp_pay_start[AMB_RG_PL_OFF_W-1:0];
  wire [AMB_RG_PL_OFF_W-1:0] pay_offset =
      (word_start < rp_pay_start) ? {AMB_RG_PL_OFF_W{1'b0}} : pay_rel;
  wire flush = rxm_verdict_valid && rp_stream;

  // Walk state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_state  <= HS_IDLE;
      rp_word   <= {WORD_W{1'b0}};
      rp_stream <= 1'b0;
    end else begin
      if (rxm_verdict_valid) begin
        rp_state  <= HS_IDLE;
        rp_stream <= 1'b0;
      end else if (rxm_valid && rxm_sof) begin
        rp_state  <= HS_ETH;
        rp_stream <= 1'b0;
      end else begin
        if (eth_vlan) begin
          rp_state <= HS_TAG;
        end else if (ip0_word) begin
          rp_state <= ip_stop ? HS_DONE : HS_IP;
          rp_word  <= IP_WORD_LENGTH;
        end else if (word_ip) begin
          rp_word <= rp_word + 1'b1;
          if (send) begin
            rp_state <= HS_PAY;
          end else if (ip_stop) begin
            rp_state <= HS_DONE;
          end
        end
        if (send && send_payload) begin
          rp_stream <= 1'b1;
        end else if (pay_word && pay_last) begin
          rp_stream <= 1'b0;
        end
      end
    end
  end

  // Header fields
  always @(posedge clk) begin
    if (rxm_valid) begin
      rp_frame_bytes <= word_end;
    end
    if (ip0_word) begin
      rp_ihl <= ip0_ihl;
      rp_csum <= {5'd0, half_hi};
      rp_ip_start <= rxm_offset + 14'd2;
    end else if (word_ip && sum_lo) begin
      rp_csum <= csum_next;
    end
    if (at_length) begin
      rp_total <= half_lo;
      rp_rest <= rest_next;
      rp_pay_end <= {3'd0, rp_ip_start} + {1'b0, half_lo};
    end
    if (word_ip && (rp_word == IP_WORD_DST_HIGH)) begin
      rp_dst_high <= half_hi;
    end
    if (at_src_port) begin
      rp_pay_start <= {3'd0, rp_ip_start} + {11'd0, hdr_bytes} + {1'b0, UDP_HDR_BYTES};
    end
    if (at_offset) begin
      rp_pay_start <= {3'd0, rp_ip_start} + {11'd0, hdr_bytes} + {11'd0, tcp_hdr_bytes};
    end
  end

  // Session compares as their fields arrive
  integer hit_session;
  always @(posedge clk) begin
    if (at_dst_low) begin
      for (hit_session = 0; hit_session < SESSIONS; hit_session = hit_session + 1) begin
        rp_addr_hit[hit_session] <= sess_addr[hit_session*ADDR_W+:ADDR_W] == {rp_dst_high, half_lo};
      end
    end
    if (at_src_port) begin
      for (hit_session = 0; hit_session < SESSIONS; hit_session = hit_session + 1) begin
        rp_src_hit[hit_session] <=
            (sess_src_port[hit_session*PORT_W+:PORT_W] == half_hi) ||
            (sess_any_src[hit_session] && !sess_tcp[hit_session]);
      end
    end
    if (at_ports) begin
      rp_hit <= first_hit;
      rp_hit_any <= hit_seen;
    end
  end

  // Frame facts
  wire frame_start = rxm_valid && rxm_sof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_fr_tag2 <= 1'b0;
      rp_fr_ipv4 <= 1'b0;
      rp_fr_arp <= 1'b0;
      rp_fr_udp <= 1'b0;
      rp_fr_tcp <= 1'b0;
      rp_fr_hdr_bad <= 1'b0;
      rp_fr_l4_bad <= 1'b0;
      rp_fr_sent <= 1'b0;
    end else if (frame_start || rxm_verdict_valid) begin
      rp_fr_tag2 <= 1'b0;
      rp_fr_ipv4 <= 1'b0;
      rp_fr_arp <= 1'b0;
      rp_fr_udp <= 1'b0;
      rp_fr_tcp <= 1'b0;
      rp_fr_hdr_bad <= 1'b0;
      rp_fr_l4_bad <= 1'b0;
      rp_fr_sent <= 1'b0;
    end else begin
      if (tag_second) begin
        rp_fr_tag2 <= 1'b1;
      end
      if (ip0_ipv4) begin
        rp_fr_ipv4 <= 1'b1;
        rp_fr_hdr_bad <= (ip0_version != IP_VERSION) || (ip0_ihl < IHL_MIN);
      end
      if (ip0_arp) begin
        rp_fr_arp <= 1'b1;
      end
      if (at_length && total_bad) begin
        rp_fr_hdr_bad <= 1'b1;
      end
      if (at_protocol) begin
        rp_fr_udp <= proto_udp;
        rp_fr_tcp <= proto_tcp;
        if (frag_bad) begin
          rp_fr_hdr_bad <= 1'b1;
        end
        if (rest_short) begin
          rp_fr_l4_bad <= 1'b1;
        end
      end
      if ((udp_len_here && udp_len_bad) || (doff_here && doff_bad)) begin
        rp_fr_l4_bad <= 1'b1;
      end
      if (send) begin
        rp_fr_sent <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      rp_fr_session <= send_index;
      rp_fr_pl_len  <= send_pl_len;
    end
    if (at_ports) begin
      rp_fr_seq[31:16] <= half_hi;
    end
    if (at_seq_low) begin
      rp_fr_seq[15:0] <= half_lo;
    end
    if (at_offset) begin
      rp_fr_flags <= rxm_data[31:24];
    end
  end

  // Session and payload outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_sess_valid <= 1'b0;
      rp_sess_index <= {AMB_RG_SESSION_AW{1'b0}};
      rp_sess_entry <= {ENTRY_W{1'b0}};
      rp_sess_pl_len <= {AMB_RG_PL_OFF_W{1'b0}};
      rp_pl_valid <= 1'b0;
      rp_pl_be <= {AMB_BE_W{1'b0}};
      rp_pl_offset <= {AMB_RG_PL_OFF_W{1'b0}};
      rp_pl_last <= 1'b0;
      rp_pl_trunc <= 1'b0;
    end else begin
      rp_sess_valid <= send;
      if (send) begin
        rp_sess_index  <= send_index;
        rp_sess_entry  <= send_entry;
        rp_sess_pl_len <= send_pl_len;
      end
      rp_pl_valid <= pay_word || flush;
      rp_pl_be <= pay_word ? pay_lanes : {AMB_BE_W{1'b0}};
      if (pay_word) begin
        rp_pl_offset <= pay_offset;
      end
      rp_pl_last  <= (pay_word && pay_last) || flush;
      rp_pl_trunc <= (pay_word && pay_last && pay_short) || flush;
    end
  end

  always @(posedge clk) begin
    rp_pl_data <= rxm_data;
  end

  // Facts at the MAC's verdict
  wire [END_W-1:0] bytes_header = {3'd0, rp_ip_start} + {11'd0, hdr_bytes} + FCS_BYTES[END_W-1:0];
  wire [END_W-1:0] bytes_packet = {3'd0, rp_ip_start} + {1'b0, rp_total} + FCS_BYTES[END_W-1:0];
  wire header_cut = rp_frame_bytes < bytes_header;
  wire packet_cut = rp_frame_bytes < bytes_packet;
  wire fault_header = rp_fr_tag2 || (rp_fr_ipv4 && (rp_fr_hdr_bad || rp_fr_l4_bad || header_cut));
  wire fault_csum = rp_fr_ipv4 && !csum_ok;
  wire fault_trunc = rp_fr_ipv4 && packet_cut;

  reg [AMB_RG_REASON_W-1:0] fact_reason;
  reg [AMB_RG_INB_W-1:0] fact_inbound;

  always @* begin
    if (fault_header) begin
      fact_reason = AMB_RG_RSN_HEADER;
    end else if (fault_csum) begin
      fact_reason = AMB_RG_RSN_IP_CSUM;
    end else if (fault_trunc) begin
      fact_reason = AMB_RG_RSN_TRUNCATED;
    end else begin
      fact_reason = AMB_RG_RSN_NONE;
    end
    if (rxm_verdict_pass) begin
      fact_inbound = AMB_RG_INB_OK;
    end else if (rxm_ev_preamble_err) begin
      fact_inbound = AMB_RG_INB_PREAMBLE;
    end else if (rxm_ev_init_drop) begin
      fact_inbound = AMB_RG_INB_INIT;
    end else if (rxm_ev_abort) begin
      fact_inbound = AMB_RG_INB_ABORT;
    end else if (rxm_ev_runt) begin
      fact_inbound = AMB_RG_INB_RUNT;
    end else if (rxm_ev_oversize) begin
      fact_inbound = AMB_RG_INB_OVERSIZE;
    end else if (rxm_ev_fcs_err) begin
      fact_inbound = AMB_RG_INB_FCS;
    end else begin
      fact_inbound = AMB_RG_INB_OK;
    end
  end

  wire fact_checked = rp_fr_sent && (fact_reason == AMB_RG_RSN_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_fact_valid <= 1'b0;
      rp_fact_inbound <= AMB_RG_INB_OK;
      rp_fact_reason <= AMB_RG_RSN_NONE;
      rp_fact_checked <= 1'b0;
      rp_fact_arp <= 1'b0;
      rp_fact_session <= {AMB_RG_SESSION_AW{1'b0}};
      rp_fact_tcp <= 1'b0;
      rp_fact_syn <= 1'b0;
      rp_fact_rst <= 1'b0;
      rp_fact_fin <= 1'b0;
      rp_fact_seq <= {AMB_RG_TCP_SEQ_W{1'b0}};
      rp_fact_pl_len <= {AMB_RG_PL_OFF_W{1'b0}};
    end else begin
      rp_fact_valid <= rxm_verdict_valid;
      if (rxm_verdict_valid) begin
        rp_fact_inbound <= fact_inbound;
        rp_fact_reason <= fact_reason;
        rp_fact_checked <= fact_checked;
        rp_fact_arp <= rp_fr_arp;
        rp_fact_session <= fact_checked ? rp_fr_session : {AMB_RG_SESSION_AW{1'b0}};
        rp_fact_tcp <= fact_checked && rp_fr_tcp;
        rp_fact_syn <= fact_checked && rp_fr_tcp && rp_fr_flags[TCP_SYN];
        rp_fact_rst <= fact_checked && rp_fr_tcp && rp_fr_flags[TCP_RST];
        rp_fact_fin <= fact_checked && rp_fr_tcp && rp_fr_flags[TCP_FIN];
        rp_fact_seq <= (fact_checked && rp_fr_tcp) ? rp_fr_seq : {AMB_RG_TCP_SEQ_W{1'b0}};
        rp_fact_pl_len <= fact_checked ? rp_fr_pl_len : {AMB_RG_PL_OFF_W{1'b0}};
      end
    end
  end

  // Host port
  // Entries change only outside a header walk, so every frame matches on one version
  // of the table and takes that entry whole.
  wire host_free = (rp_state == HS_IDLE) || (rp_state == HS_PAY) || (rp_state == HS_DONE);
  wire host_serve = rr_rp_req && !rp_tbl_ack && host_free;
  wire [AMB_RG_SESSION_AW-1:0] host_session = rr_tbl_index[AMB_RG_SESSION_AW-1:0];
  wire host_refused = rr_tbl_wdata[AMB_RG_SESSION_TCP] && rr_tbl_wdata[AMB_RG_SESSION_ANY_SRC_PORT];
  wire host_write = host_serve && rr_tbl_we && (rr_tbl_table == AMB_RG_TBL_SESSION) &&
      !host_refused;

  // The registers unit checks the table and index range before it raises the request
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMB_TBL_IDX_W-1:0] host_index_unused = rr_tbl_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_tbl_ack   <= 1'b0;
      rp_tbl_rdata <= {AMB_TBL_DATA_W{1'b0}};
      rp_sessions  <= {(SESSIONS * ENTRY_W) {1'b0}};
    end else begin
      rp_tbl_ack <= host_serve;
      if (host_serve) begin
        rp_tbl_rdata <= {
          {(AMB_TBL_DATA_W - ENTRY_W) {1'b0}}, rp_sessions[host_session*ENTRY_W+:ENTRY_W]
        };
      end
      if (host_write) begin
        rp_sessions[host_session*ENTRY_W+:ENTRY_W] <= rr_tbl_wdata[ENTRY_W-1:0] & SESSION_MASK;
      end
    end
  end

endmodule
