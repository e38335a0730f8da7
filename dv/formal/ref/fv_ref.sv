// Refresh bound proof harness

module fv_ref #(
    parameter int SERVE = 3,
    parameter int REFI_MIN = 12,
    parameter int REFI_MAX = 16,
    parameter int IDLE_MAX = 4,
    parameter int HOLD_MAX = 8
) (
    clk,
    fv_tim_free,
    fv_pending,
    fv_seq_running,
    fv_hold_go,
    fv_restart_go,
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
  input fv_hold_go;
  input fv_restart_go;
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
  reg [15:0] fv_pd_idle_q;
  reg [15:0] fv_sr_idle_q;
  always @(posedge clk) begin
    fv_refi_q <= fv_refi_q;
    fv_refipb_q <= fv_refipb_q;
    fv_limit_q <= fv_limit_q;
    fv_ref_en <= fv_ref_en;
    fv_per_bank_q <= fv_per_bank_q;
    fv_two_ranks_q <= fv_two_ranks_q;
    fv_org_q <= fv_org_q;
    fv_pd_idle_q <= fv_pd_idle_q;
    fv_sr_idle_q <= fv_sr_idle_q;
  end

  // Keep the intervals longer than a power-down exit and an urgent refresh together, both power
  // states enabled with short idle times, and one rank
  always @(*) begin
    assume (fv_refi_q >= REFI_MIN && fv_refi_q <= REFI_MAX);
    assume (fv_refipb_q >= REFI_MIN && fv_refipb_q <= REFI_MAX);
    assume (fv_pd_idle_q >= 1 && fv_pd_idle_q <= IDLE_MAX);
    assume (fv_sr_idle_q >= 1 && fv_sr_idle_q <= IDLE_MAX);
    assume (!fv_two_ranks_q);
  end

  // Place the intervals in the active timing set
  reg [ARD_TIM_BUS_W-1:0] fv_tim;
  always @(*) begin
    fv_tim = fv_tim_free;
    fv_tim[ARD_T_REFI*ARD_TIM_W+:ARD_TIM_W] = fv_refi_q;
    fv_tim[ARD_T_REFIPB*ARD_TIM_W+:ARD_TIM_W] = fv_refipb_q;
  end

  reg fv_hold_q;
  reg fv_restarted_q;
  reg [3:0] fv_hold_age_q;
  reg [1:0] fv_down_q;
  reg [1:0] fv_inflight_q;
  wire [1:0] fv_taken;
  wire fv_restart;
  wire ref_owed;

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
      .csr_pd_idle(fv_pd_idle_q),
      .csr_sr_idle(fv_sr_idle_q),
      .seq_running(fv_seq_running),
      .seq_ref_hold(fv_hold_q),
      .seq_ref_restart(fv_restart),
      .bnk_ev_valid(fv_ev_valid),
      .bnk_ev_code(fv_ev_code),
      .bnk_ev_rank(fv_ev_rank),
      .bnk_ev_bank(fv_ev_bank),
      .txq_rank_pending(fv_pending),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_pb(ref_pb),
      .ref_bank(ref_bank),
      .ref_owed(ref_owed),
      .ref_pwr_valid(ref_pwr_valid),
      .ref_pwr_code(ref_pwr_code),
      .ref_pwr_down()
  );

  // Decode refresh and power events per rank
  reg [1:0] fv_ref_ev;
  reg [1:0] fv_ref_two;
  reg [1:0] fv_enter_ev;
  reg [1:0] fv_exit_ev;
  integer slot;
  reg [3:0] fv_code;
  always @(*) begin
    fv_ref_ev   = 2'b00;
    fv_ref_two  = 2'b00;
    fv_enter_ev = 2'b00;
    fv_exit_ev  = 2'b00;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      fv_code = fv_ev_code[slot*4+:4];
      if (fv_ev_valid[slot] && (fv_code == ARD_CMD_REFAB || fv_code == ARD_CMD_REFPB)) begin
        fv_ref_two[fv_ev_rank[slot]] = fv_ref_ev[fv_ev_rank[slot]];
        fv_ref_ev[fv_ev_rank[slot]]  = 1'b1;
      end
      if (fv_ev_valid[slot] && (fv_code == ARD_CMD_PDE || fv_code == ARD_CMD_SRE))
        fv_enter_ev[fv_ev_rank[slot]] = 1'b1;
      if (fv_ev_valid[slot] && (fv_code == ARD_CMD_PDX || fv_code == ARD_CMD_SRX))
        fv_exit_ev[fv_ev_rank[slot]] = 1'b1;

      // Issue power commands only as requested
      if (fv_ev_valid[slot] && (fv_code == ARD_CMD_PDE || fv_code == ARD_CMD_PDX ||
                                fv_code == ARD_CMD_SRE || fv_code == ARD_CMD_SRX))
        assume (ref_pwr_valid[fv_ev_rank[slot]] &&
                ref_pwr_code[fv_ev_rank[slot]*4+:4] == fv_code);
    end
  end

  // Model the frequency switch's refresh hold. It starts with nothing owed and every rank awake,
  // restarts the count once every rank is awake and no picked refresh is still to issue, and
  // ends soon after.
  assign fv_restart = fv_hold_q && !fv_restarted_q && fv_down_q == 2'b00 && fv_enter_ev == 2'b00 &&
      fv_inflight_q == 2'b00 && fv_taken == 2'b00 && fv_ref_ev == 2'b00 &&
      (fv_restart_go || fv_hold_age_q >= HOLD_MAX - 2);
  always @(posedge clk) begin
    if (!rst_n) begin
      fv_hold_q <= 1'b0;
      fv_restarted_q <= 1'b0;
      fv_hold_age_q <= 4'd0;
    end else if (!fv_hold_q) begin
      fv_hold_age_q <= 4'd0;
      fv_restarted_q <= 1'b0;
      if (fv_hold_go && !ref_owed) fv_hold_q <= 1'b1;
    end else begin
      if (fv_hold_age_q != 4'd15) fv_hold_age_q <= fv_hold_age_q + 4'd1;
      if (fv_restart) fv_restarted_q <= 1'b1;
      if (fv_restarted_q && (fv_hold_go || fv_hold_age_q >= HOLD_MAX - 1)) fv_hold_q <= 1'b0;
    end
  end

  // Model the scheduler: one refresh in flight per rank, taken only while requested and never
  // beside a power command of the rank. A rank that is down gets no refresh, and a rank with a
  // refresh in flight does not go down.
  reg [3:0] fv_urg_age_q[0:1];
  reg [3:0] fv_exit_age_q[0:1];
  reg [3:0] fv_fly_age_q[0:1];
  assign fv_taken = fv_take & ref_req;
  reg [1:0] fv_exit_req;
  integer rank;
  always @(*) begin
    for (rank = 0; rank < 2; rank = rank + 1) begin
      fv_exit_req[rank] = ref_pwr_valid[rank] &&
          (ref_pwr_code[rank*4+:4] == ARD_CMD_PDX || ref_pwr_code[rank*4+:4] == ARD_CMD_SRX);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_inflight_q <= 2'b00;
      fv_down_q <= 2'b00;
      for (rank = 0; rank < 2; rank = rank + 1) begin
        fv_urg_age_q[rank]  <= 4'd0;
        fv_exit_age_q[rank] <= 4'd0;
        fv_fly_age_q[rank]  <= 4'd0;
      end
    end else begin
      fv_inflight_q <= (fv_inflight_q | fv_taken) & ~fv_ref_ev;
      fv_down_q <= (fv_down_q | fv_enter_ev) & ~fv_exit_ev;
      for (rank = 0; rank < 2; rank = rank + 1) begin
        if (ref_urgent[rank] && !fv_ref_ev[rank]) fv_urg_age_q[rank] <= fv_urg_age_q[rank] + 4'd1;
        else fv_urg_age_q[rank] <= 4'd0;
        if (fv_exit_req[rank] && !fv_exit_ev[rank])
          fv_exit_age_q[rank] <= fv_exit_age_q[rank] + 4'd1;
        else fv_exit_age_q[rank] <= 4'd0;
        if (fv_inflight_q[rank] && !fv_ref_ev[rank]) fv_fly_age_q[rank] <= fv_fly_age_q[rank] + 4'd1;
        else fv_fly_age_q[rank] <= 4'd0;
      end
    end
  end

  always @(*) begin
    for (rank = 0; rank < 2; rank = rank + 1) begin
      assume (!fv_ref_two[rank]);
      if (fv_ref_ev[rank]) assume (fv_inflight_q[rank] || fv_taken[rank]);
      if (!fv_inflight_q[rank] && !fv_take[rank]) assume (!fv_ref_ev[rank]);
      if (fv_ref_ev[rank] || fv_taken[rank]) assume (!fv_down_q[rank] && !fv_enter_ev[rank]);
      if (fv_inflight_q[rank]) assume (!fv_enter_ev[rank]);

      // Serve an urgent refresh, a picked refresh and a power-state exit within SERVE cycles each
      if (rst_n && ref_urgent[rank] && !fv_ref_ev[rank]) assume (fv_urg_age_q[rank] < SERVE - 1);
      if (rst_n && fv_inflight_q[rank] && !fv_ref_ev[rank]) assume (fv_fly_age_q[rank] < SERVE - 1);
      if (rst_n && fv_exit_req[rank] && !fv_exit_ev[rank])
        assume (fv_exit_age_q[rank] < SERVE - 1);
    end
  end

  // Refresh count, bound and requests
  // Intervals of at most 16 cycles fit in the checker's 5-bit counters
  ard_ref_bound_sva #(
      .TW(5)
  ) u_bound (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(fv_tim),
      .csr_ref_en(fv_ref_en),
      .csr_ref_limit(fv_limit_q),
      .csr_ref_per_bank(fv_per_bank_q),
      .csr_two_ranks(fv_two_ranks_q),
      .seq_running(fv_seq_running),
      .seq_ref_hold(fv_hold_q),
      .seq_ref_restart(fv_restart),
      .bnk_ev_valid(fv_ev_valid),
      .bnk_ev_code(fv_ev_code),
      .bnk_ev_rank(fv_ev_rank),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_pwr_valid(ref_pwr_valid),
      .ref_pwr_code(ref_pwr_code),
      .ref_credit0(u_ref.ref_credit_q[0]),
      .ref_credit1(u_ref.ref_credit_q[1])
  );

  // Induction helpers: the unit's timers and power state follow the checker's count
  wire [15:0] fv_interval = fv_per_bank_q ? fv_refipb_q : fv_refi_q;
  always @(*) begin
    if (rst_n) begin
      assert (u_ref.ref_started_q == u_bound.started_q);
      for (rank = 0; rank < 2; rank = rank + 1) begin
        assert (u_ref.ref_timer_q[rank] <= fv_interval);
        assert ((u_ref.ref_pwr_q[rank] == 2'd2) == u_bound.sref_q[rank]);
        assert ((u_ref.ref_pwr_q[rank] != 2'd0) == u_bound.down_q[rank]);
        assert (u_ref.ref_pwr_q[rank] != 2'd3);
        assert (fv_down_q[rank] == u_bound.down_q[rank]);
        if (u_bound.started_q && fv_ref_en && (rank == 0 || fv_two_ranks_q))
          assert ({1'b0, u_ref.ref_timer_q[rank]} + {12'd0, u_bound.phase_q[rank]} ==
                  {12'd0, u_bound.len_q[rank]});
        assert ({11'd0, u_bound.len_q[rank]} <= fv_interval);
      end
      if (!u_ref.ref_started_q) assert (u_bound.owed_q[0] == 7'sd0 && u_bound.owed_q[1] == 7'sd0);
      if (!fv_two_ranks_q) assert (u_bound.owed_q[1] == 7'sd0);
    end
  end

  // Reach the limits, the power-state paths and the refresh hold
  always @(*) begin
    if (rst_n) begin
      c_urgent_at_three : cover (u_bound.limit == 7'sd3 && u_bound.owed_q[0] == 7'sd3 && ref_urgent[0]);
      c_pulled_in_eight : cover (u_bound.limit == 7'sd8 && u_bound.owed_q[0] == -7'sd8);
      c_urgent_small : cover (u_bound.limit == 7'sd2 && ref_urgent[0] && fv_ref_ev[0]);
      c_owed_in_pd : cover (u_ref.ref_pwr_q[0] == 2'd1 && u_bound.owed_q[0] == 7'sd1 && fv_exit_ev[0]);
      c_sre_owing_one : cover (u_bound.ev_sre[0] && u_bound.ended[0]);
      c_srx_restart : cover (u_bound.restart[0] && u_bound.phase_q[0] > 5'd3);
      c_hold_tick : cover (fv_hold_q && u_bound.ended[0] && fv_restart);
    end
  end

endmodule
