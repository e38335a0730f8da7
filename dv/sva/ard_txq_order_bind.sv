// Same-line ordering checker, top level

bind ard_txq ard_txq_order_sva u_txq_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ecc_en(csr_ecc_en),
    .qos_rd_ins_laddr(qos_rd_ins_laddr),
    .qos_rd_ins_kind(qos_rd_ins_kind),
    .qos_wr_ins_laddr(qos_wr_ins_laddr),
    .qos_wr_ins_src(qos_wr_ins_src),
    .qos_wr_ins_rmw(qos_wr_ins_rmw),
    .txq_rd_alloc_valid(txq_rd_alloc_valid),
    .txq_rd_alloc_idx(txq_rd_alloc_idx),
    .txq_rd_alloc_int(txq_rd_alloc_int),
    .txq_wr_alloc_valid(txq_wr_alloc_valid),
    .txq_wr_alloc_idx(txq_wr_alloc_idx),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_issue_wr(bnk_col_issue_wr),
    .bnk_col_issue_idx(bnk_col_issue_idx),
    .txq_rq_valid(txq_rq_valid),
    .txq_rq_ready(txq_rq_ready),
    .txq_wq_valid(txq_wq_valid),
    .txq_wq_ready(txq_wq_ready)
);
