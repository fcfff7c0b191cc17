// Amber risk gate sizes, encodings and record widths, included inside every module body

// Delay line
localparam integer AMB_RG_DELAY_DEFAULT = 14;
localparam integer AMB_RG_DELAY_MAX = 16;
localparam integer AMB_RG_FRAME_Q_DEPTH = 16;
localparam integer AMB_RG_FRAME_Q_AW = 4;

// Frames and payload
localparam integer AMB_RG_FRAME_TAG_W = 2;
localparam integer AMB_RG_PL_OFF_W = 11;
localparam integer AMB_RG_TCP_SEQ_W = 32;
localparam [15:0] AMB_RG_ETYPE_VLAN = 16'h8100;
localparam [15:0] AMB_RG_ETYPE_IPV4 = 16'h0800;
localparam [15:0] AMB_RG_ETYPE_ARP = 16'h0806;
localparam [7:0] AMB_RG_PROTO_TCP = 8'd6;
localparam [7:0] AMB_RG_PROTO_UDP = 8'd17;

// Sessions
localparam integer AMB_RG_SESSIONS = 32;
localparam integer AMB_RG_SESSION_AW = 5;
localparam integer AMB_RG_IPV4_W = 32;
localparam integer AMB_RG_PORT_W = 16;
localparam integer AMB_RG_FIRST_OFF_W = 9;
localparam integer AMB_RG_RATE_W = 16;

// Descriptors and messages
localparam integer AMB_RG_DESC_PER_SESSION = 16;
localparam integer AMB_RG_DESC_AW = 4;
localparam integer AMB_RG_ROLE_FIELDS = 4;
localparam integer AMB_RG_FIELD_INSTR = 0;
localparam integer AMB_RG_FIELD_SIDE = 1;
localparam integer AMB_RG_FIELD_PRICE = 2;
localparam integer AMB_RG_FIELD_QTY = 3;
localparam integer AMB_RG_MSG_MIN = 8;
localparam integer AMB_RG_MSG_MAX = 512;
localparam integer AMB_RG_MSG_INDEX_W = 9;
localparam integer AMB_RG_CHECKED_MAX = 8;
localparam integer AMB_RG_CHECKED_W = 4;

// Message classes
localparam integer AMB_RG_CLASS_W = 3;
localparam [2:0] AMB_RG_CLASS_NEW = 3'd0;
localparam [2:0] AMB_RG_CLASS_REPLACE = 3'd1;
localparam [2:0] AMB_RG_CLASS_CANCEL = 3'd2;
localparam [2:0] AMB_RG_CLASS_PASS = 3'd3;
localparam [2:0] AMB_RG_CLASS_BLOCK = 3'd4;

// Side modes of a descriptor
localparam integer AMB_RG_SIDE_MODE_W = 2;
localparam [1:0] AMB_RG_SIDE_FIELD = 2'd0;
localparam [1:0] AMB_RG_SIDE_BUY = 2'd1;
localparam [1:0] AMB_RG_SIDE_SELL = 2'd2;

// Inbound verdict kinds, as the receive MAC reported the frame
localparam integer AMB_RG_INB_W = 3;
localparam [2:0] AMB_RG_INB_OK = 3'd0;
localparam [2:0] AMB_RG_INB_PREAMBLE = 3'd1;
localparam [2:0] AMB_RG_INB_INIT = 3'd2;
localparam [2:0] AMB_RG_INB_ABORT = 3'd3;
localparam [2:0] AMB_RG_INB_RUNT = 3'd4;
localparam [2:0] AMB_RG_INB_OVERSIZE = 3'd5;
localparam [2:0] AMB_RG_INB_FCS = 3'd6;

// Delay line actions
localparam integer AMB_RG_ACT_W = 2;
localparam [1:0] AMB_RG_ACT_PASS = 2'd0;
localparam [1:0] AMB_RG_ACT_POISON = 2'd1;
localparam [1:0] AMB_RG_ACT_ABORT = 2'd2;

// Reason codes, lowest code first within frame reasons and within one message
localparam integer AMB_RG_REASON_W = 5;
localparam [4:0] AMB_RG_RSN_NONE = 5'd0;
localparam [4:0] AMB_RG_RSN_PREAMBLE = 5'd1;
localparam [4:0] AMB_RG_RSN_INIT = 5'd2;
localparam [4:0] AMB_RG_RSN_MAX_FRAME = 5'd3;
localparam [4:0] AMB_RG_RSN_RUNT = 5'd4;
localparam [4:0] AMB_RG_RSN_HEADER = 5'd5;
localparam [4:0] AMB_RG_RSN_IP_CSUM = 5'd6;
localparam [4:0] AMB_RG_RSN_TRUNCATED = 5'd7;
localparam [4:0] AMB_RG_RSN_DEFAULT = 5'd8;
localparam [4:0] AMB_RG_RSN_SYN_PAYLOAD = 5'd9;
localparam [4:0] AMB_RG_RSN_SEQUENCE = 5'd10;
localparam [4:0] AMB_RG_RSN_FRAMING = 5'd11;
localparam [4:0] AMB_RG_RSN_CAP = 5'd12;
localparam [4:0] AMB_RG_RSN_BLOCK = 5'd13;
localparam [4:0] AMB_RG_RSN_UNKNOWN_TYPE = 5'd14;
localparam [4:0] AMB_RG_RSN_KILL = 5'd15;
localparam [4:0] AMB_RG_RSN_DESC = 5'd16;
localparam [4:0] AMB_RG_RSN_NO_INSTR = 5'd17;
localparam [4:0] AMB_RG_RSN_RESTRICTED = 5'd18;
localparam [4:0] AMB_RG_RSN_SIDE = 5'd19;
localparam [4:0] AMB_RG_RSN_QTY = 5'd20;
localparam [4:0] AMB_RG_RSN_COLLAR = 5'd21;
localparam [4:0] AMB_RG_RSN_NOTIONAL = 5'd22;
localparam [4:0] AMB_RG_RSN_OPEN = 5'd23;
localparam [4:0] AMB_RG_RSN_POSITION = 5'd24;
localparam [4:0] AMB_RG_RSN_RATE = 5'd25;
localparam [4:0] AMB_RG_RSN_LATE = 5'd26;
localparam integer AMB_RG_REASONS = 27;

// Values and records
localparam integer AMB_RG_PX_W = 64;
localparam integer AMB_RG_QTY_W = 32;
localparam integer AMB_RG_NOTIONAL_W = 64;
localparam integer AMB_RG_EXP_W = 48;
localparam integer AMB_RG_OPEN_SUM_W = 50;
localparam integer AMB_RG_MSGNUM_W = 4;

// Instruments and RAMs
localparam integer AMB_RG_INSTR_AW = 12;
localparam integer AMB_RG_INSTRUMENTS = 4096;
localparam integer AMB_RG_LIMIT_ROW_W = 482;
localparam integer AMB_RG_EXP_ROW_W = 144;
localparam integer AMB_RG_PENDING_ENTRIES = 24;

// Limit RAM row
localparam integer AMB_RG_LR_ENABLE = 0;
localparam integer AMB_RG_LR_REF_VALID = 1;
localparam integer AMB_RG_LR_MAX_QTY_LSB = 2;
localparam integer AMB_RG_LR_REF_PRICE_LSB = 34;
localparam integer AMB_RG_LR_BUY_BAND_LSB = 98;
localparam integer AMB_RG_LR_SELL_BAND_LSB = 162;
localparam integer AMB_RG_LR_MAX_NOTIONAL_LSB = 226;
localparam integer AMB_RG_LR_MAX_OPEN_BUY_LSB = 290;
localparam integer AMB_RG_LR_MAX_OPEN_SELL_LSB = 338;
localparam integer AMB_RG_LR_MAX_LONG_LSB = 386;
localparam integer AMB_RG_LR_MAX_SHORT_LSB = 434;

// Exposure RAM row
localparam integer AMB_RG_ER_OPEN_BUY_LSB = 0;
localparam integer AMB_RG_ER_OPEN_SELL_LSB = 48;
localparam integer AMB_RG_ER_POSITION_LSB = 96;

// Reject log
localparam integer AMB_RG_LOG_DEPTH = 32;
localparam integer AMB_RG_LOG_COUNT_W = 6;

// Table access
localparam integer AMB_RG_TBL_ERR_W = 3;
