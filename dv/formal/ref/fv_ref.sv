// Refresh bound proof harness

module fv_ref #(
    parameter int SERVE = 3,
    parameter int REFI_MAX = 12
) (
    clk,
    fv_tim_free,
    fv_pending,
    fv_seq_running,
    fv_ev_valid,
    fv_ev_code,
    fv_ev_rank,
    fv_ev_bank,
    fv_take
);

  `include "ard_defs.vh"

  input clk;
  input [ARD_TIM_BUS_W-1:0] fv_tim_free;
  input [1:0] fv_pending;
  input fv_seq_running;
  input [1:0] fv_ev_valid;
  input [7:0] fv_ev_code;
  input [1:0] fv_ev_rank;
  input [7:0] fv_ev_bank;
  input [1:0] fv_take;

  // Hold reset for the first cycle only
  reg fv_init_q = 1'b1;
  always @(posedge clk) fv_init_q <= 1'b0;
  wire rst_n = !fv_init_q;

  // Static settings, free in the first cycle and held after it
  reg [15:0] fv_refi_q;
  reg [15:0] fv_refipb_q;
  reg [3:0] fv_limit_q;
  reg fv_ref_en;
  reg fv_per_bank_q;
  reg fv_two_ranks_q;
  reg [1:0] fv_org_q;
  always @(posedge clk) begin
    fv_refi_q <= fv_refi_q;
    fv_refipb_q <= fv_refipb_q;
    fv_limit_q <= fv_limit_q;
    fv_ref_en <= fv_ref_en;
    fv_per_bank_q <= fv_per_bank_q;
    fv_two_ranks_q <= fv_two_ranks_q;
    fv_org_q <= fv_org_q;
  end

  // Keep both intervals at least the service window and small
  always @(*) begin
    assume (fv_refi_q >= SERVE && fv_refi_q <= REFI_MAX);
    assume (fv_refipb_q >= SERVE && fv_refipb_q <= REFI_MAX);
  end

  // Place the intervals in the active timing set
  reg [ARD_TIM_BUS_W-1:0] fv_tim;
  always @(*) begin
    fv_tim = fv_tim_free;
    fv_tim[ARD_T_REFI*ARD_TIM_W+:ARD_TIM_W] = fv_refi_q;
    fv_tim[ARD_T_REFIPB*ARD_TIM_W+:ARD_TIM_W] = fv_refipb_q;
  end

  wire [1:0] ref_req;
  wire [1:0] ref_pwr_valid;
  wire [7:0] ref_pwr_code;
  wire [1:0] ref_urgent;
  wire ref_pb;
  wire [7:0] ref_bank;

  ard_ref u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(fv_tim),
      .csr_ref_en(fv_ref_en),
      .csr_ref_limit(fv_limit_q),
      .csr_ref_per_bank(fv_per_bank_q),
      .csr_two_ranks(fv_two_ranks_q),
      .csr_bank_org(fv_org_q),
      .csr_pd_idle(16'd0),
      .csr_sr_idle(16'd0),
      .seq_running(fv_seq_running),
      .seq_ref_hold(1'b0),
      .seq_ref_restart(1'b0),
      .bnk_ev_valid(fv_ev_valid),
      .bnk_ev_code(fv_ev_code),
      .bnk_ev_rank(fv_ev_rank),
      .bnk_ev_bank(fv_ev_bank),
      .txq_rank_pending(fv_pending),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_pb(ref_pb),
      .ref_bank(ref_bank),
      .ref_owed(),
      .ref_pwr_valid(ref_pwr_valid),
      .ref_pwr_code(ref_pwr_code),
      .ref_pwr_down()
  );

  // Power commands only as requested. With both idle times zero none is requested, so the proofs
  // below cover refresh with the power states disabled.
  integer pslot;
  reg [3:0] fv_pcode;
  always @(*) begin
    for (pslot = 0; pslot < 2; pslot = pslot + 1) begin
      fv_pcode = fv_ev_code[pslot*4+:4];
      if (fv_ev_valid[pslot] && (fv_pcode == ARD_CMD_PDE || fv_pcode == ARD_CMD_PDX ||
                                 fv_pcode == ARD_CMD_SRE || fv_pcode == ARD_CMD_SRX))
        assume (ref_pwr_valid[fv_ev_rank[pslot]] &&
                ref_pwr_code[fv_ev_rank[pslot]*4+:4] == fv_pcode);
    end
  end
  always @(*) begin
    if (rst_n) assert (u_ref.ref_pwr_q[0] == 2'd0 && u_ref.ref_pwr_q[1] == 2'd0 && ref_pwr_valid == 2'b00);
  end

  // Decode refresh events per rank
  reg [1:0] fv_ref_ev;
  reg [1:0] fv_ref_two;
  integer slot;
  reg [3:0] fv_code;
  always @(*) begin
    fv_ref_ev  = 2'b00;
    fv_ref_two = 2'b00;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      fv_code = fv_ev_code[slot*4+:4];
      if (fv_ev_valid[slot] && (fv_code == ARD_CMD_REFAB || fv_code == ARD_CMD_REFPB)) begin
        fv_ref_two[fv_ev_rank[slot]] = fv_ref_ev[fv_ev_rank[slot]];
        fv_ref_ev[fv_ev_rank[slot]]  = 1'b1;
      end
    end
  end

  // Model the scheduler: one refresh in flight per rank, taken only while requested
  reg [1:0] fv_inflight_q;
  reg [3:0] fv_urg_age_q[0:1];
  wire [1:0] fv_taken = fv_take & ref_req;
  integer rank;
  always @(posedge clk) begin
    if (!rst_n) begin
      fv_inflight_q   <= 2'b00;
      fv_urg_age_q[0] <= 4'd0;
      fv_urg_age_q[1] <= 4'd0;
    end else begin
      fv_inflight_q <= (fv_inflight_q | fv_taken) & ~fv_ref_ev;
      for (rank = 0; rank < 2; rank = rank + 1) begin
        if (ref_urgent[rank] && !fv_ref_ev[rank]) fv_urg_age_q[rank] <= fv_urg_age_q[rank] + 4'd1;
        else fv_urg_age_q[rank] <= 4'd0;
      end
    end
  end

  always @(*) begin
    for (rank = 0; rank < 2; rank = rank + 1) begin
      assume (!fv_ref_two[rank]);
      if (fv_ref_ev[rank]) assume (fv_inflight_q[rank] || fv_taken[rank]);
      if (!fv_inflight_q[rank] && !fv_take[rank]) assume (!fv_ref_ev[rank]);
      // Serve an urgent request within SERVE cycles
      if (rst_n && ref_urgent[rank] && !fv_ref_ev[rank]) assume (fv_urg_age_q[rank] < SERVE - 1);
    end
  end

  // Effective limits
  wire signed [5:0] fv_limit = (fv_limit_q > 4'd8) ? 6'sd8 : $signed({2'b00, fv_limit_q});
  wire signed [5:0] fv_owed_max = (fv_limit == 6'sd0) ? 6'sd1 : fv_limit;
  wire signed [5:0] fv_credit0 = {u_ref.ref_credit_q[0][4], u_ref.ref_credit_q[0]};
  wire signed [5:0] fv_credit1 = {u_ref.ref_credit_q[1][4], u_ref.ref_credit_q[1]};
  wire [1:0] fv_present = {fv_two_ranks_q, 1'b1};

  // Remember the request gate of the last cycle
  reg [1:0] fv_gate_q;
  always @(posedge clk) begin
    if (!rst_n) fv_gate_q <= 2'b00;
    else fv_gate_q <= {2{u_ref.ref_started_q && fv_ref_en}} & fv_present;
  end

  // Interval timer helpers for induction
  wire [15:0] fv_interval = fv_per_bank_q ? fv_refipb_q : fv_refi_q;
  always @(*) begin
    if (rst_n) begin
      assert (u_ref.ref_timer_q[0] <= fv_interval);
      assert (u_ref.ref_timer_q[1] <= fv_interval);
      if (!u_ref.ref_started_q) assert (fv_credit0 == 6'sd0 && fv_credit1 == 6'sd0);
      if (!fv_two_ranks_q) assert (fv_credit1 == 6'sd0);
    end
  end

  // Refresh bound, urgency and pull-in
  always @(*) begin
    if (rst_n) begin
      a_owed_bound0 : assert (fv_credit0 <= fv_owed_max);
      a_owed_bound1 : assert (fv_credit1 <= fv_owed_max);
      a_pull_in0 : assert (fv_credit0 >= -fv_limit);
      a_pull_in1 : assert (fv_credit1 >= -fv_limit);
      a_urgent_at_limit0 :
      assert (ref_urgent[0] == (fv_gate_q[0] && fv_credit0 > 6'sd0 && fv_credit0 >= fv_limit));
      a_urgent_at_limit1 :
      assert (ref_urgent[1] == (fv_gate_q[1] && fv_credit1 > 6'sd0 && fv_credit1 >= fv_limit));
      a_req_owed0 : assert (!(fv_gate_q[0] && fv_credit0 > 6'sd0) || ref_req[0]);
      a_req_owed1 : assert (!(fv_gate_q[1] && fv_credit1 > 6'sd0) || ref_req[1]);
      a_req_pull_in0 : assert (!ref_req[0] || fv_credit0 > -fv_limit);
      a_req_pull_in1 : assert (!ref_req[1] || fv_credit1 > -fv_limit);
    end
  end

  // Reach both ends of the credit range
  always @(*) begin
    if (rst_n) begin
      c_urgent_at_eight : cover (fv_limit == 6'sd8 && fv_credit0 == 6'sd8 && ref_urgent[0]);
      c_pulled_in_eight : cover (fv_limit == 6'sd8 && fv_credit1 == -6'sd8);
      c_urgent_small : cover (fv_limit == 6'sd2 && ref_urgent[1] && fv_ref_ev[1]);
    end
  end

endmodule
