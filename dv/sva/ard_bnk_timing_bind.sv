// Command timing checker binding

bind ard_bnk ard_bnk_timing_sva #(
    .NRANK(2),
    .NBANK(16),
    .W(12),
    .ROW_W(18)
) u_timing_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_tim_act(csr_tim_act),
    .csr_bank_org(csr_bank_org),
    .csr_bl32(csr_bl32),
    .bnk_slot_valid(bnk_slot_valid),
    .bnk_slot_code(bnk_slot_code),
    .bnk_slot_rank(bnk_slot_rank),
    .bnk_slot_bank(bnk_slot_bank),
    .bnk_slot_row(bnk_slot_row),
    .bnk_slot_ap(bnk_slot_ap),
    .seq_cmd_valid(seq_cmd_valid),
    .seq_cmd_code(seq_cmd_code),
    .seq_cmd_rank(seq_cmd_rank)
);
