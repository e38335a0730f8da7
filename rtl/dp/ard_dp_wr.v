// Write data fetch and staging

module ard_dp_wr (
    input              clk,
    input              rst_n,
    input              bnk_wr_issue_valid,
    input      [  6:0] bnk_wr_issue_wbl,
    input      [ 63:0] bnk_wr_issue_mask,
    // Only the low bits of the write latency are used
    /* verilator lint_off UNUSEDSIGNAL */
    input      [ 15:0] dp_wdlat,
    /* verilator lint_on UNUSEDSIGNAL */
    input              csr_bl32,
    input              csr_ecc_en,
    output reg         dp_wb_rd_en,
    output reg [  6:0] dp_wb_rd_line,
    output reg [  1:0] dp_wb_rd_beat,
    input      [127:0] axi_wb_rd_data,
    output reg         dp_wbl_free_valid,
    output reg [  6:0] dp_wbl_free_line,
    output reg         dp_wr_valid,
    output reg [127:0] dp_wr_data,
    output reg [ 15:0] dp_wr_mask
);

  // Only widths of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SCHED_N = 8;
  localparam SCHED_W = 3;
  localparam TIME_W = 8;
  localparam WORDS = ARD_DATA_W / 64;

  // Fetch of beat k is decided FETCH_LEAD cycles before its data is due on dp_wr
  localparam [TIME_W-1:0] FETCH_LEAD = 8'd3;

  genvar word_idx;

  // Schedule FIFO, one entry per issued write
  reg [TIME_W-1:0] sched_start_q[0:SCHED_N-1];
  reg [ARD_WBL_W-1:0] sched_line_q[0:SCHED_N-1];
  reg [ARD_MASK_W-1:0] sched_mask_q[0:SCHED_N-1];
  reg [SCHED_W:0] sched_wr_ptr_q;
  reg [SCHED_W:0] sched_rd_ptr_q;
  wire sched_empty;
  wire sched_full;
  wire [TIME_W-1:0] sched_head_start;
  wire [TIME_W-1:0] sched_head_wait;
  wire sched_head_due;
  wire sched_pop;
  wire [TIME_W-1:0] sched_push_start;

  // Beat engine and free-running time base
  reg [TIME_W-1:0] dp_now_q;
  reg eng_busy_q;
  reg [ARD_WBL_W-1:0] eng_line_q;
  reg [ARD_BEAT_W-1:0] eng_beat_q;
  reg [ARD_MASK_W-1:0] eng_mask_q;
  wire [ARD_BEAT_W-1:0] eng_last_beat;

  // Fetch stage decision
  reg fetch_valid;
  reg [ARD_WBL_W-1:0] fetch_line;
  reg [ARD_BEAT_W-1:0] fetch_beat;
  reg [ARD_STRB_W-1:0] fetch_strb;

  // Pipeline registers behind the write-buffer read
  reg fetch_last_s0;
  reg [ARD_STRB_W-1:0] fetch_strb_s0;
  reg data_valid_s1;
  reg [ARD_STRB_W-1:0] data_strb_s1;
  wire [8*WORDS-1:0] data_check_s1;

  // Check bytes are computed and registered for the ECC cache write port, which is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  reg [8*WORDS-1:0] dp_wr_check_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign eng_last_beat = csr_bl32 ? 2'd3 : 2'd1;

  // Head status
  assign sched_empty = (sched_wr_ptr_q == sched_rd_ptr_q);
  assign sched_full = (sched_wr_ptr_q[SCHED_W] != sched_rd_ptr_q[SCHED_W]) &&
      (sched_wr_ptr_q[SCHED_W-1:0] == sched_rd_ptr_q[SCHED_W-1:0]);
  assign sched_head_start = sched_start_q[sched_rd_ptr_q[SCHED_W-1:0]];
  assign sched_head_wait = dp_now_q - sched_head_start;
  assign sched_head_due = !sched_empty && !sched_head_wait[TIME_W-1];
  assign sched_pop = sched_head_due && !eng_busy_q;
  assign sched_push_start = dp_now_q + dp_wdlat[TIME_W-1:0] - FETCH_LEAD;

  // Time base
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_now_q <= {TIME_W{1'b0}};
    end else begin
      dp_now_q <= dp_now_q + 1'b1;
    end
  end

  // Push issued writes
  always @(posedge clk) begin
    if (bnk_wr_issue_valid && !sched_full) begin
      sched_start_q[sched_wr_ptr_q[SCHED_W-1:0]] <= sched_push_start;
      sched_line_q[sched_wr_ptr_q[SCHED_W-1:0]]  <= bnk_wr_issue_wbl;
      sched_mask_q[sched_wr_ptr_q[SCHED_W-1:0]]  <= bnk_wr_issue_mask;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_wr_ptr_q <= {(SCHED_W + 1) {1'b0}};
      sched_rd_ptr_q <= {(SCHED_W + 1) {1'b0}};
    end else begin
      if (bnk_wr_issue_valid && !sched_full) begin
        sched_wr_ptr_q <= sched_wr_ptr_q + 1'b1;
      end
      if (sched_pop) begin
        sched_rd_ptr_q <= sched_rd_ptr_q + 1'b1;
      end
    end
  end

  // Pick the beat to fetch
  always @(*) begin
    fetch_valid = 1'b0;
    fetch_line  = eng_line_q;
    fetch_beat  = eng_beat_q;
    fetch_strb  = eng_mask_q[{eng_beat_q, 4'b0000}+:ARD_STRB_W];
    if (eng_busy_q) begin
      fetch_valid = 1'b1;
    end else if (sched_pop) begin
      fetch_valid = 1'b1;
      fetch_line  = sched_line_q[sched_rd_ptr_q[SCHED_W-1:0]];
      fetch_beat  = {ARD_BEAT_W{1'b0}};
      fetch_strb  = sched_mask_q[sched_rd_ptr_q[SCHED_W-1:0]][ARD_STRB_W-1:0];
    end
  end

  // Step through the beats of the current line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_busy_q <= 1'b0;
      eng_beat_q <= {ARD_BEAT_W{1'b0}};
    end else if (eng_busy_q) begin
      eng_busy_q <= (eng_beat_q != eng_last_beat);
      eng_beat_q <= eng_beat_q + 1'b1;
    end else if (sched_pop) begin
      eng_busy_q <= 1'b1;
      eng_beat_q <= 2'd1;
    end
  end

  always @(posedge clk) begin
    if (sched_pop) begin
      eng_line_q <= sched_line_q[sched_rd_ptr_q[SCHED_W-1:0]];
      eng_mask_q <= sched_mask_q[sched_rd_ptr_q[SCHED_W-1:0]];
    end
  end

  // Write-buffer read request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_wb_rd_en   <= 1'b0;
      fetch_last_s0 <= 1'b0;
    end else begin
      dp_wb_rd_en   <= fetch_valid;
      fetch_last_s0 <= fetch_valid && (fetch_beat == eng_last_beat);
    end
  end

  always @(posedge clk) begin
    dp_wb_rd_line <= fetch_line;
    dp_wb_rd_beat <= fetch_beat;
    fetch_strb_s0 <= fetch_strb;
  end

  // Free the line once its last beat is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_wbl_free_valid <= 1'b0;
      data_valid_s1     <= 1'b0;
    end else begin
      dp_wbl_free_valid <= fetch_last_s0;
      data_valid_s1     <= dp_wb_rd_en;
    end
  end

  always @(posedge clk) begin
    dp_wbl_free_line <= dp_wb_rd_line;
    data_strb_s1     <= fetch_strb_s0;
  end

  // Encode each 64-bit word
  generate
    for (word_idx = 0; word_idx < WORDS; word_idx = word_idx + 1) begin : g_enc
      ard_ecc_enc u_enc (
          .enc_data (axi_wb_rd_data[word_idx*64+:64]),
          .enc_check(data_check_s1[word_idx*8+:8])
      );
    end
  endgenerate

  // Stage the beat for the PHY, mask bit set for every byte not written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_wr_valid <= 1'b0;
    end else begin
      dp_wr_valid <= data_valid_s1;
    end
  end

  always @(posedge clk) begin
    dp_wr_data <= axi_wb_rd_data;
    dp_wr_mask <= ~data_strb_s1;
    if (data_valid_s1 && csr_ecc_en) begin
      dp_wr_check_s2 <= data_check_s1;
    end
  end

endmodule
