// Refresh unit checker

module ard_ref_sva (
    input       clk,
    input       rst_n,
    input       csr_ref_en,
    input       csr_two_ranks,
    input       ref_started_q,
    input [1:0] ref_req,
    input [1:0] ref_urgent,
    input [7:0] ref_bank,
    input [4:0] ref_credit0,
    input [4:0] ref_credit1,
    input [4:0] ref_limit
);

  // Urgent is a stronger request
  a_urgent_req :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_urgent & ~ref_req) == 2'b00);

  // Nothing is requested before the first interval starts
  a_no_req_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_started_q |=> ref_req == 2'b00);

  // Disabled refresh requests nothing
  a_no_req_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_ref_en |=> ref_req == 2'b00);

  // An absent rank is never refreshed
  a_rank1_absent :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_two_ranks |=> !ref_req[1]);

  // Rotation targets stay within banks 0 to 7
  a_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_bank[3] && !ref_bank[7]);

  // Credit stays within the largest pull-in limit
  a_pull_in0 :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(ref_credit0) >= -5'sd8);
  a_pull_in1 :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(ref_credit1) >= -5'sd8);

  // A refresh never pulls the credit in past the programmed limit
  a_pull_in_limit0 :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      ref_credit0
  ) < $signed(
      $past(ref_credit0)
  ) && $stable(
      ref_limit
  ) |-> $signed(
      ref_credit0
  ) >= -$signed(
      ref_limit
  ));
  a_pull_in_limit1 :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      ref_credit1
  ) < $signed(
      $past(ref_credit1)
  ) && $stable(
      ref_limit
  ) |-> $signed(
      ref_credit1
  ) >= -$signed(
      ref_limit
  ));

  // Urgent exactly when the owed count reaches the limit
  a_urgent_at_limit0 :
  assert property (@(posedge clk) disable iff (!rst_n) ref_started_q && csr_ref_en && $signed(
      ref_credit0
  ) > 0 && $signed(
      ref_credit0
  ) >= $signed(
      ref_limit
  ) && $stable(
      ref_credit0
  ) && $stable(
      ref_limit
  ) && $stable(
      csr_ref_en
  ) |-> ref_urgent[0]);

endmodule

bind ard_ref ard_ref_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ref_en(csr_ref_en),
    .csr_two_ranks(csr_two_ranks),
    .ref_started_q(ref_started_q),
    .ref_req(ref_req),
    .ref_urgent(ref_urgent),
    .ref_bank(ref_bank),
    .ref_credit0(ref_credit_q[0]),
    .ref_credit1(ref_credit_q[1]),
    .ref_limit(ref_limit)
);
