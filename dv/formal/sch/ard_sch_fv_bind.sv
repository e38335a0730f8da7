// Deadline progress checker binding

bind ard_sch ard_sch_fv_sva u_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .txq_rq_valid(txq_rq_valid),
    .txq_rq_ready(txq_rq_ready),
    .txq_rq_hit(txq_rq_hit),
    .qos_rq_due(qos_rq_due),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_issue_wr(bnk_col_issue_wr),
    .bnk_col_issue_idx(bnk_col_issue_idx)
);
