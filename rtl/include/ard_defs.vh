// Ardara-DDRC shared definitions

// AXI ports
localparam ARD_NPORT = 8;
localparam ARD_PORT_W = 3;
localparam ARD_ADDR_W = 33;
localparam ARD_DATA_W = 128;
localparam ARD_STRB_W = 16;
localparam ARD_ID_W = 8;
localparam ARD_LEN_W = 8;
localparam ARD_SIZE_W = 3;
localparam ARD_BURST_W = 2;
localparam ARD_RESP_W = 2;

// AXI burst types and responses
localparam [1:0] ARD_AXI_FIXED = 2'd0;
localparam [1:0] ARD_AXI_INCR = 2'd1;
localparam [1:0] ARD_AXI_WRAP = 2'd2;
localparam [1:0] ARD_RESP_OKAY = 2'd0;
localparam [1:0] ARD_RESP_SLVERR = 2'd2;
localparam [1:0] ARD_RESP_DECERR = 2'd3;

// APB
localparam ARD_PADDR_W = 12;
localparam ARD_PDATA_W = 32;

// Accesses and buffer lines
localparam ARD_LINE_BYTES = 64;
localparam ARD_BEATS = 4;
localparam ARD_BEAT_W = 2;
localparam ARD_MASK_W = 64;
localparam ARD_LADDR_W = 28;
localparam ARD_LADDR_LSB = 5;
localparam ARD_WBL_N = 128;
localparam ARD_WBL_W = 7;
localparam ARD_RBL_N = 128;
localparam ARD_RBL_W = 7;
localparam ARD_PORT_QUOTA = 4;

// Queues
localparam ARD_RQ_N = 64;
localparam ARD_RQ_W = 6;
localparam ARD_WQ_N = 32;
localparam ARD_WQ_W = 5;
localparam ARD_RQ_RT_RSV = 4;
// One read entry for every ECC cache line, since each line has at most one fill queued
localparam ARD_RQ_FILL_RSV = 16;
localparam ARD_WQ_INT_RSV = 2;

// DRAM geometry
localparam ARD_NRANK = 2;
localparam ARD_RANK_W = 1;
localparam ARD_NBANK = 16;
localparam ARD_BANK_W = 4;
localparam ARD_BG_W = 2;
localparam ARD_ROW_W = 18;
localparam ARD_COL_W = 6;
localparam ARD_PAGE_BITS = 11;

// Bank organizations
localparam [1:0] ARD_ORG_8B = 2'd0;
localparam [1:0] ARD_ORG_16B = 2'd1;
localparam [1:0] ARD_ORG_BG = 2'd2;

// Address maps
localparam [1:0] ARD_MAP_CONT = 2'd0;
localparam [1:0] ARD_MAP_INTLV = 2'd1;
localparam [1:0] ARD_MAP_XOR = 2'd2;

// Page policies
localparam [1:0] ARD_PAGE_OPEN = 2'd0;
localparam [1:0] ARD_PAGE_CLOSED = 2'd1;
localparam [1:0] ARD_PAGE_TIMER = 2'd2;

// Traffic classes
localparam ARD_CLASS_W = 2;
localparam [1:0] ARD_CLASS_BE = 2'd0;
localparam [1:0] ARD_CLASS_LL = 2'd1;
localparam [1:0] ARD_CLASS_RT = 2'd2;

// Entry age exported to the picker
localparam ARD_AGE_W = 8;
localparam ARD_DEADLINE_W = 12;

// PHY command codes
localparam ARD_CMD_W = 4;
localparam [3:0] ARD_CMD_NOP = 4'd0;
localparam [3:0] ARD_CMD_ACT = 4'd1;
localparam [3:0] ARD_CMD_RD = 4'd2;
localparam [3:0] ARD_CMD_WR = 4'd3;
localparam [3:0] ARD_CMD_MWR = 4'd4;
localparam [3:0] ARD_CMD_PRE = 4'd5;
localparam [3:0] ARD_CMD_PREA = 4'd6;
localparam [3:0] ARD_CMD_REFAB = 4'd7;
localparam [3:0] ARD_CMD_REFPB = 4'd8;
localparam [3:0] ARD_CMD_MRW = 4'd9;
localparam [3:0] ARD_CMD_MRR = 4'd10;
localparam [3:0] ARD_CMD_SRE = 4'd11;
localparam [3:0] ARD_CMD_SRX = 4'd12;
localparam [3:0] ARD_CMD_PDE = 4'd13;
localparam [3:0] ARD_CMD_PDX = 4'd14;
localparam ARD_MA_W = 8;
localparam ARD_OP_W = 8;

// Read tags carried from RD issue to the return path
localparam ARD_TAG_KIND_W = 2;
localparam [1:0] ARD_TAG_PORT = 2'd0;
localparam [1:0] ARD_TAG_MRR = 2'd1;
localparam [1:0] ARD_TAG_ECCFILL = 2'd2;
localparam [1:0] ARD_TAG_INTERNAL = 2'd3;
localparam ARD_TAG_W = ARD_TAG_KIND_W + ARD_RBL_W;

// Timing-set fields, each ARD_TIM_W bits of the packed active set
localparam ARD_TIM_W = 16;
localparam ARD_TIM_N = 32;
localparam ARD_TIM_BUS_W = ARD_TIM_W * ARD_TIM_N;
localparam ARD_T_RCD = 0;
localparam ARD_T_RPPB = 1;
localparam ARD_T_RPAB = 2;
localparam ARD_T_RAS = 3;
localparam ARD_T_RC = 4;
localparam ARD_T_RRDL = 5;
localparam ARD_T_RRDS = 6;
localparam ARD_T_FAW = 7;
localparam ARD_T_CCDL = 8;
localparam ARD_T_CCDS = 9;
localparam ARD_T_WTRL = 10;
localparam ARD_T_WTRS = 11;
localparam ARD_T_RTW = 12;
localparam ARD_T_WR = 13;
localparam ARD_T_RTP = 14;
localparam ARD_T_CCDMW = 15;
localparam ARD_T_RKRD = 16;
localparam ARD_T_RKWR = 17;
localparam ARD_T_RFCAB = 18;
localparam ARD_T_RFCPB = 19;
localparam ARD_T_PBR2PBR = 20;
localparam ARD_T_REFI = 21;
localparam ARD_T_REFIPB = 22;
localparam ARD_T_XP = 23;
localparam ARD_T_XSR = 24;
localparam ARD_T_SR = 25;
localparam ARD_T_MRW = 26;
localparam ARD_T_MRD = 27;
localparam ARD_T_RDLAT = 28;
localparam ARD_T_WDLAT = 29;
localparam ARD_NSET = 3;
localparam ARD_SET_W = 2;

// Inline ECC cache
localparam ARD_ECC_LINES = 16;
localparam ARD_ECC_LINE_W = 4;
localparam ARD_ECC_RT_LINES = 4;
localparam ARD_ECC_LINE_BYTES = 64;
localparam ARD_ECC_OFS_W = 6;
localparam ARD_ECC_TAG_W = 25;
localparam ARD_ECC_PIN_W = 7;
localparam ARD_ECC_ACC_BYTES = 8;
localparam ARD_ECC_CHK_W = 64;
localparam ARD_ECC_WB_N = 2;
localparam ARD_ECC_WB_W = 1;
localparam ARD_ECC_CHKQ_N = 32;
localparam ARD_ECC_CHKQ_W = 5;
localparam ARD_ECC_WRQ_N = 8;
localparam ARD_ECC_WRQ_W = 3;
localparam ARD_ECC_REQ_IDX_W = 6;
localparam ARD_ECC_WORD_ADDR_W = 30;

// Write data sources carried by write entries
localparam ARD_WSRC_W = 2;
localparam [1:0] ARD_WSRC_PORT = 2'd0;
localparam [1:0] ARD_WSRC_ECCWB = 2'd1;
localparam [1:0] ARD_WSRC_SCRUB = 2'd2;
localparam [1:0] ARD_WSRC_ZERO = 2'd3;

// Payload of an internal read tag, in place of the return-buffer line
localparam ARD_TAG_SCRUB_BIT = 6;
localparam ARD_SCRUB_IDX_W = 6;
