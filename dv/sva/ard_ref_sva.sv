// Refresh unit checker

module ard_ref_sva (
    input       clk,
    input       rst_n,
    input       csr_ref_en,
    input       csr_two_ranks,
    input       seq_ref_hold,
    input       seq_ref_restart,
    input [1:0] bnk_ev_valid,
    input [7:0] bnk_ev_code,
    input [1:0] bnk_ev_rank,
    input       ref_started_q,
    input [1:0] ref_req,
    input [1:0] ref_urgent,
    input [7:0] ref_bank,
    input [1:0] ref_pwr_valid,
    input [7:0] ref_pwr_code,
    input [4:0] ref_credit0,
    input [4:0] ref_credit1,
    input [4:0] ref_limit
);

  localparam [3:0] C_SRE = 4'd11, C_SRX = 4'd12, C_PDE = 4'd13, C_PDX = 4'd14;

  wire [1:0] present = {csr_two_ranks, 1'b1};
  wire signed [4:0] credit[0:1];
  assign credit[0] = ref_credit0;
  assign credit[1] = ref_credit1;

  // Decode the power commands issued to each rank
  reg [1:0] ev_pde;
  reg [1:0] ev_sre;
  reg [1:0] ev_exit;
  integer r;
  integer slot;
  always @(*) begin
    for (r = 0; r < 2; r = r + 1) begin
      ev_pde[r]  = 1'b0;
      ev_sre[r]  = 1'b0;
      ev_exit[r] = 1'b0;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (bnk_ev_valid[slot] && bnk_ev_rank[slot] == r[0]) begin
          case (bnk_ev_code[slot*4+:4])
            C_PDE: ev_pde[r] = 1'b1;
            C_SRE: ev_sre[r] = 1'b1;
            C_SRX, C_PDX: ev_exit[r] = 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  // Follow power-down from PDE to PDX and self-refresh on idle from SRE to SRX
  reg [1:0] down_q;
  reg [1:0] pd_q;
  integer rank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_q <= 2'b00;
      pd_q   <= 2'b00;
    end else begin
      for (rank = 0; rank < 2; rank = rank + 1) begin
        if (seq_ref_restart || ev_exit[rank]) begin
          down_q[rank] <= 1'b0;
          pd_q[rank]   <= 1'b0;
        end else if (ev_pde[rank] || ev_sre[rank]) begin
          down_q[rank] <= 1'b1;
          pd_q[rank]   <= ev_pde[rank];
        end
      end
    end
  end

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

  // Urgent once the owed count reaches the limit, except while refresh is held for a frequency switch
  // and while the rank is in power-down or self-refresh. The request is registered, so the exceptions
  // are taken from the cycle before.
  a_urgent_at_limit0 :
  assert property (@(posedge clk) disable iff (!rst_n) ref_started_q && csr_ref_en && !$past(
      seq_ref_hold
  ) && !$past(
      down_q[0]
  ) && credit[0] > 5'sd0 && credit[0] >= $signed(
      ref_limit
  ) && $stable(
      ref_limit
  ) && $stable(
      csr_ref_en
  ) |-> ref_urgent[0]);
  a_urgent_at_limit1 :
  assert property (@(posedge clk) disable iff (!rst_n) present[1] && ref_started_q && csr_ref_en && !$past(
      seq_ref_hold
  ) && !$past(
      down_q[1]
  ) && credit[1] > 5'sd0 && credit[1] >= $signed(
      ref_limit
  ) && $stable(
      ref_limit
  ) && $stable(
      csr_ref_en
  ) |-> ref_urgent[1]);

  // A rank in power-down that owes a refresh asks for its PDX
  a_owed_wakes0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_q[0] && !ev_exit[0] && credit[0] > 5'sd0 |=> ref_pwr_valid[0] && ref_pwr_code[3:0] == C_PDX);
  a_owed_wakes1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_q[1] && !ev_exit[1] && credit[1] > 5'sd0 |=> ref_pwr_valid[1] && ref_pwr_code[7:4] == C_PDX);

endmodule

bind ard_ref ard_ref_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ref_en(csr_ref_en),
    .csr_two_ranks(csr_two_ranks),
    .seq_ref_hold(seq_ref_hold),
    .seq_ref_restart(seq_ref_restart),
    .bnk_ev_valid(bnk_ev_valid),
    .bnk_ev_code(bnk_ev_code),
    .bnk_ev_rank(bnk_ev_rank),
    .ref_started_q(ref_started_q),
    .ref_req(ref_req),
    .ref_urgent(ref_urgent),
    .ref_bank(ref_bank),
    .ref_pwr_valid(ref_pwr_valid),
    .ref_pwr_code(ref_pwr_code),
    .ref_credit0(ref_credit_q[0]),
    .ref_credit1(ref_credit_q[1]),
    .ref_limit(ref_limit)
);
