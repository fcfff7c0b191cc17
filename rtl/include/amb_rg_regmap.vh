// Amber risk gate register map, table identifiers and table entry layouts

// Register byte addresses
localparam [15:0] AMB_RG_REG_ID = 16'h0000;
localparam [15:0] AMB_RG_REG_VERSION = 16'h0004;
localparam [15:0] AMB_RG_REG_CTRL = 16'h0008;
localparam [15:0] AMB_RG_REG_STATUS = 16'h000C;
localparam [15:0] AMB_RG_REG_KILL_CLEAR = 16'h0010;
localparam [15:0] AMB_RG_REG_MAX_FRAME = 16'h0014;
localparam [15:0] AMB_RG_REG_DEFAULT_ACTION = 16'h0018;
localparam [15:0] AMB_RG_REG_IRQ_MASK = 16'h001C;
localparam [15:0] AMB_RG_REG_HASH_SEED0 = 16'h0020;
localparam [15:0] AMB_RG_REG_HASH_SEED1 = 16'h0024;
localparam [15:0] AMB_RG_REG_CYCLE_LO = 16'h0028;
localparam [15:0] AMB_RG_REG_CYCLE_HI = 16'h002C;
localparam [15:0] AMB_RG_REG_DELAY = 16'h0030;
localparam [15:0] AMB_RG_REG_TBL_CMD = 16'h0040;
localparam [15:0] AMB_RG_REG_TBL_INDEX = 16'h0044;
localparam [15:0] AMB_RG_REG_TBL_STATUS = 16'h0048;
localparam [15:0] AMB_RG_REG_LOG_STATUS = 16'h0050;
localparam [15:0] AMB_RG_REG_LOG_POP = 16'h0054;
localparam [15:0] AMB_RG_REG_LOG_HEAD0 = 16'h0058;
localparam [15:0] AMB_RG_REG_LOG_HEAD1 = 16'h005C;
localparam [15:0] AMB_RG_REG_LOG_SEQ = 16'h0060;
localparam [15:0] AMB_RG_REG_LOG_TS_LO = 16'h0064;
localparam [15:0] AMB_RG_REG_LOG_TS_HI = 16'h0068;
localparam [15:0] AMB_RG_REG_TBL_DATA0 = 16'h0080;
localparam [15:0] AMB_RG_REG_CNT_BASE = 16'h0100;

// Fixed and reset values
localparam [31:0] AMB_RG_ID_VALUE = 32'h414D_5247;
localparam [31:0] AMB_RG_VERSION_VALUE = 32'h0000_0009;
localparam [13:0] AMB_RG_MAX_FRAME_RESET = 14'd1522;

// CTRL fields
localparam integer AMB_RG_CTRL_KILL = 0;
localparam integer AMB_RG_CTRL_CNT_CLEAR = 1;

// STATUS fields
localparam integer AMB_RG_STATUS_INIT_DONE = 0;
localparam integer AMB_RG_STATUS_KILL_ACTIVE = 1;
localparam integer AMB_RG_STATUS_KILL_PIN = 2;
localparam integer AMB_RG_STATUS_IRQ = 3;

// DEFAULT_ACTION and IRQ_MASK fields
localparam integer AMB_RG_DEFAULT_ACTION_PASS = 0;
localparam integer AMB_RG_IRQ_MASK_LOG = 0;

// TBL_CMD fields
localparam integer AMB_RG_TBL_CMD_TABLE_LSB = 0;
localparam integer AMB_RG_TBL_CMD_WRITE = 8;

// TBL_STATUS fields and error codes
localparam integer AMB_RG_TBL_STATUS_BUSY = 0;
localparam integer AMB_RG_TBL_STATUS_ERR_LSB = 1;
localparam [2:0] AMB_RG_TBL_ERR_NONE = 3'd0;
localparam [2:0] AMB_RG_TBL_ERR_TABLE = 3'd1;
localparam [2:0] AMB_RG_TBL_ERR_INDEX = 3'd2;
localparam [2:0] AMB_RG_TBL_ERR_REFUSED = 3'd3;
localparam [2:0] AMB_RG_TBL_ERR_ENTRY = 3'd4;

// Table identifiers (KEY0 and KEY1 keep the values the reused lookup decodes)
localparam [3:0] AMB_RG_TBL_SESSION = 4'd0;
localparam [3:0] AMB_RG_TBL_DESC = 4'd1;
localparam [3:0] AMB_RG_TBL_LIMIT = 4'd2;
localparam [3:0] AMB_RG_TBL_KEY0 = 4'd3;
localparam [3:0] AMB_RG_TBL_KEY1 = 4'd4;
localparam [3:0] AMB_RG_TBL_EXPOSURE = 4'd5;
localparam [3:0] AMB_RG_TBL_RELEASE = 4'd6;
localparam [3:0] AMB_RG_TBL_FILL = 4'd7;
localparam [3:0] AMB_RG_TBL_TCP_SEQ = 4'd8;
localparam integer AMB_RG_TBL_COUNT = 9;

// LOG_HEAD0 and LOG_HEAD1 fields
localparam integer AMB_RG_LOG_HEAD0_REASON_LSB = 0;
localparam integer AMB_RG_LOG_HEAD0_CLASS_LSB = 5;
localparam integer AMB_RG_LOG_HEAD0_MSG_INDEX_LSB = 8;
localparam integer AMB_RG_LOG_HEAD0_SESSION_LSB = 17;
localparam integer AMB_RG_LOG_HEAD0_SESSION_VALID = 24;
localparam integer AMB_RG_LOG_HEAD0_MSG_VALID = 25;
localparam integer AMB_RG_LOG_HEAD0_INSTR_VALID = 26;
localparam integer AMB_RG_LOG_HEAD0_TCP = 27;
localparam integer AMB_RG_LOG_HEAD1_INSTR_LSB = 0;

// Counter indices (address = AMB_RG_REG_CNT_BASE + 4 * index)
localparam integer AMB_RG_CNT_RX_FRAMES = 0;
localparam integer AMB_RG_CNT_RX_OK = 1;
localparam integer AMB_RG_CNT_RX_PREAMBLE_ERR = 2;
localparam integer AMB_RG_CNT_RX_ABORT = 3;
localparam integer AMB_RG_CNT_RX_RUNT = 4;
localparam integer AMB_RG_CNT_RX_OVERSIZE = 5;
localparam integer AMB_RG_CNT_RX_FCS_ERR = 6;
localparam integer AMB_RG_CNT_RX_INIT_DROP = 7;
localparam integer AMB_RG_CNT_FRAMES_PASSED = 8;
localparam integer AMB_RG_CNT_FRAMES_REJECTED = 9;
localparam integer AMB_RG_CNT_FRAMES_DEFAULT_PASS = 10;
localparam integer AMB_RG_CNT_FRAMES_ARP = 11;
localparam integer AMB_RG_CNT_TCP_RETRANS = 12;
localparam integer AMB_RG_CNT_TX_POISONED = 13;
localparam integer AMB_RG_CNT_LATE_VERDICT = 14;
localparam integer AMB_RG_CNT_RELEASE_UNDERFLOW = 15;
localparam integer AMB_RG_CNT_LOG_OVERFLOW = 16;
localparam integer AMB_RG_CNT_MSG_NEW = 17;
localparam integer AMB_RG_CNT_MSG_REPLACE = 18;
localparam integer AMB_RG_CNT_MSG_CANCEL = 19;
localparam integer AMB_RG_CNT_MSG_PASS = 20;
localparam integer AMB_RG_CNT_MSG_BLOCK = 21;
localparam integer AMB_RG_CNT_MSG_UNKNOWN = 22;
localparam integer AMB_RG_CNT_MSG_CHECK_PASS = 23;
localparam integer AMB_RG_CNT_MSG_CHECK_FAIL = 24;
// Frames rejected with reason code r count at AMB_RG_CNT_REJ_BASE + r - 1
localparam integer AMB_RG_CNT_REJ_BASE = 25;
localparam integer AMB_RG_CNT_N = 51;

// SESSION entry (bit positions in the staging vector, word w bit b at 32*w+b)
localparam integer AMB_RG_SESSION_DST_ADDR_LSB = 0;
localparam integer AMB_RG_SESSION_DST_PORT_LSB = 32;
localparam integer AMB_RG_SESSION_SRC_PORT_LSB = 48;
localparam integer AMB_RG_SESSION_ENABLE = 64;
localparam integer AMB_RG_SESSION_TCP = 65;
localparam integer AMB_RG_SESSION_ANY_SRC_PORT = 66;
localparam integer AMB_RG_SESSION_UNKNOWN_PASS = 67;
localparam integer AMB_RG_SESSION_KEY_SPACE_LSB = 72;
localparam integer AMB_RG_SESSION_MULTIPLIER_LSB = 80;
localparam integer AMB_RG_SESSION_FIRST_OFFSET_LSB = 96;
localparam integer AMB_RG_SESSION_LEN_OFFSET_LSB = 112;
localparam integer AMB_RG_SESSION_LEN_W2 = 115;
localparam integer AMB_RG_SESSION_LEN_LE = 116;
localparam integer AMB_RG_SESSION_TYPE_OFFSET_LSB = 120;
localparam integer AMB_RG_SESSION_TYPE_W2 = 123;
localparam integer AMB_RG_SESSION_TYPE_LE = 124;
localparam integer AMB_RG_SESSION_LEN_ADJUST_LSB = 128;
localparam integer AMB_RG_SESSION_LEN_ADJUST_WIDTH = 10;
localparam integer AMB_RG_SESSION_BUY_CODE_LSB = 144;
localparam integer AMB_RG_SESSION_SELL_CODE_LSB = 160;
localparam integer AMB_RG_SESSION_RATE_REFILL_LSB = 176;
localparam integer AMB_RG_SESSION_RATE_BURST_LSB = 192;
localparam integer AMB_RG_SESSION_ENTRY_WIDTH = 208;

// DESC entry (index = session * 16 + descriptor)
localparam integer AMB_RG_DESC_TYPE_CODE_LSB = 0;
localparam integer AMB_RG_DESC_VALID = 16;
localparam integer AMB_RG_DESC_CLASS_LSB = 17;
localparam integer AMB_RG_DESC_SIDE_MODE_LSB = 20;
localparam integer AMB_RG_DESC_FIELD_BASE = 32;
localparam integer AMB_RG_DESC_FIELD_STRIDE = 16;
localparam integer AMB_RG_DESC_FIELD_OFFSET_LSB = 0;
localparam integer AMB_RG_DESC_FIELD_OFFSET_WIDTH = 9;
localparam integer AMB_RG_DESC_FIELD_WIDTH_LSB = 9;
localparam integer AMB_RG_DESC_FIELD_WIDTH_WIDTH = 3;
localparam integer AMB_RG_DESC_FIELD_LE = 12;
localparam integer AMB_RG_DESC_FIELD_SIGNED = 13;
localparam integer AMB_RG_DESC_FIELD_EN = 14;
localparam integer AMB_RG_DESC_ENTRY_WIDTH = 96;

// LIMIT entry
localparam integer AMB_RG_LIMIT_ENABLE = 0;
localparam integer AMB_RG_LIMIT_REF_VALID = 1;
localparam integer AMB_RG_LIMIT_MAX_QTY_LSB = 32;
localparam integer AMB_RG_LIMIT_REF_PRICE_LSB = 64;
localparam integer AMB_RG_LIMIT_BUY_BAND_LSB = 128;
localparam integer AMB_RG_LIMIT_SELL_BAND_LSB = 192;
localparam integer AMB_RG_LIMIT_MAX_NOTIONAL_LSB = 256;
localparam integer AMB_RG_LIMIT_MAX_OPEN_BUY_LSB = 320;
localparam integer AMB_RG_LIMIT_MAX_OPEN_SELL_LSB = 368;
localparam integer AMB_RG_LIMIT_MAX_LONG_LSB = 416;
localparam integer AMB_RG_LIMIT_MAX_SHORT_LSB = 464;
localparam integer AMB_RG_LIMIT_ENTRY_WIDTH = 512;

// KEY0 and KEY1 entry (index = bucket * 4 + way), the reused lookup's layout
localparam integer AMB_RG_KEY_VALUE_LSB = 0;
localparam integer AMB_RG_KEY_SPACE_LSB = 64;
localparam integer AMB_RG_KEY_INDEX_LSB = 96;
localparam integer AMB_RG_KEY_VALID = 127;
localparam integer AMB_RG_KEY_ENTRY_WIDTH = 128;

// EXPOSURE entry
localparam integer AMB_RG_EXPOSURE_OPEN_BUY_LSB = 0;
localparam integer AMB_RG_EXPOSURE_OPEN_SELL_LSB = 64;
localparam integer AMB_RG_EXPOSURE_POSITION_LSB = 128;
localparam integer AMB_RG_EXPOSURE_ENTRY_WIDTH = 192;

// RELEASE and FILL entries
localparam integer AMB_RG_CMD_SIDE = 0;
localparam integer AMB_RG_CMD_QTY_LSB = 32;
localparam integer AMB_RG_CMD_ENTRY_WIDTH = 64;

// TCP_SEQ entry
localparam integer AMB_RG_TCP_SEQ_EXPECTED_LSB = 0;
localparam integer AMB_RG_TCP_SEQ_VALID = 32;
localparam integer AMB_RG_TCP_SEQ_ENTRY_WIDTH = 64;
