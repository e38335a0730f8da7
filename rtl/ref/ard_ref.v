// Refresh credit scheduling

module ard_ref (
    clk,
    rst_n,
    csr_tim_act,
    csr_ref_en,
    csr_ref_limit,
    csr_ref_per_bank,
    csr_two_ranks,
    csr_bank_org,
    csr_pd_idle,
    csr_sr_idle,
    seq_running,
    seq_ref_hold,
    seq_ref_restart,
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    txq_rank_pending,
    ref_req,
    ref_urgent,
    ref_pb,
    ref_bank,
    ref_owed,
    ref_interval_near,
    ref_pwr_valid,
    ref_pwr_code,
    ref_pwr_down
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared definitions cover every unit.
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 2;
  localparam CREDIT_W = 5;
  localparam [3:0] LIMIT_MAX = 4'd8;
  localparam ROT_W = 3;
  localparam IDLE_W = 16;
  // Timer value that raises the near flag, three cycles before the timer expires at 1
  localparam [ARD_TIM_W-1:0] NEAR = 16'd4;

  // Power state of a rank
  localparam PWR_W = 2;
  localparam [PWR_W-1:0] PWR_ON = 2'd0;
  localparam [PWR_W-1:0] PWR_PD = 2'd1;
  localparam [PWR_W-1:0] PWR_SR = 2'd2;

  input clk;
  input rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the two refresh interval fields of the active timing set are used here.
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_ref_en;
  input [3:0] csr_ref_limit;
  input csr_ref_per_bank;
  input csr_two_ranks;
  /* verilator lint_off UNUSEDSIGNAL */
  // The rotation covers banks 0 to 7 in every organization, and the scheduler adds the pair bank.
  input [1:0] csr_bank_org;
  /* verilator lint_on UNUSEDSIGNAL */
  input [IDLE_W-1:0] csr_pd_idle;
  input [IDLE_W-1:0] csr_sr_idle;
  input seq_running;
  input seq_ref_hold;
  input seq_ref_restart;
  input [NSLOT-1:0] bnk_ev_valid;
  input [NSLOT*ARD_CMD_W-1:0] bnk_ev_code;
  input [NSLOT*ARD_RANK_W-1:0] bnk_ev_rank;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 3 only tells the two banks of a pair apart.
  input [NSLOT*ARD_BANK_W-1:0] bnk_ev_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ARD_NRANK-1:0] txq_rank_pending;
  output reg [ARD_NRANK-1:0] ref_req;
  output reg [ARD_NRANK-1:0] ref_urgent;
  output reg ref_pb;
  output reg [ARD_NRANK*ARD_BANK_W-1:0] ref_bank;
  output reg ref_owed;
  output reg ref_interval_near;
  output reg [ARD_NRANK-1:0] ref_pwr_valid;
  output reg [ARD_NRANK*ARD_CMD_W-1:0] ref_pwr_code;
  output reg [ARD_NRANK-1:0] ref_pwr_down;

  reg ref_running_q;
  reg ref_started_q;
  reg [ARD_TIM_W-1:0] ref_timer_q[0:ARD_NRANK-1];
  reg signed [CREDIT_W-1:0] ref_credit_q[0:ARD_NRANK-1];
  reg [ROT_W-1:0] ref_rot_q[0:ARD_NRANK-1];
  reg [PWR_W-1:0] ref_pwr_q[0:ARD_NRANK-1];
  reg [IDLE_W-1:0] ref_idle_q[0:ARD_NRANK-1];

  wire [ARD_TIM_W-1:0] ref_interval;
  wire [ARD_TIM_W-1:0] ref_half;
  wire ref_start;
  wire signed [CREDIT_W-1:0] ref_limit;
  wire [ARD_NRANK-1:0] ref_present;

  reg [ARD_NRANK-1:0] ref_tick;
  reg [1:0] ref_done_cnt[0:ARD_NRANK-1];
  reg [ARD_NRANK-1:0] ref_pb_done;
  reg [ROT_W-1:0] ref_pb_bank[0:ARD_NRANK-1];
  reg signed [CREDIT_W-1:0] ref_credit_nx[0:ARD_NRANK-1];
  reg [ARD_CMD_W-1:0] ref_ev_code;
  reg [ARD_NRANK-1:0] ref_pde_ev;
  reg [ARD_NRANK-1:0] ref_sre_ev;
  reg [ARD_NRANK-1:0] ref_exit_ev;
  reg [ARD_NRANK-1:0] ref_wake;
  reg [ARD_NRANK-1:0] ref_pd_due;
  reg [ARD_NRANK-1:0] ref_sr_due;
  reg [ARD_NRANK-1:0] ref_restart;
  integer rank;
  integer slot;

  // Pick the interval of the refresh mode
  assign ref_interval = csr_ref_per_bank ? csr_tim_act[ARD_T_REFIPB*ARD_TIM_W+:ARD_TIM_W] :
      csr_tim_act[ARD_T_REFI*ARD_TIM_W+:ARD_TIM_W];
  assign ref_half = ref_interval >> 1;
  assign ref_limit = {1'b0, (csr_ref_limit > LIMIT_MAX) ? LIMIT_MAX : csr_ref_limit};
  assign ref_present = {csr_two_ranks, 1'b1};

  // Start counting intervals when traffic is first enabled
  assign ref_start = seq_running && !ref_running_q && !ref_started_q;

  // Count refreshes issued per rank
  always @(*) begin
    for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
      ref_done_cnt[rank] = 2'd0;
      ref_pb_done[rank]  = 1'b0;
      ref_pb_bank[rank]  = ref_rot_q[rank];
      ref_pde_ev[rank]   = 1'b0;
      ref_sre_ev[rank]   = 1'b0;
      ref_exit_ev[rank]  = 1'b0;
      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        ref_ev_code = bnk_ev_code[slot*ARD_CMD_W+:ARD_CMD_W];
        if (bnk_ev_valid[slot] && (bnk_ev_rank[slot] == rank[0])) begin
          case (ref_ev_code)
            ARD_CMD_PDE: ref_pde_ev[rank] = 1'b1;
            ARD_CMD_SRE: ref_sre_ev[rank] = 1'b1;
            ARD_CMD_PDX, ARD_CMD_SRX: ref_exit_ev[rank] = 1'b1;
            default: ;
          endcase
        end
        if (bnk_ev_valid[slot] && (bnk_ev_rank[slot] == rank[0]) &&
            ((ref_ev_code == ARD_CMD_REFAB) || (ref_ev_code == ARD_CMD_REFPB))) begin
          ref_done_cnt[rank] = ref_done_cnt[rank] + 2'd1;
          if (ref_ev_code == ARD_CMD_REFPB) begin
            ref_pb_done[rank] = 1'b1;
            ref_pb_bank[rank] = bnk_ev_bank[slot*ARD_BANK_W+:ROT_W];
          end
        end
      end
    end
  end

  // Advance the credit by one per interval and back by one per refresh
  always @(*) begin
    for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
      ref_tick[rank] = ref_started_q && csr_ref_en && ref_present[rank] &&
          (ref_pwr_q[rank] != PWR_SR) && (ref_timer_q[rank] <= 16'd1);
      ref_credit_nx[rank] = ref_credit_q[rank] - $signed({3'b000, ref_done_cnt[rank]});
      if (ref_tick[rank] && (ref_credit_q[rank] != {1'b0, {(CREDIT_W - 1) {1'b1}}})) begin
        ref_credit_nx[rank] = ref_credit_nx[rank] + 5'sd1;
      end
    end
  end

  // Run the interval timers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_running_q <= 1'b0;
      ref_started_q <= 1'b0;
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        ref_timer_q[rank] <= {ARD_TIM_W{1'b0}};
        ref_credit_q[rank] <= {CREDIT_W{1'b0}};
        ref_rot_q[rank] <= {ROT_W{1'b0}};
      end
    end else begin
      ref_running_q <= seq_running;
      if (ref_start) begin
        ref_started_q <= 1'b1;
      end

      // Offset rank 1 by half an interval
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        if (ref_start || seq_ref_restart) begin
          ref_timer_q[rank] <= (rank == 0) ? ref_interval : ref_half;
        end else if (ref_restart[rank]) begin
          ref_timer_q[rank] <= ref_interval;
        end else if (ref_started_q && csr_ref_en && ref_present[rank] &&
                     (ref_pwr_q[rank] != PWR_SR)) begin
          if (ref_tick[rank]) begin
            ref_timer_q[rank] <= ref_interval;
          end else begin
            ref_timer_q[rank] <= ref_timer_q[rank] - 1'b1;
          end
        end
        // The device refreshes itself in self-refresh, so the count starts again from zero at exit
        ref_credit_q[rank] <= (seq_ref_restart || ref_restart[rank]) ? {CREDIT_W{1'b0}} :
            ref_credit_nx[rank];
        if (ref_pb_done[rank]) begin
          ref_rot_q[rank] <= ref_pb_bank[rank] + 1'b1;
        end
      end
    end
  end

  // Count the cycles in which a rank has no queued access, and find the power-state requests. A
  // rank wakes for its own traffic, for an owed refresh while in power-down, and whenever
  // admission is stopped.
  always @(*) begin
    for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
      ref_wake[rank] = txq_rank_pending[rank] || !seq_running || seq_ref_hold;
      ref_pd_due[rank] = (csr_pd_idle != {IDLE_W{1'b0}}) && (ref_idle_q[rank] >= csr_pd_idle);
      ref_sr_due[rank] = (csr_sr_idle != {IDLE_W{1'b0}}) && (ref_idle_q[rank] >= csr_sr_idle);
      ref_restart[rank] = ref_exit_ev[rank] && (ref_pwr_q[rank] == PWR_SR);
    end
  end

  // Track the power state from the issued commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        ref_pwr_q[rank]  <= PWR_ON;
        ref_idle_q[rank] <= {IDLE_W{1'b0}};
      end
    end else begin
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        if (seq_ref_restart || ref_exit_ev[rank]) begin
          ref_pwr_q[rank] <= PWR_ON;
        end else if (ref_pde_ev[rank]) begin
          ref_pwr_q[rank] <= PWR_PD;
        end else if (ref_sre_ev[rank]) begin
          ref_pwr_q[rank] <= PWR_SR;
        end
        if (ref_wake[rank] || !ref_present[rank]) begin
          ref_idle_q[rank] <= {IDLE_W{1'b0}};
        end else if (ref_idle_q[rank] != {IDLE_W{1'b1}}) begin
          ref_idle_q[rank] <= ref_idle_q[rank] + 1'b1;
        end
      end
    end
  end

  // Request entry only with no refresh owed, and exit on a wake or an owed refresh
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pwr_valid <= {ARD_NRANK{1'b0}};
      ref_pwr_code  <= {ARD_NRANK * ARD_CMD_W{1'b0}};
      ref_pwr_down  <= {ARD_NRANK{1'b0}};
    end else begin
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        ref_pwr_down[rank] <= (ref_pwr_q[rank] != PWR_ON) && !ref_exit_ev[rank] && !seq_ref_restart;
        ref_pwr_valid[rank] <= 1'b0;
        ref_pwr_code[rank*ARD_CMD_W+:ARD_CMD_W] <= ARD_CMD_NOP;
        case (ref_pwr_q[rank])
          PWR_PD: begin
            if (ref_wake[rank] || ref_sr_due[rank] || (ref_credit_nx[rank] > 5'sd0)) begin
              ref_pwr_valid[rank] <= !ref_exit_ev[rank];
              ref_pwr_code[rank*ARD_CMD_W+:ARD_CMD_W] <= ARD_CMD_PDX;
            end
          end
          PWR_SR: begin
            if (ref_wake[rank]) begin
              ref_pwr_valid[rank] <= !ref_exit_ev[rank];
              ref_pwr_code[rank*ARD_CMD_W+:ARD_CMD_W] <= ARD_CMD_SRX;
            end
          end
          default: begin
            if (!ref_wake[rank] && (ref_sr_due[rank] || ref_pd_due[rank]) &&
                !ref_pde_ev[rank] && !ref_sre_ev[rank] && (ref_credit_nx[rank] <= 5'sd0)) begin
              ref_pwr_valid[rank] <= 1'b1;
              ref_pwr_code[rank*ARD_CMD_W+:ARD_CMD_W] <= ref_sr_due[rank] ? ARD_CMD_SRE :
                  ARD_CMD_PDE;
            end
          end
        endcase
      end
    end
  end

  // Register the requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_req <= {ARD_NRANK{1'b0}};
      ref_urgent <= {ARD_NRANK{1'b0}};
      ref_pb <= 1'b0;
      ref_bank <= {ARD_NRANK * ARD_BANK_W{1'b0}};
      ref_owed <= 1'b0;
    end else begin
      ref_pb   <= csr_ref_per_bank;
      ref_owed <= 1'b0;
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        // Refreshes held for a frequency switch no longer count as owed
        if (ref_present[rank] && ((csr_ref_en && !seq_ref_hold && (ref_credit_nx[rank] > 5'sd0)) ||
                                  (ref_pwr_q[rank] != PWR_ON))) begin
          ref_owed <= 1'b1;
        end
        // Pull refreshes in on idle only without power-down, or ahead of a self-refresh entry, so
        // that an idle rank reaches power-down after PD_IDLE rather than after a run of pull-ins.
        ref_req[rank] <= ref_started_q && csr_ref_en && ref_present[rank] && !seq_ref_hold &&
            (ref_pwr_q[rank] == PWR_ON) &&
            ((ref_credit_nx[rank] > 5'sd0) ||
             (!txq_rank_pending[rank] && (ref_credit_nx[rank] > -ref_limit) &&
              ((csr_pd_idle == {IDLE_W{1'b0}}) || ref_sr_due[rank])));
        ref_urgent[rank] <= ref_started_q && csr_ref_en && ref_present[rank] && !seq_ref_hold &&
            (ref_pwr_q[rank] == PWR_ON) && (ref_credit_nx[rank] > 5'sd0) && (ref_credit_nx[rank] >= ref_limit);
        ref_bank[rank*ARD_BANK_W+:ARD_BANK_W] <= {
          1'b0, ref_pb_done[rank] ? ref_pb_bank[rank] + 1'b1 : ref_rot_q[rank]
        };
      end
    end
  end

  // Flag an interval that ends from the previous cycle to two cycles ahead. The sequencer takes the
  // slots for an initialization only with the flag clear, because set 0 reaches the active copy
  // three cycles after the take and an interval that starts before then keeps the old length.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_interval_near <= 1'b0;
    end else begin
      ref_interval_near <= 1'b0;
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        if (ref_started_q && csr_ref_en && ref_present[rank] && (ref_pwr_q[rank] != PWR_SR) &&
            (ref_timer_q[rank] <= NEAR)) begin
          ref_interval_near <= 1'b1;
        end
      end
    end
  end

endmodule
