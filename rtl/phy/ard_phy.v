// PHY slot packing and read alignment

module ard_phy (
    clk,
    rst_n,
    bnk_slot_valid,
    bnk_slot_code,
    bnk_slot_rank,
    bnk_slot_bank,
    bnk_slot_row,
    bnk_slot_col,
    bnk_slot_ap,
    bnk_slot_tag,
    seq_own,
    seq_cmd_valid,
    seq_cmd_code,
    seq_cmd_rank,
    seq_cmd_ma,
    seq_cmd_op,
    dp_wr_valid,
    dp_wr_data,
    dp_wr_mask,
    csr_tim_act,
    csr_bank_org,
    csr_bl32,
    phy_rd_valid,
    phy_rd_data,
    phy_cmd_valid,
    phy_cmd_code,
    phy_cmd_rank,
    phy_cmd_bg,
    phy_cmd_ba,
    phy_cmd_row,
    phy_cmd_col,
    phy_cmd_ap,
    phy_cmd_bl32,
    phy_cmd_ma,
    phy_cmd_op,
    phy_wr_valid,
    phy_wr_data,
    phy_wr_mask,
    phy_rd_beat_valid,
    phy_rd_beat_data,
    phy_rd_beat_tag,
    phy_rd_beat_idx,
    phy_rd_beat_err,
    phy_mrr_valid,
    phy_mrr_data,
    phy_fault,
    phy_rd_idle,
    phy_rd_hold,
    seq_freq_req,
    seq_freq_set,
    phy_freq_ack,
    phy_freq_req,
    phy_freq_set,
    phy_freq_ack_q
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared definitions cover every unit.
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NSLOT = 2;
  localparam RDLAT_W = 5;
  localparam EXPECT_W = 36;
  localparam RDQ_N = 32;
  localparam RDQ_W = 5;
  localparam IDLE_W = 6;

  input clk;
  input rst_n;

  // Slot commands from the bank unit
  input [NSLOT-1:0] bnk_slot_valid;
  input [NSLOT*ARD_CMD_W-1:0] bnk_slot_code;
  input [NSLOT*ARD_RANK_W-1:0] bnk_slot_rank;
  input [NSLOT*ARD_BANK_W-1:0] bnk_slot_bank;
  input [NSLOT*ARD_ROW_W-1:0] bnk_slot_row;
  input [NSLOT*ARD_COL_W-1:0] bnk_slot_col;
  input [NSLOT-1:0] bnk_slot_ap;
  input [NSLOT*ARD_TAG_W-1:0] bnk_slot_tag;

  // Sequencer command
  input seq_own;
  input seq_cmd_valid;
  input [ARD_CMD_W-1:0] seq_cmd_code;
  input [ARD_RANK_W-1:0] seq_cmd_rank;
  input [ARD_MA_W-1:0] seq_cmd_ma;
  input [ARD_OP_W-1:0] seq_cmd_op;

  // Write data
  input dp_wr_valid;
  input [ARD_DATA_W-1:0] dp_wr_data;
  input [ARD_STRB_W-1:0] dp_wr_mask;

  // Configuration
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the read latency field of the active timing set is used here.
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] csr_bank_org;
  input csr_bl32;

  // Read data from the PHY
  input phy_rd_valid;
  input [ARD_DATA_W-1:0] phy_rd_data;

  // Command slots to the PHY
  output reg [NSLOT-1:0] phy_cmd_valid;
  output reg [NSLOT*ARD_CMD_W-1:0] phy_cmd_code;
  output reg [NSLOT*ARD_RANK_W-1:0] phy_cmd_rank;
  output reg [NSLOT*ARD_BG_W-1:0] phy_cmd_bg;
  output reg [NSLOT*ARD_BANK_W-1:0] phy_cmd_ba;
  output reg [NSLOT*ARD_ROW_W-1:0] phy_cmd_row;
  output reg [NSLOT*ARD_COL_W-1:0] phy_cmd_col;
  output reg [NSLOT-1:0] phy_cmd_ap;
  output reg [NSLOT-1:0] phy_cmd_bl32;
  output reg [NSLOT*ARD_MA_W-1:0] phy_cmd_ma;
  output reg [NSLOT*ARD_OP_W-1:0] phy_cmd_op;

  // Write data to the PHY
  output reg phy_wr_valid;
  output reg [ARD_DATA_W-1:0] phy_wr_data;
  output reg [ARD_STRB_W-1:0] phy_wr_mask;

  // Read beats to the data path
  output reg phy_rd_beat_valid;
  output reg [ARD_DATA_W-1:0] phy_rd_beat_data;
  output reg [ARD_TAG_W-1:0] phy_rd_beat_tag;
  output reg [ARD_BEAT_W-1:0] phy_rd_beat_idx;
  output reg phy_rd_beat_err;

  // Mode-register reads, fault and idle
  output reg phy_mrr_valid;
  output reg [ARD_OP_W-1:0] phy_mrr_data;
  output reg phy_fault;
  output reg phy_rd_idle;
  output phy_rd_hold;
  // Frequency-change handshake
  input seq_freq_req;
  input [ARD_SET_W-1:0] seq_freq_set;
  input phy_freq_ack;
  output phy_freq_req;
  output reg [ARD_SET_W-1:0] phy_freq_set;
  output reg phy_freq_ack_q;

  // Slot selection
  reg [NSLOT-1:0] phy_sel_valid_s0;
  reg [NSLOT*ARD_CMD_W-1:0] phy_sel_code_s0;
  reg [NSLOT*ARD_RANK_W-1:0] phy_sel_rank_s0;
  reg [NSLOT*ARD_BG_W-1:0] phy_sel_bg_s0;
  reg [NSLOT*ARD_BANK_W-1:0] phy_sel_ba_s0;
  reg [NSLOT*ARD_ROW_W-1:0] phy_sel_row_s0;
  reg [NSLOT*ARD_COL_W-1:0] phy_sel_col_s0;
  reg [NSLOT-1:0] phy_sel_ap_s0;
  reg [NSLOT-1:0] phy_sel_bl32_s0;
  reg [NSLOT*ARD_MA_W-1:0] phy_sel_ma_s0;
  reg [NSLOT*ARD_OP_W-1:0] phy_sel_op_s0;
  reg [NSLOT-1:0] phy_sel_rd_s0;
  reg [NSLOT-1:0] phy_sel_mrr_s0;
  reg [ARD_TAG_W-1:0] phy_sel_tag_s0[0:NSLOT-1];

  reg [ARD_CMD_W-1:0] phy_code_s0;
  reg [ARD_BANK_W-1:0] phy_bank_s0;
  reg phy_column_s0;
  integer slot;

  // Read push, taken from the slot register
  wire phy_push_s0;
  wire [ARD_TAG_W-1:0] phy_push_tag_s0;
  wire phy_push_mrr_s0;
  wire phy_push_long_s0;
  reg phy_push_s1;
  reg [ARD_TAG_W-1:0] phy_push_tag_s1;
  reg phy_push_mrr_s1;
  reg phy_push_long_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 of the span is the cycle of the command itself, which has passed.
  wire [EXPECT_W:0] phy_push_span_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDLAT_W-1:0] phy_rdlat;
  wire [EXPECT_W-1:0] phy_push_marks_s1;

  // Read tag FIFO
  reg [ARD_TAG_W-1:0] phy_rdq_tag_q[0:RDQ_N-1];
  reg [RDQ_N-1:0] phy_rdq_mrr_q;
  reg [RDQ_N-1:0] phy_rdq_long_q;
  reg [RDQ_W:0] phy_rdq_wr_ptr_q;
  reg [RDQ_W:0] phy_rdq_rd_ptr_q;
  reg [ARD_BEAT_W-1:0] phy_rdq_beat_q;
  wire phy_rdq_empty;
  wire [ARD_TAG_W-1:0] phy_head_tag;
  wire phy_head_mrr;
  wire phy_head_long;
  wire phy_head_last;

  // Alignment and fault state
  reg [EXPECT_W-1:0] phy_expect_q;
  reg phy_fault_mode_q;
  reg [IDLE_W-1:0] phy_idle_cnt_q;
  wire phy_beat_due;
  wire phy_beat_good;
  wire phy_fault_det;
  wire phy_flush;
  wire phy_pop_beat;
  wire phy_pop;
  wire phy_path_busy;
  wire [IDLE_W-1:0] phy_idle_run;
  wire phy_fault_exit;

  // Select and translate the slot commands
  always @(*) begin
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin
      phy_code_s0 = bnk_slot_code[slot*ARD_CMD_W+:ARD_CMD_W];
      phy_bank_s0 = bnk_slot_bank[slot*ARD_BANK_W+:ARD_BANK_W];
      phy_column_s0 = (phy_code_s0 == ARD_CMD_RD) || (phy_code_s0 == ARD_CMD_WR) ||
          (phy_code_s0 == ARD_CMD_MWR);

      phy_sel_valid_s0[slot] = bnk_slot_valid[slot];
      phy_sel_code_s0[slot*ARD_CMD_W+:ARD_CMD_W] = phy_code_s0;
      phy_sel_rank_s0[slot*ARD_RANK_W+:ARD_RANK_W] = bnk_slot_rank[slot*ARD_RANK_W+:ARD_RANK_W];
      phy_sel_row_s0[slot*ARD_ROW_W+:ARD_ROW_W] = bnk_slot_row[slot*ARD_ROW_W+:ARD_ROW_W];
      phy_sel_col_s0[slot*ARD_COL_W+:ARD_COL_W] = bnk_slot_col[slot*ARD_COL_W+:ARD_COL_W];
      phy_sel_ap_s0[slot] = bnk_slot_ap[slot] && phy_column_s0;
      phy_sel_bl32_s0[slot] = csr_bl32 && phy_column_s0;
      phy_sel_ma_s0[slot*ARD_MA_W+:ARD_MA_W] = {ARD_MA_W{1'b0}};
      phy_sel_op_s0[slot*ARD_OP_W+:ARD_OP_W] = {ARD_OP_W{1'b0}};
      phy_sel_tag_s0[slot] = bnk_slot_tag[slot*ARD_TAG_W+:ARD_TAG_W];

      // Split the flat bank index
      case (csr_bank_org)
        ARD_ORG_BG: begin
          phy_sel_bg_s0[slot*ARD_BG_W+:ARD_BG_W] = phy_bank_s0[1:0];
          phy_sel_ba_s0[slot*ARD_BANK_W+:ARD_BANK_W] = {2'b00, phy_bank_s0[3:2]};
        end
        ARD_ORG_16B: begin
          phy_sel_bg_s0[slot*ARD_BG_W+:ARD_BG_W] = {ARD_BG_W{1'b0}};
          phy_sel_ba_s0[slot*ARD_BANK_W+:ARD_BANK_W] = phy_bank_s0;
        end
        default: begin
          phy_sel_bg_s0[slot*ARD_BG_W+:ARD_BG_W] = {ARD_BG_W{1'b0}};
          phy_sel_ba_s0[slot*ARD_BANK_W+:ARD_BANK_W] = {1'b0, phy_bank_s0[2:0]};
        end
      endcase
    end

    // Give slot 0 to the sequencer while it owns the bus
    if (seq_own) begin
      phy_sel_valid_s0[0] = seq_cmd_valid;
      phy_sel_code_s0[0+:ARD_CMD_W] = seq_cmd_code;
      phy_sel_rank_s0[0+:ARD_RANK_W] = seq_cmd_rank;
      phy_sel_bg_s0[0+:ARD_BG_W] = {ARD_BG_W{1'b0}};
      phy_sel_ba_s0[0+:ARD_BANK_W] = {ARD_BANK_W{1'b0}};
      phy_sel_row_s0[0+:ARD_ROW_W] = {ARD_ROW_W{1'b0}};
      phy_sel_col_s0[0+:ARD_COL_W] = {ARD_COL_W{1'b0}};
      phy_sel_ap_s0[0] = 1'b0;
      phy_sel_bl32_s0[0] = 1'b0;
      phy_sel_ma_s0[0+:ARD_MA_W] = seq_cmd_ma;
      phy_sel_op_s0[0+:ARD_OP_W] = seq_cmd_op;
      phy_sel_tag_s0[0] = {ARD_TAG_MRR, {ARD_RBL_W{1'b0}}};
    end

    // Find the reads
    for (slot = 0; slot < NSLOT; slot = slot + 1) begin
      phy_sel_rd_s0[slot] = phy_sel_valid_s0[slot] &&
          (phy_sel_code_s0[slot*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_RD);
      phy_sel_mrr_s0[slot] = phy_sel_valid_s0[slot] &&
          (phy_sel_code_s0[slot*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_MRR);
    end
  end

  // Register the command slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_cmd_valid <= {NSLOT{1'b0}};
      phy_cmd_code <= {NSLOT * ARD_CMD_W{1'b0}};
      phy_cmd_rank <= {NSLOT * ARD_RANK_W{1'b0}};
      phy_cmd_bg <= {NSLOT * ARD_BG_W{1'b0}};
      phy_cmd_ba <= {NSLOT * ARD_BANK_W{1'b0}};
      phy_cmd_row <= {NSLOT * ARD_ROW_W{1'b0}};
      phy_cmd_col <= {NSLOT * ARD_COL_W{1'b0}};
      phy_cmd_ap <= {NSLOT{1'b0}};
      phy_cmd_bl32 <= {NSLOT{1'b0}};
      phy_cmd_ma <= {NSLOT * ARD_MA_W{1'b0}};
      phy_cmd_op <= {NSLOT * ARD_OP_W{1'b0}};
    end else begin
      phy_cmd_valid <= phy_sel_valid_s0;
      phy_cmd_code <= phy_sel_code_s0;
      phy_cmd_rank <= phy_sel_rank_s0;
      phy_cmd_bg <= phy_sel_bg_s0;
      phy_cmd_ba <= phy_sel_ba_s0;
      phy_cmd_row <= phy_sel_row_s0;
      phy_cmd_col <= phy_sel_col_s0;
      phy_cmd_ap <= phy_sel_ap_s0;
      phy_cmd_bl32 <= phy_sel_bl32_s0;
      phy_cmd_ma <= phy_sel_ma_s0;
      phy_cmd_op <= phy_sel_op_s0;
    end
  end

  // Register the write data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_wr_valid <= 1'b0;
    end else begin
      phy_wr_valid <= dp_wr_valid;
    end
  end

  always @(posedge clk) begin
    phy_wr_data <= dp_wr_data;
    phy_wr_mask <= dp_wr_mask;
  end

  // Pick the read to push, slot 0 first
  assign phy_push_s0 = |(phy_sel_rd_s0 | phy_sel_mrr_s0);
  assign phy_push_mrr_s0 = phy_sel_mrr_s0[0] || (!phy_sel_rd_s0[0] && phy_sel_mrr_s0[1]);
  assign phy_push_tag_s0 = phy_push_mrr_s0 ? {ARD_TAG_MRR, {ARD_RBL_W{1'b0}}} :
      (phy_sel_rd_s0[0] ? phy_sel_tag_s0[0] : phy_sel_tag_s0[1]);
  assign phy_push_long_s0 = csr_bl32 && !phy_push_mrr_s0;

  // Register the read beside its command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_push_s1 <= 1'b0;
      phy_push_mrr_s1 <= 1'b0;
      phy_push_long_s1 <= 1'b0;
    end else begin
      phy_push_s1 <= phy_push_s0;
      phy_push_mrr_s1 <= phy_push_mrr_s0;
      phy_push_long_s1 <= phy_push_long_s0;
    end
  end

  always @(posedge clk) begin
    phy_push_tag_s1 <= phy_push_tag_s0;
  end

  // Mark the beat cycles, counted from the cycle after the command is on the PHY
  assign phy_rdlat = csr_tim_act[ARD_T_RDLAT*ARD_TIM_W+:RDLAT_W];
  assign phy_push_span_s1 = {{(EXPECT_W - 3) {1'b0}}, phy_push_long_s1, phy_push_long_s1, 2'b11} <<
      phy_rdlat;
  assign phy_push_marks_s1 = phy_push_span_s1[EXPECT_W:1];

  // Head of the tag FIFO
  assign phy_rdq_empty = (phy_rdq_wr_ptr_q == phy_rdq_rd_ptr_q);
  assign phy_head_tag = phy_rdq_tag_q[phy_rdq_rd_ptr_q[RDQ_W-1:0]];
  assign phy_head_mrr = phy_rdq_mrr_q[phy_rdq_rd_ptr_q[RDQ_W-1:0]];
  assign phy_head_long = phy_rdq_long_q[phy_rdq_rd_ptr_q[RDQ_W-1:0]];
  assign phy_head_last = phy_head_long ? (phy_rdq_beat_q == 2'd3) : (phy_rdq_beat_q == 2'd1);

  // Match the beat to its exact cycle
  assign phy_beat_due = phy_expect_q[0];
  assign phy_beat_good = !phy_fault_mode_q && phy_beat_due && phy_rd_valid;
  assign phy_fault_det = !phy_fault_mode_q && (phy_beat_due != phy_rd_valid);

  // Flush outstanding reads with errors after a fault
  assign phy_flush = phy_fault_mode_q && !phy_rdq_empty;
  assign phy_pop_beat = phy_beat_good || phy_flush;
  assign phy_pop = phy_pop_beat && phy_head_last;

  // Leave the fault state once the path has been quiet for the read latency
  assign phy_path_busy = phy_push_s1 || !phy_rdq_empty || phy_rd_valid;
  assign phy_idle_run = phy_path_busy ? {IDLE_W{1'b0}} :
      ((phy_idle_cnt_q == {IDLE_W{1'b1}}) ? phy_idle_cnt_q : phy_idle_cnt_q + 1'b1);
  assign phy_fault_exit = phy_fault_mode_q &&
      (phy_idle_run >= {{(IDLE_W - RDLAT_W) {1'b0}}, phy_rdlat});

  // Track expected beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_expect_q <= {EXPECT_W{1'b0}};
    end else if (phy_fault_det || phy_fault_mode_q) begin
      phy_expect_q <= {EXPECT_W{1'b0}};
    end else begin
      phy_expect_q <= (phy_expect_q >> 1) | (phy_push_s1 ? phy_push_marks_s1 : {EXPECT_W{1'b0}});
    end
  end

  // Push and pop the tag FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rdq_wr_ptr_q <= {(RDQ_W + 1) {1'b0}};
      phy_rdq_rd_ptr_q <= {(RDQ_W + 1) {1'b0}};
      phy_rdq_beat_q <= {ARD_BEAT_W{1'b0}};
      phy_rdq_mrr_q <= {RDQ_N{1'b0}};
      phy_rdq_long_q <= {RDQ_N{1'b0}};
    end else begin
      if (phy_push_s1) begin
        phy_rdq_wr_ptr_q <= phy_rdq_wr_ptr_q + 1'b1;
        phy_rdq_mrr_q[phy_rdq_wr_ptr_q[RDQ_W-1:0]] <= phy_push_mrr_s1;
        phy_rdq_long_q[phy_rdq_wr_ptr_q[RDQ_W-1:0]] <= phy_push_long_s1;
      end
      if (phy_pop) begin
        phy_rdq_rd_ptr_q <= phy_rdq_rd_ptr_q + 1'b1;
        phy_rdq_beat_q   <= {ARD_BEAT_W{1'b0}};
      end else if (phy_pop_beat) begin
        phy_rdq_beat_q <= phy_rdq_beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (phy_push_s1) begin
      phy_rdq_tag_q[phy_rdq_wr_ptr_q[RDQ_W-1:0]] <= phy_push_tag_s1;
    end
  end

  // Enter and leave the fault state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_fault_mode_q <= 1'b0;
      phy_idle_cnt_q <= {IDLE_W{1'b0}};
      phy_fault <= 1'b0;
      phy_rd_idle <= 1'b1;
    end else begin
      phy_fault <= phy_fault_det;
      if (phy_fault_det) begin
        phy_fault_mode_q <= 1'b1;
      end else if (phy_fault_exit) begin
        phy_fault_mode_q <= 1'b0;
      end
      phy_idle_cnt_q <= phy_idle_run;
      phy_rd_idle <= !phy_fault_det && !(phy_fault_mode_q && !phy_fault_exit) &&
          (phy_rdq_wr_ptr_q + {{RDQ_W{1'b0}}, phy_push_s1} ==
           phy_rdq_rd_ptr_q + {{RDQ_W{1'b0}}, phy_pop});
    end
  end

  // Register the read beat outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rd_beat_valid <= 1'b0;
      phy_rd_beat_tag <= {ARD_TAG_W{1'b0}};
      phy_rd_beat_idx <= {ARD_BEAT_W{1'b0}};
      phy_rd_beat_err <= 1'b0;
      phy_mrr_valid <= 1'b0;
      phy_mrr_data <= {ARD_OP_W{1'b0}};
    end else begin
      phy_rd_beat_valid <= phy_pop_beat && !phy_head_mrr;
      phy_rd_beat_tag <= phy_head_tag;
      phy_rd_beat_idx <= phy_rdq_beat_q;
      phy_rd_beat_err <= phy_flush;
      phy_mrr_valid <= phy_pop_beat && phy_head_mrr && (phy_rdq_beat_q == 2'd0);
      if (phy_pop_beat && phy_head_mrr && (phy_rdq_beat_q == 2'd0)) begin
        phy_mrr_data <= phy_flush ? {ARD_OP_W{1'b0}} : phy_rd_data[ARD_OP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    phy_rd_beat_data <= phy_rd_data;
  end

  // Register the frequency-change handshake both ways. An acknowledge is passed on only while the
  // request stands, so a late one after a time-out is ignored.
  reg phy_freq_req_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_freq_req_q <= 1'b0;
      phy_freq_set   <= {ARD_SET_W{1'b0}};
      phy_freq_ack_q <= 1'b0;
    end else begin
      phy_freq_req_q <= seq_freq_req;
      phy_freq_set   <= seq_freq_set;
      phy_freq_ack_q <= phy_freq_ack && phy_freq_req_q;
    end
  end

  // Hold the request low on the reset level itself, also before the first clock edge of a reset
  assign phy_freq_req = phy_freq_req_q && rst_n;

  // Hold new reads until the read path has recovered from a fault, so the quiet window always comes
  assign phy_rd_hold = phy_fault_mode_q;

endmodule
