// Real-time read bound checker, scheduler and bank unit testbench

bind tb_schbnk ard_sch_due_sva u_sch_due_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_tim_act(csr_tim_act),
    .csr_bl32(csr_bl32),
    .csr_ref_per_bank(csr_ref_per_bank),
    .csr_two_ranks(csr_two_ranks),
    .csr_bank_org(csr_bank_org),
    .txq_rq_valid(rq_valid),
    .txq_rq_ready(rq_ready),
    .txq_rq_rank(rq_rank),
    .txq_rq_bank(rq_bank),
    .qos_rq_due(rq_due),
    .txq_wq_valid(wq_valid),
    .txq_wq_ready(wq_ready),
    .txq_wq_lock(wq_lock),
    .txq_wq_blocks_rd(wq_blocks),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_issue_wr(bnk_col_issue_wr),
    .bnk_col_issue_idx(bnk_col_issue_idx),
    .sch_row_valid(sch_row_valid),
    .sch_row_code(sch_row_code),
    .sch_row_bank(sch_row_bank),
    .sch_row_urgent(sch_row_urgent)
);
