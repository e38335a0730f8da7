// Scheduler checker

module ard_sch_sva (
    input        clk,
    input        rst_n,
    input [ 1:0] csr_bank_org,
    input [63:0] txq_rq_valid,
    input [31:0] txq_wq_valid,
    input [63:0] txq_rq_rank,
    input [31:0] txq_wq_rank,
    input [ 1:0] ref_req,
    input [ 1:0] ref_urgent,
    input [ 1:0] ref_pwr_valid,
    input [ 7:0] ref_pwr_code,
    input [ 1:0] ref_pwr_down,
    input        ref_pb,
    input        sch_col_valid,
    input        sch_col_wr,
    input [ 5:0] sch_col_idx,
    input [ 1:0] sch_row_valid,
    input [ 7:0] sch_row_code,
    input [63:0] sch_rq_busy,
    input [31:0] sch_wq_busy,
    input        bnk_col_issue_valid,
    input        bnk_col_drop_valid,
    input        bnk_col_issue_wr,
    input [ 5:0] bnk_col_issue_idx
);

  localparam bit [3:0] C_ACT = 4'd1, C_PRE = 4'd5, C_PREA = 4'd6, C_REFAB = 4'd7, C_REFPB = 4'd8;
  localparam bit [3:0] C_SRE = 4'd11, C_SRX = 4'd12, C_PDE = 4'd13, C_PDX = 4'd14;

  genvar k;

  // One column candidate per burst, each one masked while it is in flight
  a_col_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sch_col_valid |=> !sch_col_valid);
  a_col_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_col_valid |-> (sch_col_wr ? sch_wq_busy[sch_col_idx[4:0]] : sch_rq_busy[sch_col_idx]));
  a_col_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_col_valid |-> (sch_col_wr ? txq_wq_valid[sch_col_idx[4:0]] : txq_rq_valid[sch_col_idx]));
  a_issue_was_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_col_issue_valid && !bnk_col_issue_wr) |-> sch_rq_busy[bnk_col_issue_idx]);
  a_no_col_during_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_col_issue_valid || bnk_col_drop_valid) |-> !sch_col_valid);

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_rank
      wire [3:0] code = sch_row_code[k*4+:4];

      // Row candidates carry row, refresh or power commands only
      a_row_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_row_valid[k] |-> (code == C_ACT || code == C_PRE || code == C_PREA ||
                                code == C_REFAB || code == C_REFPB || code == C_SRE ||
                                code == C_SRX || code == C_PDE || code == C_PDX));

      // Power commands only on request, and a rank in a power state gets nothing but its exit
      a_pwr_requested :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sch_row_valid[k] && (code == C_SRE || code == C_SRX || code == C_PDE || code == C_PDX))
          |-> $past(ref_pwr_valid[k]));
      // Enter no power state over a queued access of the rank
      wire queued = |(txq_rq_valid & (k ? txq_rq_rank : ~txq_rq_rank)) ||
          |(txq_wq_valid & (k ? txq_wq_rank : ~txq_wq_rank));
      a_pwr_entry_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sch_row_valid[k] && (code == C_SRE || code == C_PDE)) |-> !queued);
      a_pwr_down_exit :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sch_row_valid[k] && $past(ref_pwr_down[k])) |-> (code == C_SRX || code == C_PDX));

      // Refresh commands follow the programmed mode. A PREA goes ahead of an all-bank refresh, or ahead
      // of a self-refresh entry in either mode. The request is written out inside $past, because in
      // every iteration of this loop Verilator 5.052 takes $past of a loop wire from the first iteration.
      a_ref_mode :
      assert property (@(posedge clk) disable iff (!rst_n)
          sch_row_valid[k] |-> !(code == C_REFPB && !$past(ref_pb)) && !(code == C_REFAB && $past(ref_pb)) &&
          !(code == C_PREA && !$past(ref_pwr_valid[k] && ref_pwr_code[k*4+:4] == C_SRE) &&
            !$past(ref_req[k] && !ref_pb)));
      a_ref_requested :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sch_row_valid[k] && (code == C_REFAB || code == C_REFPB)) |-> $past(
          ref_req[k]
      ));

      // An urgent all-bank refresh stops new activates in its rank
      a_urgent_no_act :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sch_row_valid[k] && code == C_ACT) |->
          !$past(
          ref_req[k] && ref_urgent[k] && !ref_pb
      ));
    end
  endgenerate

endmodule

bind ard_sch ard_sch_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_bank_org(csr_bank_org),
    .txq_rq_valid(txq_rq_valid),
    .txq_wq_valid(txq_wq_valid),
    .txq_rq_rank(txq_rq_rank),
    .txq_wq_rank(txq_wq_rank),
    .ref_req(ref_req),
    .ref_urgent(ref_urgent),
    .ref_pwr_valid(ref_pwr_valid),
    .ref_pwr_code(ref_pwr_code),
    .ref_pwr_down(ref_pwr_down),
    .ref_pb(ref_pb),
    .sch_col_valid(sch_col_valid),
    .sch_col_wr(sch_col_wr),
    .sch_col_idx(sch_col_idx),
    .sch_row_valid(sch_row_valid),
    .sch_row_code(sch_row_code),
    .sch_rq_busy(sch_rq_busy),
    .sch_wq_busy(sch_wq_busy),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_drop_valid(bnk_col_drop_valid),
    .bnk_col_issue_wr(bnk_col_issue_wr),
    .bnk_col_issue_idx(bnk_col_issue_idx)
);
