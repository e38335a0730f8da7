// RMW fill merge into the write buffer

module ard_dp_rmw (
    input              clk,
    input              rst_n,
    // Decoded beats of an RMW fill
    input              rmw_in_valid,
    input      [  4:0] rmw_in_idx,
    input      [  1:0] rmw_in_beat,
    input              rmw_in_last,
    input      [127:0] rmw_in_data,
    input      [  1:0] rmw_in_ue,
    // Parent write entry lookup
    output     [  4:0] dp_rmw_idx,
    input      [  6:0] txq_rmw_wbl,
    input      [ 63:0] txq_rmw_mask,
    // Write-buffer write port
    output             dp_wb_wr_valid,
    output     [  6:0] dp_wb_wr_line,
    output     [  1:0] dp_wb_wr_beat,
    output     [127:0] dp_wb_wr_data,
    output     [ 15:0] dp_wb_wr_strb,
    input              axi_wb_wr_ready,
    // Merge done, with the words left poisoned
    output reg         dp_rmw_done_valid,
    output reg [  4:0] dp_rmw_done_idx,
    output reg [  7:0] dp_rmw_done_poison
);

  // Only widths of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORDS = ARD_DATA_W / 64;
  localparam LINE_WORDS = 8;
  localparam MFIFO_N = 8;
  localparam MFIFO_W = 3;

  // Merge FIFO, one entry per beat
  reg [ARD_WBL_W-1:0] mfifo_line_q[0:MFIFO_N-1];
  reg [ARD_BEAT_W-1:0] mfifo_beat_q[0:MFIFO_N-1];
  reg [ARD_DATA_W-1:0] mfifo_data_q[0:MFIFO_N-1];
  reg [ARD_STRB_W-1:0] mfifo_strb_q[0:MFIFO_N-1];
  reg [WORDS-1:0] mfifo_poison_q[0:MFIFO_N-1];
  reg [MFIFO_N-1:0] mfifo_last_q;
  reg [ARD_WQ_W-1:0] mfifo_idx_q[0:MFIFO_N-1];
  reg [MFIFO_W:0] mfifo_wr_ptr_q;
  reg [MFIFO_W:0] mfifo_rd_ptr_q;
  wire mfifo_empty;
  wire mfifo_pop;
  wire [MFIFO_W-1:0] mfifo_head;

  wire [ARD_STRB_W-1:0] in_parent_strb;
  wire [ARD_STRB_W-1:0] in_fill_strb;
  wire [WORDS-1:0] in_poison;
  reg [LINE_WORDS-1:0] poison_acc_q;
  wire [LINE_WORDS-1:0] poison_beat;

  // Bytes the parent writes itself are kept, the rest come from the fill
  assign dp_rmw_idx = rmw_in_idx;
  assign in_parent_strb = txq_rmw_mask[{rmw_in_beat, 4'b0000}+:ARD_STRB_W];
  assign in_fill_strb = ~in_parent_strb;

  // An uncorrectable word stays poisoned unless the parent writes all of it
  assign in_poison[0] = rmw_in_ue[0] && !(&in_parent_strb[7:0]);
  assign in_poison[1] = rmw_in_ue[1] && !(&in_parent_strb[15:8]);

  // Push every fill beat
  always @(posedge clk) begin
    if (rmw_in_valid) begin
      mfifo_line_q[mfifo_wr_ptr_q[MFIFO_W-1:0]]   <= txq_rmw_wbl;
      mfifo_beat_q[mfifo_wr_ptr_q[MFIFO_W-1:0]]   <= rmw_in_beat;
      mfifo_data_q[mfifo_wr_ptr_q[MFIFO_W-1:0]]   <= rmw_in_data;
      mfifo_strb_q[mfifo_wr_ptr_q[MFIFO_W-1:0]]   <= in_fill_strb;
      mfifo_poison_q[mfifo_wr_ptr_q[MFIFO_W-1:0]] <= in_poison;
      mfifo_idx_q[mfifo_wr_ptr_q[MFIFO_W-1:0]]    <= rmw_in_idx;
    end
  end

  assign mfifo_empty = (mfifo_wr_ptr_q == mfifo_rd_ptr_q);
  assign mfifo_head  = mfifo_rd_ptr_q[MFIFO_W-1:0];
  assign mfifo_pop   = !mfifo_empty && axi_wb_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mfifo_wr_ptr_q <= {(MFIFO_W + 1) {1'b0}};
      mfifo_rd_ptr_q <= {(MFIFO_W + 1) {1'b0}};
      mfifo_last_q   <= {MFIFO_N{1'b0}};
    end else begin
      if (rmw_in_valid) begin
        mfifo_wr_ptr_q <= mfifo_wr_ptr_q + 1'b1;
        mfifo_last_q[mfifo_wr_ptr_q[MFIFO_W-1:0]] <= rmw_in_last;
      end
      if (mfifo_pop) begin
        mfifo_rd_ptr_q <= mfifo_rd_ptr_q + 1'b1;
      end
    end
  end

  // Write the head beat
  assign dp_wb_wr_valid = !mfifo_empty;
  assign dp_wb_wr_line = mfifo_line_q[mfifo_head];
  assign dp_wb_wr_beat = mfifo_beat_q[mfifo_head];
  assign dp_wb_wr_data = mfifo_data_q[mfifo_head];
  assign dp_wb_wr_strb = mfifo_strb_q[mfifo_head];

  // Collect poison over the beats and report once the last beat is written
  assign poison_beat = {{(LINE_WORDS - WORDS) {1'b0}}, mfifo_poison_q[mfifo_head]} <<
      {mfifo_beat_q[mfifo_head], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_acc_q       <= {LINE_WORDS{1'b0}};
      dp_rmw_done_valid  <= 1'b0;
      dp_rmw_done_idx    <= {ARD_WQ_W{1'b0}};
      dp_rmw_done_poison <= {LINE_WORDS{1'b0}};
    end else begin
      dp_rmw_done_valid <= mfifo_pop && mfifo_last_q[mfifo_head];
      if (mfifo_pop) begin
        if (mfifo_last_q[mfifo_head]) begin
          poison_acc_q    <= {LINE_WORDS{1'b0}};
          dp_rmw_done_idx <= mfifo_idx_q[mfifo_head];
          dp_rmw_done_poison   <= poison_acc_q | poison_beat;
        end else begin
          poison_acc_q <= poison_acc_q | poison_beat;
        end
      end
    end
  end

endmodule
