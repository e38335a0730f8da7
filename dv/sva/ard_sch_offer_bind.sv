// Row-command offer checker, bound into each row sub-controller

bind ard_sch_row ard_sch_offer_sva #(
    .ENT_N(ENT_N),
    .ENT_W(ENT_W),
    .NBANK(ARD_NBANK),
    .BANK_W(ARD_BANK_W),
    .CMD_W(ARD_CMD_W),
    .GRPS(GRPS),
    .GRPS_PAD(GRPS_PAD),
    .GRP_W(GRP_W),
    .KEY_W(KEY_W),
    .CMD_ACT(ARD_CMD_ACT),
    .CMD_PRE(ARD_CMD_PRE)
) u_offer_sva (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(row_valid),
    .row_code(row_code),
    .row_bank(row_bank),
    .row_entry_cmd_q(row_entry_cmd_q),
    .row_entry(row_entry),
    .row_taken(row_taken),
    .bank_open(bank_open),
    .ent_due(ent_due),
    .ent_aged(ent_aged),
    .ent_ll(ent_ll),
    .r1_valid_q(r1_valid_q),
    .r1_key_q(r1_key_q),
    .r1_idx_q(r1_idx_q),
    .grp_drop(grp_drop),
    .entry_go(entry_go)
);
