// Amber-T2T sizes and encodings, included inside every module body

// Datapath
localparam integer AMB_DATA_W = 32;
localparam integer AMB_BE_W = 4;
localparam integer AMB_FOFF_W = 14;
localparam integer AMB_TS_W = 64;
localparam integer AMB_OID_W = 64;

// Banks and host bus
localparam integer AMB_BANKS = 2;
localparam integer AMB_APB_AW = 16;
localparam integer AMB_APB_DW = 32;

// XGMII characters
localparam [7:0] AMB_XGMII_IDLE = 8'h07;
localparam [7:0] AMB_XGMII_START = 8'hFB;
localparam [7:0] AMB_XGMII_TERM = 8'hFD;
localparam [7:0] AMB_XGMII_ERROR = 8'hFE;
localparam [7:0] AMB_XGMII_PREAMBLE = 8'h55;
localparam [7:0] AMB_XGMII_SFD = 8'hD5;
localparam [31:0] AMB_XGMII_IDLE_WORD = 32'h07070707;

// Ethernet limits
localparam integer AMB_MIN_FRAME = 64;
localparam [AMB_FOFF_W-1:0] AMB_MAX_FRAME_RESET = 14'd1522;
localparam integer AMB_MIN_TX_DATA = 60;
localparam integer AMB_ORDER_CAP_BYTES = 1518;
localparam integer AMB_TX_GAP_BYTES = 12;

// Feeds and messages
localparam integer AMB_FEED_AW_DEFAULT = 6;
localparam integer AMB_DESC_PER_FEED = 32;
localparam integer AMB_DESC_AW = 5;
localparam integer AMB_FIELDS = 8;
localparam integer AMB_FIELD_AW = 3;
localparam integer AMB_FIELD_WM1_W = 3;
localparam integer AMB_MSG_MIN = 8;
localparam integer AMB_MSG_MAX = 512;
localparam integer AMB_MOFF_W = 9;
localparam integer AMB_MSIZE_W = 10;
localparam integer AMB_HDR_LEN_W = 9;
localparam integer AMB_LEN_ADJ_W = 10;
localparam integer AMB_TYPE_W = 16;
localparam integer AMB_SIDE_CODE_W = 16;
localparam integer AMB_MSGNUM_W = 4;
localparam integer AMB_MSG_FIELD_OFF_W = 3;

// Field roles
localparam integer AMB_ROLE_W = 4;
localparam [3:0] AMB_ROLE_NONE = 4'd0;
localparam [3:0] AMB_ROLE_INSTR = 4'd1;
localparam [3:0] AMB_ROLE_BID_PX = 4'd2;
localparam [3:0] AMB_ROLE_BID_QTY = 4'd3;
localparam [3:0] AMB_ROLE_ASK_PX = 4'd4;
localparam [3:0] AMB_ROLE_ASK_QTY = 4'd5;
localparam [3:0] AMB_ROLE_TRADE_PX = 4'd6;
localparam [3:0] AMB_ROLE_TRADE_QTY = 4'd7;
localparam [3:0] AMB_ROLE_SIDE_PX = 4'd8;
localparam [3:0] AMB_ROLE_SIDE_QTY = 4'd9;
localparam [3:0] AMB_ROLE_SIDE = 4'd10;
localparam integer AMB_ROLES = 11;

// Message record kinds and presence bits
localparam integer AMB_REC_KIND_W = 2;
localparam [1:0] AMB_REC_NORMAL = 2'd0;
localparam [1:0] AMB_REC_NOKEY = 2'd1;
localparam [1:0] AMB_REC_ABANDON = 2'd2;
localparam integer AMB_PRES_W = 6;
localparam integer AMB_PRES_BID_PX = 0;
localparam integer AMB_PRES_BID_QTY = 1;
localparam integer AMB_PRES_ASK_PX = 2;
localparam integer AMB_PRES_ASK_QTY = 3;
localparam integer AMB_PRES_TRADE_PX = 4;
localparam integer AMB_PRES_TRADE_QTY = 5;

// Values
localparam integer AMB_PX_W = 64;
localparam integer AMB_QTY_W = 32;
localparam integer AMB_MULT_W = 16;
localparam integer AMB_KEY_W = 64;
localparam integer AMB_KEYSPACE_W = 8;

// Instruments, keys and rules
localparam integer AMB_INSTR_AW_DEFAULT = 12;
localparam integer AMB_KEY_WAYS = 4;
localparam integer AMB_KEY_WAY_AW = 2;
localparam integer AMB_HASH_SEED_W = 32;

// Commit policies
localparam AMB_POL_POISON = 1'b0;
localparam AMB_POL_WAIT = 1'b1;

// Orders and templates
localparam integer AMB_TMPL_AW_DEFAULT = 8;
localparam integer AMB_TMPL_BYTES = 128;
localparam integer AMB_TMPL_WORDS = 32;
localparam integer AMB_TMPL_WAW = 5;
localparam integer AMB_TMPL_LEN_W = 8;
localparam integer AMB_ORDQ_DEPTH = 8;
localparam integer AMB_RATE_W = 16;

// Host transmit buffer
localparam integer AMB_HTX_BYTES = 2048;
localparam integer AMB_HTX_AW = 9;
localparam integer AMB_HTX_LEN_W = 12;

// Table access
localparam integer AMB_TBL_ID_W = 4;
localparam integer AMB_TBL_IDX_W = 13;
localparam integer AMB_TBL_WORDS = 16;
localparam integer AMB_TBL_DATA_W = 512;
localparam integer AMB_TBL_REG_AW = 8;

// RAM mapping limit for flops in synthesis
localparam integer AMB_RAM_FLOP_MAX_BITS = 4096;
