// Amber order-entry engine register map and field positions

// Register byte addresses
localparam [15:0] AMB_OE_REG_ID = 16'h0000;
localparam [15:0] AMB_OE_REG_VERSION = 16'h0004;
localparam [15:0] AMB_OE_REG_CTRL = 16'h0008;
localparam [15:0] AMB_OE_REG_STATUS = 16'h000C;
localparam [15:0] AMB_OE_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] AMB_OE_REG_IRQ_MASK = 16'h0014;
localparam [15:0] AMB_OE_REG_MAX_FRAME = 16'h0018;
localparam [15:0] AMB_OE_REG_MSS = 16'h001C;
localparam [15:0] AMB_OE_REG_TICK_PERIOD = 16'h0020;
localparam [15:0] AMB_OE_REG_RTO_INIT = 16'h0024;
localparam [15:0] AMB_OE_REG_RTO_MAX = 16'h0028;
localparam [15:0] AMB_OE_REG_RETRY_LIMIT = 16'h002C;
localparam [15:0] AMB_OE_REG_PERSIST_TIME = 16'h0030;
localparam [15:0] AMB_OE_REG_TIME_WAIT = 16'h0034;
localparam [15:0] AMB_OE_REG_GATE_WINDOW = 16'h0038;
localparam [15:0] AMB_OE_REG_WAIT_BOUND = 16'h003C;
localparam [15:0] AMB_OE_REG_LOCAL_MAC_LO = 16'h0040;
localparam [15:0] AMB_OE_REG_LOCAL_MAC_HI = 16'h0044;
localparam [15:0] AMB_OE_REG_LOCAL_IP = 16'h0048;
localparam [15:0] AMB_OE_REG_CNT_CLEAR = 16'h004C;

// Connection entry staging, command and live state
localparam [15:0] AMB_OE_REG_CONN_STAGE = 16'h0100;
localparam [15:0] AMB_OE_REG_CONN_CMD = 16'h0140;
localparam [15:0] AMB_OE_REG_CONN_SEL = 16'h0144;
localparam [15:0] AMB_OE_REG_LIVE = 16'h0180;

// Host messages, host reports and raw frames
localparam [15:0] AMB_OE_REG_HMSG_DATA = 16'h0200;
localparam [15:0] AMB_OE_REG_HMSG_SEND = 16'h0204;
localparam [15:0] AMB_OE_REG_HMSG_STATUS = 16'h0208;
localparam [15:0] AMB_OE_REG_HREP_POP = 16'h020C;
localparam [15:0] AMB_OE_REG_HREP_STATUS = 16'h0210;
localparam [15:0] AMB_OE_REG_RAW_TX_DATA = 16'h0300;
localparam [15:0] AMB_OE_REG_RAW_TX_SEND = 16'h0304;
localparam [15:0] AMB_OE_REG_RAW_TX_STATUS = 16'h0308;
localparam [15:0] AMB_OE_REG_RAW_RX_DATA = 16'h0310;
localparam [15:0] AMB_OE_REG_RAW_RX_INFO = 16'h0314;
localparam [15:0] AMB_OE_REG_RAW_RX_DROP = 16'h0318;

// Counters, one word each from the base, in the order of the indices below
localparam [15:0] AMB_OE_REG_CNT_BASE = 16'h0400;

// Fixed and reset values
localparam [31:0] AMB_OE_ID_VALUE = 32'h414D_4F45;
localparam [31:0] AMB_OE_VERSION_VALUE = 32'h0000_0001;
localparam [10:0] AMB_OE_MAX_FRAME_RESET = 11'd1522;
localparam [10:0] AMB_OE_MSS_RESET = 11'd1460;
localparam [15:0] AMB_OE_TICK_PERIOD_RESET = 16'd312;
localparam [15:0] AMB_OE_RTO_INIT_RESET = 16'd200;
localparam [15:0] AMB_OE_RTO_MAX_RESET = 16'd6400;
localparam [3:0] AMB_OE_RETRY_LIMIT_RESET = 4'd8;
localparam [15:0] AMB_OE_PERSIST_TIME_RESET = 16'd200;
localparam [15:0] AMB_OE_TIME_WAIT_RESET = 16'd1000;
localparam [7:0] AMB_OE_GATE_WINDOW_RESET = 8'd64;
localparam [11:0] AMB_OE_WAIT_BOUND_RESET = 12'd256;

// CTRL fields
localparam integer AMB_OE_CTRL_GATE_ENABLE = 0;

// STATUS fields
localparam integer AMB_OE_STATUS_INIT_DONE = 0;
localparam integer AMB_OE_STATUS_CMD_BUSY = 1;

// Interrupt causes, in IRQ_STATUS and IRQ_MASK
localparam integer AMB_OE_IRQ_W = 4;
localparam integer AMB_OE_IRQ_STATE = 0;
localparam integer AMB_OE_IRQ_ABORT = 1;
localparam integer AMB_OE_IRQ_RAW_RX = 2;
localparam integer AMB_OE_IRQ_HOST_REPORT = 3;

// Connection entry staging words
localparam integer AMB_OE_STAGE_WORDS = 10;
localparam integer AMB_OE_STAGE_PEER_IP = 0;
localparam integer AMB_OE_STAGE_PORTS = 1;
localparam integer AMB_OE_STAGE_PEER_MAC_LO = 2;
localparam integer AMB_OE_STAGE_PEER_MAC_HI = 3;
localparam integer AMB_OE_STAGE_OPTIONS = 4;
localparam integer AMB_OE_STAGE_ISS = 5;
localparam integer AMB_OE_STAGE_TXB = 6;
localparam integer AMB_OE_STAGE_MDESC = 7;
localparam integer AMB_OE_STAGE_RXB = 8;
localparam integer AMB_OE_STAGE_RSEG = 9;

// Fields of the staging words
localparam integer AMB_OE_OPT_VLAN_EN = 0;
localparam integer AMB_OE_OPT_SESSION_LSB = 8;
localparam integer AMB_OE_REGION_LOG2_LSB = 16;

// CONN_CMD fields
localparam integer AMB_OE_CONN_CMD_CONN_LSB = 0;
localparam integer AMB_OE_CONN_CMD_CMD_LSB = 8;

// Live state words, for the connection in CONN_SEL
localparam integer AMB_OE_LIVE_WORDS = 12;
localparam integer AMB_OE_LIVE_STATE = 0;
localparam integer AMB_OE_LIVE_SND_UNA = 1;
localparam integer AMB_OE_LIVE_SND_PTR = 2;
localparam integer AMB_OE_LIVE_SND_NXT = 3;
localparam integer AMB_OE_LIVE_SND_MAX = 4;
localparam integer AMB_OE_LIVE_SND_WND = 5;
localparam integer AMB_OE_LIVE_RCV_NXT = 6;
localparam integer AMB_OE_LIVE_RCV_WND = 7;
localparam integer AMB_OE_LIVE_IRS = 8;
localparam integer AMB_OE_LIVE_PEER_MSS = 9;
localparam integer AMB_OE_LIVE_TIMER = 10;
localparam integer AMB_OE_LIVE_RETRIES = 11;

// HMSG_SEND fields
localparam integer AMB_OE_HMSG_LEN_LSB = 0;
localparam integer AMB_OE_HMSG_CONN_LSB = 12;
localparam integer AMB_OE_HMSG_TAG_LSB = 16;

// Host report word, read from HREP_POP
localparam integer AMB_OE_HREP_TAG_LSB = 0;
localparam integer AMB_OE_HREP_CONN_LSB = 16;
localparam integer AMB_OE_HREP_REASON_LSB = 20;
localparam integer AMB_OE_HREP_VALID = 31;

// RAW_RX_INFO fields
localparam integer AMB_OE_RAW_LEN_LSB = 0;
localparam integer AMB_OE_RAW_KIND_LSB = 16;
localparam integer AMB_OE_RAW_VALID = 31;

// Counter indices
localparam integer AMB_OE_CNT_TX_FRAMES = 0;
localparam integer AMB_OE_CNT_TX_DATA = 1;
localparam integer AMB_OE_CNT_TX_RESEND = 2;
localparam integer AMB_OE_CNT_TX_CONTROL = 3;
localparam integer AMB_OE_CNT_TX_RAW = 4;
localparam integer AMB_OE_CNT_TX_POISONED = 5;
localparam integer AMB_OE_CNT_RTO = 6;
localparam integer AMB_OE_CNT_FAST_RETRANSMIT = 7;
localparam integer AMB_OE_CNT_CANCELLED = 8;
localparam integer AMB_OE_CNT_RESOLVE_TIMEOUT = 9;
localparam integer AMB_OE_CNT_GATE_REJECT = 10;
localparam integer AMB_OE_CNT_GATE_IGNORED = 11;
localparam integer AMB_OE_CNT_UNDERRUN = 12;
localparam integer AMB_OE_CNT_SUM_MISMATCH = 13;
localparam integer AMB_OE_CNT_RX_FRAMES = 14;
localparam integer AMB_OE_CNT_RX_MAC_FAIL = 15;
localparam integer AMB_OE_CNT_RX_IP_CSUM = 16;
localparam integer AMB_OE_CNT_RX_TCP_CSUM = 17;
localparam integer AMB_OE_CNT_RX_FRAGMENT = 18;
localparam integer AMB_OE_CNT_RX_MALFORMED = 19;
localparam integer AMB_OE_CNT_RX_RAW = 20;
localparam integer AMB_OE_CNT_RX_RAW_DROP = 21;
localparam integer AMB_OE_CNT_RX_SEGMENTS = 22;
localparam integer AMB_OE_CNT_RX_OUT_OF_ORDER = 23;
localparam integer AMB_OE_CNT_RX_DUPLICATE = 24;
localparam integer AMB_OE_CNT_RX_ACK_UNSENT = 25;
localparam integer AMB_OE_CNT_RX_RST_DROP = 26;
localparam integer AMB_OE_CNT_RX_SYN_DROP = 27;
localparam integer AMB_OE_CNT_DROP_STATE = 28;
localparam integer AMB_OE_CNT_DROP_LENGTH = 29;
localparam integer AMB_OE_CNT_DROP_BUFFER = 30;
localparam integer AMB_OE_CNT_DROP_DESC = 31;
localparam integer AMB_OE_CNT_DROP_SPEC_BUSY = 32;
localparam integer AMB_OE_CNT_ABORTS = 33;
localparam integer AMB_OE_CNT_DUP_ACKS = 34;
localparam integer AMB_OE_COUNTERS = 35;
