// Read and write transaction queues

module ard_txq (
    clk,
    rst_n,
    csr_bl32,
    csr_ecc_en,
    qos_rd_ins_valid,
    qos_rd_ins_port,
    qos_rd_ins_kind,
    qos_rd_ins_class,
    qos_rd_ins_laddr,
    qos_rd_ins_rank,
    qos_rd_ins_bank,
    qos_rd_ins_row,
    qos_rd_ins_col,
    qos_rd_ins_rbl,
    qos_wr_ins_valid,
    qos_wr_ins_port,
    qos_wr_ins_src,
    qos_wr_ins_rmw,
    qos_wr_ins_class,
    qos_wr_ins_laddr,
    qos_wr_ins_rank,
    qos_wr_ins_bank,
    qos_wr_ins_row,
    qos_wr_ins_col,
    qos_wr_ins_wbl,
    qos_wr_ins_mask,
    bnk_open,
    bnk_open_row,
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    bnk_ev_row,
    bnk_ev_ap,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_col_drop_valid,
    bnk_col_drop_wr,
    bnk_col_drop_idx,
    sch_rq_busy,
    sch_wq_busy,
    sch_wq_due,
    axi_merge_done,
    axi_fwd_done,
    qos_wr_hold_busy,
    qos_wr_ins_line_held,
    ecc_rsp_valid,
    ecc_rsp_wr,
    ecc_rsp_idx,
    ecc_rsp_ok,
    ecc_rsp_ready,
    ecc_rsp_line,
    ecc_line_full,
    dp_rmw_idx,
    dp_rmw_done_valid,
    dp_rmw_done_idx,
    dp_rmw_done_poison,
    qos_rq_late,
    txq_rd_ins_ready,
    txq_wr_ins_ready,
    txq_wr_ins_held,
    txq_wr_ins_wait_valid,
    txq_wr_ins_wait_idx,
    txq_rd_alloc_valid,
    txq_rd_alloc_idx,
    txq_rd_alloc_port,
    txq_rd_alloc_int,
    txq_wr_alloc_valid,
    txq_wr_alloc_idx,
    txq_wr_alloc_port,
    txq_rd_rel_cnt,
    txq_wr_rel_cnt,
    txq_wr_vis,
    txq_fwd_valid,
    txq_fwd_wbl,
    txq_fwd_rbl,
    txq_mrg_valid,
    txq_mrg_src,
    txq_mrg_dst,
    txq_mrg_mask,
    txq_free_valid,
    txq_free_wbl,
    txq_rq_empty,
    txq_wq_empty,
    txq_rank_pending,
    txq_rmw_wbl,
    txq_rmw_mask,
    txq_ecc_req_valid,
    txq_ecc_req_wr,
    txq_ecc_req_idx,
    txq_ecc_req_laddr,
    txq_ecc_req_rt,
    txq_ecc_req_port,
    txq_rq_valid,
    txq_rq_ready,
    txq_rq_hit,
    txq_rq_rank,
    txq_rq_bank,
    txq_rq_row,
    txq_rq_col,
    txq_rq_class,
    txq_rq_rbl,
    txq_rq_kind,
    txq_rq_ecc_wait,
    txq_rq_fill_due,
    txq_wq_valid,
    txq_wq_ready,
    txq_wq_hit,
    txq_wq_rank,
    txq_wq_bank,
    txq_wq_row,
    txq_wq_col,
    txq_wq_class,
    txq_wq_wbl,
    txq_wq_mask,
    txq_wq_src,
    txq_wq_poison,
    txq_wq_lock,
    txq_wq_ecc_wait,
    txq_rd_dep_wr,
    txq_wq_blocks_rd,
    txq_rq_dep_valid,
    txq_rq_dep_idx,
    txq_wq_pred_valid,
    txq_wq_pred_idx
);

  // Only widths and command codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RQ_N = ARD_RQ_N;
  localparam RQ_W = ARD_RQ_W;
  localparam WQ_N = ARD_WQ_N;
  localparam WQ_W = ARD_WQ_W;
  localparam BANK_SLOTS = ARD_NRANK * ARD_NBANK;
  localparam REL_W = 2;
  localparam WORDS = ARD_MASK_W / 8;

  input clk;
  input rst_n;
  input csr_bl32;
  input csr_ecc_en;

  input qos_rd_ins_valid;
  input [ARD_PORT_W-1:0] qos_rd_ins_port;
  input [ARD_TAG_KIND_W-1:0] qos_rd_ins_kind;
  input [ARD_CLASS_W-1:0] qos_rd_ins_class;
  input [ARD_LADDR_W-1:0] qos_rd_ins_laddr;
  input [ARD_RANK_W-1:0] qos_rd_ins_rank;
  input [ARD_BANK_W-1:0] qos_rd_ins_bank;
  input [ARD_ROW_W-1:0] qos_rd_ins_row;
  input [ARD_COL_W-1:0] qos_rd_ins_col;
  input [ARD_RBL_W-1:0] qos_rd_ins_rbl;

  input qos_wr_ins_valid;
  input [ARD_PORT_W-1:0] qos_wr_ins_port;
  input [ARD_WSRC_W-1:0] qos_wr_ins_src;
  input qos_wr_ins_rmw;
  input [ARD_CLASS_W-1:0] qos_wr_ins_class;
  input [ARD_LADDR_W-1:0] qos_wr_ins_laddr;
  input [ARD_RANK_W-1:0] qos_wr_ins_rank;
  input [ARD_BANK_W-1:0] qos_wr_ins_bank;
  input [ARD_ROW_W-1:0] qos_wr_ins_row;
  input [ARD_COL_W-1:0] qos_wr_ins_col;
  input [ARD_WBL_W-1:0] qos_wr_ins_wbl;
  input [ARD_MASK_W-1:0] qos_wr_ins_mask;

  input [BANK_SLOTS-1:0] bnk_open;
  input [BANK_SLOTS*ARD_ROW_W-1:0] bnk_open_row;
  input [1:0] bnk_ev_valid;
  input [2*ARD_CMD_W-1:0] bnk_ev_code;
  input [2*ARD_RANK_W-1:0] bnk_ev_rank;
  input [2*ARD_BANK_W-1:0] bnk_ev_bank;
  input [2*ARD_ROW_W-1:0] bnk_ev_row;
  input [1:0] bnk_ev_ap;

  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [RQ_W-1:0] bnk_col_issue_idx;
  // A dropped column command leaves its entry untouched, and no copy reads a read entry
  /* verilator lint_off UNUSED */
  input bnk_col_drop_valid;
  input bnk_col_drop_wr;
  input [RQ_W-1:0] bnk_col_drop_idx;
  input [RQ_N-1:0] sch_rq_busy;
  /* verilator lint_on UNUSED */
  input [WQ_N-1:0] sch_wq_busy;
  input [WQ_N-1:0] sch_wq_due;
  input axi_merge_done;
  input axi_fwd_done;
  input qos_wr_hold_busy;
  input qos_wr_ins_line_held;
  input ecc_rsp_valid;
  input ecc_rsp_wr;
  input [ARD_ECC_REQ_IDX_W-1:0] ecc_rsp_idx;
  input ecc_rsp_ok;
  input ecc_rsp_ready;
  input [ARD_ECC_LINE_W-1:0] ecc_rsp_line;
  input [ARD_ECC_LINES-1:0] ecc_line_full;
  input [WQ_W-1:0] dp_rmw_idx;
  input dp_rmw_done_valid;
  input [WQ_W-1:0] dp_rmw_done_idx;
  input [WORDS-1:0] dp_rmw_done_poison;
  input [RQ_N-1:0] qos_rq_late;

  output txq_rd_ins_ready;
  output txq_wr_ins_ready;
  output txq_wr_ins_held;
  output txq_wr_ins_wait_valid;
  output [WQ_W-1:0] txq_wr_ins_wait_idx;
  output txq_rd_alloc_valid;
  output [RQ_W-1:0] txq_rd_alloc_idx;
  output [ARD_PORT_W-1:0] txq_rd_alloc_port;
  output txq_rd_alloc_int;
  output txq_wr_alloc_valid;
  output [WQ_W-1:0] txq_wr_alloc_idx;
  output [ARD_PORT_W-1:0] txq_wr_alloc_port;
  output [REL_W-1:0] txq_rd_rel_cnt;
  output [REL_W-1:0] txq_wr_rel_cnt;
  output [ARD_NPORT-1:0] txq_wr_vis;
  output txq_fwd_valid;
  output [ARD_WBL_W-1:0] txq_fwd_wbl;
  output [ARD_RBL_W-1:0] txq_fwd_rbl;
  output txq_mrg_valid;
  output [ARD_WBL_W-1:0] txq_mrg_src;
  output [ARD_WBL_W-1:0] txq_mrg_dst;
  output [ARD_MASK_W-1:0] txq_mrg_mask;
  output txq_free_valid;
  output [ARD_WBL_W-1:0] txq_free_wbl;
  output txq_rq_empty;
  output txq_wq_empty;
  output [ARD_NRANK-1:0] txq_rank_pending;
  output [ARD_WBL_W-1:0] txq_rmw_wbl;
  output [ARD_MASK_W-1:0] txq_rmw_mask;
  output txq_ecc_req_valid;
  output txq_ecc_req_wr;
  output [ARD_ECC_REQ_IDX_W-1:0] txq_ecc_req_idx;
  output [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  output txq_ecc_req_rt;
  output [ARD_PORT_W-1:0] txq_ecc_req_port;

  output [RQ_N-1:0] txq_rq_valid;
  output [RQ_N-1:0] txq_rq_ready;
  output [RQ_N-1:0] txq_rq_hit;
  output [RQ_N*ARD_RANK_W-1:0] txq_rq_rank;
  output [RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  output [RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  output [RQ_N*ARD_COL_W-1:0] txq_rq_col;
  output [RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  output [RQ_N*ARD_RBL_W-1:0] txq_rq_rbl;
  output [RQ_N*ARD_TAG_KIND_W-1:0] txq_rq_kind;
  output [RQ_N-1:0] txq_rq_ecc_wait;
  output [RQ_N-1:0] txq_rq_fill_due;

  output [WQ_N-1:0] txq_wq_valid;
  output [WQ_N-1:0] txq_wq_ready;
  output [WQ_N-1:0] txq_wq_hit;
  output [WQ_N*ARD_RANK_W-1:0] txq_wq_rank;
  output [WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  output [WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  output [WQ_N*ARD_COL_W-1:0] txq_wq_col;
  output [WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  output [WQ_N*ARD_WBL_W-1:0] txq_wq_wbl;
  output [WQ_N*ARD_MASK_W-1:0] txq_wq_mask;
  output [WQ_N*ARD_WSRC_W-1:0] txq_wq_src;
  output [WQ_N*WORDS-1:0] txq_wq_poison;
  output [WQ_N-1:0] txq_wq_lock;
  output [WQ_N-1:0] txq_wq_ecc_wait;
  output txq_rd_dep_wr;
  output [WQ_N-1:0] txq_wq_blocks_rd;
  output [RQ_N-1:0] txq_rq_dep_valid;
  output [RQ_N*WQ_W-1:0] txq_rq_dep_idx;
  output [WQ_N-1:0] txq_wq_pred_valid;
  output [WQ_N*WQ_W-1:0] txq_wq_pred_idx;

  // Entry state
  wire [RQ_N-1:0] rq_valid_q;
  wire [RQ_N-1:0] rq_valid_d;
  wire [RQ_N-1:0] rq_eline_q;
  wire [RQ_N-1:0] rq_dep_valid_q;
  wire [RQ_N-1:0] rq_dep_keep;
  wire rd_young_any;
  wire wr_young_any;
  wire [ARD_NRANK-1:0] rq_rank_pending;
  wire [WQ_N-1:0] wq_valid_q;
  wire [WQ_N-1:0] wq_valid_d;
  wire [WQ_N-1:0] wq_lock_q;
  wire [WQ_N-1:0] wq_eline_q;
  wire [WQ_N-1:0] wq_port_q;
  wire [WQ_N-1:0] wq_covers_read;
  wire [WQ_N-1:0] wq_ins_covers;
  wire [WQ_N-1:0] wq_elig_q;
  wire [WQ_N-1:0] wq_blocks_q;
  wire [WQ_N-1:0] wq_pred_valid_q;
  wire [WQ_N-1:0] wq_pred_keep;
  wire [WQ_N-1:0] wq_rdmask_keep;
  wire wr_older_any;
  wire [ARD_NRANK-1:0] wq_rank_pending;
  wire [WQ_N-1:0] copy_lock;
  wire [ARD_WBL_W-1:0] fwd_wbl;
  wire [ARD_WBL_W-1:0] young_wbl;

  // ECC line state
  wire [RQ_N-1:0] rq_ecc_ok_d;
  wire [WQ_N-1:0] wq_ecc_ok_d;
  wire [RQ_N-1:0] rq_rt;
  wire [RQ_N-1:0] rq_war_q;
  wire [RQ_N-1:0] rq_fill_due;
  wire [RQ_N*ARD_LADDR_W-1:0] rq_laddr_flat;
  wire [RQ_N*ARD_ECC_LINE_W-1:0] rq_fill_line;
  wire [WQ_N*ARD_LADDR_W-1:0] wq_laddr_flat;

  // Free pointers
  wire [RQ_W-1:0] rq_next_idx_q;
  wire [WQ_W-1:0] wq_next_idx_q;

  // Insert decisions
  wire [RQ_N-1:0] rd_issue_hot;
  wire [WQ_N-1:0] wr_issue_hot;
  wire rd_ins_hit;
  wire wr_ins_hit;
  wire rd_ins_eline;
  wire wr_ins_eline;
  wire rd_ins_port;
  wire wr_ins_port;
  wire rmw_block;
  wire rmw_take;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the bound checker reads this
  wire wr_line_waits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rq_alloc;
  wire rd_do_entry;
  wire wr_do_merge;
  wire wr_do_entry;
  wire [WQ_W-1:0] rd_young_idx;
  wire [WQ_W-1:0] wr_young_idx;
  wire [WQ_N-1:0] wr_young_hot;
  wire wr_adopt;

  // The bound checkers alone read these
  /* verilator lint_off UNUSED */
  wire [WQ_N-1:0] wq_rmw_q;
  wire [WQ_N-1:0] wq_line_wait;
  wire [WQ_N-1:0] wq_young_q;
  wire fwd_active_q;
  wire [WQ_W-1:0] fwd_idx_q;
  wire mrg_active_q;
  wire [WQ_W-1:0] mrg_idx_q;
  wire rq_next_valid_q;
  wire wq_next_valid_q;
  /* verilator lint_on UNUSED */

  // Insert, same-line holds, free pointers and copy slots
  ard_txq_ins u_ins (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_ecc_en         (csr_ecc_en),
      .qos_rd_ins_valid   (qos_rd_ins_valid),
      .qos_rd_ins_port    (qos_rd_ins_port),
      .qos_rd_ins_kind    (qos_rd_ins_kind),
      .qos_rd_ins_laddr   (qos_rd_ins_laddr),
      .qos_rd_ins_rank    (qos_rd_ins_rank),
      .qos_rd_ins_bank    (qos_rd_ins_bank),
      .qos_rd_ins_row     (qos_rd_ins_row),
      .qos_rd_ins_rbl     (qos_rd_ins_rbl),
      .qos_wr_ins_valid   (qos_wr_ins_valid),
      .qos_wr_ins_port    (qos_wr_ins_port),
      .qos_wr_ins_src     (qos_wr_ins_src),
      .qos_wr_ins_rmw     (qos_wr_ins_rmw),
      .qos_wr_ins_laddr   (qos_wr_ins_laddr),
      .qos_wr_ins_rank    (qos_wr_ins_rank),
      .qos_wr_ins_bank    (qos_wr_ins_bank),
      .qos_wr_ins_row     (qos_wr_ins_row),
      .qos_wr_ins_wbl     (qos_wr_ins_wbl),
      .qos_wr_ins_mask    (qos_wr_ins_mask),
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
      .sch_wq_busy        (sch_wq_busy),
      .sch_wq_due         (sch_wq_due),
      .axi_merge_done     (axi_merge_done),
      .axi_fwd_done       (axi_fwd_done),
      .qos_wr_hold_busy   (qos_wr_hold_busy),
      .qos_wr_ins_line_held(qos_wr_ins_line_held),
      .rq_valid_q         (rq_valid_q),
      .rq_valid_d         (rq_valid_d),
      .rq_eline_q         (rq_eline_q),
      .rq_laddr_flat      (rq_laddr_flat),
      .rq_rank_pending    (rq_rank_pending),
      .wq_valid_q         (wq_valid_q),
      .wq_valid_d         (wq_valid_d),
      .wq_eline_q         (wq_eline_q),
      .wq_port_q          (wq_port_q),
      .wq_lock_q          (wq_lock_q),
      .wq_laddr_flat      (wq_laddr_flat),
      .wq_covers_read     (wq_covers_read),
      .wq_ins_covers      (wq_ins_covers),
      .wq_rank_pending    (wq_rank_pending),
      .fwd_wbl            (fwd_wbl),
      .young_wbl          (young_wbl),
      .rd_issue_hot       (rd_issue_hot),
      .wr_issue_hot       (wr_issue_hot),
      .rd_ins_hit         (rd_ins_hit),
      .wr_ins_hit         (wr_ins_hit),
      .rd_ins_eline       (rd_ins_eline),
      .wr_ins_eline       (wr_ins_eline),
      .rd_ins_port        (rd_ins_port),
      .wr_ins_port        (wr_ins_port),
      .rmw_block          (rmw_block),
      .rmw_take           (rmw_take),
      .wr_line_waits      (wr_line_waits),
      .rq_alloc           (rq_alloc),
      .rd_do_entry        (rd_do_entry),
      .wr_do_merge        (wr_do_merge),
      .wr_do_entry        (wr_do_entry),
      .rq_next_idx_q      (rq_next_idx_q),
      .rq_next_valid_q    (rq_next_valid_q),
      .wq_next_idx_q      (wq_next_idx_q),
      .wq_next_valid_q    (wq_next_valid_q),
      .rd_young_idx       (rd_young_idx),
      .wr_young_idx       (wr_young_idx),
      .wr_young_hot       (wr_young_hot),
      .wr_adopt           (wr_adopt),
      .rq_dep_valid_q     (rq_dep_valid_q),
      .rq_dep_keep        (rq_dep_keep),
      .rd_young_any       (rd_young_any),
      .wr_young_any       (wr_young_any),
      .rq_dep_idx         (txq_rq_dep_idx),
      .wq_young_q         (wq_young_q),
      .wq_blocks_q        (wq_blocks_q),
      .wq_pred_valid_q    (wq_pred_valid_q),
      .wq_pred_keep       (wq_pred_keep),
      .wq_pred_idx        (txq_wq_pred_idx),
      .wq_rdmask_keep     (wq_rdmask_keep),
      .wr_older_any       (wr_older_any),
      .rq_war_q           (rq_war_q),
      .fwd_active_q       (fwd_active_q),
      .fwd_idx_q          (fwd_idx_q),
      .mrg_active_q       (mrg_active_q),
      .mrg_idx_q          (mrg_idx_q),
      .copy_lock          (copy_lock),
      .txq_rd_ins_ready   (txq_rd_ins_ready),
      .txq_wr_ins_ready   (txq_wr_ins_ready),
      .txq_wr_ins_held    (txq_wr_ins_held),
      .txq_wr_ins_wait_valid(txq_wr_ins_wait_valid),
      .txq_wr_ins_wait_idx(txq_wr_ins_wait_idx),
      .txq_rd_alloc_valid (txq_rd_alloc_valid),
      .txq_rd_alloc_idx   (txq_rd_alloc_idx),
      .txq_rd_alloc_port  (txq_rd_alloc_port),
      .txq_rd_alloc_int   (txq_rd_alloc_int),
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
      .txq_rd_dep_wr      (txq_rd_dep_wr)
  );

  // Request ECC lines for entries
  ard_txq_ecc u_ecc (
      .clk              (clk),
      .rst_n            (rst_n),
      .ecc_en           (csr_ecc_en),
      .rd_alloc         (rq_alloc),
      .rd_alloc_idx     (rq_next_idx_q),
      .rd_alloc_needs   (csr_ecc_en && (rmw_take || !rd_ins_eline)),
      .rd_alloc_port    ((rd_ins_port && !rmw_take) ? qos_rd_ins_port : {ARD_PORT_W{1'b0}}),
      .wr_alloc         (wr_do_entry),
      .wr_alloc_idx     (wq_next_idx_q),
      .wr_alloc_needs   (csr_ecc_en && !wr_ins_eline),
      .wr_issue         (wr_issue_hot),
      .rq_valid         (rq_valid_q),
      .rq_dep_valid     (rq_dep_valid_q),
      .rq_kind          (txq_rq_kind),
      .rq_rbl           (txq_rq_rbl),
      .rq_rt            (rq_rt | rq_war_q),
      .rq_laddr         (rq_laddr_flat),
      .rq_late          (qos_rq_late | rq_war_q),
      .rq_fill          (rq_eline_q),
      .rq_fill_line     (rq_fill_line),
      .wq_elig          (wq_elig_q),
      .wq_laddr         (wq_laddr_flat),
      .wq_inherit       (sch_wq_due),
      .ecc_rsp_valid    (ecc_rsp_valid),
      .ecc_rsp_wr       (ecc_rsp_wr),
      .ecc_rsp_idx      (ecc_rsp_idx),
      .ecc_rsp_ok       (ecc_rsp_ok),
      .ecc_rsp_ready    (ecc_rsp_ready),
      .ecc_rsp_line     (ecc_rsp_line),
      .ecc_line_full    (ecc_line_full),
      .rq_ecc_ok_d      (rq_ecc_ok_d),
      .rq_ecc_wait      (txq_rq_ecc_wait),
      .rq_fill_due      (rq_fill_due),
      .wq_ecc_ok_d      (wq_ecc_ok_d),
      .wq_ecc_wait      (wq_line_wait),
      .txq_ecc_req_valid(txq_ecc_req_valid),
      .txq_ecc_req_wr   (txq_ecc_req_wr),
      .txq_ecc_req_idx  (txq_ecc_req_idx),
      .txq_ecc_req_laddr(txq_ecc_req_laddr),
      .txq_ecc_req_rt   (txq_ecc_req_rt),
      .txq_ecc_req_port (txq_ecc_req_port)
  );

  // Reads that an inheriting write waits for are due once their check bytes are valid, as its RMW fill
  assign txq_rq_fill_due = rq_fill_due | (rq_war_q & rq_valid_q & ~txq_rq_ecc_wait);

  // Read entries
  ard_txq_rq u_rq (
      .clk             (clk),
      .rst_n           (rst_n),
      .qos_rd_ins_kind (qos_rd_ins_kind),
      .qos_rd_ins_class(qos_rd_ins_class),
      .qos_rd_ins_laddr(qos_rd_ins_laddr),
      .qos_rd_ins_rank (qos_rd_ins_rank),
      .qos_rd_ins_bank (qos_rd_ins_bank),
      .qos_rd_ins_row  (qos_rd_ins_row),
      .qos_rd_ins_col  (qos_rd_ins_col),
      .qos_rd_ins_rbl  (qos_rd_ins_rbl),
      .qos_wr_ins_class(qos_wr_ins_class),
      .qos_wr_ins_laddr(qos_wr_ins_laddr),
      .qos_wr_ins_rank (qos_wr_ins_rank),
      .qos_wr_ins_bank (qos_wr_ins_bank),
      .qos_wr_ins_row  (qos_wr_ins_row),
      .qos_wr_ins_col  (qos_wr_ins_col),
      .bnk_ev_valid    (bnk_ev_valid),
      .bnk_ev_code     (bnk_ev_code),
      .bnk_ev_rank     (bnk_ev_rank),
      .bnk_ev_bank     (bnk_ev_bank),
      .bnk_ev_row      (bnk_ev_row),
      .bnk_ev_ap       (bnk_ev_ap),
      .rd_issue_hot    (rd_issue_hot),
      .rmw_block       (rmw_block),
      .rmw_take        (rmw_take),
      .rd_do_entry     (rd_do_entry),
      .rq_alloc        (rq_alloc),
      .rq_next_idx_q   (rq_next_idx_q),
      .wq_next_idx_q   (wq_next_idx_q),
      .rd_ins_hit      (rd_ins_hit),
      .wr_ins_hit      (wr_ins_hit),
      .rd_ins_eline    (rd_ins_eline),
      .rq_dep_keep     (rq_dep_keep),
      .rd_young_any    (rd_young_any),
      .wr_young_any    (wr_young_any),
      .rq_ecc_ok_d     (rq_ecc_ok_d),
      .rq_valid_q      (rq_valid_q),
      .rq_valid_d      (rq_valid_d),
      .rq_ready_q      (txq_rq_ready),
      .rq_hit_q        (txq_rq_hit),
      .rq_rank_q       (txq_rq_rank),
      .rq_eline_q      (rq_eline_q),
      .rq_rt           (rq_rt),
      .rq_rank_pending (rq_rank_pending),
      .rq_bank         (txq_rq_bank),
      .rq_row          (txq_rq_row),
      .rq_col          (txq_rq_col),
      .rq_class        (txq_rq_class),
      .rq_rbl          (txq_rq_rbl),
      .rq_kind         (txq_rq_kind),
      .rq_laddr_flat   (rq_laddr_flat),
      .rq_fill_line    (rq_fill_line)
  );

  // Write entries and buffer lines
  ard_txq_wq u_wq (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_bl32          (csr_bl32),
      .qos_wr_ins_src    (qos_wr_ins_src),
      .qos_wr_ins_rmw    (qos_wr_ins_rmw),
      .qos_wr_ins_class  (qos_wr_ins_class),
      .qos_wr_ins_laddr  (qos_wr_ins_laddr),
      .qos_wr_ins_rank   (qos_wr_ins_rank),
      .qos_wr_ins_bank   (qos_wr_ins_bank),
      .qos_wr_ins_row    (qos_wr_ins_row),
      .qos_wr_ins_col    (qos_wr_ins_col),
      .qos_wr_ins_wbl    (qos_wr_ins_wbl),
      .qos_wr_ins_mask   (qos_wr_ins_mask),
      .bnk_ev_valid      (bnk_ev_valid),
      .bnk_ev_code       (bnk_ev_code),
      .bnk_ev_rank       (bnk_ev_rank),
      .bnk_ev_bank       (bnk_ev_bank),
      .bnk_ev_row        (bnk_ev_row),
      .bnk_ev_ap         (bnk_ev_ap),
      .wr_issue_hot      (wr_issue_hot),
      .dp_rmw_idx        (dp_rmw_idx),
      .dp_rmw_done_valid (dp_rmw_done_valid),
      .dp_rmw_done_idx   (dp_rmw_done_idx),
      .dp_rmw_done_poison(dp_rmw_done_poison),
      .wr_do_entry       (wr_do_entry),
      .wr_do_merge       (wr_do_merge),
      .wq_next_idx_q     (wq_next_idx_q),
      .wr_ins_hit        (wr_ins_hit),
      .wr_ins_eline      (wr_ins_eline),
      .wr_ins_port       (wr_ins_port),
      .wr_young_hot      (wr_young_hot),
      .wr_adopt          (wr_adopt),
      .rd_young_idx      (rd_young_idx),
      .wr_young_idx      (wr_young_idx),
      .copy_lock         (copy_lock),
      .wq_pred_keep      (wq_pred_keep),
      .wq_rdmask_keep    (wq_rdmask_keep),
      .wr_young_any      (wr_young_any),
      .wr_older_any      (wr_older_any),
      .wq_ecc_ok_d       (wq_ecc_ok_d),
      .wq_valid_q        (wq_valid_q),
      .wq_valid_d        (wq_valid_d),
      .wq_ready_q        (txq_wq_ready),
      .wq_hit_q          (txq_wq_hit),
      .wq_rank_q         (txq_wq_rank),
      .wq_lock_q         (wq_lock_q),
      .wq_elig_q         (wq_elig_q),
      .wq_eline_q        (wq_eline_q),
      .wq_port_q         (wq_port_q),
      .wq_rmw_q          (wq_rmw_q),
      .wq_rank_pending   (wq_rank_pending),
      .wq_bank           (txq_wq_bank),
      .wq_row            (txq_wq_row),
      .wq_col            (txq_wq_col),
      .wq_class          (txq_wq_class),
      .wq_wbl            (txq_wq_wbl),
      .wq_mask           (txq_wq_mask),
      .wq_src            (txq_wq_src),
      .wq_poison         (txq_wq_poison),
      .wq_covers_read    (wq_covers_read),
      .wq_ins_covers     (wq_ins_covers),
      .wq_laddr_flat     (wq_laddr_flat),
      .rmw_wbl           (txq_rmw_wbl),
      .rmw_mask          (txq_rmw_mask),
      .fwd_wbl           (fwd_wbl),
      .young_wbl         (young_wbl)
  );

  // Export entry state
  assign txq_rq_valid = rq_valid_q;
  assign txq_rq_dep_valid = rq_dep_valid_q;
  assign txq_wq_valid = wq_valid_q;
  assign txq_wq_lock = wq_lock_q;
  assign txq_wq_ecc_wait = wq_valid_q & (wq_line_wait | wq_rmw_q);
  assign txq_wq_blocks_rd = wq_blocks_q;
  assign txq_wq_pred_valid = wq_pred_valid_q;

endmodule
