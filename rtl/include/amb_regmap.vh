// Amber-T2T register map, table identifiers and table entry layouts

// Register byte addresses
localparam [15:0] AMB_REG_ID = 16'h0000;
localparam [15:0] AMB_REG_VERSION = 16'h0004;
localparam [15:0] AMB_REG_CTRL = 16'h0008;
localparam [15:0] AMB_REG_STATUS = 16'h000C;
localparam [15:0] AMB_REG_BANK_SWAP = 16'h0010;
localparam [15:0] AMB_REG_KILL_CLEAR = 16'h0014;
localparam [15:0] AMB_REG_MAX_FRAME = 16'h0018;
localparam [15:0] AMB_REG_RATE_REFILL = 16'h001C;
localparam [15:0] AMB_REG_RATE_BURST = 16'h0020;
localparam [15:0] AMB_REG_ORDER_ID_LO = 16'h0024;
localparam [15:0] AMB_REG_ORDER_ID_HI = 16'h0028;
localparam [15:0] AMB_REG_HASH_SEED0 = 16'h002C;
localparam [15:0] AMB_REG_HASH_SEED1 = 16'h0030;
localparam [15:0] AMB_REG_HOST_TX_CTRL = 16'h0034;
localparam [15:0] AMB_REG_CYCLE_LO = 16'h0038;
localparam [15:0] AMB_REG_CYCLE_HI = 16'h003C;
localparam [15:0] AMB_REG_LAST_RX_TS_LO = 16'h0040;
localparam [15:0] AMB_REG_LAST_RX_TS_HI = 16'h0044;
localparam [15:0] AMB_REG_LAST_TX_TS_LO = 16'h0048;
localparam [15:0] AMB_REG_LAST_TX_TS_HI = 16'h004C;
localparam [15:0] AMB_REG_TBL_CMD = 16'h0050;
localparam [15:0] AMB_REG_TBL_INDEX = 16'h0054;
localparam [15:0] AMB_REG_TBL_STATUS = 16'h0058;
localparam [15:0] AMB_REG_TBL_DATA0 = 16'h0080;
localparam [15:0] AMB_REG_CNT_BASE = 16'h0100;

// Fixed values
localparam [31:0] AMB_ID_VALUE = 32'h414D_4254;
localparam [31:0] AMB_VERSION_VALUE = 32'h0001_0000;

// CTRL fields
localparam integer AMB_CTRL_KILL = 0;
localparam integer AMB_CTRL_CNT_CLEAR = 1;

// STATUS fields
localparam integer AMB_STATUS_INIT_DONE = 0;
localparam integer AMB_STATUS_ACTIVE_BANK = 1;
localparam integer AMB_STATUS_SWAP_PENDING = 2;
localparam integer AMB_STATUS_KILL_ACTIVE = 3;
localparam integer AMB_STATUS_KILL_PIN = 4;
localparam integer AMB_STATUS_HOST_TX_BUSY = 5;

// HOST_TX_CTRL fields
localparam integer AMB_HTX_CTRL_SEND = 31;

// RATE reset values
localparam [15:0] AMB_RATE_REFILL_RESET = 16'd0;
localparam [15:0] AMB_RATE_BURST_RESET = 16'd16;

// TBL_CMD fields
localparam integer AMB_TBL_CMD_TABLE_LSB = 0;
localparam integer AMB_TBL_CMD_WRITE = 8;
localparam integer AMB_TBL_CMD_BANK = 9;

// TBL_STATUS fields and error codes
localparam integer AMB_TBL_STATUS_BUSY = 0;
localparam integer AMB_TBL_STATUS_ERR_LSB = 1;
localparam [1:0] AMB_TBL_ERR_NONE = 2'd0;
localparam [1:0] AMB_TBL_ERR_TABLE = 2'd1;
localparam [1:0] AMB_TBL_ERR_INDEX = 2'd2;
localparam [1:0] AMB_TBL_ERR_REFUSED = 2'd3;

// Table identifiers
localparam [3:0] AMB_TBL_FEED = 4'd0;
localparam [3:0] AMB_TBL_TYPES = 4'd1;
localparam [3:0] AMB_TBL_DESC = 4'd2;
localparam [3:0] AMB_TBL_KEY0 = 4'd3;
localparam [3:0] AMB_TBL_KEY1 = 4'd4;
localparam [3:0] AMB_TBL_STATE = 4'd5;
localparam [3:0] AMB_TBL_RULE = 4'd6;
localparam [3:0] AMB_TBL_TMPL = 4'd7;
localparam [3:0] AMB_TBL_TMPL_META = 4'd8;
localparam [3:0] AMB_TBL_SEQ = 4'd9;
localparam [3:0] AMB_TBL_HOST_TX = 4'd10;

// Counter indices (address = AMB_REG_CNT_BASE + 4 * index)
localparam integer AMB_CNT_RX_FRAMES = 0;
localparam integer AMB_CNT_RX_OK = 1;
localparam integer AMB_CNT_RX_PREAMBLE_ERR = 2;
localparam integer AMB_CNT_RX_ABORT = 3;
localparam integer AMB_CNT_RX_RUNT = 4;
localparam integer AMB_CNT_RX_OVERSIZE = 5;
localparam integer AMB_CNT_RX_FCS_ERR = 6;
localparam integer AMB_CNT_RX_INIT_DROP = 7;
localparam integer AMB_CNT_RX_NOT_UDP = 8;
localparam integer AMB_CNT_RX_IP_ERR = 9;
localparam integer AMB_CNT_RX_IP_CSUM_ERR = 10;
localparam integer AMB_CNT_RX_NO_FEED = 11;
localparam integer AMB_CNT_RX_TRUNCATED = 12;
localparam integer AMB_CNT_RX_PACKETS = 13;
localparam integer AMB_CNT_SEQ_GAP = 14;
localparam integer AMB_CNT_SEQ_REPEAT = 15;
localparam integer AMB_CNT_MSG_COUNT = 16;
localparam integer AMB_CNT_MSG_MALFORMED = 17;
localparam integer AMB_CNT_MSG_UNKNOWN_TYPE = 18;
localparam integer AMB_CNT_MSG_NO_INSTR = 19;
localparam integer AMB_CNT_FIRES = 20;
localparam integer AMB_CNT_ORD_QUEUED = 21;
localparam integer AMB_CNT_ORD_SENT = 22;
localparam integer AMB_CNT_ORD_POISONED = 23;
localparam integer AMB_CNT_ORD_KILLED = 24;
localparam integer AMB_CNT_ORD_RATE_LIMITED = 25;
localparam integer AMB_CNT_ORD_QUEUE_FULL = 26;
localparam integer AMB_CNT_ORD_CHECK_FAILED = 27;
localparam integer AMB_CNT_TX_HOST_FRAMES = 28;
localparam integer AMB_CNT_N = 29;
localparam integer AMB_CNT_INC_W = 2;

// FEED entry (bit positions in the staging vector, word w bit b at 32*w+b)
localparam integer AMB_FEED_GROUP_LSB = 0;
localparam integer AMB_FEED_PORT_LSB = 32;
localparam integer AMB_FEED_VALID = 48;
localparam integer AMB_FEED_POLICY = 49;
localparam integer AMB_FEED_KEYSPACE_LSB = 56;
localparam integer AMB_FEED_MULT_LSB = 64;
localparam integer AMB_FEED_HDR_LEN_LSB = 80;
localparam integer AMB_FEED_SEQ_OFF_LSB = 96;
localparam integer AMB_FEED_SEQ_WM1_LSB = 105;
localparam integer AMB_FEED_SEQ_LE = 108;
localparam integer AMB_FEED_SEQ_EN = 109;
localparam integer AMB_FEED_LEN_OFF_LSB = 128;
localparam integer AMB_FEED_LEN_W2 = 131;
localparam integer AMB_FEED_LEN_LE = 132;
localparam integer AMB_FEED_TYPE_OFF_LSB = 136;
localparam integer AMB_FEED_TYPE_W2 = 139;
localparam integer AMB_FEED_TYPE_LE = 140;
localparam integer AMB_FEED_LEN_ADJ_LSB = 144;
localparam integer AMB_FEED_TYPE_VALID_LSB = 160;
localparam integer AMB_FEED_ENTRY_W = 192;

// TYPES entry: code of descriptor d at 16*d
localparam integer AMB_TYPES_ENTRY_W = 512;

// DESC entry
localparam integer AMB_DESC_EVAL = 0;
localparam integer AMB_DESC_BID_CODE_LSB = 32;
localparam integer AMB_DESC_ASK_CODE_LSB = 48;
localparam integer AMB_DESC_FIELD0_LSB = 64;
localparam integer AMB_DESC_FIELD_STRIDE = 32;
localparam integer AMB_DFLD_OFF_LSB = 0;
localparam integer AMB_DFLD_WM1_LSB = 9;
localparam integer AMB_DFLD_LE = 12;
localparam integer AMB_DFLD_SIGNED = 13;
localparam integer AMB_DFLD_ROLE_LSB = 16;
localparam integer AMB_DESC_ENTRY_W = 320;

// KEY0 and KEY1 entry (index = bucket * 4 + way)
localparam integer AMB_KEYE_VALUE_LSB = 0;
localparam integer AMB_KEYE_SPACE_LSB = 64;
localparam integer AMB_KEYE_INDEX_LSB = 96;
localparam integer AMB_KEYE_VALID = 127;
localparam integer AMB_KEYE_ENTRY_W = 128;

// STATE entry (committed copy on read, both copies on write)
localparam integer AMB_STE_BID_PX_LSB = 0;
localparam integer AMB_STE_BID_QTY_LSB = 64;
localparam integer AMB_STE_ASK_PX_LSB = 96;
localparam integer AMB_STE_ASK_QTY_LSB = 160;
localparam integer AMB_STE_TRADE_PX_LSB = 192;
localparam integer AMB_STE_TRADE_QTY_LSB = 256;
localparam integer AMB_STE_BID_VALID = 288;
localparam integer AMB_STE_ASK_VALID = 289;
localparam integer AMB_STE_TRADE_VALID = 290;
localparam integer AMB_STE_ENTRY_W = 320;

// RULE entry
localparam integer AMB_RULE_BUY_EN = 0;
localparam integer AMB_RULE_SELL_EN = 1;
localparam integer AMB_RULE_SPREAD_EN = 2;
localparam integer AMB_RULE_BUY_LIMIT_LSB = 32;
localparam integer AMB_RULE_SELL_LIMIT_LSB = 96;
localparam integer AMB_RULE_MAX_SPREAD_LSB = 160;
localparam integer AMB_RULE_MIN_QTY_LSB = 224;
localparam integer AMB_RULE_ORDER_QTY_LSB = 256;
localparam integer AMB_RULE_BUY_TMPL_LSB = 288;
localparam integer AMB_RULE_SELL_TMPL_LSB = 296;
localparam integer AMB_RULE_ENTRY_W = 320;

// TMPL entry: one 32-bit word of frame bytes, byte 4*w in bits [7:0]
localparam integer AMB_TMPL_ENTRY_W = 32;

// TMPL_META entry
localparam integer AMB_META_LEN_LSB = 0;
localparam integer AMB_META_IPID_OFF_LSB = 8;
localparam integer AMB_META_IPID_EN = 16;
localparam integer AMB_META_IPCSUM_OFF_LSB = 32;
localparam integer AMB_META_IPCSUM_EN = 40;
localparam integer AMB_META_UDPCSUM_OFF_LSB = 48;
localparam integer AMB_META_UDPCSUM_EN = 56;
localparam integer AMB_META_PRICE_LSB = 64;
localparam integer AMB_META_QTY_LSB = 96;
localparam integer AMB_META_OID_LSB = 128;
localparam integer AMB_MPATCH_OFF_LSB = 0;
localparam integer AMB_MPATCH_WM1_LSB = 8;
localparam integer AMB_MPATCH_LE = 11;
localparam integer AMB_MPATCH_EN = 12;
localparam integer AMB_META_ENTRY_W = 160;

// SEQ entry
localparam integer AMB_SEQE_EXPECTED_LSB = 0;
localparam integer AMB_SEQE_VALID = 64;
localparam integer AMB_SEQE_ENTRY_W = 96;

// HOST_TX entry: one 32-bit word of frame bytes
localparam integer AMB_HTXE_ENTRY_W = 32;
