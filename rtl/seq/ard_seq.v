// Initialization and quiesce sequencer

module ard_seq (
    clk,
    rst_n,
    csr_init_start,
    csr_quiesce_req,
    csr_mrw_count,
    csr_mrw_entry,
    csr_tim_act,
    csr_two_ranks,
    csr_freq_start,
    csr_freq_target,
    csr_freq_timeout,
    phy_init_done,
    phy_freq_ack,
    phy_mrr_valid,
    phy_mrr_data,
    txq_rq_empty,
    txq_wq_empty,
    bnk_idle,
    bnk_quiet,
    ref_owed,
    ref_interval_near,
    seq_running,
    seq_init_busy,
    seq_quiesced,
    seq_init_done,
    seq_tim_load,
    seq_tim_sel,
    seq_mrw_idx,
    seq_mrr_valid,
    seq_mrr_data,
    seq_freq_busy,
    seq_freq_done,
    seq_freq_err,
    seq_freq_cause,
    seq_ref_hold,
    seq_ref_restart,
    phy_init_start,
    seq_freq_req,
    seq_freq_set,
    seq_own,
    seq_cmd_valid,
    seq_cmd_code,
    seq_cmd_rank,
    seq_cmd_ma,
    seq_cmd_op
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared definitions cover every unit.
  `include "ard_defs.vh"
  `include "ard_regs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "ard_tim_fn.vh"

  localparam COUNT_W = 6;
  localparam IDX_W = 5;
  localparam GAP_W = 16;
  localparam WAIT_W = 8;
  localparam TOUT_W = 16;
  localparam DIST_W = ARD_TIM_SUM_W;

  // Sequencer states
  localparam STATE_W = 5;
  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_DRAIN = 5'd1;
  localparam [STATE_W-1:0] ST_PHY = 5'd2;
  localparam [STATE_W-1:0] ST_LOAD = 5'd3;
  localparam [STATE_W-1:0] ST_FETCH = 5'd4;
  localparam [STATE_W-1:0] ST_ISSUE = 5'd5;
  localparam [STATE_W-1:0] ST_GAP = 5'd6;
  localparam [STATE_W-1:0] ST_DONE = 5'd7;
  localparam [STATE_W-1:0] ST_RUN = 5'd8;
  localparam [STATE_W-1:0] ST_QUIESCE = 5'd9;
  localparam [STATE_W-1:0] ST_FDRAIN = 5'd10;
  localparam [STATE_W-1:0] ST_FHOLD = 5'd11;
  localparam [STATE_W-1:0] ST_FPREA = 5'd12;
  localparam [STATE_W-1:0] ST_FSRE = 5'd13;
  localparam [STATE_W-1:0] ST_FPHY = 5'd14;
  localparam [STATE_W-1:0] ST_FLOAD = 5'd15;
  localparam [STATE_W-1:0] ST_FSRX = 5'd16;
  localparam [STATE_W-1:0] ST_FEXIT = 5'd17;
  localparam [STATE_W-1:0] ST_FLATE = 5'd18;
  localparam [STATE_W-1:0] ST_HOLD = 5'd19;
  localparam [STATE_W-1:0] ST_QUIET = 5'd20;
  localparam [STATE_W-1:0] ST_REF = 5'd21;
  localparam [STATE_W-1:0] ST_START = 5'd22;

  // Cycles for a granted insert to land and for the picker and slots to empty
  localparam [GAP_W-1:0] SETTLE = 16'd8;
  // Cycles for a timing-set load to reach the bank timers
  localparam [GAP_W-1:0] LOAD_SETTLE = 16'd4;
  // Cycles for the load at the start of an initialization to reach the guard register. The load
  // pulse, the active copy and the three stages of the guard each take one cycle.
  localparam [GAP_W-1:0] GUARD_SETTLE = 16'd5;
  // Burst length in cycles that the guard assumes, the longer of BL16 and BL32
  localparam [DIST_W-1:0] GUARD_BURST = 18'd4;

  input clk;
  input rst_n;
  input csr_init_start;
  input csr_quiesce_req;
  input [COUNT_W-1:0] csr_mrw_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 7:3 of a table entry are reserved.
  input [31:0] csr_mrw_entry;
  // The intervals and the read latency of the active timing set are not used here.
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_two_ranks;
  input csr_freq_start;
  input [ARD_SET_W-1:0] csr_freq_target;
  input [TOUT_W-1:0] csr_freq_timeout;
  input phy_init_done;
  input phy_freq_ack;
  input phy_mrr_valid;
  input [ARD_OP_W-1:0] phy_mrr_data;
  input txq_rq_empty;
  input txq_wq_empty;
  input bnk_idle;
  input bnk_quiet;
  input ref_owed;
  input ref_interval_near;
  output reg seq_running;
  output reg seq_init_busy;
  output reg seq_quiesced;
  output reg seq_init_done;
  output reg seq_tim_load;
  output reg [ARD_SET_W-1:0] seq_tim_sel;
  output [IDX_W-1:0] seq_mrw_idx;
  output reg seq_mrr_valid;
  output reg [ARD_OP_W-1:0] seq_mrr_data;
  output reg seq_freq_busy;
  output reg seq_freq_done;
  output reg seq_freq_err;
  output reg [1:0] seq_freq_cause;
  output reg seq_ref_hold;
  output reg seq_ref_restart;
  output reg phy_init_start;
  output seq_freq_req;
  output reg [ARD_SET_W-1:0] seq_freq_set;
  output reg seq_own;
  output reg seq_cmd_valid;
  output reg [ARD_CMD_W-1:0] seq_cmd_code;
  output reg [ARD_RANK_W-1:0] seq_cmd_rank;
  output reg [ARD_MA_W-1:0] seq_cmd_ma;
  output reg [ARD_OP_W-1:0] seq_cmd_op;

  reg [STATE_W-1:0] seq_state_q;
  reg [COUNT_W-1:0] seq_idx_q;
  reg seq_rank_q;
  reg [1:0] seq_rank_mask_q;
  reg seq_is_mrr_q;
  reg [ARD_MA_W-1:0] seq_ma_q;
  reg [ARD_OP_W-1:0] seq_op_q;
  reg [GAP_W-1:0] seq_gap_q;
  reg [GAP_W-1:0] seq_gap_cnt_q;
  reg seq_mrr_wait_q;
  reg seq_sr_wait_q;
  reg seq_tout_q;
  reg seq_freq_req_q;
  reg seq_first_q;
  reg seq_again_q;
  reg [TOUT_W-1:0] seq_tout_cnt_q;
  reg [DIST_W-1:0] seq_span_ras_q;
  reg [DIST_W-1:0] seq_span_rppb_q;
  reg [DIST_W-1:0] seq_span_wr_pre_q;
  reg [DIST_W-1:0] seq_span_rd_pre_q;
  reg [DIST_W-1:0] seq_span_wtr_q;
  reg [DIST_W-1:0] seq_span_rank_q;
  reg [DIST_W-1:0] seq_span_column_q;
  reg [DIST_W-1:0] seq_span_open_q;
  reg [DIST_W-1:0] seq_span_act_q;
  reg [DIST_W-1:0] seq_span_refresh_q;
  reg [DIST_W-1:0] seq_span_power_q;
  reg [DIST_W-1:0] seq_dist_col_q;
  reg [DIST_W-1:0] seq_dist_turn_q;
  reg [DIST_W-1:0] seq_dist_row_q;
  reg [DIST_W-1:0] seq_dist_rank_q;
  reg [GAP_W-1:0] seq_guard_q;

  wire [COUNT_W-1:0] seq_count;
  wire seq_drained;
  wire seq_take_ok;
  wire [GAP_W-1:0] seq_tim_mrw;
  wire [GAP_W-1:0] seq_tim_mrd;
  wire [GAP_W-1:0] seq_wait;
  wire [GAP_W-1:0] seq_gap_tim;
  wire [GAP_W-1:0] seq_gap_entry;
  wire [1:0] seq_present;
  wire seq_rank_sel;
  wire seq_gap_over;
  wire [GAP_W-1:0] seq_tim_sr;
  wire seq_last_rank;
  wire seq_freq_ok;
  wire seq_tout_hit;
  wire [DIST_W-1:0] seq_dist_max;

  function [DIST_W-1:0] max2;
    input [DIST_W-1:0] first;
    input [DIST_W-1:0] second;
    begin
      max2 = (first > second) ? first : second;
    end
  endfunction

  // Table size and drain condition
  assign seq_count = (csr_mrw_count > ARD_MRW_N[COUNT_W-1:0]) ? ARD_MRW_N[COUNT_W-1:0] :
      csr_mrw_count;
  assign seq_drained = txq_rq_empty && txq_wq_empty && bnk_idle;
  assign seq_take_ok = (seq_gap_cnt_q == {GAP_W{1'b0}}) && seq_drained && !ref_owed &&
      !ref_interval_near;

  // Gap after an entry: its wait, and at least tMRD and tMRW
  assign seq_tim_mrw = csr_tim_act[ARD_T_MRW*ARD_TIM_W+:ARD_TIM_W];
  assign seq_tim_mrd = csr_tim_act[ARD_T_MRD*ARD_TIM_W+:ARD_TIM_W];
  assign seq_wait = {{(GAP_W - WAIT_W) {1'b0}}, csr_mrw_entry[ARD_MRW_WAIT_LSB+:WAIT_W]};
  assign seq_gap_tim = (seq_tim_mrw > seq_tim_mrd) ? seq_tim_mrw : seq_tim_mrd;
  assign seq_gap_entry = (seq_wait > seq_gap_tim) ? seq_wait : seq_gap_tim;

  // Ranks that take the current entry
  assign seq_present = {csr_two_ranks, 1'b1};
  assign seq_rank_sel = seq_rank_mask_q[seq_rank_q] && seq_present[seq_rank_q];
  assign seq_gap_over = (seq_gap_cnt_q <= 16'd1) && !seq_mrr_wait_q;

  assign seq_mrw_idx = seq_idx_q[IDX_W-1:0];

  assign seq_freq_req = seq_freq_req_q;

  // Switch steps that go rank by rank end on the last present rank
  assign seq_tim_sr = csr_tim_act[ARD_T_SR*ARD_TIM_W+:ARD_TIM_W];
  assign seq_last_rank = seq_rank_q || !csr_two_ranks;

  // Accept a switch only while running, to a defined set, with no other request in the same write
  assign seq_freq_ok = (seq_state_q == ST_RUN) && !csr_init_start && !csr_quiesce_req &&
      (csr_freq_target < ARD_NSET[ARD_SET_W-1:0]);
  assign seq_tout_hit = (csr_freq_timeout != {TOUT_W{1'b0}}) && (seq_tout_cnt_q == {TOUT_W{1'b0}});

  // Widen the fields of the active set for the sums
  wire [DIST_W-1:0] seq_t_rcd = ard_tim_field(csr_tim_act, ARD_T_RCD);
  wire [DIST_W-1:0] seq_t_rppb = ard_tim_field(csr_tim_act, ARD_T_RPPB);
  wire [DIST_W-1:0] seq_t_rpab = ard_tim_field(csr_tim_act, ARD_T_RPAB);
  wire [DIST_W-1:0] seq_t_ras = ard_tim_field(csr_tim_act, ARD_T_RAS);
  wire [DIST_W-1:0] seq_t_rc = ard_tim_field(csr_tim_act, ARD_T_RC);
  wire [DIST_W-1:0] seq_t_rrdl = ard_tim_field(csr_tim_act, ARD_T_RRDL);
  wire [DIST_W-1:0] seq_t_rrds = ard_tim_field(csr_tim_act, ARD_T_RRDS);
  wire [DIST_W-1:0] seq_t_faw = ard_tim_field(csr_tim_act, ARD_T_FAW);
  wire [DIST_W-1:0] seq_t_ccdl = ard_tim_field(csr_tim_act, ARD_T_CCDL);
  wire [DIST_W-1:0] seq_t_ccds = ard_tim_field(csr_tim_act, ARD_T_CCDS);
  wire [DIST_W-1:0] seq_t_wtrl = ard_tim_field(csr_tim_act, ARD_T_WTRL);
  wire [DIST_W-1:0] seq_t_wtrs = ard_tim_field(csr_tim_act, ARD_T_WTRS);
  wire [DIST_W-1:0] seq_t_rtw = ard_tim_field(csr_tim_act, ARD_T_RTW);
  wire [DIST_W-1:0] seq_t_wr = ard_tim_field(csr_tim_act, ARD_T_WR);
  wire [DIST_W-1:0] seq_t_rtp = ard_tim_field(csr_tim_act, ARD_T_RTP);
  wire [DIST_W-1:0] seq_t_ccdmw = ard_tim_field(csr_tim_act, ARD_T_CCDMW);
  wire [DIST_W-1:0] seq_t_rkrd = ard_tim_field(csr_tim_act, ARD_T_RKRD);
  wire [DIST_W-1:0] seq_t_rkwr = ard_tim_field(csr_tim_act, ARD_T_RKWR);
  wire [DIST_W-1:0] seq_t_rfcab = ard_tim_field(csr_tim_act, ARD_T_RFCAB);
  wire [DIST_W-1:0] seq_t_rfcpb = ard_tim_field(csr_tim_act, ARD_T_RFCPB);
  wire [DIST_W-1:0] seq_t_pbr2pbr = ard_tim_field(csr_tim_act, ARD_T_PBR2PBR);
  wire [DIST_W-1:0] seq_t_xp = ard_tim_field(csr_tim_act, ARD_T_XP);
  wire [DIST_W-1:0] seq_t_xsr = ard_tim_field(csr_tim_act, ARD_T_XSR);
  wire [DIST_W-1:0] seq_t_sr = ard_tim_field(csr_tim_act, ARD_T_SR);
  wire [DIST_W-1:0] seq_t_mrw = ard_tim_field(csr_tim_act, ARD_T_MRW);
  wire [DIST_W-1:0] seq_t_mrd = ard_tim_field(csr_tim_act, ARD_T_MRD);
  wire [DIST_W-1:0] seq_t_wdlat = ard_tim_field(csr_tim_act, ARD_T_WDLAT);

  // Recovery and turnaround sums with the longer burst
  wire [DIST_W-1:0] seq_t_wr_pre = seq_t_wdlat + GUARD_BURST + seq_t_wr;
  wire [DIST_W-1:0] seq_t_rd_pre = GUARD_BURST + seq_t_rtp;
  wire [DIST_W-1:0] seq_t_wtr = seq_t_wdlat + GUARD_BURST + max2(seq_t_wtrl, seq_t_wtrs);
  wire [DIST_W-1:0] seq_t_rank = GUARD_BURST + max2(seq_t_rkrd, seq_t_rkwr);
  wire [DIST_W-1:0] seq_t_column = max2(max2(seq_t_rtw, seq_t_ccdmw), max2(seq_t_ccdl, seq_t_ccds));
  wire [DIST_W-1:0] seq_t_refresh = max2(
      max2(seq_t_rfcab, seq_t_rfcpb), max2(seq_t_pbr2pbr, seq_t_xsr)
  );
  wire [DIST_W-1:0] seq_t_power = max2(max2(seq_t_xp, seq_t_sr), max2(seq_t_mrw, seq_t_mrd));

  // Find the longest distance of the timing rules in the active set, in three steps. The
  // auto-precharge term also covers RPPB, RAS, RTP and the write recovery alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_span_ras_q     <= {DIST_W{1'b0}};
      seq_span_rppb_q    <= {DIST_W{1'b0}};
      seq_span_wr_pre_q  <= {DIST_W{1'b0}};
      seq_span_rd_pre_q  <= {DIST_W{1'b0}};
      seq_span_wtr_q     <= {DIST_W{1'b0}};
      seq_span_rank_q    <= {DIST_W{1'b0}};
      seq_span_column_q  <= {DIST_W{1'b0}};
      seq_span_open_q    <= {DIST_W{1'b0}};
      seq_span_act_q     <= {DIST_W{1'b0}};
      seq_span_refresh_q <= {DIST_W{1'b0}};
      seq_span_power_q   <= {DIST_W{1'b0}};
      seq_dist_col_q     <= {DIST_W{1'b0}};
      seq_dist_turn_q    <= {DIST_W{1'b0}};
      seq_dist_row_q     <= {DIST_W{1'b0}};
      seq_dist_rank_q    <= {DIST_W{1'b0}};
      seq_guard_q        <= {GAP_W{1'b0}};
    end else begin
      seq_span_ras_q     <= seq_t_ras;
      seq_span_rppb_q    <= seq_t_rppb;
      seq_span_wr_pre_q  <= seq_t_wr_pre;
      seq_span_rd_pre_q  <= seq_t_rd_pre;
      seq_span_wtr_q     <= seq_t_wtr;
      seq_span_rank_q    <= seq_t_rank;
      seq_span_column_q  <= seq_t_column;
      seq_span_open_q    <= max2(max2(seq_t_rcd, seq_t_rpab), seq_t_rc);
      seq_span_act_q     <= max2(max2(seq_t_rrdl, seq_t_rrds), seq_t_faw);
      seq_span_refresh_q <= seq_t_refresh;
      seq_span_power_q   <= seq_t_power;

      seq_dist_col_q <= max2(max2(seq_span_ras_q, seq_span_wr_pre_q), seq_span_rd_pre_q) +
          seq_span_rppb_q;
      seq_dist_turn_q <= max2(max2(seq_span_wtr_q, seq_span_rank_q), seq_span_column_q);
      seq_dist_row_q <= max2(seq_span_open_q, seq_span_act_q);
      seq_dist_rank_q <= max2(seq_span_refresh_q, seq_span_power_q);

      seq_guard_q <= (seq_dist_max > {{(DIST_W - GAP_W) {1'b0}}, {GAP_W{1'b1}}}) ? {GAP_W{1'b1}} :
          seq_dist_max[GAP_W-1:0];
    end
  end

  assign seq_dist_max = max2(
      max2(seq_dist_col_q, seq_dist_turn_q), max2(seq_dist_row_q, seq_dist_rank_q)
  );

  // Report refused requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_freq_err   <= 1'b0;
      seq_freq_cause <= 2'd0;
    end else begin
      seq_freq_err <= 1'b0;
      if (csr_freq_start && !seq_freq_ok) begin
        seq_freq_err <= 1'b1;
        seq_freq_cause <= (seq_state_q != ST_RUN || csr_init_start || csr_quiesce_req) ?
            ARD_FREQ_CAUSE_BUSY : ARD_FREQ_CAUSE_SET;
      end else if ((seq_state_q == ST_FLATE) && seq_gap_over && !phy_freq_ack) begin
        seq_freq_err   <= 1'b1;
        seq_freq_cause <= ARD_FREQ_CAUSE_TIMEOUT;
      end
    end
  end

  // Step the sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= ST_IDLE;
      seq_running <= 1'b0;
      seq_init_busy <= 1'b0;
      seq_quiesced <= 1'b0;
      seq_init_done <= 1'b0;
      seq_tim_load <= 1'b0;
      phy_init_start <= 1'b0;
      seq_own <= 1'b0;
      seq_cmd_valid <= 1'b0;
      seq_cmd_code <= ARD_CMD_NOP;
      seq_cmd_rank <= {ARD_RANK_W{1'b0}};
      seq_cmd_ma <= {ARD_MA_W{1'b0}};
      seq_cmd_op <= {ARD_OP_W{1'b0}};
      seq_idx_q <= {COUNT_W{1'b0}};
      seq_rank_q <= 1'b0;
      seq_rank_mask_q <= 2'b00;
      seq_is_mrr_q <= 1'b0;
      seq_ma_q <= {ARD_MA_W{1'b0}};
      seq_op_q <= {ARD_OP_W{1'b0}};
      seq_gap_q <= {GAP_W{1'b0}};
      seq_gap_cnt_q <= {GAP_W{1'b0}};
      seq_mrr_wait_q <= 1'b0;
      seq_mrr_valid <= 1'b0;
      seq_mrr_data <= {ARD_OP_W{1'b0}};
      seq_tim_sel <= {ARD_SET_W{1'b0}};
      seq_freq_busy <= 1'b0;
      seq_freq_done <= 1'b0;
      seq_ref_hold <= 1'b0;
      seq_ref_restart <= 1'b0;
      seq_freq_req_q <= 1'b0;
      seq_first_q <= 1'b0;
      seq_again_q <= 1'b0;
      seq_freq_set <= {ARD_SET_W{1'b0}};
      seq_sr_wait_q <= 1'b0;
      seq_tout_q <= 1'b0;
      seq_tout_cnt_q <= {TOUT_W{1'b0}};
    end else begin
      seq_init_done <= 1'b0;
      seq_tim_load <= 1'b0;
      seq_cmd_valid <= 1'b0;
      seq_freq_done <= 1'b0;
      seq_ref_restart <= 1'b0;

      // Count down the gap and the acknowledge time-out, and catch the mode-register read value
      if (seq_gap_cnt_q != {GAP_W{1'b0}}) begin
        seq_gap_cnt_q <= seq_gap_cnt_q - 1'b1;
      end
      if (seq_tout_cnt_q != {TOUT_W{1'b0}}) begin
        seq_tout_cnt_q <= seq_tout_cnt_q - 1'b1;
      end
      if (seq_mrr_wait_q && phy_mrr_valid) begin
        seq_mrr_wait_q <= 1'b0;
        seq_mrr_valid  <= 1'b1;
        seq_mrr_data   <= phy_mrr_data;
      end

      case (seq_state_q)
        ST_IDLE: begin
          if (csr_init_start) begin
            seq_init_busy <= 1'b1;
            seq_mrr_valid <= 1'b0;
            seq_gap_cnt_q <= SETTLE;
            seq_state_q   <= ST_DRAIN;
          end
        end

        // Let a granted insert land, drain traffic and owed refreshes, and take the slots where no
        // refresh interval ends before set 0 is active, so that at most the interval in progress
        // ends in the guard
        ST_DRAIN: begin
          if (seq_take_ok) begin
            seq_quiesced <= 1'b0;
            seq_own <= 1'b1;
            seq_state_q <= ST_START;
          end
        end

        // Start the PHY and load set 0 a cycle after the slots are taken, so that the last command
        // placed before reaches the pins ahead of phy_init_start
        ST_START: begin
          phy_init_start <= 1'b1;
          seq_tim_load <= 1'b1;
          seq_tim_sel <= {ARD_SET_W{1'b0}};
          seq_first_q <= 1'b1;
          seq_gap_cnt_q <= GUARD_SETTLE;
          seq_state_q <= ST_LOAD;
        end

        // Set 0 must also hold against the commands before the start, whose timers ran in the
        // previous set, so a repeated initialization keeps the slots for the longest distance of
        // set 0 once the load has reached the guard registers.
        ST_LOAD: begin
          if (seq_gap_over) begin
            seq_gap_cnt_q <= seq_again_q ? seq_guard_q : {GAP_W{1'b0}};
            seq_state_q   <= ST_PHY;
          end
        end

        // Give the slots to refresh after the guard, and go on once the PHY has answered
        ST_PHY: begin
          if (seq_gap_over) begin
            seq_own <= 1'b0;
            if (phy_init_done) begin
              phy_init_start <= 1'b0;
              seq_state_q <= ST_REF;
            end
          end
        end

        // Leave the slots to refresh until nothing is owed, then take them
        ST_REF: begin
          if (!ref_owed) begin
            seq_ref_hold <= 1'b1;
            seq_gap_cnt_q <= SETTLE;
            seq_state_q <= ST_HOLD;
          end
        end

        // Take the slots once a refresh already requested has had time to issue. Refresh is let go
        // again at once, because the bank unit places nothing while the slots are owned.
        ST_HOLD: begin
          if (seq_gap_over && seq_drained && !ref_owed) begin
            seq_own <= 1'b1;
            seq_ref_hold <= 1'b0;
            seq_gap_cnt_q <= 16'd2;
            seq_state_q <= ST_QUIET;
          end
        end

        // Wait for the bank timers, a refresh's RFCAB among them, then start the table or go on
        ST_QUIET: begin
          if (seq_gap_over && bnk_quiet) begin
            if (seq_first_q) begin
              seq_first_q <= 1'b0;
              seq_idx_q   <= {COUNT_W{1'b0}};
              seq_state_q <= ST_FETCH;
            end else begin
              seq_state_q <= ST_ISSUE;
            end
          end
        end

        ST_FETCH: begin
          if (seq_idx_q >= seq_count) begin
            seq_state_q <= ST_DONE;
          end else begin
            seq_rank_q <= 1'b0;
            seq_rank_mask_q <= csr_mrw_entry[ARD_MRW_RANK_LSB+:2];
            seq_is_mrr_q <= csr_mrw_entry[ARD_MRW_IS_MRR];
            seq_ma_q <= csr_mrw_entry[ARD_MRW_MA_LSB+:ARD_MA_W];
            seq_op_q <= csr_mrw_entry[ARD_MRW_OP_LSB+:ARD_OP_W];
            seq_gap_q <= seq_gap_entry;
            seq_state_q <= ST_ISSUE;
          end
        end

        // One command per selected rank, rank 0 first. An owed refresh goes ahead of the command.
        ST_ISSUE: begin
          if (seq_rank_sel && ref_owed) begin
            seq_own <= 1'b0;
            seq_state_q <= ST_REF;
          end else if (seq_rank_sel) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd_code <= seq_is_mrr_q ? ARD_CMD_MRR : ARD_CMD_MRW;
            seq_cmd_rank <= seq_rank_q;
            seq_cmd_ma <= seq_ma_q;
            seq_cmd_op <= seq_is_mrr_q ? {ARD_OP_W{1'b0}} : seq_op_q;
            seq_gap_cnt_q <= seq_gap_q;
            seq_mrr_wait_q <= seq_is_mrr_q;
            seq_state_q <= ST_GAP;
          end else if (!seq_rank_q) begin
            seq_rank_q <= 1'b1;
          end else begin
            seq_idx_q   <= seq_idx_q + 1'b1;
            seq_state_q <= ST_FETCH;
          end
        end

        ST_GAP: begin
          if (seq_gap_over) begin
            if (!seq_rank_q) begin
              seq_rank_q  <= 1'b1;
              seq_state_q <= ST_ISSUE;
            end else begin
              seq_idx_q   <= seq_idx_q + 1'b1;
              seq_state_q <= ST_FETCH;
            end
          end
        end

        // Stay stopped if a quiesce is still requested
        ST_DONE: begin
          seq_own <= 1'b0;
          seq_again_q <= 1'b1;
          seq_init_busy <= 1'b0;
          seq_init_done <= 1'b1;
          if (csr_quiesce_req) begin
            seq_state_q <= ST_QUIESCE;
          end else begin
            seq_running <= 1'b1;
            seq_state_q <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (csr_init_start) begin
            seq_running   <= 1'b0;
            seq_init_busy <= 1'b1;
            seq_mrr_valid <= 1'b0;
            seq_gap_cnt_q <= SETTLE;
            seq_state_q   <= ST_DRAIN;
          end else if (csr_quiesce_req) begin
            seq_running <= 1'b0;
            seq_state_q <= ST_QUIESCE;
          end else if (csr_freq_start && seq_freq_ok) begin
            seq_running <= 1'b0;
            seq_freq_busy <= 1'b1;
            seq_freq_set <= csr_freq_target;
            seq_tout_q <= 1'b0;
            seq_gap_cnt_q <= SETTLE;
            seq_state_q <= ST_FDRAIN;
          end
        end

        // Finish every queued access and the owed refreshes, then stop refresh
        ST_FDRAIN: begin
          if ((seq_gap_cnt_q == {GAP_W{1'b0}}) && seq_drained && !ref_owed) begin
            seq_ref_hold  <= 1'b1;
            seq_gap_cnt_q <= SETTLE;
            seq_state_q   <= ST_FHOLD;
          end
        end

        // Take the slots once a refresh already requested has had time to issue
        ST_FHOLD: begin
          if (seq_gap_over && seq_drained && !ref_owed) begin
            seq_own <= 1'b1;
            seq_rank_q <= 1'b0;
            seq_gap_cnt_q <= 16'd2;
            seq_state_q <= ST_FPREA;
          end
        end

        // Precharge every rank once the bank timers allow it
        ST_FPREA: begin
          if (seq_gap_over && (bnk_quiet || seq_rank_q)) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd_code <= ARD_CMD_PREA;
            seq_cmd_rank <= seq_rank_q;
            seq_cmd_ma <= {ARD_MA_W{1'b0}};
            seq_cmd_op <= {ARD_OP_W{1'b0}};
            seq_rank_q <= !seq_last_rank;
            if (seq_last_rank) begin
              seq_gap_cnt_q <= 16'd2;
              seq_state_q   <= ST_FSRE;
            end
          end
        end

        // Enter self-refresh after tRPab
        ST_FSRE: begin
          if (seq_gap_over && (bnk_quiet || seq_rank_q)) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd_code <= ARD_CMD_SRE;
            seq_cmd_rank <= seq_rank_q;
            seq_rank_q <= !seq_last_rank;
            if (seq_last_rank) begin
              seq_gap_cnt_q <= 16'd2;
              seq_state_q   <= ST_FPHY;
            end
          end
        end

        // Hand the target set to the PHY after the last SRE has left the slot register. The count
        // starts a cycle before the request reaches the pins, so without an acknowledge the request
        // falls there TIMEOUT + 1 cycles after it rose and the old set stays.
        ST_FPHY: begin
          if (!seq_freq_req_q) begin
            if (seq_gap_over) begin
              seq_freq_req_q <= 1'b1;
              seq_tout_cnt_q <= csr_freq_timeout;
            end
          end else if (phy_freq_ack) begin
            seq_freq_req_q <= 1'b0;
            seq_tim_load <= 1'b1;
            seq_tim_sel <= seq_freq_set;
            seq_gap_cnt_q <= LOAD_SETTLE;
            seq_state_q <= ST_FLOAD;
          end else if (seq_tout_hit) begin
            seq_freq_req_q <= 1'b0;
            seq_gap_cnt_q  <= 16'd2;
            seq_state_q    <= ST_FLATE;
          end
        end

        // Take an acknowledge that rose at the pins before the request fell there. The PHY's output
        // and input registers delay both by a cycle, so it arrives up to two cycles after the fall
        // here.
        ST_FLATE: begin
          if (phy_freq_ack) begin
            seq_tim_load <= 1'b1;
            seq_tim_sel <= seq_freq_set;
            seq_gap_cnt_q <= LOAD_SETTLE;
            seq_state_q <= ST_FLOAD;
          end else if (seq_gap_over) begin
            seq_tout_q    <= 1'b1;
            seq_gap_cnt_q <= LOAD_SETTLE;
            seq_state_q   <= ST_FLOAD;
          end
        end

        // Keep the minimum residency of the set now active, counted from the load
        ST_FLOAD: begin
          if (seq_gap_over && !phy_freq_ack) begin
            if (!seq_sr_wait_q) begin
              seq_sr_wait_q <= 1'b1;
              seq_gap_cnt_q <= seq_tim_sr;
            end else begin
              seq_sr_wait_q <= 1'b0;
              seq_state_q   <= ST_FSRX;
            end
          end
        end

        // Leave self-refresh; the bank unit holds each rank for tXSR
        ST_FSRX: begin
          if (bnk_quiet || seq_rank_q) begin
            seq_cmd_valid <= 1'b1;
            seq_cmd_code <= ARD_CMD_SRX;
            seq_cmd_rank <= seq_rank_q;
            seq_rank_q <= !seq_last_rank;
            if (seq_last_rank) begin
              seq_ref_restart <= 1'b1;
              seq_gap_cnt_q <= 16'd2;
              seq_state_q <= ST_FEXIT;
            end
          end
        end

        // Resume traffic after tXSR
        ST_FEXIT: begin
          if (seq_gap_over && bnk_quiet) begin
            seq_own <= 1'b0;
            seq_ref_hold <= 1'b0;
            seq_freq_busy <= 1'b0;
            seq_freq_done <= !seq_tout_q;
            if (csr_quiesce_req) begin
              seq_state_q <= ST_QUIESCE;
            end else begin
              seq_running <= 1'b1;
              seq_state_q <= ST_RUN;
            end
          end
        end

        // Hold traffic off until software releases the request
        ST_QUIESCE: begin
          if (csr_init_start) begin
            seq_init_busy <= 1'b1;
            seq_mrr_valid <= 1'b0;
            seq_gap_cnt_q <= SETTLE;
            seq_state_q   <= ST_DRAIN;
          end else if (!csr_quiesce_req) begin
            seq_quiesced <= 1'b0;
            seq_running  <= 1'b1;
            seq_state_q  <= ST_RUN;
          end else if (seq_drained) begin
            seq_quiesced <= 1'b1;
          end
        end

        default: begin
          seq_state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
