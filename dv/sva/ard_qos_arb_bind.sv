// Insert arbiter aging checker, bound into both insert arbiters

bind ard_qos_arb ard_qos_arb_sva u_age_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_req      (arb_req),
    .arb_wait     (arb_wait),
    .arb_age_ok   (arb_age_ok),
    .arb_take     (arb_take),
    .csr_qos_class(csr_qos_class),
    .csr_age_limit(csr_age_limit),
    .arb_grant    (arb_grant),
    .aged_q       (aged_q)
);
