// Ardara-DDRC top level

module ard_ddrc (
    input clk,
    input rst_n,

    // AXI4 write address
    input  [ 7:0] s_awvalid,
    output [ 7:0] s_awready,
    input  [63:0] s_awid,
    input  [263:0] s_awaddr,
    input  [63:0] s_awlen,
    input  [23:0] s_awsize,
    input  [15:0] s_awburst,

    // AXI4 write data
    input  [   7:0] s_wvalid,
    output [   7:0] s_wready,
    input  [1023:0] s_wdata,
    input  [ 127:0] s_wstrb,
    input  [   7:0] s_wlast,

    // AXI4 write response
    output [ 7:0] s_bvalid,
    input  [ 7:0] s_bready,
    output [63:0] s_bid,
    output [15:0] s_bresp,

    // AXI4 read address
    input  [ 7:0] s_arvalid,
    output [ 7:0] s_arready,
    input  [63:0] s_arid,
    input  [263:0] s_araddr,
    input  [63:0] s_arlen,
    input  [23:0] s_arsize,
    input  [15:0] s_arburst,

    // AXI4 read data
    output [   7:0] s_rvalid,
    input  [   7:0] s_rready,
    output [  63:0] s_rid,
    output [1023:0] s_rdata,
    output [  15:0] s_rresp,
    output [   7:0] s_rlast,

    // APB4 registers
    input         psel,
    input         penable,
    input         pwrite,
    input  [11:0] paddr,
    input  [31:0] pwdata,
    input  [ 3:0] pstrb,
    output [31:0] prdata,
    output        pready,
    output        pslverr,
    output        irq,

    // PHY command slots
    output [ 1:0] phy_cmd_valid,
    output [ 7:0] phy_cmd_code,
    output [ 1:0] phy_cmd_rank,
    output [ 3:0] phy_cmd_bg,
    output [ 7:0] phy_cmd_ba,
    output [35:0] phy_cmd_row,
    output [11:0] phy_cmd_col,
    output [ 1:0] phy_cmd_ap,
    output [ 1:0] phy_cmd_bl32,
    output [15:0] phy_cmd_ma,
    output [15:0] phy_cmd_op,

    // PHY write and read data
    output         phy_wr_valid,
    output [127:0] phy_wr_data,
    output [ 15:0] phy_wr_mask,
    input          phy_rd_valid,
    input  [127:0] phy_rd_data,

    // PHY init and frequency-change handshakes
    output       phy_init_start,
    input        phy_init_done,
    output       phy_freq_req,
    output [1:0] phy_freq_set,
    input        phy_freq_ack
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared definitions cover every unit.
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire rst_core_n;

  // Static and run-time configuration
  wire [1:0] csr_bank_org;
  wire csr_two_ranks;
  wire [1:0] csr_map;
  wire csr_bl32;
  wire csr_ecc_en;
  wire [4:0] csr_row_bits;
  wire csr_ref_per_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // The ECC region is fixed at 7/8 of the capacity, so the ECC_BASE register has no reader.
  wire [26:0] csr_ecc_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] csr_pd_idle;
  wire [15:0] csr_sr_idle;
  wire csr_freq_start;
  wire [1:0] csr_freq_target;
  wire [15:0] csr_freq_timeout;
  wire [1:0] csr_page_policy;
  wire [15:0] csr_page_timer;
  wire [5:0] csr_wr_hi;
  wire [5:0] csr_wr_lo;
  wire [7:0] csr_rank_group;
  wire [3:0] csr_ref_limit;
  wire csr_ref_en;
  wire [11:0] csr_age_limit;
  wire [ARD_NPORT*ARD_CLASS_W-1:0] csr_qos_class;
  wire [ARD_NPORT*8-1:0] csr_qos_max_rd;
  wire [ARD_NPORT*ARD_DEADLINE_W-1:0] csr_qos_deadline;
  wire [ARD_NPORT*16-1:0] csr_qos_rate;
  wire [ARD_NPORT*8-1:0] csr_qos_depth;
  wire [ARD_TIM_BUS_W-1:0] csr_tim_act;
  wire csr_init_start;
  wire csr_quiesce_req;
  wire csr_ecc_flush;
  wire csr_scrub_en;
  wire [3:0] csr_ecc_drain_after;
  wire csr_scrub_init;
  wire [26:0] csr_scrub_start;
  wire [26:0] csr_scrub_end;
  wire [23:0] csr_scrub_interval;
  wire [5:0] csr_mrw_count;
  wire [31:0] csr_mrw_entry;

  // Inline ECC
  wire ecc_flush_busy;
  wire ecc_dirty;
  wire ecc_wb_drain;
  wire scrub_init_run;
  wire scrub_init_busy;
  wire scrub_init_done;
  wire txq_scrub_wb_drop;
  wire scrub_snoop_valid;
  wire ecc_ird_valid;
  wire [ARD_TAG_W-1:0] ecc_ird_tag;
  wire [ARD_LADDR_W-1:0] ecc_ird_laddr;
  wire ecc_ird_eline;
  wire [ARD_CLASS_W-1:0] ecc_ird_class;
  wire ecc_ird_rsv;
  wire qos_ird_ready;
  wire ecc_iwr_valid;
  wire [ARD_WSRC_W-1:0] ecc_iwr_src;
  wire [ARD_WBL_W-1:0] ecc_iwr_buf;
  wire [ARD_MASK_W-1:0] ecc_iwr_mask;
  wire [ARD_LADDR_W-1:0] ecc_iwr_laddr;
  wire ecc_iwr_eline;
  wire [ARD_CLASS_W-1:0] ecc_iwr_class;
  wire ecc_iwr_rsv;
  wire qos_iwr_ready;
  wire [ARD_LADDR_W-1:0] map_ird_laddr;
  wire map_ird_rank;
  wire [ARD_BANK_W-1:0] map_ird_bank;
  wire [ARD_ROW_W-1:0] map_ird_row;
  wire [ARD_COL_W-1:0] map_ird_col;
  wire [ARD_LADDR_W-1:0] map_iwr_laddr;
  wire map_iwr_rank;
  wire [ARD_BANK_W-1:0] map_iwr_bank;
  wire [ARD_ROW_W-1:0] map_iwr_row;
  wire [ARD_COL_W-1:0] map_iwr_col;
  wire txq_ecc_req_valid;
  wire txq_ecc_req_wr;
  wire [ARD_ECC_REQ_IDX_W-1:0] txq_ecc_req_idx;
  wire [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  wire txq_ecc_req_rt;
  wire [ARD_PORT_W-1:0] txq_ecc_req_port;
  wire ecc_rsp_valid;
  wire ecc_rsp_wr;
  wire [ARD_ECC_REQ_IDX_W-1:0] ecc_rsp_idx;
  wire ecc_rsp_ok;
  wire ecc_rsp_ready;
  wire [ARD_ECC_LINE_W-1:0] ecc_rsp_line;
  wire [ARD_ECC_LINES-1:0] ecc_line_full;
  wire [ARD_WSRC_W-1:0] col_wsrc;
  wire [7:0] col_poison;
  wire [ARD_TAG_W-1:0] col_tag;
  wire [ARD_RQ_N*ARD_TAG_KIND_W-1:0] txq_rq_kind;
  wire [ARD_WQ_N*ARD_WSRC_W-1:0] txq_wq_src;
  wire [ARD_WQ_N*8-1:0] txq_wq_poison;
  wire [ARD_WBL_W-1:0] txq_rmw_wbl;
  wire [ARD_MASK_W-1:0] txq_rmw_mask;
  wire axi_wb_wr_ready;
  wire [4:0] dp_rmw_idx;
  wire dp_wb_wr_valid;
  wire [ARD_WBL_W-1:0] dp_wb_wr_line;
  wire [ARD_BEAT_W-1:0] dp_wb_wr_beat;
  wire [ARD_DATA_W-1:0] dp_wb_wr_data;
  wire [ARD_STRB_W-1:0] dp_wb_wr_strb;
  wire dp_rmw_done_valid;
  wire [4:0] dp_rmw_done_idx;
  wire [7:0] dp_rmw_done_poison;
  wire scrub_wb_stale;
  wire ecc_chk_valid;
  wire [ARD_ECC_CHK_W-1:0] ecc_chk_data;
  wire [ARD_LADDR_W-1:0] ecc_chk_laddr;
  wire [ARD_PORT_W-1:0] ecc_chk_port;
  wire dp_chk_pop;
  wire dp_wchk_valid;
  wire [ARD_BEAT_W-1:0] dp_wchk_beat;
  wire dp_wchk_last;
  wire [1:0] dp_wchk_en;
  wire [15:0] dp_wchk_data;
  wire dp_ecc_wb_rd_en;
  wire [ARD_ECC_WB_W-1:0] dp_ecc_wb_rd_buf;
  wire [ARD_BEAT_W-1:0] dp_ecc_wb_rd_beat;
  wire [ARD_DATA_W-1:0] ecc_wb_rd_data;
  wire dp_fill_valid;
  wire [ARD_ECC_LINE_W-1:0] dp_fill_line;
  wire [ARD_BEAT_W-1:0] dp_fill_beat;
  wire [ARD_DATA_W-1:0] dp_fill_data;
  wire dp_fill_err;
  wire dp_scrub_rd_done;
  wire [7:0] dp_scrub_rd_ce;
  wire [7:0] dp_scrub_rd_ue;
  wire dp_scrub_wb_done;
  wire [1:0] dp_err_valid;
  wire [1:0] dp_err_ue;
  wire [15:0] dp_err_syndrome;
  wire [28:0] dp_err_beat_addr;
  wire [ARD_PORT_W-1:0] dp_err_port;
  wire [1:0] dp_err_src;

  // Sequencer
  wire seq_running;
  wire port_admit;
  wire seq_init_busy;
  wire seq_quiesced;
  wire seq_init_done;
  wire seq_tim_load;
  wire [1:0] seq_tim_sel;
  wire [4:0] seq_mrw_idx;
  wire seq_mrr_valid;
  wire [7:0] seq_mrr_data;
  wire seq_own;
  wire seq_cmd_valid;
  wire [ARD_CMD_W-1:0] seq_cmd_code;
  wire [ARD_RANK_W-1:0] seq_cmd_rank;
  wire [ARD_MA_W-1:0] seq_cmd_ma;
  wire [ARD_OP_W-1:0] seq_cmd_op;
  wire seq_freq_busy;
  wire seq_freq_done;
  wire seq_freq_err;
  wire [1:0] seq_freq_cause;
  wire seq_ref_hold;
  wire seq_ref_restart;
  wire seq_freq_req;
  wire [1:0] seq_freq_set;
  wire phy_freq_ack_q;

  // Port accesses
  wire [ARD_NPORT-1:0] axi_rd_valid;
  wire [ARD_NPORT*ARD_ADDR_W-1:0] axi_rd_addr;
  wire [ARD_NPORT*ARD_RBL_W-1:0] axi_rd_rbl;
  wire [ARD_NPORT-1:0] axi_wr_valid;
  wire [ARD_NPORT*ARD_ADDR_W-1:0] axi_wr_addr;
  wire [ARD_NPORT*ARD_WBL_W-1:0] axi_wr_wbl;
  wire [ARD_NPORT*ARD_MASK_W-1:0] axi_wr_mask;
  wire [ARD_NPORT-1:0] axi_rd_done;
  wire [ARD_DATA_W-1:0] axi_wb_rd_data;
  wire axi_merge_done;
  wire axi_fwd_done;

  // Decoded fields
  wire [ARD_NPORT*ARD_RANK_W-1:0] map_rd_rank;
  wire [ARD_NPORT*ARD_BANK_W-1:0] map_rd_bank;
  wire [ARD_NPORT*ARD_ROW_W-1:0] map_rd_row;
  wire [ARD_NPORT*ARD_COL_W-1:0] map_rd_col;
  wire [ARD_NPORT*ARD_RANK_W-1:0] map_wr_rank;
  wire [ARD_NPORT*ARD_BANK_W-1:0] map_wr_bank;
  wire [ARD_NPORT*ARD_ROW_W-1:0] map_wr_row;
  wire [ARD_NPORT*ARD_COL_W-1:0] map_wr_col;
  wire [ARD_ADDR_W:0] map_data_limit;

  // Insert arbiter
  wire [ARD_NPORT-1:0] qos_rd_ready;
  wire [ARD_NPORT-1:0] qos_wr_ready;
  wire qos_rd_ins_valid;
  wire [ARD_PORT_W-1:0] qos_rd_ins_port;
  wire [ARD_TAG_KIND_W-1:0] qos_rd_ins_kind;
  wire [ARD_WSRC_W-1:0] qos_wr_ins_src;
  wire qos_wr_ins_rmw;
  wire [ARD_CLASS_W-1:0] qos_rd_ins_class;
  wire [ARD_LADDR_W-1:0] qos_rd_ins_laddr;
  wire [ARD_RANK_W-1:0] qos_rd_ins_rank;
  wire [ARD_BANK_W-1:0] qos_rd_ins_bank;
  wire [ARD_ROW_W-1:0] qos_rd_ins_row;
  wire [ARD_COL_W-1:0] qos_rd_ins_col;
  wire [ARD_RBL_W-1:0] qos_rd_ins_rbl;
  wire qos_wr_ins_valid;
  wire [ARD_PORT_W-1:0] qos_wr_ins_port;
  wire [ARD_CLASS_W-1:0] qos_wr_ins_class;
  wire [ARD_LADDR_W-1:0] qos_wr_ins_laddr;
  wire [ARD_RANK_W-1:0] qos_wr_ins_rank;
  wire [ARD_BANK_W-1:0] qos_wr_ins_bank;
  wire [ARD_ROW_W-1:0] qos_wr_ins_row;
  wire [ARD_COL_W-1:0] qos_wr_ins_col;
  wire [ARD_WBL_W-1:0] qos_wr_ins_wbl;
  wire [ARD_MASK_W-1:0] qos_wr_ins_mask;
  wire [ARD_RQ_N*ARD_AGE_W-1:0] qos_rq_age;
  wire [ARD_RQ_N-1:0] qos_rq_due;
  wire [ARD_RQ_N-1:0] qos_rq_aged;
  wire [ARD_WQ_N*ARD_AGE_W-1:0] qos_wq_age;
  wire [ARD_WQ_N-1:0] qos_wq_aged;
  wire qos_wr_hold_busy;
  wire qos_wr_ins_line_held;
  wire qos_init_held;
  wire qos_wr_drain;
  wire sch_wr_drain;

  // Queues
  wire txq_rd_ins_ready;
  wire txq_wr_ins_ready;
  wire txq_wr_ins_held;
  wire txq_wr_ins_wait_valid;
  wire [ARD_WQ_W-1:0] txq_wr_ins_wait_idx;
  wire txq_rd_alloc_valid;
  wire [ARD_RQ_W-1:0] txq_rd_alloc_idx;
  wire [ARD_PORT_W-1:0] txq_rd_alloc_port;
  wire txq_rd_alloc_int;
  wire [ARD_RQ_N-1:0] txq_rq_ecc_wait;
  wire [ARD_RQ_N-1:0] txq_rq_fill_due;
  wire [ARD_RQ_N-1:0] qos_rq_late;
  wire txq_wr_alloc_valid;
  wire [ARD_WQ_W-1:0] txq_wr_alloc_idx;
  wire [ARD_PORT_W-1:0] txq_wr_alloc_port;
  wire [1:0] txq_rd_rel_cnt;
  wire [1:0] txq_wr_rel_cnt;
  wire [ARD_NPORT-1:0] txq_wr_vis;
  wire txq_fwd_valid;
  wire [ARD_WBL_W-1:0] txq_fwd_wbl;
  wire [ARD_RBL_W-1:0] txq_fwd_rbl;
  wire txq_mrg_valid;
  wire [ARD_WBL_W-1:0] txq_mrg_src;
  wire [ARD_WBL_W-1:0] txq_mrg_dst;
  wire [ARD_MASK_W-1:0] txq_mrg_mask;
  wire txq_free_valid;
  wire [ARD_WBL_W-1:0] txq_free_wbl;
  wire txq_rq_empty;
  wire txq_wq_empty;
  wire [ARD_NRANK-1:0] txq_rank_pending;
  wire [ARD_RQ_N-1:0] txq_rq_valid;
  wire [ARD_RQ_N-1:0] txq_rq_ready;
  wire [ARD_RQ_N-1:0] sch_rq_ready;
  wire [ARD_RQ_N-1:0] txq_rq_hit;
  wire [ARD_RQ_N*ARD_RANK_W-1:0] txq_rq_rank;
  wire [ARD_RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  wire [ARD_RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  wire [ARD_RQ_N*ARD_COL_W-1:0] txq_rq_col;
  wire [ARD_RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  wire [ARD_RQ_N*ARD_RBL_W-1:0] txq_rq_rbl;
  wire [ARD_WQ_N-1:0] txq_wq_valid;
  wire [ARD_WQ_N-1:0] txq_wq_ready;
  wire [ARD_WQ_N-1:0] txq_wq_hit;
  wire [ARD_WQ_N*ARD_RANK_W-1:0] txq_wq_rank;
  wire [ARD_WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  wire [ARD_WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  wire [ARD_WQ_N*ARD_COL_W-1:0] txq_wq_col;
  wire [ARD_WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  wire [ARD_WQ_N*ARD_WBL_W-1:0] txq_wq_wbl;
  wire [ARD_WQ_N*ARD_MASK_W-1:0] txq_wq_mask;
  wire [ARD_WQ_N-1:0] txq_wq_lock;
  wire txq_rd_dep_wr;
  wire [ARD_WQ_N-1:0] txq_wq_blocks_rd;
  wire [ARD_WQ_N-1:0] txq_wq_ecc_wait;
  wire [ARD_RQ_N-1:0] txq_rq_dep_valid;
  wire [ARD_RQ_N*ARD_WQ_W-1:0] txq_rq_dep_idx;
  wire [ARD_WQ_N-1:0] txq_wq_pred_valid;
  wire [ARD_WQ_N*ARD_WQ_W-1:0] txq_wq_pred_idx;

  // Picker and row commands
  wire sch_col_valid;
  wire sch_col_wr;
  wire [ARD_RQ_W-1:0] sch_col_idx;
  wire [ARD_RANK_W-1:0] sch_col_rank;
  wire [ARD_BANK_W-1:0] sch_col_bank;
  wire [ARD_ROW_W-1:0] sch_col_row;
  wire [ARD_COL_W-1:0] sch_col_colad;
  wire sch_col_ap;
  /* verilator lint_off UNUSEDSIGNAL */
  // The picker always sends the port kind, which the entry's own kind replaces.
  wire [ARD_TAG_W-1:0] sch_col_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ARD_WBL_W-1:0] sch_col_wbl;
  wire [ARD_MASK_W-1:0] sch_col_mask;
  wire [ARD_NRANK-1:0] sch_row_valid;
  wire [ARD_NRANK*ARD_CMD_W-1:0] sch_row_code;
  wire [ARD_NRANK*ARD_BANK_W-1:0] sch_row_bank;
  wire [ARD_NRANK*ARD_ROW_W-1:0] sch_row_row;
  wire [ARD_NRANK-1:0] sch_row_urgent;
  wire [ARD_RQ_N-1:0] sch_rq_busy;
  wire [ARD_WQ_N-1:0] sch_wq_busy;
  wire [ARD_WQ_N-1:0] sch_wq_due;

  // Bank state and slots
  wire [ARD_NRANK*ARD_NBANK-1:0] bnk_open;
  wire [ARD_NRANK*ARD_NBANK*ARD_ROW_W-1:0] bnk_open_row;
  wire [1:0] bnk_ev_valid;
  wire [2*ARD_CMD_W-1:0] bnk_ev_code;
  wire [2*ARD_RANK_W-1:0] bnk_ev_rank;
  wire [2*ARD_BANK_W-1:0] bnk_ev_bank;
  wire [2*ARD_ROW_W-1:0] bnk_ev_row;
  wire [1:0] bnk_ev_ap;
  wire bnk_col_issue_valid;
  wire bnk_col_issue_wr;
  wire [ARD_RQ_W-1:0] bnk_col_issue_idx;
  wire bnk_col_drop_valid;
  wire bnk_col_drop_wr;
  wire [ARD_RQ_W-1:0] bnk_col_drop_idx;
  wire [1:0] bnk_slot_valid;
  wire [2*ARD_CMD_W-1:0] bnk_slot_code;
  wire [2*ARD_RANK_W-1:0] bnk_slot_rank;
  wire [2*ARD_BANK_W-1:0] bnk_slot_bank;
  wire [2*ARD_ROW_W-1:0] bnk_slot_row;
  wire [2*ARD_COL_W-1:0] bnk_slot_col;
  wire [1:0] bnk_slot_ap;
  wire [2*ARD_TAG_W-1:0] bnk_slot_tag;
  wire bnk_wr_issue_valid;
  wire [ARD_WBL_W-1:0] bnk_wr_issue_wbl;
  wire [ARD_MASK_W-1:0] bnk_wr_issue_mask;
  wire bnk_idle;
  wire bnk_quiet;
  wire [ARD_NRANK*ARD_NBANK-1:0] bnk_rd_soon;
  wire [ARD_NRANK*ARD_NBANK-1:0] bnk_wr_soon;
  wire [ARD_NRANK*ARD_NBANK-1:0] bnk_act_soon;
  wire [ARD_NRANK*ARD_NBANK-1:0] bnk_pre_soon;
  wire [ARD_NRANK*ARD_NBANK-1:0] bnk_rowtmr_soon;
  wire [ARD_NRANK-1:0] bnk_prea_soon;
  wire [ARD_NRANK-1:0] bnk_pbr_soon;
  wire sch_pipe_busy;
  wire sch_row_hit_any;

  // Refresh
  wire [ARD_NRANK-1:0] ref_req;
  wire [ARD_NRANK-1:0] ref_urgent;
  wire ref_pb;
  wire [ARD_NRANK*ARD_BANK_W-1:0] ref_bank;
  wire ref_owed;
  wire ref_interval_near;
  wire [ARD_NRANK-1:0] ref_pwr_valid;
  wire [ARD_NRANK*ARD_CMD_W-1:0] ref_pwr_code;
  wire [ARD_NRANK-1:0] ref_pwr_down;

  // PHY side
  wire phy_rd_beat_valid;
  wire [ARD_DATA_W-1:0] phy_rd_beat_data;
  wire [ARD_TAG_W-1:0] phy_rd_beat_tag;
  wire [ARD_BEAT_W-1:0] phy_rd_beat_idx;
  wire phy_rd_beat_err;
  wire phy_mrr_valid;
  wire [7:0] phy_mrr_data;
  wire phy_fault;
  wire phy_rd_idle;
  wire phy_rd_hold;
  wire seq_drained;
  wire traffic_idle;

  // Data path
  wire dp_wb_rd_en;
  wire [ARD_WBL_W-1:0] dp_wb_rd_line;
  wire [ARD_BEAT_W-1:0] dp_wb_rd_beat;
  wire dp_wbl_free_valid;
  wire [ARD_WBL_W-1:0] dp_wbl_free_line;
  wire dp_wr_valid;
  wire [ARD_DATA_W-1:0] dp_wr_data;
  wire [ARD_STRB_W-1:0] dp_wr_mask;
  wire dp_rb_wr_valid;
  wire [ARD_RBL_W-1:0] dp_rb_wr_line;
  wire [ARD_BEAT_W-1:0] dp_rb_wr_beat;
  wire [ARD_DATA_W-1:0] dp_rb_wr_data;
  wire dp_rb_wr_err;
  // Data cycles are counted from the column commands, so this data-path flag has no reader
  /* verilator lint_off UNUSEDSIGNAL */
  wire dp_rd_cycle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Counter taps
  wire [ARD_NPORT-1:0] axi_rd_waste_valid;
  wire [ARD_NPORT*7-1:0] axi_rd_waste;
  wire [ARD_NPORT-1:0] axi_rlat_valid;
  wire [ARD_NPORT*16-1:0] axi_rlat;

  // Corrected and uncorrectable words per read beat, from the decoder's log events
  wire [1:0] dp_ecc_ce = dp_err_valid & ~dp_err_ue;
  wire [1:0] dp_ecc_ue = dp_err_valid & dp_err_ue;

  // Synchronize reset release
  ard_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_core_n)
  );

  // Registers
  ard_csr u_csr (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .csr_bank_org    (csr_bank_org),
      .csr_two_ranks   (csr_two_ranks),
      .csr_map         (csr_map),
      .csr_bl32        (csr_bl32),
      .csr_ecc_en      (csr_ecc_en),
      .csr_row_bits    (csr_row_bits),
      .csr_ref_per_bank(csr_ref_per_bank),
      .csr_ecc_base    (csr_ecc_base),
      .csr_page_policy (csr_page_policy),
      .csr_page_timer  (csr_page_timer),
      .csr_wr_hi       (csr_wr_hi),
      .csr_wr_lo       (csr_wr_lo),
      .csr_rank_group  (csr_rank_group),
      .csr_ref_limit   (csr_ref_limit),
      .csr_ref_en      (csr_ref_en),
      .csr_pd_idle     (csr_pd_idle),
      .csr_sr_idle     (csr_sr_idle),
      .csr_age_limit   (csr_age_limit),
      .csr_qos_class   (csr_qos_class),
      .csr_qos_max_rd  (csr_qos_max_rd),
      .csr_qos_deadline(csr_qos_deadline),
      .csr_qos_rate    (csr_qos_rate),
      .csr_qos_depth   (csr_qos_depth),
      .csr_tim_act     (csr_tim_act),
      .csr_init_start  (csr_init_start),
      .csr_quiesce_req (csr_quiesce_req),
      .csr_freq_start  (csr_freq_start),
      .csr_freq_target (csr_freq_target),
      .csr_freq_timeout(csr_freq_timeout),
      .csr_mrw_count   (csr_mrw_count),
      .csr_mrw_entry   (csr_mrw_entry),
      .csr_scrub_en      (csr_scrub_en),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .csr_scrub_init    (csr_scrub_init),
      .csr_scrub_start   (csr_scrub_start),
      .csr_scrub_end     (csr_scrub_end),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_ecc_flush     (csr_ecc_flush),
      .scrub_init_busy   (scrub_init_busy),
      .scrub_init_done   (scrub_init_done),
      .ecc_flush_busy    (ecc_flush_busy),
      .dp_err_valid      (dp_err_valid),
      .dp_err_ue         (dp_err_ue),
      .dp_err_syndrome   (dp_err_syndrome),
      .dp_err_beat_addr  (dp_err_beat_addr),
      .dp_err_port       (dp_err_port),
      .dp_err_src        (dp_err_src),
      .seq_running     (seq_running),
      .seq_init_busy   (seq_init_busy),
      .seq_quiesced    (seq_quiesced),
      .seq_tim_load    (seq_tim_load),
      .seq_tim_sel     (seq_tim_sel),
      .seq_mrw_idx     (seq_mrw_idx),
      .seq_mrr_valid   (seq_mrr_valid),
      .seq_mrr_data    (seq_mrr_data),
      .seq_init_done   (seq_init_done),
      .seq_freq_busy   (seq_freq_busy),
      .seq_freq_done   (seq_freq_done),
      .seq_freq_err    (seq_freq_err),
      .seq_freq_cause  (seq_freq_cause),
      .phy_fault       (phy_fault),
      .txq_rq_empty    (txq_rq_empty),
      .txq_wq_empty    (txq_wq_empty),
      .traffic_idle    (traffic_idle),
      .sch_row_hit_any (sch_row_hit_any),
      .phy_cmd_valid   (phy_cmd_valid),
      .phy_cmd_code    (phy_cmd_code),
      .phy_cmd_rank    (phy_cmd_rank),
      .phy_cmd_bl32    (phy_cmd_bl32),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_mask     (phy_wr_mask),
      .axi_rd_waste_valid(axi_rd_waste_valid),
      .axi_rd_waste    (axi_rd_waste),
      .axi_rlat_valid  (axi_rlat_valid),
      .axi_rlat        (axi_rlat),
      .dp_ecc_ce       (dp_ecc_ce),
      .dp_ecc_ue       (dp_ecc_ue)
  );

  // Quiesce waits for the command pipeline and for read data in flight
  assign seq_drained = bnk_idle && phy_rd_idle;

  // A static write that clears ECC_EN also waits for inserts, ECC requests and dirty check bytes
  assign traffic_idle = seq_drained && txq_rq_empty && txq_wq_empty && !qos_rd_ins_valid &&
      !qos_wr_ins_valid && !ecc_ird_valid && !ecc_iwr_valid && !ecc_dirty;

  // Offer no read to the scheduler while the read path recovers from a PHY fault
  assign sch_rq_ready = txq_rq_ready & {ARD_RQ_N{!phy_rd_hold}};

  // Initialization, quiesce and frequency switch
  ard_seq u_seq (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .csr_init_start  (csr_init_start),
      .csr_quiesce_req (csr_quiesce_req),
      .csr_mrw_count   (csr_mrw_count),
      .csr_mrw_entry   (csr_mrw_entry),
      .csr_tim_act     (csr_tim_act),
      .csr_two_ranks   (csr_two_ranks),
      .csr_freq_start  (csr_freq_start),
      .csr_freq_target (csr_freq_target),
      .csr_freq_timeout(csr_freq_timeout),
      .phy_freq_ack    (phy_freq_ack_q),
      .bnk_quiet       (bnk_quiet),
      .ref_owed        (ref_owed),
      .ref_interval_near(ref_interval_near),
      .seq_freq_busy   (seq_freq_busy),
      .seq_freq_done   (seq_freq_done),
      .seq_freq_err    (seq_freq_err),
      .seq_freq_cause  (seq_freq_cause),
      .seq_ref_hold    (seq_ref_hold),
      .seq_ref_restart (seq_ref_restart),
      .phy_init_done  (phy_init_done),
      .phy_mrr_valid  (phy_mrr_valid),
      .phy_mrr_data   (phy_mrr_data),
      .txq_rq_empty   (txq_rq_empty),
      .txq_wq_empty   (txq_wq_empty),
      .bnk_idle       (seq_drained),
      .seq_running    (seq_running),
      .seq_init_busy  (seq_init_busy),
      .seq_quiesced   (seq_quiesced),
      .seq_init_done  (seq_init_done),
      .seq_tim_load   (seq_tim_load),
      .seq_tim_sel    (seq_tim_sel),
      .seq_mrw_idx    (seq_mrw_idx),
      .seq_mrr_valid  (seq_mrr_valid),
      .seq_mrr_data   (seq_mrr_data),
      .phy_init_start (phy_init_start),
      .seq_freq_req   (seq_freq_req),
      .seq_freq_set   (seq_freq_set),
      .seq_own        (seq_own),
      .seq_cmd_valid  (seq_cmd_valid),
      .seq_cmd_code   (seq_cmd_code),
      .seq_cmd_rank   (seq_cmd_rank),
      .seq_cmd_ma     (seq_cmd_ma),
      .seq_cmd_op     (seq_cmd_op)
  );

  // Hold port accesses unsplit while memory initialization runs
  assign port_admit = seq_running && !scrub_init_busy;

  // AXI ports, write buffer and return buffer
  ard_axi u_axi (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .s_awvalid        (s_awvalid),
      .s_awready        (s_awready),
      .s_awid           (s_awid),
      .s_awaddr         (s_awaddr),
      .s_awlen          (s_awlen),
      .s_awsize         (s_awsize),
      .s_awburst        (s_awburst),
      .s_wvalid         (s_wvalid),
      .s_wready         (s_wready),
      .s_wdata          (s_wdata),
      .s_wstrb          (s_wstrb),
      .s_wlast          (s_wlast),
      .s_bvalid         (s_bvalid),
      .s_bready         (s_bready),
      .s_bid            (s_bid),
      .s_bresp          (s_bresp),
      .s_arvalid        (s_arvalid),
      .s_arready        (s_arready),
      .s_arid           (s_arid),
      .s_araddr         (s_araddr),
      .s_arlen          (s_arlen),
      .s_arsize         (s_arsize),
      .s_arburst        (s_arburst),
      .s_rvalid         (s_rvalid),
      .s_rready         (s_rready),
      .s_rid            (s_rid),
      .s_rdata          (s_rdata),
      .s_rresp          (s_rresp),
      .s_rlast          (s_rlast),
      .seq_running      (port_admit),
      .map_data_limit   (map_data_limit),
      .csr_bl32         (csr_bl32),
      .qos_rd_ready     (qos_rd_ready),
      .qos_wr_ready     (qos_wr_ready),
      .txq_wr_vis       (txq_wr_vis),
      .txq_fwd_valid    (txq_fwd_valid),
      .txq_fwd_wbl      (txq_fwd_wbl),
      .txq_fwd_rbl      (txq_fwd_rbl),
      .txq_mrg_valid    (txq_mrg_valid),
      .txq_mrg_src      (txq_mrg_src),
      .txq_mrg_dst      (txq_mrg_dst),
      .txq_mrg_mask     (txq_mrg_mask),
      .txq_free_valid   (txq_free_valid),
      .txq_free_wbl     (txq_free_wbl),
      .dp_wb_rd_en      (dp_wb_rd_en),
      .dp_wb_rd_line    (dp_wb_rd_line),
      .dp_wb_rd_beat    (dp_wb_rd_beat),
      .dp_wbl_free_valid(dp_wbl_free_valid),
      .dp_wbl_free_line (dp_wbl_free_line),
      .dp_rb_wr_valid   (dp_rb_wr_valid),
      .dp_rb_wr_line    (dp_rb_wr_line),
      .dp_rb_wr_beat    (dp_rb_wr_beat),
      .dp_rb_wr_data    (dp_rb_wr_data),
      .dp_rb_wr_err     (dp_rb_wr_err),
      .dp_wb_wr_valid   (dp_wb_wr_valid),
      .dp_wb_wr_line    (dp_wb_wr_line),
      .dp_wb_wr_beat    (dp_wb_wr_beat),
      .dp_wb_wr_data    (dp_wb_wr_data),
      .dp_wb_wr_strb    (dp_wb_wr_strb),
      .axi_rd_valid     (axi_rd_valid),
      .axi_rd_addr      (axi_rd_addr),
      .axi_rd_rbl       (axi_rd_rbl),
      .axi_wr_valid     (axi_wr_valid),
      .axi_wr_addr      (axi_wr_addr),
      .axi_wr_wbl       (axi_wr_wbl),
      .axi_wr_mask      (axi_wr_mask),
      .axi_rd_done      (axi_rd_done),
      .axi_wb_rd_data   (axi_wb_rd_data),
      .axi_merge_done   (axi_merge_done),
      .axi_fwd_done     (axi_fwd_done),
      .axi_rd_waste_valid(axi_rd_waste_valid),
      .axi_rd_waste     (axi_rd_waste),
      .axi_rlat_valid   (axi_rlat_valid),
      .axi_rlat         (axi_rlat)
  );

  // Address decode
  ard_map u_map (
      .clk           (clk),
      .rst_n         (rst_core_n),
      .csr_bank_org  (csr_bank_org),
      .csr_two_ranks (csr_two_ranks),
      .csr_map       (csr_map),
      .csr_bl32      (csr_bl32),
      .csr_row_bits  (csr_row_bits),
      .csr_ecc_en    (csr_ecc_en),
      .axi_rd_addr   (axi_rd_addr),
      .axi_wr_addr   (axi_wr_addr),
      .map_rd_rank   (map_rd_rank),
      .map_rd_bank   (map_rd_bank),
      .map_rd_row    (map_rd_row),
      .map_rd_col    (map_rd_col),
      .map_wr_rank   (map_wr_rank),
      .map_wr_bank   (map_wr_bank),
      .map_wr_row    (map_wr_row),
      .map_wr_col    (map_wr_col),
      .ecc_ird_laddr (ecc_ird_laddr),
      .ecc_iwr_laddr (ecc_iwr_laddr),
      .ecc_ird_eline (ecc_ird_eline),
      .ecc_iwr_eline (ecc_iwr_eline),
      .map_ird_laddr (map_ird_laddr),
      .map_ird_rank  (map_ird_rank),
      .map_ird_bank  (map_ird_bank),
      .map_ird_row   (map_ird_row),
      .map_ird_col   (map_ird_col),
      .map_iwr_laddr (map_iwr_laddr),
      .map_iwr_rank  (map_iwr_rank),
      .map_iwr_bank  (map_iwr_bank),
      .map_iwr_row   (map_iwr_row),
      .map_iwr_col   (map_iwr_col),
      .map_data_limit(map_data_limit)
  );

  // Classes, regulators and insert arbiter
  ard_qos u_qos (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .seq_running        (seq_running),
      .csr_ecc_en         (csr_ecc_en),
      .ecc_ird_valid      (ecc_ird_valid),
      .ecc_ird_tag        (ecc_ird_tag),
      .ecc_ird_class      (ecc_ird_class),
      .ecc_ird_rsv        (ecc_ird_rsv),
      .map_ird_laddr      (map_ird_laddr),
      .map_ird_rank       (map_ird_rank),
      .map_ird_bank       (map_ird_bank),
      .map_ird_row        (map_ird_row),
      .map_ird_col        (map_ird_col),
      .ecc_iwr_valid      (ecc_iwr_valid),
      .ecc_iwr_src        (ecc_iwr_src),
      .ecc_iwr_buf        (ecc_iwr_buf),
      .ecc_iwr_mask       (ecc_iwr_mask),
      .ecc_iwr_class      (ecc_iwr_class),
      .ecc_iwr_rsv        (ecc_iwr_rsv),
      .map_iwr_laddr      (map_iwr_laddr),
      .map_iwr_rank       (map_iwr_rank),
      .map_iwr_bank       (map_iwr_bank),
      .map_iwr_row        (map_iwr_row),
      .map_iwr_col        (map_iwr_col),
      .txq_rd_alloc_int   (txq_rd_alloc_int),
      .txq_rq_ecc_wait    (txq_rq_ecc_wait),
      .txq_rq_fill_due    (txq_rq_fill_due),
      .qos_rq_late        (qos_rq_late),
      .qos_ird_ready      (qos_ird_ready),
      .qos_iwr_ready      (qos_iwr_ready),
      .qos_rd_ins_kind    (qos_rd_ins_kind),
      .qos_wr_ins_src     (qos_wr_ins_src),
      .qos_wr_ins_rmw     (qos_wr_ins_rmw),
      .axi_rd_valid       (axi_rd_valid),
      .axi_rd_addr        (axi_rd_addr),
      .axi_rd_rbl         (axi_rd_rbl),
      .axi_wr_valid       (axi_wr_valid),
      .axi_wr_addr        (axi_wr_addr),
      .axi_wr_wbl         (axi_wr_wbl),
      .axi_wr_mask        (axi_wr_mask),
      .axi_rd_done        (axi_rd_done),
      .map_rd_rank        (map_rd_rank),
      .map_rd_bank        (map_rd_bank),
      .map_rd_row         (map_rd_row),
      .map_rd_col         (map_rd_col),
      .map_wr_rank        (map_wr_rank),
      .map_wr_bank        (map_wr_bank),
      .map_wr_row         (map_wr_row),
      .map_wr_col         (map_wr_col),
      .csr_qos_class      (csr_qos_class),
      .csr_qos_max_rd     (csr_qos_max_rd),
      .csr_qos_deadline   (csr_qos_deadline),
      .csr_qos_rate       (csr_qos_rate),
      .csr_qos_depth      (csr_qos_depth),
      .csr_age_limit      (csr_age_limit),
      .txq_rd_ins_ready   (txq_rd_ins_ready),
      .txq_wr_ins_ready   (txq_wr_ins_ready),
      .txq_wr_ins_held    (txq_wr_ins_held),
      .txq_wr_ins_wait_valid(txq_wr_ins_wait_valid),
      .txq_wr_ins_wait_idx(txq_wr_ins_wait_idx),
      .txq_wq_ready       (txq_wq_ready),
      .txq_rd_alloc_valid (txq_rd_alloc_valid),
      .txq_rd_alloc_idx   (txq_rd_alloc_idx),
      .txq_rd_alloc_port  (txq_rd_alloc_port),
      .txq_wr_alloc_valid (txq_wr_alloc_valid),
      .txq_wr_alloc_idx   (txq_wr_alloc_idx),
      .txq_wr_alloc_port  (txq_wr_alloc_port),
      .txq_rd_rel_cnt     (txq_rd_rel_cnt),
      .txq_fwd_valid      (txq_fwd_valid),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .txq_wr_rel_cnt     (txq_wr_rel_cnt),
      .qos_rd_ready       (qos_rd_ready),
      .qos_wr_ready       (qos_wr_ready),
      .qos_rd_ins_valid   (qos_rd_ins_valid),
      .qos_rd_ins_port    (qos_rd_ins_port),
      .qos_rd_ins_class   (qos_rd_ins_class),
      .qos_rd_ins_laddr   (qos_rd_ins_laddr),
      .qos_rd_ins_rank    (qos_rd_ins_rank),
      .qos_rd_ins_bank    (qos_rd_ins_bank),
      .qos_rd_ins_row     (qos_rd_ins_row),
      .qos_rd_ins_col     (qos_rd_ins_col),
      .qos_rd_ins_rbl     (qos_rd_ins_rbl),
      .qos_wr_ins_valid   (qos_wr_ins_valid),
      .qos_wr_ins_port    (qos_wr_ins_port),
      .qos_wr_ins_class   (qos_wr_ins_class),
      .qos_wr_ins_laddr   (qos_wr_ins_laddr),
      .qos_wr_ins_rank    (qos_wr_ins_rank),
      .qos_wr_ins_bank    (qos_wr_ins_bank),
      .qos_wr_ins_row     (qos_wr_ins_row),
      .qos_wr_ins_col     (qos_wr_ins_col),
      .qos_wr_ins_wbl     (qos_wr_ins_wbl),
      .qos_wr_ins_mask    (qos_wr_ins_mask),
      .qos_rq_age         (qos_rq_age),
      .qos_rq_due         (qos_rq_due),
      .qos_rq_aged        (qos_rq_aged),
      .qos_wq_age         (qos_wq_age),
      .qos_wq_aged        (qos_wq_aged),
      .qos_wr_hold_busy   (qos_wr_hold_busy),
      .qos_wr_ins_line_held(qos_wr_ins_line_held),
      .qos_init_held      (qos_init_held),
      .qos_wr_drain       (qos_wr_drain)
  );

  // Read and write queues
  ard_txq u_txq (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .csr_ecc_en         (csr_ecc_en),
      .qos_rd_ins_kind    (qos_rd_ins_kind),
      .qos_wr_ins_src     (qos_wr_ins_src),
      .qos_wr_ins_rmw     (qos_wr_ins_rmw),
      .ecc_rsp_valid      (ecc_rsp_valid),
      .ecc_rsp_wr         (ecc_rsp_wr),
      .ecc_rsp_idx        (ecc_rsp_idx),
      .ecc_rsp_ok         (ecc_rsp_ok),
      .ecc_rsp_ready      (ecc_rsp_ready),
      .ecc_rsp_line       (ecc_rsp_line),
      .ecc_line_full      (ecc_line_full),
      .dp_rmw_idx         (dp_rmw_idx),
      .dp_rmw_done_valid  (dp_rmw_done_valid),
      .dp_rmw_done_idx    (dp_rmw_done_idx),
      .dp_rmw_done_poison (dp_rmw_done_poison),
      .txq_rmw_wbl        (txq_rmw_wbl),
      .txq_rmw_mask       (txq_rmw_mask),
      .txq_rd_alloc_int   (txq_rd_alloc_int),
      .txq_rq_ecc_wait    (txq_rq_ecc_wait),
      .txq_rq_fill_due    (txq_rq_fill_due),
      .qos_rq_late        (qos_rq_late),
      .txq_ecc_req_valid  (txq_ecc_req_valid),
      .txq_ecc_req_wr     (txq_ecc_req_wr),
      .txq_ecc_req_idx    (txq_ecc_req_idx),
      .txq_ecc_req_laddr  (txq_ecc_req_laddr),
      .txq_ecc_req_rt     (txq_ecc_req_rt),
      .txq_ecc_req_port   (txq_ecc_req_port),
      .txq_rq_kind        (txq_rq_kind),
      .txq_wq_src         (txq_wq_src),
      .txq_wq_poison      (txq_wq_poison),
      .qos_rd_ins_valid   (qos_rd_ins_valid),
      .qos_rd_ins_port    (qos_rd_ins_port),
      .qos_rd_ins_class   (qos_rd_ins_class),
      .qos_rd_ins_laddr   (qos_rd_ins_laddr),
      .qos_rd_ins_rank    (qos_rd_ins_rank),
      .qos_rd_ins_bank    (qos_rd_ins_bank),
      .qos_rd_ins_row     (qos_rd_ins_row),
      .qos_rd_ins_col     (qos_rd_ins_col),
      .qos_rd_ins_rbl     (qos_rd_ins_rbl),
      .qos_wr_ins_valid   (qos_wr_ins_valid),
      .qos_wr_ins_port    (qos_wr_ins_port),
      .qos_wr_ins_class   (qos_wr_ins_class),
      .qos_wr_ins_laddr   (qos_wr_ins_laddr),
      .qos_wr_ins_rank    (qos_wr_ins_rank),
      .qos_wr_ins_bank    (qos_wr_ins_bank),
      .qos_wr_ins_row     (qos_wr_ins_row),
      .qos_wr_ins_col     (qos_wr_ins_col),
      .qos_wr_ins_wbl     (qos_wr_ins_wbl),
      .qos_wr_ins_mask    (qos_wr_ins_mask),
      .csr_bl32           (csr_bl32),
      .bnk_open           (bnk_open),
      .bnk_open_row       (bnk_open_row),
      .bnk_ev_valid       (bnk_ev_valid),
      .bnk_ev_code        (bnk_ev_code),
      .bnk_ev_rank        (bnk_ev_rank),
      .bnk_ev_bank        (bnk_ev_bank),
      .bnk_ev_row         (bnk_ev_row),
      .bnk_ev_ap          (bnk_ev_ap),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_col_drop_valid (bnk_col_drop_valid),
      .bnk_col_drop_wr    (bnk_col_drop_wr),
      .bnk_col_drop_idx   (bnk_col_drop_idx),
      .sch_rq_busy        (sch_rq_busy),
      .sch_wq_busy        (sch_wq_busy),
      .sch_wq_due         (sch_wq_due),
      .axi_merge_done     (axi_merge_done),
      .axi_fwd_done       (axi_fwd_done),
      .qos_wr_hold_busy   (qos_wr_hold_busy),
      .qos_wr_ins_line_held(qos_wr_ins_line_held),
      .txq_rd_ins_ready   (txq_rd_ins_ready),
      .txq_wr_ins_ready   (txq_wr_ins_ready),
      .txq_wr_ins_held    (txq_wr_ins_held),
      .txq_wr_ins_wait_valid(txq_wr_ins_wait_valid),
      .txq_wr_ins_wait_idx(txq_wr_ins_wait_idx),
      .txq_rd_alloc_valid (txq_rd_alloc_valid),
      .txq_rd_alloc_idx   (txq_rd_alloc_idx),
      .txq_rd_alloc_port  (txq_rd_alloc_port),
      .txq_wr_alloc_valid (txq_wr_alloc_valid),
      .txq_wr_alloc_idx   (txq_wr_alloc_idx),
      .txq_wr_alloc_port  (txq_wr_alloc_port),
      .txq_rd_rel_cnt     (txq_rd_rel_cnt),
      .txq_wr_rel_cnt     (txq_wr_rel_cnt),
      .txq_wr_vis         (txq_wr_vis),
      .txq_fwd_valid      (txq_fwd_valid),
      .txq_fwd_wbl        (txq_fwd_wbl),
      .txq_fwd_rbl        (txq_fwd_rbl),
      .txq_mrg_valid      (txq_mrg_valid),
      .txq_mrg_src        (txq_mrg_src),
      .txq_mrg_dst        (txq_mrg_dst),
      .txq_mrg_mask       (txq_mrg_mask),
      .txq_free_valid     (txq_free_valid),
      .txq_free_wbl       (txq_free_wbl),
      .txq_rq_empty       (txq_rq_empty),
      .txq_wq_empty       (txq_wq_empty),
      .txq_rank_pending   (txq_rank_pending),
      .txq_rq_valid       (txq_rq_valid),
      .txq_rq_ready       (txq_rq_ready),
      .txq_rq_hit         (txq_rq_hit),
      .txq_rq_rank        (txq_rq_rank),
      .txq_rq_bank        (txq_rq_bank),
      .txq_rq_row         (txq_rq_row),
      .txq_rq_col         (txq_rq_col),
      .txq_rq_class       (txq_rq_class),
      .txq_rq_rbl         (txq_rq_rbl),
      .txq_wq_valid       (txq_wq_valid),
      .txq_wq_ready       (txq_wq_ready),
      .txq_wq_hit         (txq_wq_hit),
      .txq_wq_rank        (txq_wq_rank),
      .txq_wq_bank        (txq_wq_bank),
      .txq_wq_row         (txq_wq_row),
      .txq_wq_col         (txq_wq_col),
      .txq_wq_class       (txq_wq_class),
      .txq_wq_wbl         (txq_wq_wbl),
      .txq_wq_mask        (txq_wq_mask),
      .txq_wq_lock        (txq_wq_lock),
      .txq_wq_ecc_wait    (txq_wq_ecc_wait),
      .txq_rd_dep_wr      (txq_rd_dep_wr),
      .txq_wq_blocks_rd   (txq_wq_blocks_rd),
      .txq_rq_dep_valid   (txq_rq_dep_valid),
      .txq_rq_dep_idx     (txq_rq_dep_idx),
      .txq_wq_pred_valid  (txq_wq_pred_valid),
      .txq_wq_pred_idx    (txq_wq_pred_idx)
  );

  // Column picker and rank sub-controllers
  ard_sch u_sch (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .seq_running        (seq_running),
      .csr_page_policy    (csr_page_policy),
      .csr_page_timer     (csr_page_timer),
      .csr_wr_hi          (csr_wr_hi),
      .csr_wr_lo          (csr_wr_lo),
      .csr_rank_group     (csr_rank_group),
      .csr_bank_org       (csr_bank_org),
      .csr_two_ranks      (csr_two_ranks),
      .csr_bl32           (csr_bl32),
      .txq_rq_valid       (txq_rq_valid),
      .txq_rq_ready       (sch_rq_ready),
      .txq_rq_hit         (txq_rq_hit),
      .txq_rq_rank        (txq_rq_rank),
      .txq_rq_bank        (txq_rq_bank),
      .txq_rq_row         (txq_rq_row),
      .txq_rq_col         (txq_rq_col),
      .txq_rq_class       (txq_rq_class),
      .txq_rq_rbl         (txq_rq_rbl),
      .txq_wq_valid       (txq_wq_valid),
      .txq_wq_ready       (txq_wq_ready),
      .txq_wq_hit         (txq_wq_hit),
      .txq_wq_rank        (txq_wq_rank),
      .txq_wq_bank        (txq_wq_bank),
      .txq_wq_row         (txq_wq_row),
      .txq_wq_col         (txq_wq_col),
      .txq_wq_class       (txq_wq_class),
      .txq_wq_wbl         (txq_wq_wbl),
      .txq_wq_mask        (txq_wq_mask),
      .txq_wq_src         (txq_wq_src),
      .txq_rd_dep_wr      (txq_rd_dep_wr),
      .txq_wq_blocks_rd   (txq_wq_blocks_rd),
      .txq_wq_ecc_wait    (txq_wq_ecc_wait),
      .txq_rq_dep_valid   (txq_rq_dep_valid),
      .txq_rq_dep_idx     (txq_rq_dep_idx),
      .txq_wq_pred_valid  (txq_wq_pred_valid),
      .txq_wq_pred_idx    (txq_wq_pred_idx),
      .qos_rq_age         (qos_rq_age),
      .qos_rq_due         (qos_rq_due),
      .qos_rq_late        (qos_rq_late),
      .qos_rq_aged        (qos_rq_aged),
      .qos_wq_age         (qos_wq_age),
      .qos_wq_aged        (qos_wq_aged),
      .bnk_open           (bnk_open),
      .bnk_open_row       (bnk_open_row),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_col_drop_valid (bnk_col_drop_valid),
      .bnk_col_drop_wr    (bnk_col_drop_wr),
      .bnk_col_drop_idx   (bnk_col_drop_idx),
      .bnk_ev_valid       (bnk_ev_valid),
      .bnk_ev_code        (bnk_ev_code),
      .bnk_ev_rank        (bnk_ev_rank),
      .bnk_ev_bank        (bnk_ev_bank),
      .bnk_rd_soon        (bnk_rd_soon),
      .bnk_wr_soon        (bnk_wr_soon),
      .bnk_act_soon       (bnk_act_soon),
      .bnk_pre_soon       (bnk_pre_soon),
      .bnk_rowtmr_soon    (bnk_rowtmr_soon),
      .bnk_prea_soon      (bnk_prea_soon),
      .bnk_pbr_soon       (bnk_pbr_soon),
      .ref_req            (ref_req),
      .ref_urgent         (ref_urgent),
      .ref_pb             (ref_pb),
      .ref_bank           (ref_bank),
      .ref_pwr_valid      (ref_pwr_valid),
      .ref_pwr_code       (ref_pwr_code),
      .ref_pwr_down       (ref_pwr_down),
      .txq_rank_pending   (txq_rank_pending),
      .sch_col_valid      (sch_col_valid),
      .sch_col_wr         (sch_col_wr),
      .sch_col_idx        (sch_col_idx),
      .sch_col_rank       (sch_col_rank),
      .sch_col_bank       (sch_col_bank),
      .sch_col_row        (sch_col_row),
      .sch_col_colad      (sch_col_colad),
      .sch_col_ap         (sch_col_ap),
      .sch_col_tag        (sch_col_tag),
      .sch_col_wbl        (sch_col_wbl),
      .sch_col_mask       (sch_col_mask),
      .sch_row_valid      (sch_row_valid),
      .sch_row_code       (sch_row_code),
      .sch_row_bank       (sch_row_bank),
      .sch_row_row        (sch_row_row),
      .sch_row_urgent     (sch_row_urgent),
      .sch_rq_busy        (sch_rq_busy),
      .sch_wq_busy        (sch_wq_busy),
      .sch_wq_due         (sch_wq_due),
      .sch_pipe_busy      (sch_pipe_busy),
      .sch_row_hit_any    (sch_row_hit_any),
      .ecc_wb_drain       (sch_wr_drain)
  );

  // Drain writes for a waiting ECC write-back or a write held at insert
  assign sch_wr_drain = ecc_wb_drain || qos_wr_drain;

  // Bank state, timers and slot fill
  ard_bnk u_bnk (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .seq_own            (seq_own),
      .seq_cmd_valid      (seq_cmd_valid),
      .seq_cmd_code       (seq_cmd_code),
      .seq_cmd_rank       (seq_cmd_rank),
      .csr_tim_act        (csr_tim_act),
      .csr_bank_org       (csr_bank_org),
      .csr_bl32           (csr_bl32),
      .csr_ref_per_bank   (csr_ref_per_bank),
      .txq_wq_lock        (txq_wq_lock),
      .sch_col_valid      (sch_col_valid),
      .sch_col_wr         (sch_col_wr),
      .sch_col_idx        (sch_col_idx),
      .sch_col_rank       (sch_col_rank),
      .sch_col_bank       (sch_col_bank),
      .sch_col_row        (sch_col_row),
      .sch_col_colad      (sch_col_colad),
      .sch_col_ap         (sch_col_ap),
      .sch_col_tag        (col_tag),
      .sch_col_wbl        (sch_col_wbl),
      .sch_col_mask       (sch_col_mask),
      .sch_row_valid      (sch_row_valid),
      .sch_row_code       (sch_row_code),
      .sch_row_bank       (sch_row_bank),
      .sch_row_row        (sch_row_row),
      .sch_row_urgent     (sch_row_urgent),
      .sch_pipe_busy      (sch_pipe_busy),
      .bnk_slot_valid     (bnk_slot_valid),
      .bnk_slot_code      (bnk_slot_code),
      .bnk_slot_rank      (bnk_slot_rank),
      .bnk_slot_bank      (bnk_slot_bank),
      .bnk_slot_row       (bnk_slot_row),
      .bnk_slot_col       (bnk_slot_col),
      .bnk_slot_ap        (bnk_slot_ap),
      .bnk_slot_tag       (bnk_slot_tag),
      .bnk_wr_issue_valid (bnk_wr_issue_valid),
      .bnk_wr_issue_wbl   (bnk_wr_issue_wbl),
      .bnk_wr_issue_mask  (bnk_wr_issue_mask),
      .bnk_ev_valid       (bnk_ev_valid),
      .bnk_ev_code        (bnk_ev_code),
      .bnk_ev_rank        (bnk_ev_rank),
      .bnk_ev_bank        (bnk_ev_bank),
      .bnk_ev_row         (bnk_ev_row),
      .bnk_ev_ap          (bnk_ev_ap),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_col_drop_valid (bnk_col_drop_valid),
      .bnk_col_drop_wr    (bnk_col_drop_wr),
      .bnk_col_drop_idx   (bnk_col_drop_idx),
      .bnk_open           (bnk_open),
      .bnk_open_row       (bnk_open_row),
      .bnk_idle           (bnk_idle),
      .bnk_quiet          (bnk_quiet),
      .bnk_rd_soon        (bnk_rd_soon),
      .bnk_wr_soon        (bnk_wr_soon),
      .bnk_act_soon       (bnk_act_soon),
      .bnk_pre_soon       (bnk_pre_soon),
      .bnk_rowtmr_soon    (bnk_rowtmr_soon),
      .bnk_prea_soon      (bnk_prea_soon),
      .bnk_pbr_soon       (bnk_pbr_soon)
  );

  // Refresh scheduling
  ard_ref u_ref (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .seq_running     (seq_running),
      .seq_ref_hold    (seq_ref_hold),
      .seq_ref_restart (seq_ref_restart),
      .csr_tim_act     (csr_tim_act),
      .csr_ref_en      (csr_ref_en),
      .csr_ref_limit   (csr_ref_limit),
      .csr_ref_per_bank(csr_ref_per_bank),
      .csr_two_ranks   (csr_two_ranks),
      .csr_bank_org    (csr_bank_org),
      .csr_pd_idle     (csr_pd_idle),
      .csr_sr_idle     (csr_sr_idle),
      .bnk_ev_valid    (bnk_ev_valid),
      .bnk_ev_code     (bnk_ev_code),
      .bnk_ev_rank     (bnk_ev_rank),
      .bnk_ev_bank     (bnk_ev_bank),
      .txq_rank_pending(txq_rank_pending),
      .ref_req         (ref_req),
      .ref_urgent      (ref_urgent),
      .ref_pb          (ref_pb),
      .ref_bank        (ref_bank),
      .ref_owed        (ref_owed),
      .ref_interval_near(ref_interval_near),
      .ref_pwr_valid   (ref_pwr_valid),
      .ref_pwr_code    (ref_pwr_code),
      .ref_pwr_down    (ref_pwr_down)
  );

  // Slot packing and read alignment
  ard_phy u_phy (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .csr_tim_act      (csr_tim_act),
      .csr_bank_org     (csr_bank_org),
      .csr_bl32         (csr_bl32),
      .seq_own          (seq_own),
      .seq_cmd_valid    (seq_cmd_valid),
      .seq_cmd_code     (seq_cmd_code),
      .seq_cmd_rank     (seq_cmd_rank),
      .seq_cmd_ma       (seq_cmd_ma),
      .seq_cmd_op       (seq_cmd_op),
      .bnk_slot_valid   (bnk_slot_valid),
      .bnk_slot_code    (bnk_slot_code),
      .bnk_slot_rank    (bnk_slot_rank),
      .bnk_slot_bank    (bnk_slot_bank),
      .bnk_slot_row     (bnk_slot_row),
      .bnk_slot_col     (bnk_slot_col),
      .bnk_slot_ap      (bnk_slot_ap),
      .bnk_slot_tag     (bnk_slot_tag),
      .dp_wr_valid      (dp_wr_valid),
      .dp_wr_data       (dp_wr_data),
      .dp_wr_mask       (dp_wr_mask),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd_code     (phy_cmd_code),
      .phy_cmd_rank     (phy_cmd_rank),
      .phy_cmd_bg       (phy_cmd_bg),
      .phy_cmd_ba       (phy_cmd_ba),
      .phy_cmd_row      (phy_cmd_row),
      .phy_cmd_col      (phy_cmd_col),
      .phy_cmd_ap       (phy_cmd_ap),
      .phy_cmd_bl32     (phy_cmd_bl32),
      .phy_cmd_ma       (phy_cmd_ma),
      .phy_cmd_op       (phy_cmd_op),
      .phy_wr_valid     (phy_wr_valid),
      .phy_wr_data      (phy_wr_data),
      .phy_wr_mask      (phy_wr_mask),
      .phy_rd_valid     (phy_rd_valid),
      .phy_rd_data      (phy_rd_data),
      .phy_rd_beat_valid(phy_rd_beat_valid),
      .phy_rd_beat_data (phy_rd_beat_data),
      .phy_rd_beat_tag  (phy_rd_beat_tag),
      .phy_rd_beat_idx  (phy_rd_beat_idx),
      .phy_rd_beat_err  (phy_rd_beat_err),
      .phy_mrr_valid    (phy_mrr_valid),
      .phy_mrr_data     (phy_mrr_data),
      .phy_fault        (phy_fault),
      .phy_rd_idle      (phy_rd_idle),
      .phy_rd_hold      (phy_rd_hold),
      .seq_freq_req     (seq_freq_req),
      .seq_freq_set     (seq_freq_set),
      .phy_freq_ack     (phy_freq_ack),
      .phy_freq_req     (phy_freq_req),
      .phy_freq_set     (phy_freq_set),
      .phy_freq_ack_q   (phy_freq_ack_q)
  );

  // Show the scrubber every write insert except its own write-back
  assign scrub_snoop_valid = qos_wr_ins_valid && txq_wr_ins_ready && (qos_wr_ins_src != ARD_WSRC_SCRUB);

  // Inline ECC: check-byte cache, scrubber and internal requests
  ard_ecc u_ecc (
      .clk                (clk),
      .rst_n              (rst_core_n),
      .csr_ecc_en         (csr_ecc_en),
      .csr_bl32           (csr_bl32),
      .csr_ecc_flush      (csr_ecc_flush),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .csr_scrub_en       (csr_scrub_en),
      .csr_scrub_init     (csr_scrub_init),
      .csr_scrub_start    (csr_scrub_start),
      .csr_scrub_end      (csr_scrub_end),
      .csr_scrub_interval (csr_scrub_interval),
      .map_data_limit     (map_data_limit),
      .seq_running        (seq_running),
      .ecc_flush_busy     (ecc_flush_busy),
      .ecc_dirty          (ecc_dirty),
      .ecc_wb_drain       (ecc_wb_drain),
      .scrub_init_busy    (scrub_init_run),
      .scrub_init_done    (scrub_init_done),
      .txq_ecc_req_valid  (txq_ecc_req_valid),
      .txq_ecc_req_wr     (txq_ecc_req_wr),
      .txq_ecc_req_idx    (txq_ecc_req_idx),
      .txq_ecc_req_laddr  (txq_ecc_req_laddr),
      .txq_ecc_req_rt     (txq_ecc_req_rt),
      .txq_ecc_req_port   (txq_ecc_req_port),
      .ecc_rsp_valid      (ecc_rsp_valid),
      .ecc_rsp_wr         (ecc_rsp_wr),
      .ecc_rsp_idx        (ecc_rsp_idx),
      .ecc_rsp_ok         (ecc_rsp_ok),
      .ecc_rsp_ready      (ecc_rsp_ready),
      .ecc_rsp_line       (ecc_rsp_line),
      .ecc_line_full      (ecc_line_full),
      .ecc_ird_valid      (ecc_ird_valid),
      .ecc_ird_tag        (ecc_ird_tag),
      .ecc_ird_laddr      (ecc_ird_laddr),
      .ecc_ird_eline      (ecc_ird_eline),
      .ecc_ird_class      (ecc_ird_class),
      .ecc_ird_rsv        (ecc_ird_rsv),
      .qos_ird_ready      (qos_ird_ready),
      .ecc_iwr_valid      (ecc_iwr_valid),
      .ecc_iwr_src        (ecc_iwr_src),
      .ecc_iwr_buf        (ecc_iwr_buf),
      .ecc_iwr_mask       (ecc_iwr_mask),
      .ecc_iwr_laddr      (ecc_iwr_laddr),
      .ecc_iwr_eline      (ecc_iwr_eline),
      .ecc_iwr_class      (ecc_iwr_class),
      .ecc_iwr_rsv        (ecc_iwr_rsv),
      .qos_iwr_ready      (qos_iwr_ready),
      .txq_wr_ins_valid   (scrub_snoop_valid),
      .txq_wr_ins_laddr   (qos_wr_ins_laddr),
      .scrub_wb_stale     (scrub_wb_stale),
      .txq_scrub_wb_drop  (txq_scrub_wb_drop),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_wr_issue_valid (bnk_wr_issue_valid),
      .bnk_wr_issue_wbl   (bnk_wr_issue_wbl),
      .col_wsrc           (col_wsrc),
      .ecc_chk_valid      (ecc_chk_valid),
      .ecc_chk_data       (ecc_chk_data),
      .ecc_chk_laddr      (ecc_chk_laddr),
      .ecc_chk_port       (ecc_chk_port),
      .dp_chk_pop         (dp_chk_pop),
      .dp_wchk_valid      (dp_wchk_valid),
      .dp_wchk_beat       (dp_wchk_beat),
      .dp_wchk_last       (dp_wchk_last),
      .dp_wchk_en         (dp_wchk_en),
      .dp_wchk_data       (dp_wchk_data),
      .dp_ecc_wb_rd_en    (dp_ecc_wb_rd_en),
      .dp_ecc_wb_rd_buf   (dp_ecc_wb_rd_buf),
      .dp_ecc_wb_rd_beat  (dp_ecc_wb_rd_beat),
      .ecc_wb_rd_data     (ecc_wb_rd_data),
      .dp_fill_valid      (dp_fill_valid),
      .dp_fill_line       (dp_fill_line),
      .dp_fill_beat       (dp_fill_beat),
      .dp_fill_data       (dp_fill_data),
      .dp_fill_err        (dp_fill_err),
      .dp_scrub_rd_done   (dp_scrub_rd_done),
      .dp_scrub_rd_ce     (dp_scrub_rd_ce),
      .dp_scrub_rd_ue     (dp_scrub_rd_ue),
      .dp_scrub_wb_done   (dp_scrub_wb_done)
  );

  // Give the picked entry's tag kind, write source and poison to the slots and the data path
  assign col_tag = {txq_rq_kind[sch_col_idx*ARD_TAG_KIND_W+:ARD_TAG_KIND_W], sch_col_tag[ARD_RBL_W-1:0]};
  assign col_wsrc = txq_wq_src[sch_col_idx[ARD_WQ_W-1:0]*ARD_WSRC_W+:ARD_WSRC_W];
  assign col_poison = txq_wq_poison[sch_col_idx[ARD_WQ_W-1:0]*8+:8];

  // Keep initialization busy while its last write waits at the insert or in the internal hold
  assign scrub_init_busy = scrub_init_run || qos_init_held;

  // Mask stale scrub write-backs in the data path, never in the queue
  assign txq_scrub_wb_drop = 1'b0;
  // The write buffer takes every read-modify-write beat in its cycle
  assign axi_wb_wr_ready = 1'b1;

  // Write data fetch and read data routing
  ard_dp u_dp (
      .clk               (clk),
      .rst_n             (rst_core_n),
      .csr_tim_act       (csr_tim_act),
      .csr_bl32          (csr_bl32),
      .csr_ecc_en        (csr_ecc_en),
      .bnk_wr_issue_valid(bnk_wr_issue_valid),
      .bnk_wr_issue_wbl  (bnk_wr_issue_wbl),
      .bnk_wr_issue_mask (bnk_wr_issue_mask),
      .col_wsrc          (col_wsrc),
      .col_poison        (col_poison),
      .axi_wb_rd_data    (axi_wb_rd_data),
      .dp_ecc_wb_rd_en   (dp_ecc_wb_rd_en),
      .dp_ecc_wb_rd_buf  (dp_ecc_wb_rd_buf),
      .dp_ecc_wb_rd_beat (dp_ecc_wb_rd_beat),
      .ecc_wb_rd_data    (ecc_wb_rd_data),
      .dp_wchk_valid     (dp_wchk_valid),
      .dp_wchk_beat      (dp_wchk_beat),
      .dp_wchk_last      (dp_wchk_last),
      .dp_wchk_en        (dp_wchk_en),
      .dp_wchk_data      (dp_wchk_data),
      .ecc_chk_valid     (ecc_chk_valid),
      .ecc_chk_data      (ecc_chk_data),
      .ecc_chk_laddr     (ecc_chk_laddr),
      .ecc_chk_port      (ecc_chk_port),
      .dp_chk_pop        (dp_chk_pop),
      .dp_fill_valid     (dp_fill_valid),
      .dp_fill_line      (dp_fill_line),
      .dp_fill_beat      (dp_fill_beat),
      .dp_fill_data      (dp_fill_data),
      .dp_fill_err       (dp_fill_err),
      .dp_scrub_rd_done  (dp_scrub_rd_done),
      .dp_scrub_rd_ce    (dp_scrub_rd_ce),
      .dp_scrub_rd_ue    (dp_scrub_rd_ue),
      .dp_scrub_wb_done  (dp_scrub_wb_done),
      .scrub_wb_stale    (scrub_wb_stale),
      .dp_rmw_idx        (dp_rmw_idx),
      .txq_rmw_wbl       (txq_rmw_wbl),
      .txq_rmw_mask      (txq_rmw_mask),
      .dp_wb_wr_valid    (dp_wb_wr_valid),
      .dp_wb_wr_line     (dp_wb_wr_line),
      .dp_wb_wr_beat     (dp_wb_wr_beat),
      .dp_wb_wr_data     (dp_wb_wr_data),
      .dp_wb_wr_strb     (dp_wb_wr_strb),
      .axi_wb_wr_ready   (axi_wb_wr_ready),
      .dp_rmw_done_valid (dp_rmw_done_valid),
      .dp_rmw_done_idx   (dp_rmw_done_idx),
      .dp_rmw_done_poison     (dp_rmw_done_poison),
      .dp_err_valid      (dp_err_valid),
      .dp_err_ue         (dp_err_ue),
      .dp_err_syndrome   (dp_err_syndrome),
      .dp_err_beat_addr  (dp_err_beat_addr),
      .dp_err_port       (dp_err_port),
      .dp_err_src        (dp_err_src),
      .phy_rd_beat_valid (phy_rd_beat_valid),
      .phy_rd_beat_data  (phy_rd_beat_data),
      .phy_rd_beat_tag   (phy_rd_beat_tag),
      .phy_rd_beat_idx   (phy_rd_beat_idx),
      .phy_rd_beat_err   (phy_rd_beat_err),
      .dp_wb_rd_en       (dp_wb_rd_en),
      .dp_wb_rd_line     (dp_wb_rd_line),
      .dp_wb_rd_beat     (dp_wb_rd_beat),
      .dp_wbl_free_valid (dp_wbl_free_valid),
      .dp_wbl_free_line  (dp_wbl_free_line),
      .dp_wr_valid       (dp_wr_valid),
      .dp_wr_data        (dp_wr_data),
      .dp_wr_mask        (dp_wr_mask),
      .dp_rb_wr_valid    (dp_rb_wr_valid),
      .dp_rb_wr_line     (dp_rb_wr_line),
      .dp_rb_wr_beat     (dp_rb_wr_beat),
      .dp_rb_wr_data     (dp_rb_wr_data),
      .dp_rb_wr_err      (dp_rb_wr_err),
      .dp_rd_cycle       (dp_rd_cycle)
  );

endmodule
