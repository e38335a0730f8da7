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
    seq_running,
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    txq_rank_pending,
    ref_req,
    ref_urgent,
    ref_pb,
    ref_bank
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared definitions cover every unit.
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 2;
  localparam CREDIT_W = 5;
  localparam [3:0] LIMIT_MAX = 4'd8;
  localparam ROT_W = 3;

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
  input seq_running;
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

  reg ref_running_q;
  reg ref_started_q;
  reg [ARD_TIM_W-1:0] ref_timer_q[0:ARD_NRANK-1];
  reg signed [CREDIT_W-1:0] ref_credit_q[0:ARD_NRANK-1];
  reg [ROT_W-1:0] ref_rot_q[0:ARD_NRANK-1];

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
      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        ref_ev_code = bnk_ev_code[slot*ARD_CMD_W+:ARD_CMD_W];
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
          (ref_timer_q[rank] <= 16'd1);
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
        if (ref_start) begin
          ref_timer_q[rank] <= (rank == 0) ? ref_interval : ref_half;
        end else if (ref_started_q && csr_ref_en && ref_present[rank]) begin
          if (ref_tick[rank]) begin
            ref_timer_q[rank] <= ref_interval;
          end else begin
            ref_timer_q[rank] <= ref_timer_q[rank] - 1'b1;
          end
        end
        ref_credit_q[rank] <= ref_credit_nx[rank];
        if (ref_pb_done[rank]) begin
          ref_rot_q[rank] <= ref_pb_bank[rank] + 1'b1;
        end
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
    end else begin
      ref_pb <= csr_ref_per_bank;
      for (rank = 0; rank < ARD_NRANK; rank = rank + 1) begin
        ref_req[rank] <= ref_started_q && csr_ref_en && ref_present[rank] &&
            ((ref_credit_nx[rank] > 5'sd0) ||
             (!txq_rank_pending[rank] && (ref_credit_nx[rank] > -ref_limit)));
        ref_urgent[rank] <= ref_started_q && csr_ref_en && ref_present[rank] &&
            (ref_credit_nx[rank] > 5'sd0) && (ref_credit_nx[rank] >= ref_limit);
        ref_bank[rank*ARD_BANK_W+:ARD_BANK_W] <= {
          1'b0, ref_pb_done[rank] ? ref_pb_bank[rank] + 1'b1 : ref_rot_q[rank]
        };
      end
    end
  end

endmodule
