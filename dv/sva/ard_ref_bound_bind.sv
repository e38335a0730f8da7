// Refresh count checker binding

bind ard_ref ard_ref_bound_sva u_bound_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_tim_act(csr_tim_act),
    .csr_ref_en(csr_ref_en),
    .csr_ref_limit(csr_ref_limit),
    .csr_ref_per_bank(csr_ref_per_bank),
    .csr_two_ranks(csr_two_ranks),
    .seq_running(seq_running),
    .seq_ref_hold(seq_ref_hold),
    .seq_ref_restart(seq_ref_restart),
    .bnk_ev_valid(bnk_ev_valid),
    .bnk_ev_code(bnk_ev_code),
    .bnk_ev_rank(bnk_ev_rank),
    .ref_req(ref_req),
    .ref_urgent(ref_urgent),
    .ref_pwr_valid(ref_pwr_valid),
    .ref_pwr_code(ref_pwr_code),
    .ref_credit0(ref_credit_q[0]),
    .ref_credit1(ref_credit_q[1])
);
