// Write queue entries and their buffer lines

module ard_txq_wq (
    clk,
    rst_n,
    csr_bl32,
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
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    bnk_ev_row,
    bnk_ev_ap,
    wr_issue_hot,
    dp_rmw_idx,
    dp_rmw_done_valid,
    dp_rmw_done_idx,
    dp_rmw_done_poison,
    wr_do_entry,
    wr_do_merge,
    wq_next_idx_q,
    wr_ins_hit,
    wr_ins_eline,
    wr_ins_port,
    wr_young_hot,
    wr_adopt,
    rd_young_idx,
    wr_young_idx,
    copy_lock,
    wq_pred_keep,
    wq_rdmask_keep,
    wr_young_any,
    wr_older_any,
    wq_ecc_ok_d,
    wq_valid_q,
    wq_valid_d,
    wq_ready_q,
    wq_hit_q,
    wq_rank_q,
    wq_lock_q,
    wq_elig_q,
    wq_eline_q,
    wq_port_q,
    wq_rmw_q,
    wq_rank_pending,
    wq_bank,
    wq_row,
    wq_col,
    wq_class,
    wq_wbl,
    wq_mask,
    wq_src,
    wq_poison,
    wq_covers_read,
    wq_ins_covers,
    wq_laddr_flat,
    rmw_wbl,
    rmw_mask,
    fwd_wbl,
    young_wbl
);

  // Only widths and source codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WQ_N = ARD_WQ_N;
  localparam WQ_W = ARD_WQ_W;
  localparam HALF_MASK_W = ARD_MASK_W / 2;
  localparam WORDS = ARD_MASK_W / 8;

  input clk;
  input rst_n;
  input csr_bl32;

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

  input [1:0] bnk_ev_valid;
  input [2*ARD_CMD_W-1:0] bnk_ev_code;
  input [2*ARD_RANK_W-1:0] bnk_ev_rank;
  input [2*ARD_BANK_W-1:0] bnk_ev_bank;
  input [2*ARD_ROW_W-1:0] bnk_ev_row;
  input [1:0] bnk_ev_ap;

  input [WQ_N-1:0] wr_issue_hot;
  input [WQ_W-1:0] dp_rmw_idx;
  input dp_rmw_done_valid;
  input [WQ_W-1:0] dp_rmw_done_idx;
  input [WORDS-1:0] dp_rmw_done_poison;

  input wr_do_entry;
  input wr_do_merge;
  input [WQ_W-1:0] wq_next_idx_q;
  input wr_ins_hit;
  input wr_ins_eline;
  input wr_ins_port;
  input [WQ_N-1:0] wr_young_hot;
  input wr_adopt;
  input [WQ_W-1:0] rd_young_idx;
  input [WQ_W-1:0] wr_young_idx;
  input [WQ_N-1:0] copy_lock;
  input [WQ_N-1:0] wq_pred_keep;
  input [WQ_N-1:0] wq_rdmask_keep;
  input wr_young_any;
  input wr_older_any;
  input [WQ_N-1:0] wq_ecc_ok_d;

  output reg [WQ_N-1:0] wq_valid_q;
  output reg [WQ_N-1:0] wq_valid_d;
  output reg [WQ_N-1:0] wq_ready_q;
  output reg [WQ_N-1:0] wq_hit_q;
  output reg [WQ_N-1:0] wq_rank_q;
  output reg [WQ_N-1:0] wq_lock_q;
  output reg [WQ_N-1:0] wq_elig_q;
  output reg [WQ_N-1:0] wq_eline_q;
  output reg [WQ_N-1:0] wq_port_q;
  output reg [WQ_N-1:0] wq_rmw_q;
  output reg [ARD_NRANK-1:0] wq_rank_pending;
  output reg [WQ_N*ARD_BANK_W-1:0] wq_bank;
  output reg [WQ_N*ARD_ROW_W-1:0] wq_row;
  output reg [WQ_N*ARD_COL_W-1:0] wq_col;
  output reg [WQ_N*ARD_CLASS_W-1:0] wq_class;
  output reg [WQ_N*ARD_WBL_W-1:0] wq_wbl;
  output reg [WQ_N*ARD_MASK_W-1:0] wq_mask;
  output reg [WQ_N*ARD_WSRC_W-1:0] wq_src;
  output reg [WQ_N*WORDS-1:0] wq_poison;
  output reg [WQ_N-1:0] wq_covers_read;
  output reg [WQ_N-1:0] wq_ins_covers;
  output reg [WQ_N*ARD_LADDR_W-1:0] wq_laddr_flat;
  output [ARD_WBL_W-1:0] rmw_wbl;
  output [ARD_MASK_W-1:0] rmw_mask;
  output [ARD_WBL_W-1:0] fwd_wbl;
  output [ARD_WBL_W-1:0] young_wbl;

  // Entry fields
  reg [ARD_BANK_W-1:0] wq_bank_q[0:WQ_N-1];
  reg [ARD_ROW_W-1:0] wq_row_q[0:WQ_N-1];
  reg [ARD_COL_W-1:0] wq_col_q[0:WQ_N-1];
  reg [ARD_CLASS_W-1:0] wq_class_q[0:WQ_N-1];
  reg [ARD_WBL_W-1:0] wq_wbl_q[0:WQ_N-1];
  reg [ARD_MASK_W-1:0] wq_mask_q[0:WQ_N-1];
  reg [ARD_LADDR_W-1:0] wq_laddr_q[0:WQ_N-1];
  reg [ARD_WSRC_W-1:0] wq_src_q[0:WQ_N-1];
  reg [WORDS-1:0] wq_poison_q[0:WQ_N-1];
  wire [WQ_N-1:0] wq_hit_next;

  // Next state
  reg [WQ_N-1:0] wq_rmw_d;
  reg [WQ_N-1:0] wq_lock_d;
  reg [WQ_N-1:0] wq_pred_valid_d;
  reg [WQ_N-1:0] wq_rdmask_any_d;
  reg [WQ_N-1:0] rmw_done_hot;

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

  // Follow bank events on each entry's hit flag
  genvar ghit;
  generate
    for (ghit = 0; ghit < WQ_N; ghit = ghit + 1) begin : g_hit
      ard_txq_hit u_hit (
          .hit_now   (wq_hit_q[ghit]),
          .entry_rank(wq_rank_q[ghit]),
          .entry_bank(wq_bank_q[ghit]),
          .entry_row (wq_row_q[ghit]),
          .ev_valid  (bnk_ev_valid),
          .ev_code   (bnk_ev_code),
          .ev_rank   (bnk_ev_rank),
          .ev_bank   (bnk_ev_bank),
          .ev_row    (bnk_ev_row),
          .ev_ap     (bnk_ev_ap),
          .hit_next  (wq_hit_next[ghit])
      );
    end
  endgenerate

  // Look up the buffer lines of an RMW fill, a forward and a merge
  assign rmw_wbl = wq_wbl_q[dp_rmw_idx];
  assign rmw_mask = wq_mask_q[dp_rmw_idx];
  assign fwd_wbl = wq_wbl_q[rd_young_idx];
  assign young_wbl = wq_wbl_q[wr_young_idx];

  // Compute valid, dependency, RMW and lock flags
  // A new entry's dependencies are picked here from the insert's compare, which keeps the per-entry
  // select off the insert unit's output budget.
  always @* begin
    wq_rank_pending = {ARD_NRANK{1'b0}};
    for (w = 0; w < WQ_N; w = w + 1) begin
      wq_valid_d[w] = (wq_valid_q[w] && !wr_issue_hot[w]) ||
          (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]);
      if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
        wq_pred_valid_d[w] = wr_young_any;
        wq_rdmask_any_d[w] = wr_older_any;
      end else begin
        wq_pred_valid_d[w] = wq_pred_keep[w];
        wq_rdmask_any_d[w] = wq_rdmask_keep[w];
      end
      rmw_done_hot[w] = dp_rmw_done_valid && dp_rmw_done_idx == w[WQ_W-1:0];
      if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
        wq_rmw_d[w] = qos_wr_ins_rmw;
      end else begin
        wq_rmw_d[w] = wq_rmw_q[w] && !rmw_done_hot[w];
      end
      wq_lock_d[w] = wq_rmw_d[w] || copy_lock[w];
      if (wq_valid_d[w]) begin
        wq_rank_pending[(wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) ?
                        qos_wr_ins_rank : wq_rank_q[w]] = 1'b1;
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
        wq_src_q[w] <= ARD_WSRC_PORT;
      end
    end else begin
      wq_valid_q <= wq_valid_d;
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
          wq_hit_q[w] <= wr_ins_hit;
          wq_src_q[w] <= qos_wr_ins_src;
          wq_eline_q[w] <= wr_ins_eline;
          wq_port_q[w] <= wr_ins_port;
          wq_poison_q[w] <= {WORDS{1'b0}};
        end else begin
          wq_hit_q[w] <= wq_hit_next[w];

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

  // Pack entry fields
  always @* begin
    for (w = 0; w < WQ_N; w = w + 1) begin
      wq_bank[w*ARD_BANK_W+:ARD_BANK_W] = wq_bank_q[w];
      wq_row[w*ARD_ROW_W+:ARD_ROW_W] = wq_row_q[w];
      wq_col[w*ARD_COL_W+:ARD_COL_W] = wq_col_q[w];
      wq_class[w*ARD_CLASS_W+:ARD_CLASS_W] = wq_class_q[w];
      wq_wbl[w*ARD_WBL_W+:ARD_WBL_W] = wq_wbl_q[w];
      wq_mask[w*ARD_MASK_W+:ARD_MASK_W] = wq_mask_q[w];
      wq_src[w*ARD_WSRC_W+:ARD_WSRC_W] = wq_src_q[w];
      wq_poison[w*WORDS+:WORDS] = wq_poison_q[w];
      wq_laddr_flat[w*ARD_LADDR_W+:ARD_LADDR_W] = wq_laddr_q[w];
    end
  end

  // Find the port writes that hold a whole unpoisoned access and the entries that the insert covers
  always @* begin
    for (w = 0; w < WQ_N; w = w + 1) begin
      wq_covers_read[w] = wq_port_q[w] && !(|wq_poison_q[w]) && (&wq_mask_q[w][HALF_MASK_W-1:0]) &&
          (!csr_bl32 || (&wq_mask_q[w][ARD_MASK_W-1:HALF_MASK_W]));
      wq_ins_covers[w] = ~|(wq_mask_q[w] & ~qos_wr_ins_mask);
    end
  end

endmodule
