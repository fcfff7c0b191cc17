// Header parser.
// We walk the Ethernet, VLAN, IPv4 and UDP headers one MAC word at a time, summing the
// IPv4 header as it passes and comparing the destination address with every feed entry
// when it arrives. The word with the UDP port and length decides the packet, so the
// feed context is loaded in the cycle before the first payload word. Payload words
// leave one cycle after they arrive, and verdicts two cycles after, with room for a
// cut word when the frame ended inside the payload. Header counters wait for the next
// word, which shows whether the deciding bytes came before the FCS.
module amb_hdr_parser #(
    parameter integer FEED_AW = 6
) (
    clk,
    rst_n,
    rxm_valid,
    rxm_data,
    rxm_be,
    rxm_sof,
    rxm_offset,
    rxm_bank,
    rxm_ts,
    rxm_verdict_valid,
    rxm_verdict_pass,
    rxm_verdict_bank,
    hp_valid,
    hp_data,
    hp_be,
    hp_sop,
    hp_eop,
    hp_cut,
    hp_match,
    hp_ctx_feed,
    hp_ctx_bank,
    hp_ctx_policy,
    hp_ctx_ts,
    hp_ctx_mult,
    hp_ctx_keyspace,
    hp_ctx_hdr_len,
    hp_ctx_len_off,
    hp_ctx_len_w2,
    hp_ctx_len_le,
    hp_ctx_type_off,
    hp_ctx_type_w2,
    hp_ctx_type_le,
    hp_ctx_len_adj,
    hp_ctx_type_valid,
    hp_ctx_plen,
    hp_verdict_valid,
    hp_verdict_pass,
    hp_verdict_bank,
    ta_hp_req,
    ta_we,
    ta_table,
    ta_index,
    ta_wdata,
    hp_ta_ack,
    hp_ta_rdata,
    hp_ev_not_udp,
    hp_ev_ip_err,
    hp_ev_ip_csum_err,
    hp_ev_no_feed,
    hp_ev_truncated,
    hp_ev_packet,
    hp_ev_seq_gap,
    hp_ev_seq_repeat
);

  `include "amb_defs.vh"
  `include "amb_regmap.vh"

  localparam integer FEEDS = 1 << FEED_AW;

  // Parser states
  localparam [2:0] HS_IDLE = 3'd0;
  localparam [2:0] HS_ETH = 3'd1;
  localparam [2:0] HS_TAG = 3'd2;
  localparam [2:0] HS_IP = 3'd3;
  localparam [2:0] HS_PAY = 3'd4;
  localparam [2:0] HS_SKIP = 3'd5;

  // Header constants
  localparam [15:0] ETYPE_VLAN = 16'h8100;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [7:0] IP_PROTO_UDP = 8'd17;
  localparam [3:0] IP_VERSION = 4'd4;
  localparam [3:0] IHL_MIN = 4'd5;
  localparam [AMB_FOFF_W-1:0] ETYPE_OFFSET = 14'd12;
  localparam [15:0] UDP_HDR_BYTES = 16'd8;
  localparam integer FCS_BYTES = 4;
  localparam [AMB_FOFF_W-1:0] IP_START_LANE = 14'd2;

  // Widths
  localparam integer CSUM_W = 21;
  localparam integer WORD_IDX_W = 5;
  localparam integer END_W = 17;
  localparam integer SEQ_W = 64;
  localparam integer SEQ_OFF_W = 9;
  localparam integer SEQ_WM1_W = 3;
  localparam integer GROUP_W = 32;
  localparam integer PORT_W = 16;

  // IPv4 header words, counted from the word holding the version
  localparam [WORD_IDX_W-1:0] IP_WORD_LENGTH = 5'd1;
  localparam [WORD_IDX_W-1:0] IP_WORD_PROTOCOL = 5'd2;
  localparam [WORD_IDX_W-1:0] IP_WORD_DST_HIGH = 5'd4;
  localparam [WORD_IDX_W-1:0] IP_WORD_DST_LOW = 5'd5;

  // Packed feed context, the entry without group, port and valid
  localparam integer CX_POLICY = 0;
  localparam integer CX_KEYSPACE = 1;
  localparam integer CX_MULT = CX_KEYSPACE + AMB_KEYSPACE_W;
  localparam integer CX_HDR_LEN = CX_MULT + AMB_MULT_W;
  localparam integer CX_SEQ_OFF = CX_HDR_LEN + AMB_HDR_LEN_W;
  localparam integer CX_SEQ_WM1 = CX_SEQ_OFF + SEQ_OFF_W;
  localparam integer CX_SEQ_LE = CX_SEQ_WM1 + SEQ_WM1_W;
  localparam integer CX_SEQ_EN = CX_SEQ_LE + 1;
  localparam integer CX_LEN_OFF = CX_SEQ_EN + 1;
  localparam integer CX_LEN_W2 = CX_LEN_OFF + AMB_MSG_FIELD_OFF_W;
  localparam integer CX_LEN_LE = CX_LEN_W2 + 1;
  localparam integer CX_TYPE_OFF = CX_LEN_LE + 1;
  localparam integer CX_TYPE_W2 = CX_TYPE_OFF + AMB_MSG_FIELD_OFF_W;
  localparam integer CX_TYPE_LE = CX_TYPE_W2 + 1;
  localparam integer CX_LEN_ADJ = CX_TYPE_LE + 1;
  localparam integer CX_W = CX_LEN_ADJ + AMB_LEN_ADJ_W;

  // Lowest-index match in groups of eight
  localparam integer PRI_GROUP = (FEEDS < 8) ? FEEDS : 8;
  localparam integer PRI_GROUPS = FEEDS / PRI_GROUP;

  input wire clk;
  input wire rst_n;
  input wire rxm_valid;
  input wire [AMB_DATA_W-1:0] rxm_data;
  input wire [AMB_BE_W-1:0] rxm_be;
  input wire rxm_sof;
  input wire [AMB_FOFF_W-1:0] rxm_offset;
  input wire rxm_bank;
  input wire [AMB_TS_W-1:0] rxm_ts;
  input wire rxm_verdict_valid;
  input wire rxm_verdict_pass;
  input wire rxm_verdict_bank;
  output reg hp_valid;
  output reg [AMB_DATA_W-1:0] hp_data;
  output reg [AMB_BE_W-1:0] hp_be;
  output reg hp_sop;
  output reg hp_eop;
  output reg hp_cut;
  output reg hp_match;
  output reg [FEED_AW-1:0] hp_ctx_feed;
  output reg hp_ctx_bank;
  output reg hp_ctx_policy;
  output reg [AMB_TS_W-1:0] hp_ctx_ts;
  output reg [AMB_MULT_W-1:0] hp_ctx_mult;
  output reg [AMB_KEYSPACE_W-1:0] hp_ctx_keyspace;
  output reg [AMB_HDR_LEN_W-1:0] hp_ctx_hdr_len;
  output reg [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_len_off;
  output reg hp_ctx_len_w2;
  output reg hp_ctx_len_le;
  output reg [AMB_MSG_FIELD_OFF_W-1:0] hp_ctx_type_off;
  output reg hp_ctx_type_w2;
  output reg hp_ctx_type_le;
  output reg [AMB_LEN_ADJ_W-1:0] hp_ctx_len_adj;
  output reg [AMB_DESC_PER_FEED-1:0] hp_ctx_type_valid;
  output reg [AMB_FOFF_W-1:0] hp_ctx_plen;
  output reg hp_verdict_valid;
  output reg hp_verdict_pass;
  output reg hp_verdict_bank;
  input wire ta_hp_req;
  input wire ta_we;
  input wire [AMB_TBL_ID_W-1:0] ta_table;
  input wire [AMB_TBL_IDX_W-1:0] ta_index;
  input wire [AMB_TBL_DATA_W-1:0] ta_wdata;
  output reg hp_ta_ack;
  output reg [AMB_TBL_DATA_W-1:0] hp_ta_rdata;
  output reg hp_ev_not_udp;
  output reg hp_ev_ip_err;
  output reg hp_ev_ip_csum_err;
  output reg hp_ev_no_feed;
  output reg hp_ev_truncated;
  output reg hp_ev_packet;
  output reg hp_ev_seq_gap;
  output reg hp_ev_seq_repeat;

  // Feed table and sequence state
  reg [FEEDS-1:0] hp_feed_valid;
  // Flat vectors, so synthesis keeps the table in flops instead of inferring a memory
  reg [FEEDS*GROUP_W-1:0] hp_feed_group;
  reg [FEEDS*PORT_W-1:0] hp_feed_port;
  reg [FEEDS*CX_W-1:0] hp_feed_ctx;
  reg [FEEDS*AMB_DESC_PER_FEED-1:0] hp_feed_type_valid;
  reg [FEEDS-1:0] hp_seq_valid;
  reg [FEEDS*SEQ_W-1:0] hp_seq_expected;

  // Header walk
  reg [2:0] hp_state;
  reg [WORD_IDX_W-1:0] hp_word;
  reg [3:0] hp_ihl;
  reg hp_version_ok;
  reg hp_total_ok;
  reg [15:0] hp_ip_rest;
  reg [CSUM_W-1:0] hp_csum;
  reg [15:0] hp_dst_hi;
  reg [FEEDS-1:0] hp_group_hit;
  reg [AMB_FOFF_W-1:0] hp_udp_off;
  reg [AMB_FOFF_W-1:0] hp_pay_start;
  reg [END_W-1:0] hp_pay_end;
  reg [END_W-1:0] hp_pay_end_fcs;
  reg [AMB_FOFF_W:0] hp_frame_bytes;
  reg hp_fr_bank;
  reg [AMB_TS_W-1:0] hp_fr_ts;

  // Payload and sequence capture
  reg hp_matched;
  reg hp_sop_done;
  reg hp_eop_done;
  reg hp_seq_check;
  reg [SEQ_W-1:0] hp_seq_value;
  reg [AMB_FOFF_W:0] hp_plen_full;

  // Word fields
  wire [15:0] half_lo = {rxm_data[7:0], rxm_data[15:8]};
  wire [15:0] half_hi = {rxm_data[23:16], rxm_data[31:24]};
  wire [7:0] ip_proto = rxm_data[31:24];

  // Word classification
  wire word_eth = rxm_valid && !rxm_sof && (hp_state == HS_ETH);
  wire word_vlan = word_eth && (rxm_offset == ETYPE_OFFSET) && (half_lo == ETYPE_VLAN);
  wire word_ip0 = (word_eth && (rxm_offset == ETYPE_OFFSET) && !word_vlan) ||
      (rxm_valid && !rxm_sof && (hp_state == HS_TAG));
  wire word_ip = rxm_valid && !rxm_sof && (hp_state == HS_IP);
  wire word_pay = rxm_valid && !rxm_sof && (hp_state == HS_PAY);

  wire ip0_not_ipv4 = word_ip0 && (half_lo != ETYPE_IPV4);
  wire [3:0] ip0_ihl = rxm_data[19:16];
  wire [5:0] ip0_hdr_bytes = {ip0_ihl, 2'b00};
  wire [AMB_FOFF_W-1:0] ip0_udp_off = rxm_offset + IP_START_LANE + {8'd0, ip0_hdr_bytes};

  // IPv4 checks at word 1 and word 2
  wire [5:0] hdr_bytes = {hp_ihl, 2'b00};
  wire [16:0] total_min = {11'd0, hdr_bytes} + 17'd8;
  wire ip1_total_ok = {1'b0, half_lo} >= total_min;
  wire [15:0] ip1_rest = half_lo - {10'd0, hdr_bytes};

  wire at_word2 = word_ip && (hp_word == IP_WORD_PROTOCOL);
  wire frag_bad = half_lo[13] || (half_lo[12:0] != 13'd0);
  wire early_not_udp = at_word2 && (ip_proto != IP_PROTO_UDP);
  wire early_ip_err = at_word2 && !early_not_udp &&
      (!hp_version_ok || (hp_ihl < IHL_MIN) || frag_bad || !hp_total_ok);

  // Checksum sum of the header halves in this word
  wire sum_lo = hp_word <= {1'b0, hp_ihl};
  wire sum_hi = hp_word < {1'b0, hp_ihl};
  wire [CSUM_W-1:0] csum_next = hp_csum + (sum_lo ? {5'd0, half_lo} : {CSUM_W{1'b0}}) +
      (sum_hi ? {5'd0, half_hi} : {CSUM_W{1'b0}});

  wire [16:0] csum_fold1 = {1'b0, hp_csum[15:0]} + {12'd0, hp_csum[CSUM_W-1:16]};
  wire [15:0] csum_fold2 = csum_fold1[15:0] + {15'd0, csum_fold1[16]};
  wire csum_ok = csum_fold2 == 16'hFFFF;

  // Decision word: UDP destination port and length
  wire at_decide = word_ip && (hp_word == ({1'b0, hp_ihl} + 1'b1));
  wire [15:0] udp_port = half_lo;
  wire [15:0] udp_len = half_hi;
  wire udp_len_bad = (udp_len < UDP_HDR_BYTES) || (udp_len > hp_ip_rest);

  reg [FEEDS-1:0] port_hit;
  reg [FEEDS-1:0] first_hit;
  reg [PRI_GROUPS-1:0] group_any;
  reg [PRI_GROUPS-1:0] group_first;
  reg [CX_W-1:0] match_ctx;
  reg [AMB_DESC_PER_FEED-1:0] match_type_valid;
  reg [FEED_AW-1:0] match_index;
  reg group_seen;
  reg lane_seen;
  integer feed;
  integer group;
  integer member;

  always @* begin
    for (feed = 0; feed < FEEDS; feed = feed + 1) begin
      port_hit[feed] = hp_feed_valid[feed] && hp_group_hit[feed] &&
          (hp_feed_port[feed*PORT_W+:PORT_W] == udp_port);
    end
    group_seen = 1'b0;
    for (group = 0; group < PRI_GROUPS; group = group + 1) begin
      group_any[group] = |port_hit[group*PRI_GROUP+:PRI_GROUP];
      group_first[group] = group_any[group] && !group_seen;
      group_seen = group_seen || group_any[group];
    end
    for (group = 0; group < PRI_GROUPS; group = group + 1) begin
      lane_seen = 1'b0;
      for (member = 0; member < PRI_GROUP; member = member + 1) begin
        first_hit[group*PRI_GROUP+member] = group_first[group] &&
            port_hit[group*PRI_GROUP+member] && !lane_seen;
        lane_seen = lane_seen || port_hit[group*PRI_GROUP+member];
      end
    end
    match_ctx = {CX_W{1'b0}};
    match_type_valid = {AMB_DESC_PER_FEED{1'b0}};
    match_index = {FEED_AW{1'b0}};
    for (feed = 0; feed < FEEDS; feed = feed + 1) begin
      match_ctx = match_ctx | (hp_feed_ctx[feed*CX_W+:CX_W] & {CX_W{first_hit[feed]}});
      match_type_valid = match_type_valid |
          (hp_feed_type_valid[feed*AMB_DESC_PER_FEED+:AMB_DESC_PER_FEED] &
           {AMB_DESC_PER_FEED{first_hit[feed]}});
      match_index = match_index | (feed[FEED_AW-1:0] & {FEED_AW{first_hit[feed]}});
    end
  end

  wire match_any = |port_hit;
  wire decide_ip_err = at_decide && udp_len_bad;
  wire decide_csum_err = at_decide && !udp_len_bad && !csum_ok;
  wire decide_no_feed = at_decide && !udp_len_bad && csum_ok && !match_any;
  wire decide_match = at_decide && !udp_len_bad && csum_ok && match_any;

  wire [15:0] plen_raw = udp_len - UDP_HDR_BYTES;
  wire [AMB_FOFF_W-1:0] plen_sat = (plen_raw[15:AMB_FOFF_W] != 2'b00) ?
      {AMB_FOFF_W{1'b1}} : plen_raw[AMB_FOFF_W-1:0];

  // Payload lanes
  reg [AMB_BE_W-1:0] pay_lanes;
  reg [AMB_FOFF_W:0] word_bytes;
  reg [END_W-1:0] lane_off;

  integer lane;
  always @* begin
    pay_lanes = {AMB_BE_W{1'b0}};
    for (lane = 0; lane < AMB_BE_W; lane = lane + 1) begin
      lane_off = {3'd0, rxm_offset} + lane[END_W-1:0];
      pay_lanes[lane] = rxm_be[lane] && (lane_off >= {3'd0, hp_pay_start}) &&
          (lane_off < hp_pay_end);
    end
    case (rxm_be)
      4'b0001: word_bytes = {1'b0, rxm_offset} + 15'd1;
      4'b0011: word_bytes = {1'b0, rxm_offset} + 15'd2;
      4'b0111: word_bytes = {1'b0, rxm_offset} + 15'd3;
      default: word_bytes = {1'b0, rxm_offset} + 15'd4;
    endcase
  end

  // Header outcomes, held for one word
  reg hp_hold_not_udp;
  reg hp_hold_ip_err;
  reg hp_hold_csum_err;
  reg hp_hold_no_feed;
  reg hp_hold_packet;
  reg hp_hold_full;
  reg hp_counted;

  // The deciding bytes end in lane 1 (EtherType) or lane 3 (protocol, UDP length). They
  // lie before the FCS only when the next word has that lane too.
  wire held_present = rxm_valid && !rxm_sof && (hp_hold_full ? rxm_be[3] : rxm_be[1]);

  // A match is raised before its UDP length is known to be clear of the FCS. When it is
  // not, we forward none of the word and let the verdict close the stream with a cut word.
  wire pay_absent = hp_hold_packet && !rxm_be[3];

  wire pay_in_range = ({1'b0, rxm_offset} + 15'd3) >= {1'b0, hp_pay_start};
  wire pay_out = word_pay && pay_in_range && !hp_eop_done && !pay_absent;
  wire pay_last = {2'd0, word_bytes} >= hp_pay_end;

  // Sequence bytes in this word
  reg [SEQ_OFF_W-1:0] hp_seq_off;
  reg [SEQ_WM1_W-1:0] hp_seq_wm1;
  reg hp_seq_le;
  reg hp_seq_en;
  wire [AMB_FOFF_W-1:0] seq_off = {{(AMB_FOFF_W - SEQ_OFF_W) {1'b0}}, hp_seq_off};
  reg [AMB_FOFF_W-1:0] seq_rel;
  reg [SEQ_WM1_W-1:0] seq_pos;
  reg [SEQ_W-1:0] seq_capture;

  integer seq_lane;
  always @* begin
    seq_capture = hp_seq_value;
    seq_rel = {AMB_FOFF_W{1'b0}};
    seq_pos = {SEQ_WM1_W{1'b0}};
    for (seq_lane = 0; seq_lane < AMB_BE_W; seq_lane = seq_lane + 1) begin
      seq_rel = rxm_offset + seq_lane[AMB_FOFF_W-1:0] - hp_pay_start - seq_off;
      seq_pos = hp_seq_le ? seq_rel[2:0] : (hp_seq_wm1 - seq_rel[2:0]);
      if (rxm_be[seq_lane] && (seq_rel <= {{(AMB_FOFF_W - SEQ_WM1_W) {1'b0}}, hp_seq_wm1})) begin
        seq_capture[seq_pos*8+:8] = rxm_data[seq_lane*8+:8];
      end
    end
  end

  // Frame end
  wire frame_truncated = hp_matched && ({2'd0, hp_frame_bytes} < hp_pay_end_fcs);
  wire stream_open = hp_matched && !hp_eop_done;

  // Header walk and payload state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_state <= HS_IDLE;
      hp_word <= {WORD_IDX_W{1'b0}};
      hp_matched <= 1'b0;
      hp_sop_done <= 1'b0;
      hp_eop_done <= 1'b0;
    end else begin
      if (rxm_verdict_valid) begin
        hp_state <= HS_IDLE;
        hp_matched <= 1'b0;
        hp_eop_done <= 1'b0;
        hp_sop_done <= 1'b0;
      end else if (rxm_valid && rxm_sof) begin
        hp_state <= HS_ETH;
        hp_matched <= 1'b0;
        hp_eop_done <= 1'b0;
        hp_sop_done <= 1'b0;
      end else begin
        if (word_vlan) begin
          hp_state <= HS_TAG;
        end else if (word_ip0) begin
          hp_state <= ip0_not_ipv4 ? HS_SKIP : HS_IP;
          hp_word  <= IP_WORD_LENGTH;
        end else if (word_ip) begin
          hp_word <= hp_word + 1'b1;
          if (early_not_udp || early_ip_err || decide_ip_err || decide_csum_err ||
              decide_no_feed) begin
            hp_state <= HS_SKIP;
          end else if (decide_match) begin
            hp_state   <= HS_PAY;
            hp_matched <= 1'b1;
          end
        end
        if (pay_out) begin
          hp_sop_done <= 1'b1;
          if (pay_last) begin
            hp_eop_done <= 1'b1;
            hp_state <= HS_SKIP;
          end
        end
      end
    end
  end

  // Header fields
  always @(posedge clk) begin
    if (rxm_valid && rxm_sof) begin
      hp_fr_bank <= rxm_bank;
      hp_fr_ts   <= rxm_ts;
    end
    if (rxm_valid) begin
      hp_frame_bytes <= word_bytes;
    end
    if (word_ip0) begin
      hp_version_ok <= rxm_data[23:20] == IP_VERSION;
      hp_ihl <= ip0_ihl;
      hp_csum <= {5'd0, half_hi};
      hp_udp_off <= ip0_udp_off;
      hp_pay_start <= ip0_udp_off + UDP_HDR_BYTES[AMB_FOFF_W-1:0];
    end else if (word_ip) begin
      hp_csum <= csum_next;
    end
    if (word_ip && (hp_word == IP_WORD_LENGTH)) begin
      hp_total_ok <= ip1_total_ok;
      hp_ip_rest  <= ip1_rest;
    end
    if (word_ip && (hp_word == IP_WORD_DST_HIGH)) begin
      hp_dst_hi <= half_hi;
    end
    if (at_decide) begin
      hp_pay_end <= {3'd0, hp_udp_off} + {1'b0, udp_len};
      hp_pay_end_fcs <= {3'd0, hp_udp_off} + {1'b0, udp_len} + FCS_BYTES[END_W-1:0];
      hp_plen_full <= {1'b0, plen_sat};
    end
  end

  // Destination address against every group
  integer entry;
  always @(posedge clk) begin
    if (word_ip && (hp_word == IP_WORD_DST_LOW)) begin
      for (entry = 0; entry < FEEDS; entry = entry + 1) begin
        hp_group_hit[entry] <= hp_feed_group[entry*GROUP_W+:GROUP_W] == {hp_dst_hi, half_lo};
      end
    end
  end

  // Feed match and context
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_match <= 1'b0;
    end else begin
      hp_match <= decide_match;
    end
  end

  always @(posedge clk) begin
    if (decide_match) begin
      hp_ctx_feed <= match_index;
      hp_ctx_bank <= hp_fr_bank;
      hp_ctx_ts <= hp_fr_ts;
      hp_ctx_policy <= match_ctx[CX_POLICY];
      hp_ctx_keyspace <= match_ctx[CX_KEYSPACE+:AMB_KEYSPACE_W];
      hp_ctx_mult <= match_ctx[CX_MULT+:AMB_MULT_W];
      hp_ctx_hdr_len <= match_ctx[CX_HDR_LEN+:AMB_HDR_LEN_W];
      hp_ctx_len_off <= match_ctx[CX_LEN_OFF+:AMB_MSG_FIELD_OFF_W];
      hp_ctx_len_w2 <= match_ctx[CX_LEN_W2];
      hp_ctx_len_le <= match_ctx[CX_LEN_LE];
      hp_ctx_type_off <= match_ctx[CX_TYPE_OFF+:AMB_MSG_FIELD_OFF_W];
      hp_ctx_type_w2 <= match_ctx[CX_TYPE_W2];
      hp_ctx_type_le <= match_ctx[CX_TYPE_LE];
      hp_ctx_len_adj <= match_ctx[CX_LEN_ADJ+:AMB_LEN_ADJ_W];
      hp_ctx_type_valid <= match_type_valid;
      hp_ctx_plen <= plen_sat;
      hp_seq_off <= match_ctx[CX_SEQ_OFF+:SEQ_OFF_W];
      hp_seq_wm1 <= match_ctx[CX_SEQ_WM1+:SEQ_WM1_W];
      hp_seq_le <= match_ctx[CX_SEQ_LE];
      hp_seq_en <= match_ctx[CX_SEQ_EN];
    end
  end

  // Sequence field, checked only when the payload holds all of it
  wire [AMB_FOFF_W:0] seq_end = {1'b0, seq_off} + {{(AMB_FOFF_W + 1 - SEQ_WM1_W) {1'b0}}, hp_seq_wm1} +
      1'b1;

  always @(posedge clk) begin
    if (hp_match) begin
      hp_seq_check <= hp_seq_en && (seq_end <= hp_plen_full);
    end
    if (decide_match) begin
      hp_seq_value <= {SEQ_W{1'b0}};
    end else if (pay_out) begin
      hp_seq_value <= seq_capture;
    end
  end

  // Payload words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_valid <= 1'b0;
      hp_sop <= 1'b0;
      hp_eop <= 1'b0;
      hp_cut <= 1'b0;
      hp_be <= {AMB_BE_W{1'b0}};
    end else begin
      hp_valid <= pay_out || (rxm_verdict_valid && stream_open);
      hp_sop <= (pay_out || (rxm_verdict_valid && stream_open)) && !hp_sop_done;
      hp_eop <= (pay_out && pay_last) || (rxm_verdict_valid && stream_open);
      hp_cut <= rxm_verdict_valid && stream_open;
      hp_be <= pay_out ? pay_lanes : {AMB_BE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    hp_data <= rxm_data;
  end

  // Verdicts, two cycles behind the MAC
  reg hp_vd_valid_s1;
  reg hp_vd_pass_s1;
  reg hp_vd_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_vd_valid_s1 <= 1'b0;
      hp_vd_pass_s1 <= 1'b0;
      hp_vd_bank_s1 <= 1'b0;
      hp_verdict_valid <= 1'b0;
      hp_verdict_pass <= 1'b0;
      hp_verdict_bank <= 1'b0;
    end else begin
      hp_vd_valid_s1 <= rxm_verdict_valid;
      hp_vd_pass_s1 <= rxm_verdict_pass && !frame_truncated;
      hp_vd_bank_s1 <= rxm_verdict_bank;
      hp_verdict_valid <= hp_vd_valid_s1;
      hp_verdict_pass <= hp_vd_pass_s1;
      hp_verdict_bank <= hp_vd_bank_s1;
    end
  end

  // Held header outcomes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_hold_not_udp <= 1'b0;
      hp_hold_ip_err <= 1'b0;
      hp_hold_csum_err <= 1'b0;
      hp_hold_no_feed <= 1'b0;
      hp_hold_packet <= 1'b0;
      hp_hold_full <= 1'b0;
      hp_counted <= 1'b0;
    end else if (rxm_verdict_valid || (rxm_valid && rxm_sof)) begin
      hp_hold_not_udp <= 1'b0;
      hp_hold_ip_err <= 1'b0;
      hp_hold_csum_err <= 1'b0;
      hp_hold_no_feed <= 1'b0;
      hp_hold_packet <= 1'b0;
      hp_counted <= 1'b0;
    end else if (rxm_valid) begin
      hp_hold_not_udp <= ip0_not_ipv4 || early_not_udp;
      hp_hold_ip_err <= early_ip_err || decide_ip_err;
      hp_hold_csum_err <= decide_csum_err;
      hp_hold_no_feed <= decide_no_feed;
      hp_hold_packet <= decide_match;
      hp_hold_full <= !word_ip0;
      if (hp_hold_packet && held_present) begin
        hp_counted <= 1'b1;
      end
    end
  end

  // Header events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_ev_not_udp <= 1'b0;
      hp_ev_ip_err <= 1'b0;
      hp_ev_ip_csum_err <= 1'b0;
      hp_ev_no_feed <= 1'b0;
      hp_ev_packet <= 1'b0;
      hp_ev_truncated <= 1'b0;
    end else begin
      hp_ev_not_udp <= hp_hold_not_udp && held_present;
      hp_ev_ip_err <= hp_hold_ip_err && held_present;
      hp_ev_ip_csum_err <= hp_hold_csum_err && held_present;
      hp_ev_no_feed <= hp_hold_no_feed && held_present;
      hp_ev_packet <= hp_hold_packet && held_present;
      hp_ev_truncated <= rxm_verdict_valid && frame_truncated && hp_counted;
    end
  end

  // Sequence update on a passing verdict
  reg hp_su_go_s1;
  reg [FEED_AW-1:0] hp_su_feed_s1;
  reg [SEQ_W-1:0] hp_su_value_s1;
  reg [SEQ_WM1_W-1:0] hp_su_wm1_s1;
  reg hp_su_go_s2;
  reg [FEED_AW-1:0] hp_su_feed_s2;
  reg [SEQ_W-1:0] hp_su_next_s2;
  reg [SEQ_W-1:0] hp_su_diff_s2;
  reg [SEQ_WM1_W-1:0] hp_su_wm1_s2;
  reg hp_su_known_s2;

  wire su_start = rxm_verdict_valid && rxm_verdict_pass && !frame_truncated && hp_matched &&
      hp_seq_check;

  // Field width masks
  reg [SEQ_W-1:0] su_mask_s1;
  reg [SEQ_W-1:0] su_mask_s2;

  integer seq_byte;
  always @* begin
    for (seq_byte = 0; seq_byte < SEQ_W / 8; seq_byte = seq_byte + 1) begin
      su_mask_s1[seq_byte*8+:8] = {8{seq_byte[SEQ_WM1_W-1:0] <= hp_su_wm1_s1}};
      su_mask_s2[seq_byte*8+:8] = {8{seq_byte[SEQ_WM1_W-1:0] <= hp_su_wm1_s2}};
    end
  end

  // We subtract in the read stage, so the write stage, which fans out to every state flop,
  // only tests the difference.
  wire [SEQ_W-1:0] su_diff = hp_su_value_s1 - hp_seq_expected[hp_su_feed_s1*SEQ_W+:SEQ_W];
  wire su_sign = hp_su_diff_s2[{hp_su_wm1_s2, 3'b111}];
  wire su_equal = (hp_su_diff_s2 & su_mask_s2) == {SEQ_W{1'b0}};
  wire su_above = !su_equal && !su_sign;
  wire su_advance = !hp_su_known_s2 || su_equal || su_above;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_su_go_s1 <= 1'b0;
      hp_su_go_s2 <= 1'b0;
      hp_ev_seq_gap <= 1'b0;
      hp_ev_seq_repeat <= 1'b0;
    end else begin
      hp_su_go_s1 <= su_start;
      hp_su_go_s2 <= hp_su_go_s1;
      hp_ev_seq_gap <= hp_su_go_s2 && hp_su_known_s2 && su_above;
      hp_ev_seq_repeat <= hp_su_go_s2 && hp_su_known_s2 && !su_equal && !su_above;
    end
  end

  always @(posedge clk) begin
    if (su_start) begin
      hp_su_feed_s1  <= hp_ctx_feed;
      hp_su_value_s1 <= hp_seq_value;
      hp_su_wm1_s1   <= hp_seq_wm1;
    end
    if (hp_su_go_s1) begin
      hp_su_feed_s2  <= hp_su_feed_s1;
      hp_su_next_s2  <= (hp_su_value_s1 + 64'd1) & su_mask_s1;
      hp_su_diff_s2  <= su_diff;
      hp_su_wm1_s2   <= hp_su_wm1_s1;
      hp_su_known_s2 <= hp_seq_valid[hp_su_feed_s1];
    end
  end

  // Host port, served while no header is being walked and no update is in flight
  wire host_free = (hp_state != HS_ETH) && (hp_state != HS_TAG) && (hp_state != HS_IP) &&
      !hp_su_go_s1 && !hp_su_go_s2;
  wire host_serve = ta_hp_req && !hp_ta_ack && host_free;
  // Table access has already checked the index range
  wire [FEED_AW-1:0] host_feed = ta_index[FEED_AW-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AMB_TBL_IDX_W-1:0] host_index_unused = ta_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire host_feed_write = host_serve && ta_we && (ta_table == AMB_TBL_FEED);

  wire [CX_W-1:0] host_ctx = {
    ta_wdata[AMB_FEED_LEN_ADJ_LSB+:AMB_LEN_ADJ_W],
    ta_wdata[AMB_FEED_TYPE_LE],
    ta_wdata[AMB_FEED_TYPE_W2],
    ta_wdata[AMB_FEED_TYPE_OFF_LSB+:AMB_MSG_FIELD_OFF_W],
    ta_wdata[AMB_FEED_LEN_LE],
    ta_wdata[AMB_FEED_LEN_W2],
    ta_wdata[AMB_FEED_LEN_OFF_LSB+:AMB_MSG_FIELD_OFF_W],
    ta_wdata[AMB_FEED_SEQ_EN],
    ta_wdata[AMB_FEED_SEQ_LE],
    ta_wdata[AMB_FEED_SEQ_WM1_LSB+:SEQ_WM1_W],
    ta_wdata[AMB_FEED_SEQ_OFF_LSB+:SEQ_OFF_W],
    ta_wdata[AMB_FEED_HDR_LEN_LSB+:AMB_HDR_LEN_W],
    ta_wdata[AMB_FEED_MULT_LSB+:AMB_MULT_W],
    ta_wdata[AMB_FEED_KEYSPACE_LSB+:AMB_KEYSPACE_W],
    ta_wdata[AMB_FEED_POLICY]
  };

  reg [AMB_TBL_DATA_W-1:0] host_read;
  reg [CX_W-1:0] read_ctx;

  always @* begin
    host_read = {AMB_TBL_DATA_W{1'b0}};
    read_ctx  = hp_feed_ctx[host_feed*CX_W+:CX_W];
    if (ta_table == AMB_TBL_SEQ) begin
      if (hp_seq_valid[host_feed]) begin
        host_read[AMB_SEQE_EXPECTED_LSB+:SEQ_W] = hp_seq_expected[host_feed*SEQ_W+:SEQ_W];
        host_read[AMB_SEQE_VALID] = 1'b1;
      end
    end else begin
      host_read[AMB_FEED_GROUP_LSB+:GROUP_W] = hp_feed_group[host_feed*GROUP_W+:GROUP_W];
      host_read[AMB_FEED_PORT_LSB+:PORT_W] = hp_feed_port[host_feed*PORT_W+:PORT_W];
      host_read[AMB_FEED_VALID] = hp_feed_valid[host_feed];
      host_read[AMB_FEED_POLICY] = read_ctx[CX_POLICY];
      host_read[AMB_FEED_KEYSPACE_LSB+:AMB_KEYSPACE_W] = read_ctx[CX_KEYSPACE+:AMB_KEYSPACE_W];
      host_read[AMB_FEED_MULT_LSB+:AMB_MULT_W] = read_ctx[CX_MULT+:AMB_MULT_W];
      host_read[AMB_FEED_HDR_LEN_LSB+:AMB_HDR_LEN_W] = read_ctx[CX_HDR_LEN+:AMB_HDR_LEN_W];
      host_read[AMB_FEED_SEQ_OFF_LSB+:SEQ_OFF_W] = read_ctx[CX_SEQ_OFF+:SEQ_OFF_W];
      host_read[AMB_FEED_SEQ_WM1_LSB+:SEQ_WM1_W] = read_ctx[CX_SEQ_WM1+:SEQ_WM1_W];
      host_read[AMB_FEED_SEQ_LE] = read_ctx[CX_SEQ_LE];
      host_read[AMB_FEED_SEQ_EN] = read_ctx[CX_SEQ_EN];
      host_read[AMB_FEED_LEN_OFF_LSB+:AMB_MSG_FIELD_OFF_W] =
          read_ctx[CX_LEN_OFF+:AMB_MSG_FIELD_OFF_W];
      host_read[AMB_FEED_LEN_W2] = read_ctx[CX_LEN_W2];
      host_read[AMB_FEED_LEN_LE] = read_ctx[CX_LEN_LE];
      host_read[AMB_FEED_TYPE_OFF_LSB+:AMB_MSG_FIELD_OFF_W] =
          read_ctx[CX_TYPE_OFF+:AMB_MSG_FIELD_OFF_W];
      host_read[AMB_FEED_TYPE_W2] = read_ctx[CX_TYPE_W2];
      host_read[AMB_FEED_TYPE_LE] = read_ctx[CX_TYPE_LE];
      host_read[AMB_FEED_LEN_ADJ_LSB+:AMB_LEN_ADJ_W] = read_ctx[CX_LEN_ADJ+:AMB_LEN_ADJ_W];
      host_read[AMB_FEED_TYPE_VALID_LSB+:AMB_DESC_PER_FEED] =
          hp_feed_type_valid[host_feed*AMB_DESC_PER_FEED+:AMB_DESC_PER_FEED];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hp_ta_ack <= 1'b0;
      hp_feed_valid <= {FEEDS{1'b0}};
      hp_feed_type_valid <= {(FEEDS * AMB_DESC_PER_FEED) {1'b0}};
      hp_seq_valid <= {FEEDS{1'b0}};
    end else begin
      hp_ta_ack <= host_serve;
      if (host_feed_write) begin
        hp_feed_valid[host_feed] <= ta_wdata[AMB_FEED_VALID];
        hp_feed_type_valid[host_feed*AMB_DESC_PER_FEED+:AMB_DESC_PER_FEED] <=
            ta_wdata[AMB_FEED_TYPE_VALID_LSB+:AMB_DESC_PER_FEED];
        hp_seq_valid[host_feed] <= 1'b0;
      end else if (hp_su_go_s2 && su_advance) begin
        hp_seq_valid[hp_su_feed_s2] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (host_serve) begin
      hp_ta_rdata <= host_read;
    end
    if (host_feed_write) begin
      hp_feed_group[host_feed*GROUP_W+:GROUP_W] <= ta_wdata[AMB_FEED_GROUP_LSB+:GROUP_W];
      hp_feed_port[host_feed*PORT_W+:PORT_W] <= ta_wdata[AMB_FEED_PORT_LSB+:PORT_W];
      hp_feed_ctx[host_feed*CX_W+:CX_W] <= host_ctx;
    end
    if (hp_su_go_s2 && su_advance) begin
      hp_seq_expected[hp_su_feed_s2*SEQ_W+:SEQ_W] <= hp_su_next_s2;
    end
  end

endmodule
