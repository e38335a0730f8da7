// Register block checks

module ard_csr_sva (
    input         clk,
    input         rst_n,
    input         psel,
    input         penable,
    input         pready,
    input         pslverr,
    input         irq,
    input [ 31:0] int_status,
    input [ 31:0] int_enable,
    input [ 39:0] static_cfg,
    input         seq_running,
    input         seq_tim_load,
    input [  1:0] seq_tim_sel,
    input [511:0] csr_tim_act,
    input         csr_init_start,
    input         csr_freq_start
);

  // No transfer is accepted in reset
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("ard_csr: PREADY high in reset");

  // APB responses
  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("ard_csr: PSLVERR outside an access phase");

  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("ard_csr: APB setup phase not followed by an access phase");

  // Interrupt line, registered from the enabled status bits of the cycle before
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(int_status & int_enable)))
  else $error("ard_csr: irq does not match the enabled status bits of the cycle before");

  // Static configuration holds while running
  a_static_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_running, 2
  ) |-> $stable(
      static_cfg
  ))
  else $error("ard_csr: static configuration changed while running");

  // Active timing set changes only on a load
  a_active_set_load :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      seq_tim_load
  ) |-> $stable(
      csr_tim_act
  ))
  else $error("ard_csr: active timing set changed without a load");

  a_load_set_valid :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tim_load |-> seq_tim_sel != 2'd3)
  else $error("ard_csr: load of timing set 3");

  // Pulses
  a_init_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_init_start |=> !csr_init_start)
  else $error("ard_csr: init start longer than one cycle");

  a_freq_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_freq_start |=> !csr_freq_start)
  else $error("ard_csr: frequency start longer than one cycle");

endmodule

bind ard_csr ard_csr_sva u_csr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .int_status(int_status_q),
    .int_enable(int_enable_q),
    .static_cfg({
      csr_bank_org,
      csr_two_ranks,
      csr_map,
      csr_bl32,
      csr_ecc_en,
      csr_row_bits,
      csr_ref_per_bank,
      csr_ecc_base
    }),
    .seq_running(seq_running),
    .seq_tim_load(seq_tim_load),
    .seq_tim_sel(seq_tim_sel),
    .csr_tim_act(csr_tim_act),
    .csr_init_start(csr_init_start),
    .csr_freq_start(csr_freq_start)
);

// Counter checker
module ard_csr_cnt_sva (
    input       clk,
    input       rst_n,
    input [6:0] s2_cat_q
);

  // Every counted cycle falls in exactly one category
  a_one_category :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(s2_cat_q));

endmodule

bind ard_csr_cnt ard_csr_cnt_sva u_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .s2_cat_q(s2_cat_q)
);
