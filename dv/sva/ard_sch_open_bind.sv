// Open-row deadline progress checker, top level

// Allow 512 cycles at the top level, more than the real-time bound from due to RD at any timing set
// with four reads due, because refreshes and other due reads are not held off here as in the proof.
bind ard_ddrc ard_sch_open_sva #(
    .LIMIT(512)
) u_sch_open_sva (
    .clk(clk),
    .rst_n(rst_core_n),
    .txq_rq_valid(txq_rq_valid),
    .txq_rq_ready(txq_rq_ready),
    .txq_rq_hit(txq_rq_hit),
    .qos_rq_due(qos_rq_due),
    .txq_rd_alloc_valid(txq_rd_alloc_valid),
    .txq_rd_alloc_idx(txq_rd_alloc_idx),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_issue_wr(bnk_col_issue_wr),
    .bnk_col_issue_idx(bnk_col_issue_idx)
);
