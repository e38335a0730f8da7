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
  localparam SLOT_W = ARD_RANK_W + ARD_BANK_W;
  localparam HALF_MASK_W = ARD_MASK_W / 2;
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
  output reg txq_rd_alloc_valid;
  output reg [RQ_W-1:0] txq_rd_alloc_idx;
  output reg [ARD_PORT_W-1:0] txq_rd_alloc_port;
  output reg txq_rd_alloc_int;
  output reg txq_wr_alloc_valid;
  output reg [WQ_W-1:0] txq_wr_alloc_idx;
  output reg [ARD_PORT_W-1:0] txq_wr_alloc_port;
  output reg [REL_W-1:0] txq_rd_rel_cnt;
  output reg [REL_W-1:0] txq_wr_rel_cnt;
  output reg [ARD_NPORT-1:0] txq_wr_vis;
  output reg txq_fwd_valid;
  output reg [ARD_WBL_W-1:0] txq_fwd_wbl;
  output reg [ARD_RBL_W-1:0] txq_fwd_rbl;
  output reg txq_mrg_valid;
  output reg [ARD_WBL_W-1:0] txq_mrg_src;
  output reg [ARD_WBL_W-1:0] txq_mrg_dst;
  output reg [ARD_MASK_W-1:0] txq_mrg_mask;
  output reg txq_free_valid;
  output reg [ARD_WBL_W-1:0] txq_free_wbl;
  output reg txq_rq_empty;
  output reg txq_wq_empty;
  output reg [ARD_NRANK-1:0] txq_rank_pending;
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
  output reg [RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  output reg [RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  output reg [RQ_N*ARD_COL_W-1:0] txq_rq_col;
  output reg [RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  output reg [RQ_N*ARD_RBL_W-1:0] txq_rq_rbl;
  output reg [RQ_N*ARD_TAG_KIND_W-1:0] txq_rq_kind;
  output [RQ_N-1:0] txq_rq_ecc_wait;
  output [RQ_N-1:0] txq_rq_fill_due;

  output [WQ_N-1:0] txq_wq_valid;
  output [WQ_N-1:0] txq_wq_ready;
  output [WQ_N-1:0] txq_wq_hit;
  output [WQ_N*ARD_RANK_W-1:0] txq_wq_rank;
  output reg [WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  output reg [WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  output reg [WQ_N*ARD_COL_W-1:0] txq_wq_col;
  output reg [WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  output reg [WQ_N*ARD_WBL_W-1:0] txq_wq_wbl;
  output reg [WQ_N*ARD_MASK_W-1:0] txq_wq_mask;
  output reg [WQ_N*ARD_WSRC_W-1:0] txq_wq_src;
  output reg [WQ_N*WORDS-1:0] txq_wq_poison;
  output [WQ_N-1:0] txq_wq_lock;
  output [WQ_N-1:0] txq_wq_ecc_wait;
  output reg txq_rd_dep_wr;
  output [WQ_N-1:0] txq_wq_blocks_rd;
  output [RQ_N-1:0] txq_rq_dep_valid;
  output [RQ_N*WQ_W-1:0] txq_rq_dep_idx;
  output [WQ_N-1:0] txq_wq_pred_valid;
  output [WQ_N*WQ_W-1:0] txq_wq_pred_idx;

  // Read entries
  reg [RQ_N-1:0] rq_valid_q;
  reg [RQ_N-1:0] rq_ready_q;
  reg [RQ_N-1:0] rq_hit_q;
  reg [RQ_N-1:0] rq_rank_q;
  reg [RQ_N-1:0] rq_dep_valid_q;
  reg [ARD_BANK_W-1:0] rq_bank_q[0:RQ_N-1];
  reg [ARD_ROW_W-1:0] rq_row_q[0:RQ_N-1];
  reg [ARD_COL_W-1:0] rq_col_q[0:RQ_N-1];
  reg [ARD_CLASS_W-1:0] rq_class_q[0:RQ_N-1];
  reg [ARD_RBL_W-1:0] rq_rbl_q[0:RQ_N-1];
  reg [ARD_LADDR_W-1:0] rq_laddr_q[0:RQ_N-1];
  reg [WQ_W-1:0] rq_dep_idx_q[0:RQ_N-1];
  reg [ARD_TAG_KIND_W-1:0] rq_kind_q[0:RQ_N-1];
  reg [RQ_N-1:0] rq_eline_q;

  // Write entries
  reg [WQ_N-1:0] wq_valid_q;
  reg [WQ_N-1:0] wq_ready_q;
  reg [WQ_N-1:0] wq_hit_q;
  reg [WQ_N-1:0] wq_rank_q;
  reg [WQ_N-1:0] wq_young_q;
  reg [WQ_N-1:0] wq_pred_valid_q;
  reg [WQ_N-1:0] wq_blocks_q;
  reg [WQ_N-1:0] wq_lock_q;
  reg [ARD_BANK_W-1:0] wq_bank_q[0:WQ_N-1];
  reg [ARD_ROW_W-1:0] wq_row_q[0:WQ_N-1];
  reg [ARD_COL_W-1:0] wq_col_q[0:WQ_N-1];
  reg [ARD_CLASS_W-1:0] wq_class_q[0:WQ_N-1];
  reg [ARD_WBL_W-1:0] wq_wbl_q[0:WQ_N-1];
  reg [ARD_MASK_W-1:0] wq_mask_q[0:WQ_N-1];
  reg [ARD_LADDR_W-1:0] wq_laddr_q[0:WQ_N-1];
  reg [WQ_W-1:0] wq_pred_idx_q[0:WQ_N-1];
  reg [RQ_N-1:0] wq_rdmask_q[0:WQ_N-1];
  reg [ARD_WSRC_W-1:0] wq_src_q[0:WQ_N-1];
  reg [WQ_N-1:0] wq_eline_q;
  reg [WQ_N-1:0] wq_port_q;
  reg [WQ_N-1:0] wq_elig_q;
  reg [WQ_N-1:0] wq_rmw_q;
  wire [WQ_N-1:0] wq_line_wait;
  reg [WORDS-1:0] wq_poison_q[0:WQ_N-1];

  // Read-modify-write
  wire rmw_block;
  wire rd_ins_fill;
  wire rmw_take;
  wire rq_alloc;
  reg [WQ_N-1:0] wq_rmw_d;
  reg [WQ_N-1:0] rmw_done_hot;

  // ECC line state
  wire rd_ins_eline;
  wire wr_ins_eline;
  wire rd_ins_port;
  wire wr_ins_port;
  wire [RQ_N-1:0] rq_ecc_ok_d;
  wire [WQ_N-1:0] wq_ecc_ok_d;
  reg [RQ_N-1:0] rq_rt;
  reg [RQ_N*ARD_LADDR_W-1:0] rq_laddr_flat;
  reg [RQ_N*ARD_ECC_LINE_W-1:0] rq_fill_line;
  reg [WQ_N*ARD_LADDR_W-1:0] wq_laddr_flat;

  // Copy slots
  reg fwd_active_q;
  reg fwd_settled_q;
  reg fwd_done_q;
  reg [WQ_W-1:0] fwd_idx_q;
  reg mrg_active_q;
  reg mrg_settled_q;
  reg mrg_done_q;
  reg mrg_copy_q;
  reg [WQ_W-1:0] mrg_idx_q;

  // Free pointers
  wire [RQ_W-1:0] rq_next_idx_q;
  wire rq_next_valid_q;
  wire [WQ_W-1:0] wq_next_idx_q;
  wire wq_next_valid_q;

  // Column issue decode
  reg [RQ_N-1:0] rd_issue_hot;
  reg [WQ_N-1:0] wr_issue_hot;

  // Insert compare
  reg [WQ_N-1:0] rd_young_hot;
  reg [WQ_N-1:0] wq_covers_read;
  reg [WQ_N-1:0] wr_line_hot;
  reg [WQ_N-1:0] wr_young_hot;
  reg [WQ_N-1:0] wr_covers_old;
  reg [RQ_N-1:0] wr_older_reads;
  reg [WQ_W-1:0] rd_young_idx;
  reg [WQ_W-1:0] wr_young_idx;
  reg rd_young_any;
  reg wr_young_any;

  // Insert row state
  reg rd_ins_open;
  reg wr_ins_open;
  reg [ARD_ROW_W-1:0] rd_ins_open_row;
  reg [ARD_ROW_W-1:0] wr_ins_open_row;
  reg rd_ins_hit;
  reg wr_ins_hit;
  integer bank_slot;

  // Insert decisions
  reg rd_fwd_ok;
  reg wr_merge_ok;
  reg wr_adopt;
  reg wr_line_waits;
  reg wr_same_read;
  wire rd_take;
  wire wr_take;
  wire rd_do_fwd;
  wire rd_do_entry;
  wire wr_do_merge;
  wire wr_do_entry;
  wire fwd_release;
  wire mrg_release;

  // Next state
  reg [RQ_N-1:0] rq_valid_d;
  reg [RQ_N-1:0] rq_dep_valid_d;
  reg [WQ_N-1:0] wq_valid_d;
  reg [WQ_N-1:0] wq_pred_valid_d;
  reg [WQ_N-1:0] wq_rdmask_any_d;
  reg [WQ_N-1:0] wq_lock_d;
  reg [RQ_N-1:0] rdmask_next;
  reg [ARD_NRANK-1:0] rank_pending_d;
  reg fwd_active_d;
  reg mrg_active_d;

  integer r;
  integer w;

  // Flag the words that a byte mask covers in full
  function automatic [WORDS-1:0] full_words;
    input [ARD_MASK_W-1:0] mask;
    integer word;
    begin
      for (word = 0; word < WORDS; word = word + 1) begin
        full_words[word] = &mask[word*8+:8];
      end
    end
  endfunction

  // Track this cycle's bank events on one entry's hit flag
  function automatic hit_next;
    input hit_now;
    input entry_rank;
    input [ARD_BANK_W-1:0] entry_bank;
    input [ARD_ROW_W-1:0] entry_row;
    input [1:0] ev_valid;
    input [2*ARD_CMD_W-1:0] ev_code;
    input [2*ARD_RANK_W-1:0] ev_rank;
    input [2*ARD_BANK_W-1:0] ev_bank;
    input [2*ARD_ROW_W-1:0] ev_row;
    input [1:0] ev_ap;
    integer slot;
    reg [ARD_CMD_W-1:0] code;
    begin
      hit_next = hit_now;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        code = ev_code[slot*ARD_CMD_W+:ARD_CMD_W];
        if (ev_valid[slot] && ev_rank[slot] == entry_rank) begin
          if (code == ARD_CMD_PREA || code == ARD_CMD_REFAB) begin
            hit_next = 1'b0;
          end else if (ev_bank[slot*ARD_BANK_W+:ARD_BANK_W] == entry_bank) begin
            if (code == ARD_CMD_ACT) begin
              hit_next = ev_row[slot*ARD_ROW_W+:ARD_ROW_W] == entry_row;
            end else if (code == ARD_CMD_PRE) begin
              hit_next = 1'b0;
            end else if ((code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR)
                         && ev_ap[slot]) begin
              hit_next = 1'b0;
            end
          end
        end
      end
    end
  endfunction

  // Free pointers
  ard_txq_free #(
      .N(RQ_N),
      .W(RQ_W)
  ) u_rq_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_map    (~rq_valid_q),
      .take        (rd_do_entry || rmw_block),
      .next_idx_q  (rq_next_idx_q),
      .next_valid_q(rq_next_valid_q)
  );

  ard_txq_free #(
      .N(WQ_N),
      .W(WQ_W)
  ) u_wq_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_map    (~wq_valid_q),
      .take        (wr_do_entry),
      .next_idx_q  (wq_next_idx_q),
      .next_valid_q(wq_next_valid_q)
  );

  // Request ECC lines for entries
  ard_txq_ecc u_ecc (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .rq_rt            (rq_rt),
      .rq_laddr         (rq_laddr_flat),
      .rq_late          (qos_rq_late),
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
      .rq_fill_due      (txq_rq_fill_due),
      .wq_ecc_ok_d      (wq_ecc_ok_d),
      .wq_ecc_wait      (wq_line_wait),
      .txq_ecc_req_valid(txq_ecc_req_valid),
      .txq_ecc_req_wr   (txq_ecc_req_wr),
      .txq_ecc_req_idx  (txq_ecc_req_idx),
      .txq_ecc_req_laddr(txq_ecc_req_laddr),
      .txq_ecc_req_rt   (txq_ecc_req_rt),
      .txq_ecc_req_port (txq_ecc_req_port)
  );

  // Look up the parent line of a returning RMW fill
  assign txq_rmw_wbl  = wq_wbl_q[dp_rmw_idx];
  assign txq_rmw_mask = wq_mask_q[dp_rmw_idx];

  // Decode column issues
  always @* begin
    rd_issue_hot = {RQ_N{1'b0}};
    wr_issue_hot = {WQ_N{1'b0}};
    if (bnk_col_issue_valid && !bnk_col_issue_wr) begin
      rd_issue_hot[bnk_col_issue_idx] = 1'b1;
    end
    if (bnk_col_issue_valid && bnk_col_issue_wr) begin
      wr_issue_hot[bnk_col_issue_idx[WQ_W-1:0]] = 1'b1;
    end
  end

  // Look up the open row of each insert's bank, then apply this cycle's events
  always @* begin
    rd_ins_open = 1'b0;
    wr_ins_open = 1'b0;
    rd_ins_open_row = {ARD_ROW_W{1'b0}};
    wr_ins_open_row = {ARD_ROW_W{1'b0}};
    for (bank_slot = 0; bank_slot < BANK_SLOTS; bank_slot = bank_slot + 1) begin
      if ({qos_rd_ins_rank, qos_rd_ins_bank} == bank_slot[SLOT_W-1:0]) begin
        rd_ins_open = bnk_open[bank_slot];
        rd_ins_open_row = bnk_open_row[bank_slot*ARD_ROW_W+:ARD_ROW_W];
      end
      if ({qos_wr_ins_rank, qos_wr_ins_bank} == bank_slot[SLOT_W-1:0]) begin
        wr_ins_open = bnk_open[bank_slot];
        wr_ins_open_row = bnk_open_row[bank_slot*ARD_ROW_W+:ARD_ROW_W];
      end
    end
    rd_ins_hit = hit_next(
      rd_ins_open && rd_ins_open_row == qos_rd_ins_row,
      qos_rd_ins_rank,
      qos_rd_ins_bank,
      qos_rd_ins_row,
      bnk_ev_valid,
      bnk_ev_code,
      bnk_ev_rank,
      bnk_ev_bank,
      bnk_ev_row,
      bnk_ev_ap
    );
    wr_ins_hit = hit_next(
      wr_ins_open && wr_ins_open_row == qos_wr_ins_row,
      qos_wr_ins_rank,
      qos_wr_ins_bank,
      qos_wr_ins_row,
      bnk_ev_valid,
      bnk_ev_code,
      bnk_ev_rank,
      bnk_ev_bank,
      bnk_ev_row,
      bnk_ev_ap
    );
  end

  // Compare insert lines with every entry. A write issuing this cycle is skipped, because it is no
  // longer a hazard and a pointer to it would dangle once its entry is reused.
  // ECC lines share bits 32:5 with data lines, so their kind is part of the compare.
  assign rd_ins_eline = qos_rd_ins_kind == ARD_TAG_ECCFILL;
  assign wr_ins_eline = qos_wr_ins_src == ARD_WSRC_ECCWB;
  assign rd_ins_port = qos_rd_ins_kind == ARD_TAG_PORT;
  assign wr_ins_port = qos_wr_ins_src == ARD_WSRC_PORT;

  always @* begin
    rd_young_idx = {WQ_W{1'b0}};
    wr_young_idx = {WQ_W{1'b0}};
    for (w = 0; w < WQ_N; w = w + 1) begin
      rd_young_hot[w] = wq_valid_q[w] && wq_young_q[w] && !wr_issue_hot[w] &&
          wq_laddr_q[w] == qos_rd_ins_laddr && wq_eline_q[w] == rd_ins_eline;
      wq_covers_read[w] = wq_port_q[w] && !(|wq_poison_q[w]) && (&wq_mask_q[w][HALF_MASK_W-1:0]) &&
          (!csr_bl32 || (&wq_mask_q[w][ARD_MASK_W-1:HALF_MASK_W]));
      wr_line_hot[w] = wq_valid_q[w] && wq_laddr_q[w] == qos_wr_ins_laddr &&
          wq_eline_q[w] == wr_ins_eline;
      wr_young_hot[w] = wr_line_hot[w] && wq_young_q[w] && !wr_issue_hot[w];
      wr_covers_old[w] = ~|(wq_mask_q[w] & ~qos_wr_ins_mask);
      if (rd_young_hot[w]) begin
        rd_young_idx = rd_young_idx | w[WQ_W-1:0];
      end
      if (wr_young_hot[w]) begin
        wr_young_idx = wr_young_idx | w[WQ_W-1:0];
      end
    end
    for (r = 0; r < RQ_N; r = r + 1) begin
      wr_older_reads[r] = rq_valid_q[r] && !rd_issue_hot[r] && rq_laddr_q[r] == qos_wr_ins_laddr &&
          rq_eline_q[r] == wr_ins_eline;
    end
    rd_young_any = |rd_young_hot;
    wr_young_any = |wr_young_hot;
  end

  // Decide forward, merge and hold
  always @* begin
    rd_fwd_ok = rd_ins_port && |(rd_young_hot & wq_covers_read & ~wq_lock_q & ~sch_wq_busy);
    wr_merge_ok = wr_ins_port && !qos_wr_ins_rmw && |(wr_young_hot & wq_port_q & ~wq_lock_q & ~sch_wq_busy & ~wq_blocks_q);
    wr_adopt = |(wr_young_hot & wr_covers_old);
    wr_line_waits = |(wr_line_hot & wq_blocks_q);
    wr_same_read = qos_rd_ins_valid && !rmw_block && qos_rd_ins_laddr == qos_wr_ins_laddr && rd_ins_eline == wr_ins_eline;
  end

  // A sub-word write takes the read free pointer for its fill, so it holds the read insert for a
  // cycle. The fill's fields and the pointer move on the registered request alone, which keeps the
  // write's insert decision off those paths. A pointer moved for a write that was held only skips a
  // free entry. An ECC fill waiting at the read insert goes first, because the sub-word write may be
  // held behind a write that needs that fill's line.
  assign rd_ins_fill = qos_rd_ins_valid && rd_ins_eline;
  assign rmw_block = qos_wr_ins_valid && qos_wr_ins_rmw && !rd_ins_fill;

  // A same-line read and write in one cycle take the read first, so the write waits a cycle.
  assign txq_rd_ins_ready = rq_next_valid_q && !(rd_fwd_ok && fwd_active_q) && !rmw_block;
  assign txq_wr_ins_ready = wq_next_valid_q && !wr_line_waits && !wr_same_read &&
      !(wr_merge_ok && mrg_active_q) && (!qos_wr_ins_rmw || (rq_next_valid_q && !rd_ins_fill));

  assign rd_take = qos_rd_ins_valid && txq_rd_ins_ready;
  assign wr_take = qos_wr_ins_valid && txq_wr_ins_ready;
  assign rd_do_fwd = rd_take && rd_fwd_ok;
  assign rd_do_entry = rd_take && !rd_fwd_ok;
  assign wr_do_merge = wr_take && wr_merge_ok;
  assign wr_do_entry = wr_take && !wr_merge_ok;
  assign rmw_take = wr_do_entry && qos_wr_ins_rmw;
  assign rq_alloc = rd_do_entry || rmw_take;

  // Keep a slot's lock for at least two cycles, even for an adopting merge without a copy. A pick
  // that sampled the entry in the decision cycle reaches the bank unit's lock check two cycles later.
  assign fwd_release = fwd_active_q && fwd_settled_q && (fwd_done_q || axi_fwd_done);
  assign mrg_release = mrg_active_q && mrg_settled_q && (mrg_done_q || axi_merge_done || !mrg_copy_q);

  // Compute control next state
  always @* begin
    fwd_active_d   = rd_do_fwd || (fwd_active_q && !fwd_release);
    mrg_active_d   = wr_do_merge || (mrg_active_q && !mrg_release);
    rank_pending_d = {ARD_NRANK{1'b0}};
    for (r = 0; r < RQ_N; r = r + 1) begin
      rq_valid_d[r] = (rq_valid_q[r] && !rd_issue_hot[r]) ||
          (rq_alloc && rq_next_idx_q == r[RQ_W-1:0]);
      if (rq_alloc && rq_next_idx_q == r[RQ_W-1:0]) begin
        rq_dep_valid_d[r] = rmw_take ? wr_young_any : rd_young_any;
      end else begin
        rq_dep_valid_d[r] = rq_dep_valid_q[r] && !wr_issue_hot[rq_dep_idx_q[r]];
      end
      if (rq_valid_d[r]) begin
        rank_pending_d[(rq_alloc && rq_next_idx_q == r[RQ_W-1:0]) ?
                       (rmw_take ? qos_wr_ins_rank : qos_rd_ins_rank) : rq_rank_q[r]] = 1'b1;
      end
    end
    for (w = 0; w < WQ_N; w = w + 1) begin
      wq_valid_d[w] = (wq_valid_q[w] && !wr_issue_hot[w]) ||
          (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]);
      if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
        wq_pred_valid_d[w] = wr_young_any;
        rdmask_next = wr_older_reads;
      end else begin
        wq_pred_valid_d[w] = wq_pred_valid_q[w] && !wr_issue_hot[wq_pred_idx_q[w]];
        rdmask_next = wq_rdmask_q[w] & ~rd_issue_hot;
      end
      wq_rdmask_any_d[w] = |rdmask_next;
      rmw_done_hot[w] = dp_rmw_done_valid && dp_rmw_done_idx == w[WQ_W-1:0];
      if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
        wq_rmw_d[w] = qos_wr_ins_rmw;
      end else begin
        wq_rmw_d[w] = wq_rmw_q[w] && !rmw_done_hot[w];
      end
      wq_lock_d[w] = wq_rmw_d[w] ||
          (fwd_active_d && (rd_do_fwd ? rd_young_idx : fwd_idx_q) == w[WQ_W-1:0]) ||
          (mrg_active_d && (wr_do_merge ? wr_young_idx : mrg_idx_q) == w[WQ_W-1:0]);
      if (wq_valid_d[w]) begin
        rank_pending_d[(wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) ?
                       qos_wr_ins_rank : wq_rank_q[w]] = 1'b1;
      end
    end
  end

  // Update read entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q <= {RQ_N{1'b0}};
      rq_ready_q <= {RQ_N{1'b0}};
      rq_hit_q <= {RQ_N{1'b0}};
      rq_rank_q <= {RQ_N{1'b0}};
      rq_dep_valid_q <= {RQ_N{1'b0}};
      for (r = 0; r < RQ_N; r = r + 1) begin
        rq_bank_q[r] <= {ARD_BANK_W{1'b0}};
        rq_row_q[r] <= {ARD_ROW_W{1'b0}};
        rq_col_q[r] <= {ARD_COL_W{1'b0}};
        rq_class_q[r] <= {ARD_CLASS_W{1'b0}};
        rq_rbl_q[r] <= {ARD_RBL_W{1'b0}};
        rq_laddr_q[r] <= {ARD_LADDR_W{1'b0}};
        rq_dep_idx_q[r] <= {WQ_W{1'b0}};
        rq_kind_q[r] <= ARD_TAG_PORT;
      end
      rq_eline_q <= {RQ_N{1'b0}};
    end else begin
      rq_valid_q <= rq_valid_d;
      rq_dep_valid_q <= rq_dep_valid_d;
      rq_ready_q <= rq_valid_d & ~rq_dep_valid_d & rq_ecc_ok_d;
      for (r = 0; r < RQ_N; r = r + 1) begin
        if (rmw_block && rq_next_idx_q == r[RQ_W-1:0]) begin
          rq_rank_q[r] <= qos_wr_ins_rank;
          rq_bank_q[r] <= qos_wr_ins_bank;
          rq_row_q[r] <= qos_wr_ins_row;
          rq_col_q[r] <= qos_wr_ins_col;
          rq_class_q[r] <= qos_wr_ins_class;
          rq_rbl_q[r] <= {{(ARD_RBL_W - WQ_W) {1'b0}}, wq_next_idx_q};
          rq_laddr_q[r] <= qos_wr_ins_laddr;
          rq_dep_idx_q[r] <= wr_young_idx;
          rq_hit_q[r] <= wr_ins_hit;
          rq_kind_q[r] <= ARD_TAG_INTERNAL;
          rq_eline_q[r] <= 1'b0;
        end else if (rd_do_entry && rq_next_idx_q == r[RQ_W-1:0]) begin
          rq_rank_q[r] <= qos_rd_ins_rank;
          rq_bank_q[r] <= qos_rd_ins_bank;
          rq_row_q[r] <= qos_rd_ins_row;
          rq_col_q[r] <= qos_rd_ins_col;
          rq_class_q[r] <= qos_rd_ins_class;
          rq_rbl_q[r] <= qos_rd_ins_rbl;
          rq_laddr_q[r] <= qos_rd_ins_laddr;
          rq_dep_idx_q[r] <= rd_young_idx;
          rq_hit_q[r] <= rd_ins_hit;
          rq_kind_q[r] <= qos_rd_ins_kind;
          rq_eline_q[r] <= rd_ins_eline;
        end else begin
          rq_hit_q[r] <= hit_next(
              rq_hit_q[r],
              rq_rank_q[r],
              rq_bank_q[r],
              rq_row_q[r],
              bnk_ev_valid,
              bnk_ev_code,
              bnk_ev_rank,
              bnk_ev_bank,
              bnk_ev_row,
              bnk_ev_ap
          );
        end
      end
    end
  end

  // Update write entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= {WQ_N{1'b0}};
      wq_ready_q <= {WQ_N{1'b0}};
      wq_hit_q <= {WQ_N{1'b0}};
      wq_rank_q <= {WQ_N{1'b0}};
      wq_young_q <= {WQ_N{1'b0}};
      wq_pred_valid_q <= {WQ_N{1'b0}};
      wq_blocks_q <= {WQ_N{1'b0}};
      wq_lock_q <= {WQ_N{1'b0}};
      wq_elig_q <= {WQ_N{1'b0}};
      wq_eline_q <= {WQ_N{1'b0}};
      wq_port_q <= {WQ_N{1'b0}};
      wq_rmw_q <= {WQ_N{1'b0}};
      for (w = 0; w < WQ_N; w = w + 1) begin
        wq_poison_q[w] <= {WORDS{1'b0}};
        wq_bank_q[w] <= {ARD_BANK_W{1'b0}};
        wq_row_q[w] <= {ARD_ROW_W{1'b0}};
        wq_col_q[w] <= {ARD_COL_W{1'b0}};
        wq_class_q[w] <= {ARD_CLASS_W{1'b0}};
        wq_wbl_q[w] <= {ARD_WBL_W{1'b0}};
        wq_mask_q[w] <= {ARD_MASK_W{1'b0}};
        wq_laddr_q[w] <= {ARD_LADDR_W{1'b0}};
        wq_pred_idx_q[w] <= {WQ_W{1'b0}};
        wq_rdmask_q[w] <= {RQ_N{1'b0}};
        wq_src_q[w] <= ARD_WSRC_PORT;
      end
    end else begin
      wq_valid_q <= wq_valid_d;
      wq_pred_valid_q <= wq_pred_valid_d;
      wq_lock_q <= wq_lock_d;
      wq_rmw_q <= wq_rmw_d;
      wq_elig_q <= wq_valid_d & ~wq_pred_valid_d & ~wq_rdmask_any_d & ~wq_lock_d;
      wq_ready_q <= wq_valid_d & ~wq_pred_valid_d & ~wq_rdmask_any_d & ~wq_lock_d & wq_ecc_ok_d;
      for (w = 0; w < WQ_N; w = w + 1) begin
        if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
          wq_rank_q[w] <= qos_wr_ins_rank;
          wq_bank_q[w] <= qos_wr_ins_bank;
          wq_row_q[w] <= qos_wr_ins_row;
          wq_col_q[w] <= qos_wr_ins_col;
          wq_class_q[w] <= qos_wr_ins_class;
          wq_wbl_q[w] <= qos_wr_ins_wbl;
          wq_mask_q[w] <= qos_wr_ins_mask;
          wq_laddr_q[w] <= qos_wr_ins_laddr;
          wq_pred_idx_q[w] <= wr_young_idx;
          wq_rdmask_q[w] <= wr_older_reads;
          wq_young_q[w] <= 1'b1;
          wq_blocks_q[w] <= 1'b0;
          wq_hit_q[w] <= wr_ins_hit;
          wq_src_q[w] <= qos_wr_ins_src;
          wq_eline_q[w] <= wr_ins_eline;
          wq_port_q[w] <= wr_ins_port;
          wq_poison_q[w] <= {WORDS{1'b0}};
        end else begin
          wq_rdmask_q[w] <= wq_rdmask_q[w] & ~rd_issue_hot;
          wq_hit_q[w] <= hit_next(
              wq_hit_q[w],
              wq_rank_q[w],
              wq_bank_q[w],
              wq_row_q[w],
              bnk_ev_valid,
              bnk_ev_code,
              bnk_ev_rank,
              bnk_ev_bank,
              bnk_ev_row,
              bnk_ev_ap
          );

          // Hand the youngest mark of the line to a new entry
          if (wr_issue_hot[w] || (wr_do_entry && wr_young_hot[w])) begin
            wq_young_q[w] <= 1'b0;
          end

          // Mark a write that a new read or RMW fill waits for
          if (wr_issue_hot[w]) begin
            wq_blocks_q[w] <= 1'b0;
          end else if ((rd_do_entry && rd_young_hot[w]) || (rmw_take && wr_young_hot[w])) begin
            wq_blocks_q[w] <= 1'b1;
          end

          // Merge a covering write by adopting its line, else by ORing masks
          if (wr_do_merge && wr_young_hot[w]) begin
            if (wr_adopt) begin
              wq_wbl_q[w]  <= qos_wr_ins_wbl;
              wq_mask_q[w] <= qos_wr_ins_mask;
            end else begin
              wq_mask_q[w] <= wq_mask_q[w] | qos_wr_ins_mask;
            end
            wq_poison_q[w] <= wq_poison_q[w] & ~full_words(qos_wr_ins_mask);
          end

          // Complete the line after its RMW merge, poisoning words whose fill failed
          if (rmw_done_hot[w]) begin
            wq_mask_q[w] <= csr_bl32 ? {ARD_MASK_W{1'b1}} : {{HALF_MASK_W{1'b0}}, {HALF_MASK_W{1'b1}}};
            wq_poison_q[w] <= dp_rmw_done_poison & ~full_words(wq_mask_q[w]);
          end
        end
      end
    end
  end

  // Track the forward and merge copies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_active_q  <= 1'b0;
      fwd_settled_q <= 1'b0;
      fwd_done_q    <= 1'b0;
      fwd_idx_q     <= {WQ_W{1'b0}};
      mrg_active_q  <= 1'b0;
      mrg_settled_q <= 1'b0;
      mrg_done_q    <= 1'b0;
      mrg_copy_q    <= 1'b0;
      mrg_idx_q     <= {WQ_W{1'b0}};
    end else begin
      fwd_active_q <= fwd_active_d;
      if (rd_do_fwd) begin
        fwd_idx_q     <= rd_young_idx;
        fwd_settled_q <= 1'b0;
        fwd_done_q    <= 1'b0;
      end else if (fwd_active_q) begin
        fwd_settled_q <= 1'b1;
        fwd_done_q    <= fwd_done_q || axi_fwd_done;
      end
      mrg_active_q <= mrg_active_d;
      if (wr_do_merge) begin
        mrg_idx_q     <= wr_young_idx;
        mrg_copy_q    <= !wr_adopt;
        mrg_settled_q <= 1'b0;
        mrg_done_q    <= 1'b0;
      end else if (mrg_active_q) begin
        mrg_settled_q <= 1'b1;
        mrg_done_q    <= mrg_done_q || axi_merge_done;
      end
    end
  end

  // Register insert results and releases
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_rd_alloc_valid <= 1'b0;
      txq_rd_alloc_idx <= {RQ_W{1'b0}};
      txq_rd_alloc_port <= {ARD_PORT_W{1'b0}};
      txq_rd_alloc_int <= 1'b0;
      txq_wr_alloc_valid <= 1'b0;
      txq_wr_alloc_idx <= {WQ_W{1'b0}};
      txq_wr_alloc_port <= {ARD_PORT_W{1'b0}};
      txq_rd_rel_cnt <= {REL_W{1'b0}};
      txq_wr_rel_cnt <= {REL_W{1'b0}};
      txq_wr_vis <= {ARD_NPORT{1'b0}};
      txq_fwd_valid <= 1'b0;
      txq_fwd_wbl <= {ARD_WBL_W{1'b0}};
      txq_fwd_rbl <= {ARD_RBL_W{1'b0}};
      txq_mrg_valid <= 1'b0;
      txq_mrg_src <= {ARD_WBL_W{1'b0}};
      txq_mrg_dst <= {ARD_WBL_W{1'b0}};
      txq_mrg_mask <= {ARD_MASK_W{1'b0}};
      txq_free_valid <= 1'b0;
      txq_free_wbl <= {ARD_WBL_W{1'b0}};
      txq_rq_empty <= 1'b1;
      txq_wq_empty <= 1'b1;
      txq_rank_pending <= {ARD_NRANK{1'b0}};
      txq_rd_dep_wr <= 1'b0;
    end else begin
      txq_rd_alloc_valid <= rq_alloc;
      txq_rd_alloc_idx <= rq_next_idx_q;
      txq_rd_alloc_port <= rmw_take ? {ARD_PORT_W{1'b0}} : qos_rd_ins_port;
      txq_rd_alloc_int <= rmw_take || !rd_ins_port;
      txq_wr_alloc_valid <= wr_do_entry;
      txq_wr_alloc_idx <= wq_next_idx_q;
      txq_wr_alloc_port <= qos_wr_ins_port;
      txq_rd_rel_cnt <= {1'b0, |rd_issue_hot} + {1'b0, fwd_release};
      txq_wr_rel_cnt <= {1'b0, |wr_issue_hot} + {1'b0, wr_do_merge};
      txq_wr_vis <= {ARD_NPORT{1'b0}};
      if (wr_take && wr_ins_port) begin
        txq_wr_vis[qos_wr_ins_port] <= 1'b1;
      end
      txq_fwd_valid <= rd_do_fwd;
      txq_fwd_wbl <= wq_wbl_q[rd_young_idx];
      txq_fwd_rbl <= qos_rd_ins_rbl;
      txq_mrg_valid <= wr_do_merge && !wr_adopt;
      txq_mrg_src <= qos_wr_ins_wbl;
      txq_mrg_dst <= wq_wbl_q[wr_young_idx];
      txq_mrg_mask <= qos_wr_ins_mask;
      txq_free_valid <= wr_do_merge && wr_adopt;
      txq_free_wbl <= wq_wbl_q[wr_young_idx];
      txq_rq_empty <= !(|rq_valid_d) && !fwd_active_d;
      txq_wq_empty <= !(|wq_valid_d) && !mrg_active_d;
      txq_rank_pending <= rank_pending_d;
      txq_rd_dep_wr <= |(rq_valid_d & rq_dep_valid_d);
    end
  end

  // Pack entry state
  assign txq_rq_valid = rq_valid_q;
  assign txq_rq_ready = rq_ready_q;
  assign txq_rq_hit = rq_hit_q;
  assign txq_rq_rank = rq_rank_q;
  assign txq_wq_valid = wq_valid_q;
  assign txq_wq_ready = wq_ready_q;
  assign txq_wq_hit = wq_hit_q;
  assign txq_wq_rank = wq_rank_q;
  assign txq_wq_lock = wq_lock_q;
  assign txq_wq_ecc_wait = wq_valid_q & (wq_line_wait | wq_rmw_q);
  assign txq_wq_blocks_rd = wq_blocks_q;
  assign txq_rq_dep_valid = rq_dep_valid_q;

  // Export the write each read waits for
  genvar gdep;
  generate
    for (gdep = 0; gdep < RQ_N; gdep = gdep + 1) begin : g_dep
      assign txq_rq_dep_idx[gdep*WQ_W+:WQ_W] = rq_dep_idx_q[gdep];
    end
  endgenerate

  // Export the older same-line write each write waits for
  assign txq_wq_pred_valid = wq_pred_valid_q;
  generate
    for (gdep = 0; gdep < WQ_N; gdep = gdep + 1) begin : g_pred
      assign txq_wq_pred_idx[gdep*WQ_W+:WQ_W] = wq_pred_idx_q[gdep];
    end
  endgenerate

  always @* begin
    for (r = 0; r < RQ_N; r = r + 1) begin
      txq_rq_bank[r*ARD_BANK_W+:ARD_BANK_W] = rq_bank_q[r];
      txq_rq_row[r*ARD_ROW_W+:ARD_ROW_W] = rq_row_q[r];
      txq_rq_col[r*ARD_COL_W+:ARD_COL_W] = rq_col_q[r];
      txq_rq_class[r*ARD_CLASS_W+:ARD_CLASS_W] = rq_class_q[r];
      txq_rq_rbl[r*ARD_RBL_W+:ARD_RBL_W] = rq_rbl_q[r];
      txq_rq_kind[r*ARD_TAG_KIND_W+:ARD_TAG_KIND_W] = rq_kind_q[r];
      rq_rt[r] = rq_class_q[r] == ARD_CLASS_RT;
      rq_laddr_flat[r*ARD_LADDR_W+:ARD_LADDR_W] = rq_laddr_q[r];
      rq_fill_line[r*ARD_ECC_LINE_W+:ARD_ECC_LINE_W] = rq_rbl_q[r][ARD_ECC_LINE_W-1:0];
    end
    for (w = 0; w < WQ_N; w = w + 1) begin
      txq_wq_bank[w*ARD_BANK_W+:ARD_BANK_W] = wq_bank_q[w];
      txq_wq_row[w*ARD_ROW_W+:ARD_ROW_W] = wq_row_q[w];
      txq_wq_col[w*ARD_COL_W+:ARD_COL_W] = wq_col_q[w];
      txq_wq_class[w*ARD_CLASS_W+:ARD_CLASS_W] = wq_class_q[w];
      txq_wq_wbl[w*ARD_WBL_W+:ARD_WBL_W] = wq_wbl_q[w];
      txq_wq_mask[w*ARD_MASK_W+:ARD_MASK_W] = wq_mask_q[w];
      txq_wq_src[w*ARD_WSRC_W+:ARD_WSRC_W] = wq_src_q[w];
      txq_wq_poison[w*WORDS+:WORDS] = wq_poison_q[w];
      wq_laddr_flat[w*ARD_LADDR_W+:ARD_LADDR_W] = wq_laddr_q[w];
    end
  end

endmodule
