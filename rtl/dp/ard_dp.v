// Data path

module ard_dp (
    input              clk,
    input              rst_n,
    // Write issue
    input              bnk_wr_issue_valid,
    input      [  6:0] bnk_wr_issue_wbl,
    input      [ 63:0] bnk_wr_issue_mask,
    input      [  1:0] col_wsrc,
    input      [  7:0] col_poison,
    // Settings, only the write latency of the active set is used
    /* verilator lint_off UNUSEDSIGNAL */
    input      [511:0] csr_tim_act,
    /* verilator lint_on UNUSEDSIGNAL */
    input              csr_bl32,
    input              csr_ecc_en,
    // Write buffer
    output             dp_wb_rd_en,
    output     [  6:0] dp_wb_rd_line,
    output     [  1:0] dp_wb_rd_beat,
    input      [127:0] axi_wb_rd_data,
    output             dp_wbl_free_valid,
    output     [  6:0] dp_wbl_free_line,
    // ECC write-back buffer
    output             dp_ecc_wb_rd_en,
    output             dp_ecc_wb_rd_buf,
    output     [  1:0] dp_ecc_wb_rd_beat,
    input      [127:0] ecc_wb_rd_data,
    // Check bytes of writes toward the ECC cache
    output             dp_wchk_valid,
    output     [  1:0] dp_wchk_beat,
    output             dp_wchk_last,
    output     [  1:0] dp_wchk_en,
    output     [ 15:0] dp_wchk_data,
    // Write data toward the PHY
    output             dp_wr_valid,
    output     [127:0] dp_wr_data,
    output     [ 15:0] dp_wr_mask,
    // Read beats from the PHY
    input              phy_rd_beat_valid,
    input      [127:0] phy_rd_beat_data,
    input      [  8:0] phy_rd_beat_tag,
    input      [  1:0] phy_rd_beat_idx,
    input              phy_rd_beat_err,
    // Check bytes captured at RD issue
    input              ecc_chk_valid,
    input      [ 63:0] ecc_chk_data,
    input      [ 27:0] ecc_chk_laddr,
    input      [  2:0] ecc_chk_port,
    output             dp_chk_pop,
    // Return buffer
    output             dp_rb_wr_valid,
    output     [  6:0] dp_rb_wr_line,
    output     [  1:0] dp_rb_wr_beat,
    output     [127:0] dp_rb_wr_data,
    output             dp_rb_wr_err,
    output             dp_rd_cycle,
    // ECC cache fill
    output             dp_fill_valid,
    output     [  3:0] dp_fill_line,
    output     [  1:0] dp_fill_beat,
    output     [127:0] dp_fill_data,
    output             dp_fill_err,
    // Scrubber
    input              scrub_wb_stale,
    output reg         dp_scrub_rd_done,
    output reg [  7:0] dp_scrub_rd_ce,
    output reg [  7:0] dp_scrub_rd_ue,
    output             dp_scrub_wb_done,
    // RMW merge
    output     [  4:0] dp_rmw_idx,
    input      [  6:0] txq_rmw_wbl,
    input      [ 63:0] txq_rmw_mask,
    output             dp_wb_wr_valid,
    output     [  6:0] dp_wb_wr_line,
    output     [  1:0] dp_wb_wr_beat,
    output     [127:0] dp_wb_wr_data,
    output     [ 15:0] dp_wb_wr_strb,
    input              axi_wb_wr_ready,
    output             dp_rmw_done_valid,
    output     [  4:0] dp_rmw_done_idx,
    output     [  7:0] dp_rmw_done_poison,
    // Error log events
    output     [  1:0] dp_err_valid,
    output     [  1:0] dp_err_ue,
    output     [ 15:0] dp_err_syndrome,
    output     [ 28:0] dp_err_beat_addr,
    output     [  2:0] dp_err_port,
    output     [  1:0] dp_err_src
);

  // Only the timing-set layout of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_WORDS = 8;

  // Decoded internal beats
  wire dp_int_valid;
  wire dp_int_scrub;
  wire [ARD_WQ_W-1:0] dp_int_idx;
  wire [ARD_BEAT_W-1:0] dp_int_beat;
  wire dp_int_last;
  wire [ARD_DATA_W-1:0] dp_int_data;
  wire [1:0] dp_int_ce;
  wire [1:0] dp_int_ue;

  // Scrub line buffer
  reg [ARD_DATA_W-1:0] scrub_buf_q[0:ARD_BEATS-1];
  reg [ARD_DATA_W-1:0] scrub_buf_rd_data;
  wire dp_scrub_buf_rd_en;
  wire [ARD_BEAT_W-1:0] dp_scrub_buf_rd_beat;
  reg [LINE_WORDS-1:0] scrub_ce_acc_q;
  reg [LINE_WORDS-1:0] scrub_ue_acc_q;
  wire [LINE_WORDS-1:0] scrub_ce_beat;
  wire [LINE_WORDS-1:0] scrub_ue_beat;
  wire scrub_beat;

  // Write stream
  ard_dp_wr u_wr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bnk_wr_issue_valid  (bnk_wr_issue_valid),
      .bnk_wr_issue_wbl    (bnk_wr_issue_wbl),
      .bnk_wr_issue_mask   (bnk_wr_issue_mask),
      .col_wsrc            (col_wsrc),
      .col_poison          (col_poison),
      .dp_wdlat            (csr_tim_act[ARD_T_WDLAT*ARD_TIM_W+:ARD_TIM_W]),
      .csr_bl32            (csr_bl32),
      .csr_ecc_en          (csr_ecc_en),
      .dp_wb_rd_en         (dp_wb_rd_en),
      .dp_wb_rd_line       (dp_wb_rd_line),
      .dp_wb_rd_beat       (dp_wb_rd_beat),
      .axi_wb_rd_data      (axi_wb_rd_data),
      .dp_wbl_free_valid   (dp_wbl_free_valid),
      .dp_wbl_free_line    (dp_wbl_free_line),
      .dp_ecc_wb_rd_en     (dp_ecc_wb_rd_en),
      .dp_ecc_wb_rd_buf    (dp_ecc_wb_rd_buf),
      .dp_ecc_wb_rd_beat   (dp_ecc_wb_rd_beat),
      .ecc_wb_rd_data      (ecc_wb_rd_data),
      .dp_scrub_buf_rd_en  (dp_scrub_buf_rd_en),
      .dp_scrub_buf_rd_beat(dp_scrub_buf_rd_beat),
      .scrub_buf_rd_data   (scrub_buf_rd_data),
      .scrub_wb_stale      (scrub_wb_stale),
      .dp_scrub_wb_done    (dp_scrub_wb_done),
      .dp_wchk_valid       (dp_wchk_valid),
      .dp_wchk_beat        (dp_wchk_beat),
      .dp_wchk_last        (dp_wchk_last),
      .dp_wchk_en          (dp_wchk_en),
      .dp_wchk_data        (dp_wchk_data),
      .dp_wr_valid         (dp_wr_valid),
      .dp_wr_data          (dp_wr_data),
      .dp_wr_mask          (dp_wr_mask)
  );

  // Read stream
  ard_dp_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_ecc_en       (csr_ecc_en),
      .csr_bl32         (csr_bl32),
      .phy_rd_beat_valid(phy_rd_beat_valid),
      .phy_rd_beat_data (phy_rd_beat_data),
      .phy_rd_beat_tag  (phy_rd_beat_tag),
      .phy_rd_beat_idx  (phy_rd_beat_idx),
      .phy_rd_beat_err  (phy_rd_beat_err),
      .ecc_chk_valid    (ecc_chk_valid),
      .ecc_chk_data     (ecc_chk_data),
      .ecc_chk_laddr    (ecc_chk_laddr),
      .ecc_chk_port     (ecc_chk_port),
      .dp_chk_pop       (dp_chk_pop),
      .dp_rb_wr_valid   (dp_rb_wr_valid),
      .dp_rb_wr_line    (dp_rb_wr_line),
      .dp_rb_wr_beat    (dp_rb_wr_beat),
      .dp_rb_wr_data    (dp_rb_wr_data),
      .dp_rb_wr_err     (dp_rb_wr_err),
      .dp_rd_cycle      (dp_rd_cycle),
      .dp_fill_valid    (dp_fill_valid),
      .dp_fill_line     (dp_fill_line),
      .dp_fill_beat     (dp_fill_beat),
      .dp_fill_data     (dp_fill_data),
      .dp_fill_err      (dp_fill_err),
      .dp_int_valid     (dp_int_valid),
      .dp_int_scrub     (dp_int_scrub),
      .dp_int_idx       (dp_int_idx),
      .dp_int_beat      (dp_int_beat),
      .dp_int_last      (dp_int_last),
      .dp_int_data      (dp_int_data),
      .dp_int_ce        (dp_int_ce),
      .dp_int_ue        (dp_int_ue),
      .dp_err_valid     (dp_err_valid),
      .dp_err_ue        (dp_err_ue),
      .dp_err_syndrome  (dp_err_syndrome),
      .dp_err_beat_addr (dp_err_beat_addr),
      .dp_err_port      (dp_err_port),
      .dp_err_src       (dp_err_src)
  );

  // Store scrub beats and collect their word status
  assign scrub_beat = dp_int_valid && dp_int_scrub;
  assign scrub_ce_beat = {{(LINE_WORDS - 2) {1'b0}}, dp_int_ce} << {dp_int_beat, 1'b0};
  assign scrub_ue_beat = {{(LINE_WORDS - 2) {1'b0}}, dp_int_ue} << {dp_int_beat, 1'b0};

  always @(posedge clk) begin
    if (scrub_beat) begin
      scrub_buf_q[dp_int_beat] <= dp_int_data;
    end
    if (dp_scrub_buf_rd_en) begin
      scrub_buf_rd_data <= scrub_buf_q[dp_scrub_buf_rd_beat];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_ce_acc_q   <= {LINE_WORDS{1'b0}};
      scrub_ue_acc_q   <= {LINE_WORDS{1'b0}};
      dp_scrub_rd_done <= 1'b0;
      dp_scrub_rd_ce   <= {LINE_WORDS{1'b0}};
      dp_scrub_rd_ue   <= {LINE_WORDS{1'b0}};
    end else begin
      dp_scrub_rd_done <= scrub_beat && dp_int_last;
      if (scrub_beat) begin
        if (dp_int_last) begin
          scrub_ce_acc_q <= {LINE_WORDS{1'b0}};
          scrub_ue_acc_q <= {LINE_WORDS{1'b0}};
          dp_scrub_rd_ce <= scrub_ce_acc_q | scrub_ce_beat;
          dp_scrub_rd_ue <= scrub_ue_acc_q | scrub_ue_beat;
        end else begin
          scrub_ce_acc_q <= scrub_ce_acc_q | scrub_ce_beat;
          scrub_ue_acc_q <= scrub_ue_acc_q | scrub_ue_beat;
        end
      end
    end
  end

  // Merge RMW fill data into the parent's write-buffer line
  ard_dp_rmw u_rmw (
      .clk               (clk),
      .rst_n             (rst_n),
      .rmw_in_valid      (dp_int_valid && !dp_int_scrub),
      .rmw_in_idx        (dp_int_idx),
      .rmw_in_beat       (dp_int_beat),
      .rmw_in_last       (dp_int_last),
      .rmw_in_data       (dp_int_data),
      .rmw_in_ue         (dp_int_ue),
      .dp_rmw_idx        (dp_rmw_idx),
      .txq_rmw_wbl       (txq_rmw_wbl),
      .txq_rmw_mask      (txq_rmw_mask),
      .dp_wb_wr_valid    (dp_wb_wr_valid),
      .dp_wb_wr_line     (dp_wb_wr_line),
      .dp_wb_wr_beat     (dp_wb_wr_beat),
      .dp_wb_wr_data     (dp_wb_wr_data),
      .dp_wb_wr_strb     (dp_wb_wr_strb),
      .axi_wb_wr_ready   (axi_wb_wr_ready),
      .dp_rmw_done_valid (dp_rmw_done_valid),
      .dp_rmw_done_idx   (dp_rmw_done_idx),
      .dp_rmw_done_poison(dp_rmw_done_poison)
  );

endmodule
