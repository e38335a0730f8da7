// Read queue entries

module ard_txq_rq (
    clk,
    rst_n,
    qos_rd_ins_kind,
    qos_rd_ins_class,
    qos_rd_ins_laddr,
    qos_rd_ins_rank,
    qos_rd_ins_bank,
    qos_rd_ins_row,
    qos_rd_ins_col,
    qos_rd_ins_rbl,
    qos_wr_ins_class,
    qos_wr_ins_laddr,
    qos_wr_ins_rank,
    qos_wr_ins_bank,
    qos_wr_ins_row,
    qos_wr_ins_col,
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    bnk_ev_row,
    bnk_ev_ap,
    rd_issue_hot,
    rmw_block,
    rmw_take,
    rd_do_entry,
    rq_alloc,
    rq_next_idx_q,
    wq_next_idx_q,
    rd_ins_hit,
    wr_ins_hit,
    rd_ins_eline,
    rq_dep_keep,
    rd_young_any,
    wr_young_any,
    rq_ecc_ok_d,
    rq_valid_q,
    rq_valid_d,
    rq_ready_q,
    rq_hit_q,
    rq_rank_q,
    rq_eline_q,
    rq_rt,
    rq_rank_pending,
    rq_bank,
    rq_row,
    rq_col,
    rq_class,
    rq_rbl,
    rq_kind,
    rq_laddr_flat,
    rq_fill_line
);

  // Only widths and tag codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RQ_N = ARD_RQ_N;
  localparam RQ_W = ARD_RQ_W;
  localparam WQ_W = ARD_WQ_W;

  input clk;
  input rst_n;

  input [ARD_TAG_KIND_W-1:0] qos_rd_ins_kind;
  input [ARD_CLASS_W-1:0] qos_rd_ins_class;
  input [ARD_LADDR_W-1:0] qos_rd_ins_laddr;
  input [ARD_RANK_W-1:0] qos_rd_ins_rank;
  input [ARD_BANK_W-1:0] qos_rd_ins_bank;
  input [ARD_ROW_W-1:0] qos_rd_ins_row;
  input [ARD_COL_W-1:0] qos_rd_ins_col;
  input [ARD_RBL_W-1:0] qos_rd_ins_rbl;
  input [ARD_CLASS_W-1:0] qos_wr_ins_class;
  input [ARD_LADDR_W-1:0] qos_wr_ins_laddr;
  input [ARD_RANK_W-1:0] qos_wr_ins_rank;
  input [ARD_BANK_W-1:0] qos_wr_ins_bank;
  input [ARD_ROW_W-1:0] qos_wr_ins_row;
  input [ARD_COL_W-1:0] qos_wr_ins_col;

  input [1:0] bnk_ev_valid;
  input [2*ARD_CMD_W-1:0] bnk_ev_code;
  input [2*ARD_RANK_W-1:0] bnk_ev_rank;
  input [2*ARD_BANK_W-1:0] bnk_ev_bank;
  input [2*ARD_ROW_W-1:0] bnk_ev_row;
  input [1:0] bnk_ev_ap;

  input [RQ_N-1:0] rd_issue_hot;
  input rmw_block;
  input rmw_take;
  input rd_do_entry;
  input rq_alloc;
  input [RQ_W-1:0] rq_next_idx_q;
  input [WQ_W-1:0] wq_next_idx_q;
  input rd_ins_hit;
  input wr_ins_hit;
  input rd_ins_eline;
  input [RQ_N-1:0] rq_dep_keep;
  input rd_young_any;
  input wr_young_any;
  input [RQ_N-1:0] rq_ecc_ok_d;

  output reg [RQ_N-1:0] rq_valid_q;
  output reg [RQ_N-1:0] rq_valid_d;
  output reg [RQ_N-1:0] rq_ready_q;
  output reg [RQ_N-1:0] rq_hit_q;
  output reg [RQ_N-1:0] rq_rank_q;
  output reg [RQ_N-1:0] rq_eline_q;
  output reg [RQ_N-1:0] rq_rt;
  output reg [ARD_NRANK-1:0] rq_rank_pending;
  output reg [RQ_N*ARD_BANK_W-1:0] rq_bank;
  output reg [RQ_N*ARD_ROW_W-1:0] rq_row;
  output reg [RQ_N*ARD_COL_W-1:0] rq_col;
  output reg [RQ_N*ARD_CLASS_W-1:0] rq_class;
  output reg [RQ_N*ARD_RBL_W-1:0] rq_rbl;
  output reg [RQ_N*ARD_TAG_KIND_W-1:0] rq_kind;
  output reg [RQ_N*ARD_LADDR_W-1:0] rq_laddr_flat;
  output reg [RQ_N*ARD_ECC_LINE_W-1:0] rq_fill_line;

  // Entry fields
  reg [ARD_BANK_W-1:0] rq_bank_q[0:RQ_N-1];
  reg [ARD_ROW_W-1:0] rq_row_q[0:RQ_N-1];
  reg [ARD_COL_W-1:0] rq_col_q[0:RQ_N-1];
  reg [ARD_CLASS_W-1:0] rq_class_q[0:RQ_N-1];
  reg [ARD_RBL_W-1:0] rq_rbl_q[0:RQ_N-1];
  reg [ARD_LADDR_W-1:0] rq_laddr_q[0:RQ_N-1];
  reg [ARD_TAG_KIND_W-1:0] rq_kind_q[0:RQ_N-1];
  wire [RQ_N-1:0] rq_hit_next;
  reg [RQ_N-1:0] rq_dep_valid_d;

  integer r;

  // Follow bank events on each entry's hit flag
  genvar ghit;
  generate
    for (ghit = 0; ghit < RQ_N; ghit = ghit + 1) begin : g_hit
      ard_txq_hit u_hit (
          .hit_now   (rq_hit_q[ghit]),
          .entry_rank(rq_rank_q[ghit]),
          .entry_bank(rq_bank_q[ghit]),
          .entry_row (rq_row_q[ghit]),
          .ev_valid  (bnk_ev_valid),
          .ev_code   (bnk_ev_code),
          .ev_rank   (bnk_ev_rank),
          .ev_bank   (bnk_ev_bank),
          .ev_row    (bnk_ev_row),
          .ev_ap     (bnk_ev_ap),
          .hit_next  (rq_hit_next[ghit])
      );
    end
  endgenerate

  // Compute valid flags, dependencies and pending ranks
  // The new entry's dependency is picked here from the insert's compare, rather than taken from the
  // insert unit, which keeps the per-entry select off that unit's output budget.
  always @* begin
    rq_rank_pending = {ARD_NRANK{1'b0}};
    for (r = 0; r < RQ_N; r = r + 1) begin
      rq_valid_d[r] = (rq_valid_q[r] && !rd_issue_hot[r]) ||
          (rq_alloc && rq_next_idx_q == r[RQ_W-1:0]);
      if (rq_alloc && rq_next_idx_q == r[RQ_W-1:0]) begin
        rq_dep_valid_d[r] = rmw_take ? wr_young_any : rd_young_any;
      end else begin
        rq_dep_valid_d[r] = rq_dep_keep[r];
      end
      if (rq_valid_d[r]) begin
        rq_rank_pending[(rq_alloc && rq_next_idx_q == r[RQ_W-1:0]) ?
                        (rmw_take ? qos_wr_ins_rank : qos_rd_ins_rank) : rq_rank_q[r]] = 1'b1;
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
      for (r = 0; r < RQ_N; r = r + 1) begin
        rq_bank_q[r] <= {ARD_BANK_W{1'b0}};
        rq_row_q[r] <= {ARD_ROW_W{1'b0}};
        rq_col_q[r] <= {ARD_COL_W{1'b0}};
        rq_class_q[r] <= {ARD_CLASS_W{1'b0}};
        rq_rbl_q[r] <= {ARD_RBL_W{1'b0}};
        rq_laddr_q[r] <= {ARD_LADDR_W{1'b0}};
        rq_kind_q[r] <= ARD_TAG_PORT;
      end
      rq_eline_q <= {RQ_N{1'b0}};
    end else begin
      rq_valid_q <= rq_valid_d;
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
          rq_hit_q[r] <= rd_ins_hit;
          rq_kind_q[r] <= qos_rd_ins_kind;
          rq_eline_q[r] <= rd_ins_eline;
        end else begin
          rq_hit_q[r] <= rq_hit_next[r];
        end
      end
    end
  end

  // Pack entry fields
  always @* begin
    for (r = 0; r < RQ_N; r = r + 1) begin
      rq_bank[r*ARD_BANK_W+:ARD_BANK_W] = rq_bank_q[r];
      rq_row[r*ARD_ROW_W+:ARD_ROW_W] = rq_row_q[r];
      rq_col[r*ARD_COL_W+:ARD_COL_W] = rq_col_q[r];
      rq_class[r*ARD_CLASS_W+:ARD_CLASS_W] = rq_class_q[r];
      rq_rbl[r*ARD_RBL_W+:ARD_RBL_W] = rq_rbl_q[r];
      rq_kind[r*ARD_TAG_KIND_W+:ARD_TAG_KIND_W] = rq_kind_q[r];
      rq_rt[r] = rq_class_q[r] == ARD_CLASS_RT;
      rq_laddr_flat[r*ARD_LADDR_W+:ARD_LADDR_W] = rq_laddr_q[r];
      rq_fill_line[r*ARD_ECC_LINE_W+:ARD_ECC_LINE_W] = rq_rbl_q[r][ARD_ECC_LINE_W-1:0];
    end
  end

endmodule
