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
    phy_init_done,
    phy_mrr_valid,
    phy_mrr_data,
    txq_rq_empty,
    txq_wq_empty,
    bnk_idle,
    seq_running,
    seq_init_busy,
    seq_quiesced,
    seq_init_done,
    seq_tim_load,
    seq_tim_sel,
    seq_mrw_idx,
    seq_mrr_valid,
    seq_mrr_data,
    phy_init_start,
    phy_freq_req,
    phy_freq_set,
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

  localparam COUNT_W = 6;
  localparam IDX_W = 5;
  localparam GAP_W = 16;
  localparam WAIT_W = 8;

  // Sequencer states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd1;
  localparam [STATE_W-1:0] ST_PHY = 4'd2;
  localparam [STATE_W-1:0] ST_LOAD = 4'd3;
  localparam [STATE_W-1:0] ST_FETCH = 4'd4;
  localparam [STATE_W-1:0] ST_ISSUE = 4'd5;
  localparam [STATE_W-1:0] ST_GAP = 4'd6;
  localparam [STATE_W-1:0] ST_DONE = 4'd7;
  localparam [STATE_W-1:0] ST_RUN = 4'd8;
  localparam [STATE_W-1:0] ST_QUIESCE = 4'd9;

  input clk;
  input rst_n;
  input csr_init_start;
  input csr_quiesce_req;
  input [COUNT_W-1:0] csr_mrw_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 7:3 of a table entry are reserved.
  input [31:0] csr_mrw_entry;
  // Only the mode-register gaps of the active timing set are used here.
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_two_ranks;
  input phy_init_done;
  input phy_mrr_valid;
  input [ARD_OP_W-1:0] phy_mrr_data;
  input txq_rq_empty;
  input txq_wq_empty;
  input bnk_idle;
  output reg seq_running;
  output reg seq_init_busy;
  output reg seq_quiesced;
  output reg seq_init_done;
  output reg seq_tim_load;
  output [ARD_SET_W-1:0] seq_tim_sel;
  output [IDX_W-1:0] seq_mrw_idx;
  output reg seq_mrr_valid;
  output reg [ARD_OP_W-1:0] seq_mrr_data;
  output reg phy_init_start;
  output phy_freq_req;
  output [ARD_SET_W-1:0] phy_freq_set;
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

  wire [COUNT_W-1:0] seq_count;
  wire seq_drained;
  wire [GAP_W-1:0] seq_tim_mrw;
  wire [GAP_W-1:0] seq_tim_mrd;
  wire [GAP_W-1:0] seq_wait;
  wire [GAP_W-1:0] seq_gap_tim;
  wire [GAP_W-1:0] seq_gap_entry;
  wire [1:0] seq_present;
  wire seq_rank_sel;
  wire seq_gap_over;

  // Table size and drain condition
  assign seq_count = (csr_mrw_count > ARD_MRW_N[COUNT_W-1:0]) ? ARD_MRW_N[COUNT_W-1:0] :
      csr_mrw_count;
  assign seq_drained = txq_rq_empty && txq_wq_empty && bnk_idle;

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

  // Fixed outputs until frequency switching exists
  assign seq_tim_sel = {ARD_SET_W{1'b0}};
  assign phy_freq_req = 1'b0;
  assign phy_freq_set = {ARD_SET_W{1'b0}};
  assign seq_mrw_idx = seq_idx_q[IDX_W-1:0];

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
    end else begin
      seq_init_done <= 1'b0;
      seq_tim_load  <= 1'b0;
      seq_cmd_valid <= 1'b0;

      // Count down the gap and catch the mode-register read value
      if (seq_gap_cnt_q != {GAP_W{1'b0}}) begin
        seq_gap_cnt_q <= seq_gap_cnt_q - 1'b1;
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
            phy_init_start <= 1'b1;
            seq_mrr_valid <= 1'b0;
            seq_state_q <= ST_PHY;
          end
        end

        // Drain traffic before a second initialization
        ST_DRAIN: begin
          if (seq_drained) begin
            seq_quiesced <= 1'b0;
            phy_init_start <= 1'b1;
            seq_state_q <= ST_PHY;
          end
        end

        ST_PHY: begin
          if (phy_init_done) begin
            phy_init_start <= 1'b0;
            seq_tim_load <= 1'b1;
            seq_own <= 1'b1;
            seq_state_q <= ST_LOAD;
          end
        end

        // The active set is valid from the cycle after the load pulse
        ST_LOAD: begin
          seq_idx_q   <= {COUNT_W{1'b0}};
          seq_state_q <= ST_FETCH;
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

        // One command per selected rank, rank 0 first
        ST_ISSUE: begin
          if (seq_rank_sel) begin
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
            seq_state_q   <= ST_DRAIN;
          end else if (csr_quiesce_req) begin
            seq_running <= 1'b0;
            seq_state_q <= ST_QUIESCE;
          end
        end

        // Hold traffic off until software releases the request
        ST_QUIESCE: begin
          if (csr_init_start) begin
            seq_init_busy <= 1'b1;
            seq_mrr_valid <= 1'b0;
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
