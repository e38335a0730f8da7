// Row-command offer checker, bound into each row sub-controller

bind ard_sch_row ard_sch_offer_sva u_offer_sva (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(row_valid),
    .row_entry_cmd_q(row_entry_cmd_q),
    .row_entry(row_entry),
    .row_taken(row_taken),
    .ent_due(ent_due),
    .ent_aged(ent_aged),
    .ent_ll(ent_ll)
);
