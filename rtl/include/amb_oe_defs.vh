// Amber order-entry engine sizes and encodings, included inside every module body

// Datapath and host bus
localparam integer AMB_OE_DATA_W = 32;
localparam integer AMB_OE_BE_W = 4;
localparam integer AMB_OE_ROW_W = 64;
localparam integer AMB_OE_APB_AW = 16;
localparam integer AMB_OE_APB_DW = 32;

// Connections and sequence space
localparam integer AMB_OE_CONNS = 16;
localparam integer AMB_OE_CONN_W = 4;
localparam integer AMB_OE_SEQ_W = 32;
localparam integer AMB_OE_WND_W = 16;
localparam integer AMB_OE_PORT_W = 16;
localparam integer AMB_OE_IP_W = 32;
localparam integer AMB_OE_MAC_W = 48;
localparam integer AMB_OE_TCI_W = 16;

// Stores, each split into one power-of-two region per connection
localparam integer AMB_OE_TXB_ROWS = 8192;
localparam integer AMB_OE_TXB_AW = 13;
localparam integer AMB_OE_MDESC = 1024;
localparam integer AMB_OE_MDESC_AW = 10;
// A descriptor position: the index in bits 9:0 and the ring's wrap bit in bit 10
localparam integer AMB_OE_DPOS_W = AMB_OE_MDESC_AW + 1;
// Cycles from a con_look_* request to its acc_look_* answer
localparam integer AMB_OE_LOOK_LAT = 3;
localparam integer AMB_OE_RXB_ROWS = 8192;
localparam integer AMB_OE_RXB_AW = 13;
localparam integer AMB_OE_RSEG = 512;
localparam integer AMB_OE_RSEG_AW = 9;
localparam integer AMB_OE_LOG2_W = 4;

// Reset regions, the equal split
localparam [3:0] AMB_OE_TXB_LOG2_RESET = 4'd9;
localparam [3:0] AMB_OE_MDESC_LOG2_RESET = 4'd6;
localparam [3:0] AMB_OE_RXB_LOG2_RESET = 4'd9;
localparam [3:0] AMB_OE_RSEG_LOG2_RESET = 4'd5;

// Messages
localparam integer AMB_OE_LEN_W = 11;
localparam integer AMB_OE_TAG_W = 16;
localparam integer AMB_OE_SUM_W = 16;
localparam integer AMB_OE_GROUPS = 16;
localparam integer AMB_OE_GROUP_W = 4;
localparam integer AMB_OE_MSS_MAX = 1460;
localparam integer AMB_OE_MSG_SLACK = 8;

// Gate reject port and frame queue
localparam integer AMB_OE_GATE_SESSION_W = 5;
localparam integer AMB_OE_GATE_REASON_W = 5;
localparam integer AMB_OE_GATE_WINDOW_W = 8;
localparam integer AMB_OE_GATE_QUEUE = 16;
localparam integer AMB_OE_GATE_QUEUE_AW = 4;

// Host stores
localparam integer AMB_OE_HMSG_WORDS = 512;
localparam integer AMB_OE_HMSG_AW = 9;
localparam integer AMB_OE_RAW_WORDS = 512;
localparam integer AMB_OE_RAW_AW = 9;
localparam integer AMB_OE_HREP_DEPTH = 16;
localparam integer AMB_OE_HREP_AW = 4;
localparam integer AMB_OE_DROP_REP_DEPTH = 4;
localparam integer AMB_OE_DROP_REP_AW = 2;

// Frame lengths and timers
localparam integer AMB_OE_FLEN_W = 11;
localparam integer AMB_OE_MAX_FRAME_LIMIT = 1522;
localparam integer AMB_OE_TICK_W = 16;
localparam integer AMB_OE_TIMER_W = 16;
localparam integer AMB_OE_RETRY_W = 4;
localparam integer AMB_OE_WAIT_W = 12;
localparam integer AMB_OE_CNT_W = 32;

// XGMII characters
localparam [7:0] AMB_OE_XGMII_IDLE = 8'h07;
localparam [7:0] AMB_OE_XGMII_START = 8'hFB;
localparam [7:0] AMB_OE_XGMII_TERM = 8'hFD;
localparam [7:0] AMB_OE_XGMII_ERROR = 8'hFE;
localparam [7:0] AMB_OE_XGMII_PREAMBLE = 8'h55;
localparam [7:0] AMB_OE_XGMII_SFD = 8'hD5;

// Connection states
localparam integer AMB_OE_STATE_W = 4;
localparam [3:0] AMB_OE_ST_CLOSED = 4'd0;
localparam [3:0] AMB_OE_ST_SYN_SENT = 4'd1;
localparam [3:0] AMB_OE_ST_ESTABLISHED = 4'd2;
localparam [3:0] AMB_OE_ST_FIN_WAIT_1 = 4'd3;
localparam [3:0] AMB_OE_ST_FIN_WAIT_2 = 4'd4;
localparam [3:0] AMB_OE_ST_CLOSING = 4'd5;
localparam [3:0] AMB_OE_ST_TIME_WAIT = 4'd6;
localparam [3:0] AMB_OE_ST_CLOSE_WAIT = 4'd7;
localparam [3:0] AMB_OE_ST_LAST_ACK = 4'd8;

// TCP flag bits, as in the header's flag byte
localparam integer AMB_OE_FLAGS_W = 6;
localparam integer AMB_OE_FLAG_FIN = 0;
localparam integer AMB_OE_FLAG_SYN = 1;
localparam integer AMB_OE_FLAG_RST = 2;
localparam integer AMB_OE_FLAG_PSH = 3;
localparam integer AMB_OE_FLAG_ACK = 4;
localparam integer AMB_OE_FLAG_URG = 5;

// Report reasons: final reasons of admitted messages, then drops at the first beat
localparam integer AMB_OE_REASON_W = 4;
localparam [3:0] AMB_OE_RSN_ACKED = 4'd0;
localparam [3:0] AMB_OE_RSN_CANCELLED = 4'd1;
localparam [3:0] AMB_OE_RSN_RESOLVE_TIMEOUT = 4'd2;
localparam [3:0] AMB_OE_RSN_GATE_REJECTED = 4'd3;
localparam [3:0] AMB_OE_RSN_BEHIND_REJECT = 4'd4;
localparam [3:0] AMB_OE_RSN_ABORTED = 4'd5;
localparam [3:0] AMB_OE_RSN_DROP_STATE = 4'd8;
localparam [3:0] AMB_OE_RSN_DROP_LENGTH = 4'd9;
localparam [3:0] AMB_OE_RSN_DROP_BUFFER = 4'd10;
localparam [3:0] AMB_OE_RSN_DROP_DESC = 4'd11;
localparam [3:0] AMB_OE_RSN_DROP_SPEC_BUSY = 4'd12;

// Frame kinds chosen by the scheduler
localparam integer AMB_OE_KIND_W = 4;
localparam [3:0] AMB_OE_KIND_NONE = 4'd0;
localparam [3:0] AMB_OE_KIND_DATA = 4'd1;
localparam [3:0] AMB_OE_KIND_RESEND = 4'd2;
localparam [3:0] AMB_OE_KIND_ACK = 4'd3;
localparam [3:0] AMB_OE_KIND_PROBE = 4'd4;
localparam [3:0] AMB_OE_KIND_SYN = 4'd5;
localparam [3:0] AMB_OE_KIND_FIN = 4'd6;
localparam [3:0] AMB_OE_KIND_RST = 4'd7;
localparam [3:0] AMB_OE_KIND_RAW = 4'd8;

// Why a data frame left poisoned
localparam integer AMB_OE_POISON_W = 3;
localparam [2:0] AMB_OE_POISON_NONE = 3'd0;
localparam [2:0] AMB_OE_POISON_CANCEL = 3'd1;
localparam [2:0] AMB_OE_POISON_TIMEOUT = 3'd2;
localparam [2:0] AMB_OE_POISON_UNDERRUN = 3'd3;
localparam [2:0] AMB_OE_POISON_SUM = 3'd4;
localparam [2:0] AMB_OE_POISON_REMOVED = 3'd5;
localparam [2:0] AMB_OE_POISON_ABORT = 3'd6;

// Host commands on a connection
localparam integer AMB_OE_CMD_W = 3;
localparam [2:0] AMB_OE_CMD_NONE = 3'd0;
localparam [2:0] AMB_OE_CMD_WRITE = 3'd1;
localparam [2:0] AMB_OE_CMD_READ = 3'd2;
localparam [2:0] AMB_OE_CMD_OPEN = 3'd3;
localparam [2:0] AMB_OE_CMD_CLOSE = 3'd4;
localparam [2:0] AMB_OE_CMD_ABORT = 3'd5;

// Raw receive frame kinds
localparam [1:0] AMB_OE_RAW_NOT_TCP = 2'd0;
localparam [1:0] AMB_OE_RAW_NO_CONN = 2'd1;

// Ethernet and IP constants
localparam [15:0] AMB_OE_ETH_IPV4 = 16'h0800;
localparam [15:0] AMB_OE_ETH_VLAN = 16'h8100;
localparam [7:0] AMB_OE_IP_PROTO_TCP = 8'd6;
localparam [7:0] AMB_OE_IP_TTL = 8'd64;
localparam integer AMB_OE_MIN_TX_DATA = 60;
