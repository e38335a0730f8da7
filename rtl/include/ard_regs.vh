// Ardara-DDRC register map

// Identification
localparam [11:0] ARD_REG_ID = 12'h000;
localparam [11:0] ARD_REG_VERSION = 12'h004;
localparam [31:0] ARD_ID_VALUE = 32'h4152_4444;
localparam [31:0] ARD_VERSION_VALUE = 32'h0001_0000;

// Control and status
localparam [11:0] ARD_REG_CTRL = 12'h008;
localparam ARD_CTRL_INIT_START = 0;
localparam ARD_CTRL_QUIESCE = 1;
localparam ARD_CTRL_FREQ_START = 2;
localparam ARD_CTRL_FREQ_TARGET_LSB = 4;
localparam ARD_CTRL_ECC_FLUSH = 8;
localparam [11:0] ARD_REG_STATUS = 12'h00C;
localparam ARD_STATUS_RUNNING = 0;
localparam ARD_STATUS_INIT_BUSY = 1;
localparam ARD_STATUS_QUIESCED = 2;
localparam ARD_STATUS_FREQ_BUSY = 3;
localparam ARD_STATUS_ACTIVE_SET_LSB = 4;
localparam ARD_STATUS_PHY_FAULT = 8;
localparam ARD_STATUS_FREQ_ERR = 9;
localparam ARD_STATUS_FREQ_CAUSE_LSB = 10;
localparam ARD_STATUS_RQ_EMPTY = 16;
localparam ARD_STATUS_WQ_EMPTY = 17;

// Static configuration, writable only while not running
localparam [11:0] ARD_REG_CFG = 12'h010;
localparam ARD_CFG_BANK_ORG_LSB = 0;
localparam ARD_CFG_TWO_RANKS = 2;
localparam ARD_CFG_MAP_LSB = 4;
localparam ARD_CFG_BL32 = 6;
localparam ARD_CFG_ECC_EN = 7;
localparam ARD_CFG_ROW_BITS_LSB = 8;
localparam ARD_CFG_ROW_BITS_W = 5;
localparam ARD_CFG_REF_PER_BANK = 16;
localparam [31:0] ARD_CFG_RESET = 32'h0000_1052;
localparam [11:0] ARD_REG_ECC_BASE = 12'h014;

// Run-time settings
localparam [11:0] ARD_REG_PAGE = 12'h018;
localparam ARD_PAGE_POLICY_LSB = 0;
localparam ARD_PAGE_TIMER_LSB = 16;
localparam [11:0] ARD_REG_SCHED = 12'h01C;
localparam ARD_SCHED_WR_HI_LSB = 0;
localparam ARD_SCHED_WR_LO_LSB = 8;
localparam ARD_SCHED_RANK_GROUP_LSB = 16;
localparam [31:0] ARD_SCHED_RESET = 32'h0010_0818;
localparam [11:0] ARD_REG_REF = 12'h020;
localparam ARD_REF_LIMIT_LSB = 0;
localparam ARD_REF_EN = 8;
localparam [31:0] ARD_REF_RESET = 32'h0000_0108;
localparam [11:0] ARD_REG_PWR = 12'h024;
localparam ARD_PWR_PD_IDLE_LSB = 0;
localparam ARD_PWR_SR_IDLE_LSB = 16;
localparam [11:0] ARD_REG_AGE = 12'h028;
localparam [31:0] ARD_AGE_RESET = 32'h0000_0100;
localparam [11:0] ARD_REG_SEQ = 12'h02C;
localparam ARD_SEQ_MRW_COUNT_LSB = 0;

// Interrupts
localparam [11:0] ARD_REG_INT_STATUS = 12'h030;
localparam [11:0] ARD_REG_INT_ENABLE = 12'h034;
localparam ARD_INT_PHY_FAULT = 0;
localparam ARD_INT_ECC_CE = 1;
localparam ARD_INT_ECC_UE = 2;
localparam ARD_INT_INIT_DONE = 3;
localparam ARD_INT_FREQ_DONE = 4;
localparam ARD_INT_FREQ_ERR = 5;
localparam [11:0] ARD_REG_MRR_DATA = 12'h038;
localparam ARD_MRR_VALID = 8;

// Frequency switch
localparam [11:0] ARD_REG_FREQ = 12'h03C;
localparam ARD_FREQ_TIMEOUT_LSB = 0;
localparam [31:0] ARD_FREQ_RESET = 32'h0000_1000;
localparam [1:0] ARD_FREQ_CAUSE_BUSY = 2'd1;
localparam [1:0] ARD_FREQ_CAUSE_SET = 2'd2;
localparam [1:0] ARD_FREQ_CAUSE_TIMEOUT = 2'd3;

// Per-port QoS, ARD_REG_QOS_STRIDE apart
localparam [11:0] ARD_REG_QOS_BASE = 12'h100;
localparam [11:0] ARD_REG_QOS_STRIDE = 12'h010;
localparam [11:0] ARD_QOS_CFG = 12'h000;
localparam ARD_QOS_CLASS_LSB = 0;
localparam ARD_QOS_MAX_RD_LSB = 8;
localparam [11:0] ARD_QOS_DEADLINE = 12'h004;
localparam [11:0] ARD_QOS_TOKEN = 12'h008;
localparam ARD_QOS_RATE_LSB = 0;
localparam ARD_QOS_DEPTH_LSB = 16;

// Timing sets, one word per ARD_T_* field
localparam [11:0] ARD_REG_TSET_BASE = 12'h200;
localparam [11:0] ARD_REG_TSET_STRIDE = 12'h080;

// Mode-register table
localparam [11:0] ARD_REG_MRW_BASE = 12'h400;
localparam ARD_MRW_N = 32;
localparam ARD_MRW_RANK_LSB = 0;
localparam ARD_MRW_IS_MRR = 2;
localparam ARD_MRW_MA_LSB = 8;
localparam ARD_MRW_OP_LSB = 16;
localparam ARD_MRW_WAIT_LSB = 24;

// ECC, scrub and error log
localparam [11:0] ARD_REG_ECC_CTRL = 12'h500;
localparam [11:0] ARD_REG_SCRUB_START = 12'h504;
localparam [11:0] ARD_REG_SCRUB_END = 12'h508;
localparam [11:0] ARD_REG_SCRUB_RATE = 12'h50C;
localparam [11:0] ARD_REG_ERR_ADDR = 12'h510;
localparam [11:0] ARD_REG_ERR_INFO = 12'h514;
localparam [11:0] ARD_REG_ERR_CE_COUNT = 12'h518;
localparam [11:0] ARD_REG_ERR_UE_COUNT = 12'h51C;
localparam ARD_ECC_CTRL_SCRUB_EN = 0;
localparam ARD_ECC_CTRL_INIT_START = 1;
localparam ARD_ECC_CTRL_CNT_CLEAR = 2;
localparam ARD_ECC_CTRL_DRAIN_AFTER_LSB = 8;
localparam ARD_ECC_CTRL_DRAIN_AFTER_W = 4;
localparam [31:0] ARD_ECC_CTRL_RESET = 32'h0000_0400;
localparam ARD_ECC_CTRL_INIT_BUSY = 16;
localparam ARD_ECC_CTRL_INIT_DONE = 17;
localparam ARD_ECC_CTRL_FLUSH_BUSY = 18;
localparam ARD_SCRUB_LINE_LSB = 0;
localparam ARD_SCRUB_LINE_W = 27;
localparam ARD_SCRUB_INTERVAL_LSB = 0;
localparam ARD_SCRUB_INTERVAL_W = 24;
localparam [31:0] ARD_SCRUB_RATE_RESET = 32'h0000_1000;
localparam ARD_ERR_ADDR_WORD_LSB = 0;
localparam ARD_ERR_ADDR_WORD_W = 30;
localparam ARD_ERR_INFO_SYNDROME_LSB = 0;
localparam ARD_ERR_INFO_SYNDROME_W = 8;
localparam ARD_ERR_INFO_UE = 8;
localparam ARD_ERR_INFO_SOURCE_LSB = 12;
localparam ARD_ERR_INFO_SOURCE_W = 2;
localparam ARD_ERR_INFO_PORT_LSB = 16;
localparam ARD_ERR_INFO_PORT_W = 3;
localparam ARD_ERR_INFO_OVERFLOW = 30;
localparam ARD_ERR_INFO_VALID = 31;
localparam [1:0] ARD_ERR_SRC_PORT = 2'd0;
localparam [1:0] ARD_ERR_SRC_RMW = 2'd1;
localparam [1:0] ARD_ERR_SRC_SCRUB = 2'd2;

// Performance counters
localparam [11:0] ARD_REG_CNT_CTRL = 12'h600;
localparam ARD_CNT_CLEAR = 0;
localparam ARD_CNT_FREEZE = 1;
localparam [11:0] ARD_REG_CNT_TOTAL_LO = 12'h604;
localparam [11:0] ARD_REG_CNT_TOTAL_HI = 12'h608;
localparam [11:0] ARD_REG_CNT_RD_DATA = 12'h60C;
localparam [11:0] ARD_REG_CNT_WR_DATA = 12'h610;
localparam [11:0] ARD_REG_CNT_IDLE_REF = 12'h614;
localparam [11:0] ARD_REG_CNT_IDLE_TURN = 12'h618;
localparam [11:0] ARD_REG_CNT_IDLE_BANK = 12'h61C;
localparam [11:0] ARD_REG_CNT_IDLE_CMD = 12'h620;
localparam [11:0] ARD_REG_CNT_IDLE_NOREQ = 12'h624;
localparam [11:0] ARD_REG_CNT_WASTE_WR_32 = 12'h628;
localparam [11:0] ARD_REG_CNT_WASTE_RD_32 = 12'h62C;
localparam [11:0] ARD_REG_CNT_WASTE_WR_64 = 12'h630;
localparam [11:0] ARD_REG_CNT_WASTE_RD_64 = 12'h634;
localparam [11:0] ARD_REG_CNT_READS = 12'h638;
localparam [11:0] ARD_REG_CNT_WRITES = 12'h63C;
localparam [11:0] ARD_REG_CNT_RT_LAT_BASE = 12'h640;
localparam [11:0] ARD_REG_CNT_ACTS = 12'h660;
localparam [11:0] ARD_REG_CNT_REFS = 12'h664;
localparam [11:0] ARD_REG_CNT_ECC_CE = 12'h668;
localparam [11:0] ARD_REG_CNT_ECC_UE = 12'h66C;
localparam [11:0] ARD_REG_CNT_RT_LATE_BASE = 12'h680;
localparam [11:0] ARD_REG_CNT_RT_BOUND_BASE = 12'h6A0;
