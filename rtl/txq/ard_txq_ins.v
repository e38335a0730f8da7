// Queue insert, free pointers and copy slots

module ard_txq_ins (
    clk,
    rst_n,
    csr_ecc_en,
    qos_rd_ins_valid,
    qos_rd_ins_port,
    qos_rd_ins_kind,
    qos_rd_ins_laddr,
    qos_rd_ins_rank,
    qos_rd_ins_bank,
    qos_rd_ins_row,
    qos_rd_ins_rbl,
    qos_wr_ins_valid,
    qos_wr_ins_port,
    qos_wr_ins_src,
    qos_wr_ins_rmw,
    qos_wr_ins_laddr,
    qos_wr_ins_rank,
    qos_wr_ins_bank,
    qos_wr_ins_row,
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
    sch_wq_busy,
    sch_wq_due,
    axi_merge_done,
    axi_fwd_done,
    qos_wr_hold_busy,
    qos_wr_ins_line_held,
    rq_valid_q,
    rq_valid_d,
    rq_eline_q,
    rq_laddr_flat,
    rq_rank_pending,
    wq_valid_q,
    wq_valid_d,
    wq_eline_q,
    wq_port_q,
    wq_lock_q,
    wq_laddr_flat,
    wq_covers_read,
    wq_ins_covers,
    wq_rank_pending,
    fwd_wbl,
    young_wbl,
    rd_issue_hot,
    wr_issue_hot,
    rd_ins_hit,
    wr_ins_hit,
    rd_ins_eline,
    wr_ins_eline,
    rd_ins_port,
    wr_ins_port,
    rmw_block,
    rmw_take,
    wr_line_waits,
    rq_alloc,
    rd_do_entry,
    wr_do_merge,
    wr_do_entry,
    rq_next_idx_q,
    rq_next_valid_q,
    wq_next_idx_q,
    wq_next_valid_q,
    rd_young_idx,
    wr_young_idx,
    wr_young_hot,
    wr_adopt,
    rq_dep_valid_q,
    rq_dep_keep,
    rd_young_any,
    wr_young_any,
    rq_dep_idx,
    wq_young_q,
    wq_blocks_q,
    wq_pred_valid_q,
    wq_pred_keep,
    wq_pred_idx,
    wq_rdmask_keep,
    wr_older_any,
    rq_war_q,
    fwd_active_q,
    fwd_idx_q,
    mrg_active_q,
    mrg_idx_q,
    copy_lock,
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
    txq_rd_dep_wr
);

  // Only widths and tag codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RQ_N = ARD_RQ_N;
  localparam RQ_W = ARD_RQ_W;
  localparam WQ_N = ARD_WQ_N;
  localparam WQ_W = ARD_WQ_W;
  localparam BANK_SLOTS = ARD_NRANK * ARD_NBANK;
  localparam SLOT_W = ARD_RANK_W + ARD_BANK_W;
  localparam REL_W = 2;

  input clk;
  input rst_n;
  input csr_ecc_en;

  input qos_rd_ins_valid;
  input [ARD_PORT_W-1:0] qos_rd_ins_port;
  input [ARD_TAG_KIND_W-1:0] qos_rd_ins_kind;
  input [ARD_LADDR_W-1:0] qos_rd_ins_laddr;
  input [ARD_RANK_W-1:0] qos_rd_ins_rank;
  input [ARD_BANK_W-1:0] qos_rd_ins_bank;
  input [ARD_ROW_W-1:0] qos_rd_ins_row;
  input [ARD_RBL_W-1:0] qos_rd_ins_rbl;
  input qos_wr_ins_valid;
  input [ARD_PORT_W-1:0] qos_wr_ins_port;
  input [ARD_WSRC_W-1:0] qos_wr_ins_src;
  input qos_wr_ins_rmw;
  input [ARD_LADDR_W-1:0] qos_wr_ins_laddr;
  input [ARD_RANK_W-1:0] qos_wr_ins_rank;
  input [ARD_BANK_W-1:0] qos_wr_ins_bank;
  input [ARD_ROW_W-1:0] qos_wr_ins_row;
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
  input [WQ_N-1:0] sch_wq_busy;
  input [WQ_N-1:0] sch_wq_due;
  input axi_merge_done;
  input axi_fwd_done;
  input qos_wr_hold_busy;
  input qos_wr_ins_line_held;

  input [RQ_N-1:0] rq_valid_q;
  input [RQ_N-1:0] rq_valid_d;
  input [RQ_N-1:0] rq_eline_q;
  input [RQ_N*ARD_LADDR_W-1:0] rq_laddr_flat;
  input [ARD_NRANK-1:0] rq_rank_pending;
  input [WQ_N-1:0] wq_valid_q;
  input [WQ_N-1:0] wq_valid_d;
  input [WQ_N-1:0] wq_eline_q;
  input [WQ_N-1:0] wq_port_q;
  input [WQ_N-1:0] wq_lock_q;
  input [WQ_N*ARD_LADDR_W-1:0] wq_laddr_flat;
  input [WQ_N-1:0] wq_covers_read;
  input [WQ_N-1:0] wq_ins_covers;
  input [ARD_NRANK-1:0] wq_rank_pending;
  input [ARD_WBL_W-1:0] fwd_wbl;
  input [ARD_WBL_W-1:0] young_wbl;

  output reg [RQ_N-1:0] rd_issue_hot;
  output reg [WQ_N-1:0] wr_issue_hot;
  output rd_ins_hit;
  output wr_ins_hit;
  output rd_ins_eline;
  output wr_ins_eline;
  output rd_ins_port;
  output wr_ins_port;
  output rmw_block;
  output rmw_take;
  output wr_line_waits;
  output rq_alloc;
  output rd_do_entry;
  output wr_do_merge;
  output wr_do_entry;
  output [RQ_W-1:0] rq_next_idx_q;
  output rq_next_valid_q;
  output [WQ_W-1:0] wq_next_idx_q;
  output wq_next_valid_q;

  output [WQ_W-1:0] rd_young_idx;
  output [WQ_W-1:0] wr_young_idx;
  output [WQ_N-1:0] wr_young_hot;
  output wr_adopt;
  output [RQ_N-1:0] rq_dep_valid_q;
  output [RQ_N-1:0] rq_dep_keep;
  output rd_young_any;
  output wr_young_any;
  output [RQ_N*WQ_W-1:0] rq_dep_idx;
  output [WQ_N-1:0] wq_young_q;
  output [WQ_N-1:0] wq_blocks_q;
  output [WQ_N-1:0] wq_pred_valid_q;
  output [WQ_N-1:0] wq_pred_keep;
  output [WQ_N*WQ_W-1:0] wq_pred_idx;
  output [WQ_N-1:0] wq_rdmask_keep;
  output wr_older_any;
  output [RQ_N-1:0] rq_war_q;

  output reg fwd_active_q;
  output reg [WQ_W-1:0] fwd_idx_q;
  output reg mrg_active_q;
  output reg [WQ_W-1:0] mrg_idx_q;
  output reg [WQ_N-1:0] copy_lock;

  output txq_rd_ins_ready;
  output txq_wr_ins_ready;
  output txq_wr_ins_held;
  output txq_wr_ins_wait_valid;
  output [WQ_W-1:0] txq_wr_ins_wait_idx;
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
  output reg txq_rd_dep_wr;

  // Copy slots
  reg fwd_settled_q;
  reg fwd_done_q;
  reg mrg_settled_q;
  reg mrg_done_q;
  reg mrg_copy_q;
  reg fwd_active_d;
  reg mrg_active_d;

  // Insert row state
  reg rd_ins_open;
  reg wr_ins_open;
  reg [ARD_ROW_W-1:0] rd_ins_open_row;
  reg [ARD_ROW_W-1:0] wr_ins_open_row;
  integer bank_slot;
  integer w;

  // Insert decisions
  wire rd_fwd_ok;
  wire wr_merge_ok;
  wire rd_ins_fill;
  wire wr_same_read;
  wire rd_take;
  wire rd_do_fwd;
  wire wr_take;
  wire fwd_release;
  wire mrg_release;
  wire wr_rmw_waits;
  wire [RQ_N-1:0] rq_dep_valid_d;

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
  end

  ard_txq_hit u_rd_ins_hit (
      .hit_now   (rd_ins_open && rd_ins_open_row == qos_rd_ins_row),
      .entry_rank(qos_rd_ins_rank),
      .entry_bank(qos_rd_ins_bank),
      .entry_row (qos_rd_ins_row),
      .ev_valid  (bnk_ev_valid),
      .ev_code   (bnk_ev_code),
      .ev_rank   (bnk_ev_rank),
      .ev_bank   (bnk_ev_bank),
      .ev_row    (bnk_ev_row),
      .ev_ap     (bnk_ev_ap),
      .hit_next  (rd_ins_hit)
  );

  ard_txq_hit u_wr_ins_hit (
      .hit_now   (wr_ins_open && wr_ins_open_row == qos_wr_ins_row),
      .entry_rank(qos_wr_ins_rank),
      .entry_bank(qos_wr_ins_bank),
      .entry_row (qos_wr_ins_row),
      .ev_valid  (bnk_ev_valid),
      .ev_code   (bnk_ev_code),
      .ev_rank   (bnk_ev_rank),
      .ev_bank   (bnk_ev_bank),
      .ev_row    (bnk_ev_row),
      .ev_ap     (bnk_ev_ap),
      .hit_next  (wr_ins_hit)
  );

  // Compare insert lines with the entries
  ard_txq_dep u_dep (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_ecc_en      (csr_ecc_en),
      .qos_rd_ins_laddr(qos_rd_ins_laddr),
      .qos_wr_ins_rmw  (qos_wr_ins_rmw),
      .qos_wr_ins_laddr(qos_wr_ins_laddr),
      .rd_ins_eline    (rd_ins_eline),
      .wr_ins_eline    (wr_ins_eline),
      .rd_ins_port     (rd_ins_port),
      .wr_ins_port     (wr_ins_port),
      .rd_issue_hot    (rd_issue_hot),
      .wr_issue_hot    (wr_issue_hot),
      .sch_wq_busy     (sch_wq_busy),
      .sch_wq_due      (sch_wq_due),
      .rq_valid_q      (rq_valid_q),
      .rq_eline_q      (rq_eline_q),
      .rq_laddr_flat   (rq_laddr_flat),
      .wq_valid_q      (wq_valid_q),
      .wq_eline_q      (wq_eline_q),
      .wq_port_q       (wq_port_q),
      .wq_lock_q       (wq_lock_q),
      .wq_laddr_flat   (wq_laddr_flat),
      .wq_covers_read  (wq_covers_read),
      .wq_ins_covers   (wq_ins_covers),
      .rmw_block       (rmw_block),
      .rmw_take        (rmw_take),
      .rd_do_entry     (rd_do_entry),
      .wr_do_entry     (wr_do_entry),
      .rq_alloc        (rq_alloc),
      .rq_next_idx_q   (rq_next_idx_q),
      .wq_next_idx_q   (wq_next_idx_q),
      .rd_young_idx    (rd_young_idx),
      .wr_young_idx    (wr_young_idx),
      .wr_young_hot    (wr_young_hot),
      .rd_fwd_ok       (rd_fwd_ok),
      .wr_merge_ok     (wr_merge_ok),
      .wr_adopt        (wr_adopt),
      .wr_line_waits   (wr_line_waits),
      .wr_rmw_waits    (wr_rmw_waits),
      .rq_dep_valid_q  (rq_dep_valid_q),
      .rq_dep_valid_d  (rq_dep_valid_d),
      .rq_dep_keep     (rq_dep_keep),
      .rd_young_any    (rd_young_any),
      .wr_young_any    (wr_young_any),
      .rq_dep_idx      (rq_dep_idx),
      .wq_young_q      (wq_young_q),
      .wq_blocks_q     (wq_blocks_q),
      .wq_pred_valid_q (wq_pred_valid_q),
      .wq_pred_keep    (wq_pred_keep),
      .wq_pred_idx     (wq_pred_idx),
      .wq_rdmask_keep  (wq_rdmask_keep),
      .wr_older_any    (wr_older_any),
      .rq_war_q        (rq_war_q)
  );

  // Decode insert kinds
  assign rd_ins_eline = qos_rd_ins_kind == ARD_TAG_ECCFILL;
  assign wr_ins_eline = qos_wr_ins_src == ARD_WSRC_ECCWB;
  assign rd_ins_port = qos_rd_ins_kind == ARD_TAG_PORT;
  assign wr_ins_port = qos_wr_ins_src == ARD_WSRC_PORT;
  assign wr_same_read = qos_rd_ins_valid && !rmw_block && qos_rd_ins_laddr == qos_wr_ins_laddr && rd_ins_eline == wr_ins_eline;

  // A sub-word write takes the read free pointer for its fill, so it holds the read insert in the
  // cycle in which it goes. The request carries every condition of that write's insert, so the fill's
  // fields and the pointer never move for a write that stays. A write that waits for its line holds
  // no read, which keeps the insert latency of reads while the write waits. An ECC fill waiting at
  // the read insert goes first, because the sub-word write may be held behind a write that needs
  // that fill's line.
  assign rd_ins_fill = qos_rd_ins_valid && rd_ins_eline;
  assign rmw_block = qos_wr_ins_valid && qos_wr_ins_rmw && !rd_ins_fill && !wr_rmw_waits && !qos_wr_ins_line_held &&
      rq_next_valid_q && wq_next_valid_q;

  // A same-line read and write in one cycle take the read first, so the write waits a cycle.
  assign txq_rd_ins_ready = rq_next_valid_q && !(rd_fwd_ok && fwd_active_q) && !rmw_block;
  // A port write that the arbiter holds behind an earlier held write of its line is held the same way.
  assign txq_wr_ins_ready = wq_next_valid_q && !wr_line_waits && !qos_wr_ins_line_held && !wr_same_read &&
      !(wr_merge_ok && mrg_active_q) && (!qos_wr_ins_rmw || (rq_next_valid_q && !rd_ins_fill));

  // Report a write held for its line and the youngest write it waits for
  assign txq_wr_ins_held = qos_wr_ins_valid && (wr_line_waits || qos_wr_ins_line_held);
  assign txq_wr_ins_wait_valid = |wr_young_hot;
  assign txq_wr_ins_wait_idx = wr_young_idx;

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

  // Compute copy slot next state and the entries they lock
  always @* begin
    fwd_active_d = rd_do_fwd || (fwd_active_q && !fwd_release);
    mrg_active_d = wr_do_merge || (mrg_active_q && !mrg_release);
    for (w = 0; w < WQ_N; w = w + 1) begin
      copy_lock[w] = (fwd_active_d && (rd_do_fwd ? rd_young_idx : fwd_idx_q) == w[WQ_W-1:0]) ||
          (mrg_active_d && (wr_do_merge ? wr_young_idx : mrg_idx_q) == w[WQ_W-1:0]);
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
      txq_fwd_wbl <= fwd_wbl;
      txq_fwd_rbl <= qos_rd_ins_rbl;
      txq_mrg_valid <= wr_do_merge && !wr_adopt;
      txq_mrg_src <= qos_wr_ins_wbl;
      txq_mrg_dst <= young_wbl;
      txq_mrg_mask <= qos_wr_ins_mask;
      txq_free_valid <= wr_do_merge && wr_adopt;
      txq_free_wbl <= young_wbl;
      txq_rq_empty <= !(|rq_valid_d) && !fwd_active_d;
      txq_wq_empty <= !(|wq_valid_d) && !mrg_active_d && !(qos_wr_ins_valid && wr_line_waits) && !qos_wr_hold_busy;
      txq_rank_pending <= rq_rank_pending | wq_rank_pending;
      txq_rd_dep_wr <= |(rq_valid_d & rq_dep_valid_d);
    end
  end

endmodule
