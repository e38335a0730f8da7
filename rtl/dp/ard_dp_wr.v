// Write data fetch and staging

module ard_dp_wr (
    input              clk,
    input              rst_n,
    input              bnk_wr_issue_valid,
    input      [  6:0] bnk_wr_issue_wbl,
    input      [ 63:0] bnk_wr_issue_mask,
    input      [  1:0] col_wsrc,
    input      [  7:0] col_poison,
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
    // Internal write sources
    output reg         dp_ecc_wb_rd_en,
    output reg         dp_ecc_wb_rd_buf,
    output reg [  1:0] dp_ecc_wb_rd_beat,
    input      [127:0] ecc_wb_rd_data,
    output reg         dp_scrub_buf_rd_en,
    output reg [  1:0] dp_scrub_buf_rd_beat,
    input      [127:0] scrub_buf_rd_data,
    input              scrub_wb_stale,
    output reg         dp_scrub_wb_done,
    // Check bytes toward the ECC cache
    output reg         dp_wchk_valid,
    output reg [  1:0] dp_wchk_beat,
    output reg         dp_wchk_last,
    output reg [  1:0] dp_wchk_en,
    output reg [ 15:0] dp_wchk_data,
    // Write data toward the PHY
    output reg         dp_wr_valid,
    output reg [127:0] dp_wr_data,
    output reg [ 15:0] dp_wr_mask
);

  // Only widths and write sources of the shared sets are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  `include "ard_ecc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SCHED_N = 8;
  localparam SCHED_W = 3;
  localparam TIME_W = 8;
  localparam WORDS = ARD_DATA_W / 64;
  localparam LINE_WORDS = 8;

  // Fetch of beat k is decided FETCH_LEAD cycles before its data is due on dp_wr
  localparam [TIME_W-1:0] FETCH_LEAD = 8'd3;

  genvar word_idx;
  genvar byte_idx;

  // Schedule FIFO, one entry per issued write
  reg [TIME_W-1:0] sched_start_q[0:SCHED_N-1];
  reg [ARD_WBL_W-1:0] sched_line_q[0:SCHED_N-1];
  reg [ARD_MASK_W-1:0] sched_mask_q[0:SCHED_N-1];
  reg [ARD_WSRC_W-1:0] sched_src_q[0:SCHED_N-1];
  reg [LINE_WORDS-1:0] sched_poison_q[0:SCHED_N-1];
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
  reg [ARD_WSRC_W-1:0] eng_src_q;
  reg [LINE_WORDS-1:0] eng_poison_q;
  reg eng_cancel_q;
  wire [ARD_BEAT_W-1:0] eng_last_beat;

  // Fetch stage decision
  reg fetch_valid;
  reg [ARD_WBL_W-1:0] fetch_line;
  reg [ARD_BEAT_W-1:0] fetch_beat;
  reg [ARD_STRB_W-1:0] fetch_strb;
  reg [ARD_WSRC_W-1:0] fetch_src;
  reg [WORDS-1:0] fetch_poison;
  reg fetch_cancel;
  wire sched_head_cancel;

  // Pipeline registers behind the write-buffer read
  reg fetch_valid_s0;
  reg fetch_last_s0;
  reg [ARD_STRB_W-1:0] fetch_strb_s0;
  reg [ARD_WSRC_W-1:0] fetch_src_s0;
  reg [WORDS-1:0] fetch_poison_s0;
  reg fetch_cancel_s0;
  reg [ARD_BEAT_W-1:0] fetch_beat_s0;
  reg data_valid_s1;
  reg data_last_s1;
  reg [ARD_STRB_W-1:0] data_strb_s1;
  reg [ARD_WSRC_W-1:0] data_src_s1;
  reg [WORDS-1:0] data_poison_s1;
  reg [ARD_BEAT_W-1:0] data_beat_s1;
  reg [ARD_DATA_W-1:0] data_src_s1_data;
  reg [ARD_DATA_W-1:0] data_s1;
  reg [ARD_STRB_W-1:0] data_wr_strb_s1;
  reg [WORDS-1:0] data_word_en_s1;
  reg [WORDS-1:0] data_word_bad_s1;
  wire [8*WORDS-1:0] data_check_s1;
  wire data_chk_s1;
  wire [WORDS-1:0] data_push_poison;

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
      sched_line_q[sched_wr_ptr_q[SCHED_W-1:0]] <= bnk_wr_issue_wbl;
      sched_mask_q[sched_wr_ptr_q[SCHED_W-1:0]] <= bnk_wr_issue_mask;
      sched_src_q[sched_wr_ptr_q[SCHED_W-1:0]] <= csr_ecc_en ? col_wsrc : ARD_WSRC_PORT;
      sched_poison_q[sched_wr_ptr_q[SCHED_W-1:0]] <= csr_ecc_en ? col_poison : {LINE_WORDS{1'b0}};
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

  // A scrub write-back whose line got a newer write since the scrub read writes no bytes
  assign sched_head_cancel = scrub_wb_stale &&
      (sched_src_q[sched_rd_ptr_q[SCHED_W-1:0]] == ARD_WSRC_SCRUB);

  // Pick the beat to fetch
  always @(*) begin
    fetch_valid = 1'b0;
    fetch_line = eng_line_q;
    fetch_beat = eng_beat_q;
    fetch_strb = eng_mask_q[{eng_beat_q, 4'b0000}+:ARD_STRB_W];
    fetch_src = eng_src_q;
    fetch_poison = eng_poison_q[{eng_beat_q, 1'b0}+:WORDS];
    fetch_cancel = eng_cancel_q;
    if (eng_busy_q) begin
      fetch_valid = 1'b1;
    end else if (sched_pop) begin
      fetch_valid = 1'b1;
      fetch_line = sched_line_q[sched_rd_ptr_q[SCHED_W-1:0]];
      fetch_beat = {ARD_BEAT_W{1'b0}};
      fetch_strb = sched_mask_q[sched_rd_ptr_q[SCHED_W-1:0]][ARD_STRB_W-1:0];
      fetch_src = sched_src_q[sched_rd_ptr_q[SCHED_W-1:0]];
      fetch_poison = sched_poison_q[sched_rd_ptr_q[SCHED_W-1:0]][WORDS-1:0];
      fetch_cancel = sched_head_cancel;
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
      eng_src_q <= sched_src_q[sched_rd_ptr_q[SCHED_W-1:0]];
      eng_poison_q <= sched_poison_q[sched_rd_ptr_q[SCHED_W-1:0]];
      eng_cancel_q <= sched_head_cancel;
    end
  end

  // Read request to the source of the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_s0     <= 1'b0;
      dp_wb_rd_en        <= 1'b0;
      dp_ecc_wb_rd_en    <= 1'b0;
      dp_scrub_buf_rd_en <= 1'b0;
      fetch_last_s0      <= 1'b0;
    end else begin
      fetch_valid_s0     <= fetch_valid;
      dp_wb_rd_en        <= fetch_valid && (fetch_src == ARD_WSRC_PORT);
      dp_ecc_wb_rd_en    <= fetch_valid && (fetch_src == ARD_WSRC_ECCWB);
      dp_scrub_buf_rd_en <= fetch_valid && (fetch_src == ARD_WSRC_SCRUB);
      fetch_last_s0      <= fetch_valid && (fetch_beat == eng_last_beat);
    end
  end

  always @(posedge clk) begin
    dp_wb_rd_line        <= fetch_line;
    dp_wb_rd_beat        <= fetch_beat;
    dp_ecc_wb_rd_buf     <= fetch_line[0];
    dp_ecc_wb_rd_beat    <= fetch_beat;
    dp_scrub_buf_rd_beat <= fetch_beat;
    fetch_strb_s0        <= fetch_strb;
    fetch_src_s0         <= fetch_src;
    fetch_poison_s0      <= fetch_poison;
    fetch_cancel_s0      <= fetch_cancel;
    fetch_beat_s0        <= fetch_beat;
  end

  // Free a write-buffer line once its last beat is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_wbl_free_valid <= 1'b0;
      dp_scrub_wb_done  <= 1'b0;
      data_valid_s1     <= 1'b0;
      data_last_s1      <= 1'b0;
    end else begin
      dp_wbl_free_valid <= fetch_last_s0 && (fetch_src_s0 == ARD_WSRC_PORT);
      dp_scrub_wb_done  <= fetch_last_s0 && (fetch_src_s0 == ARD_WSRC_SCRUB);
      data_valid_s1     <= fetch_valid_s0;
      data_last_s1      <= fetch_last_s0;
    end
  end

  always @(posedge clk) begin
    dp_wbl_free_line <= dp_wb_rd_line;
    data_strb_s1     <= fetch_cancel_s0 ? {ARD_STRB_W{1'b0}} : fetch_strb_s0;
    data_src_s1      <= fetch_src_s0;
    data_poison_s1   <= fetch_poison_s0;
    data_beat_s1     <= fetch_beat_s0;
  end

  // Select the data of the source
  always @(*) begin
    case (data_src_s1)
      ARD_WSRC_ECCWB: data_src_s1_data = ecc_wb_rd_data;
      ARD_WSRC_SCRUB: data_src_s1_data = scrub_buf_rd_data;
      ARD_WSRC_ZERO: data_src_s1_data = {ARD_DATA_W{1'b0}};
      default: data_src_s1_data = axi_wb_rd_data;
    endcase
  end

  // With ECC on, bytes the write does not cover are sent as zero. A partly covered word is written
  // whole, and zeros keep stale buffer contents of another write out of the DRAM.
  generate
    for (byte_idx = 0; byte_idx < ARD_STRB_W; byte_idx = byte_idx + 1) begin : g_zero
      always @(*) begin
        data_s1[byte_idx*8+:8] = data_src_s1_data[byte_idx*8+:8];
        if (csr_ecc_en && (data_src_s1 != ARD_WSRC_ECCWB) && !data_strb_s1[byte_idx]) begin
          data_s1[byte_idx*8+:8] = 8'd0;
        end
      end
    end
  endgenerate

  // Bytes written. With ECC on a word with any byte written is written whole, and a word that
  // was only partly covered gets the poison check byte so that no read trusts its other bytes.
  always @(*) begin
    data_wr_strb_s1  = data_strb_s1;
    data_word_en_s1  = {WORDS{1'b0}};
    data_word_bad_s1 = {WORDS{1'b0}};
    if (csr_ecc_en && (data_src_s1 == ARD_WSRC_ZERO)) begin
      data_wr_strb_s1 = {ARD_STRB_W{1'b1}};
      data_word_en_s1 = {WORDS{1'b1}};
    end else if (csr_ecc_en && (data_src_s1 != ARD_WSRC_ECCWB)) begin
      data_word_en_s1[0] = |data_strb_s1[7:0];
      data_word_en_s1[1] = |data_strb_s1[15:8];
      data_word_bad_s1[0] = data_word_en_s1[0] && !(&data_strb_s1[7:0]);
      data_word_bad_s1[1] = data_word_en_s1[1] && !(&data_strb_s1[15:8]);
      data_wr_strb_s1 = {{8{data_word_en_s1[1]}}, {8{data_word_en_s1[0]}}};
    end
  end

  assign data_push_poison = data_poison_s1 | data_word_bad_s1;
  assign data_chk_s1 = data_valid_s1 && csr_ecc_en && (data_src_s1 != ARD_WSRC_ECCWB);

  // Encode each 64-bit word
  generate
    for (word_idx = 0; word_idx < WORDS; word_idx = word_idx + 1) begin : g_enc
      ard_ecc_enc u_enc (
          .enc_data (data_s1[word_idx*64+:64]),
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
    dp_wr_data <= data_s1;
    dp_wr_mask <= ~data_wr_strb_s1;
  end

  // Hand the check bytes of the beat to the ECC cache
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_wchk_valid <= 1'b0;
    end else begin
      dp_wchk_valid <= data_chk_s1;
    end
  end

  always @(posedge clk) begin
    dp_wchk_beat <= data_beat_s1;
    dp_wchk_last <= data_last_s1;
    dp_wchk_en <= data_word_en_s1;
    dp_wchk_data <= data_check_s1 ^
        {{8{data_push_poison[1]}} & ARD_ECC_POISON, {8{data_push_poison[0]}} & ARD_ECC_POISON};
  end

endmodule
