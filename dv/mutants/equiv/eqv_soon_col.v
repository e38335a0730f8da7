// Bank look-ahead, read entry flags and column picker for an equivalence job

module eqv_soon_col (
    clk,
    rst_n,
    rd_hold,
    bnk_wr_soon,
    bnk_act_soon,
    bnk_pre_soon,
    bnk_rowtmr_soon,
    bnk_prea_soon,
    bnk_pbr_soon,
    sch_col_valid,
    sch_col_wr,
    sch_col_idx,
    sch_col_rank,
    sch_col_bank,
    sch_col_row,
    sch_col_colad,
    sch_col_ap,
    sch_col_tag,
    sch_col_wbl,
    sch_col_mask,
    sch_rq_busy,
    sch_wq_busy,
    sch_col_pipe_busy,
    sch_wr_pref
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NRB = ARD_NRANK * ARD_NBANK;

  input clk;
  input rst_n;
  input [NRB-1:0] rd_hold;
  output [NRB-1:0] bnk_wr_soon;
  output [NRB-1:0] bnk_act_soon;
  output [NRB-1:0] bnk_pre_soon;
  output [NRB-1:0] bnk_rowtmr_soon;
  output [ARD_NRANK-1:0] bnk_prea_soon;
  output [ARD_NRANK-1:0] bnk_pbr_soon;
  output sch_col_valid;
  output sch_col_wr;
  output [ARD_RQ_W-1:0] sch_col_idx;
  output [ARD_RANK_W-1:0] sch_col_rank;
  output [ARD_BANK_W-1:0] sch_col_bank;
  output [ARD_ROW_W-1:0] sch_col_row;
  output [ARD_COL_W-1:0] sch_col_colad;
  output sch_col_ap;
  output [ARD_TAG_W-1:0] sch_col_tag;
  output [ARD_WBL_W-1:0] sch_col_wbl;
  output [ARD_MASK_W-1:0] sch_col_mask;
  output [ARD_RQ_N-1:0] sch_rq_busy;
  output [ARD_WQ_N-1:0] sch_wq_busy;
  output sch_col_pipe_busy;
  output sch_wr_pref;

  // Keep the read look-ahead and the entry flags inside, where only the picker reads them
  wire [NRB-1:0] bnk_rd_soon;
  wire [ARD_RQ_N-1:0] entry_valid;
  wire [ARD_RQ_N-1:0] entry_ready;

  // Leave the other inputs open; the job turns them into free inputs
  ard_bnk_soon u_soon (
      .clk            (clk),
      .rst_n          (rst_n),
      .bnk_rd_soon    (bnk_rd_soon),
      .bnk_wr_soon    (bnk_wr_soon),
      .bnk_act_soon   (bnk_act_soon),
      .bnk_pre_soon   (bnk_pre_soon),
      .bnk_rowtmr_soon(bnk_rowtmr_soon),
      .bnk_prea_soon  (bnk_prea_soon),
      .bnk_pbr_soon   (bnk_pbr_soon)
  );

  ard_txq_rq u_rq (
      .clk       (clk),
      .rst_n     (rst_n),
      .rq_valid_q(entry_valid),
      .rq_ready_q(entry_ready)
  );

  // Mask the look-ahead with a free hold, which covers every value of the scheduler's refresh hold
  ard_sch_col u_col (
      .clk              (clk),
      .rst_n            (rst_n),
      .txq_rq_valid     (entry_valid),
      .txq_rq_ready     (entry_ready),
      .bnk_rd_soon      (bnk_rd_soon & ~rd_hold),
      .sch_col_valid    (sch_col_valid),
      .sch_col_wr       (sch_col_wr),
      .sch_col_idx      (sch_col_idx),
      .sch_col_rank     (sch_col_rank),
      .sch_col_bank     (sch_col_bank),
      .sch_col_row      (sch_col_row),
      .sch_col_colad    (sch_col_colad),
      .sch_col_ap       (sch_col_ap),
      .sch_col_tag      (sch_col_tag),
      .sch_col_wbl      (sch_col_wbl),
      .sch_col_mask     (sch_col_mask),
      .sch_rq_busy      (sch_rq_busy),
      .sch_wq_busy      (sch_wq_busy),
      .sch_col_pipe_busy(sch_col_pipe_busy),
      .sch_wr_pref      (sch_wr_pref)
  );

endmodule
