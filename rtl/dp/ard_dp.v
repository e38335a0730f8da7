// Data path

module ard_dp (
    input          clk,
    input          rst_n,
    // Write issue
    input          bnk_wr_issue_valid,
    input  [  6:0] bnk_wr_issue_wbl,
    input  [ 63:0] bnk_wr_issue_mask,
    // Settings, only the write latency of the active set is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  [511:0] csr_tim_act,
    /* verilator lint_on UNUSEDSIGNAL */
    input          csr_bl32,
    input          csr_ecc_en,
    // Write buffer
    output         dp_wb_rd_en,
    output [  6:0] dp_wb_rd_line,
    output [  1:0] dp_wb_rd_beat,
    input  [127:0] axi_wb_rd_data,
    output         dp_wbl_free_valid,
    output [  6:0] dp_wbl_free_line,
    // Write data toward the PHY
    output         dp_wr_valid,
    output [127:0] dp_wr_data,
    output [ 15:0] dp_wr_mask,
    // Read beats from the PHY
    input          phy_rd_beat_valid,
    input  [127:0] phy_rd_beat_data,
    input  [  8:0] phy_rd_beat_tag,
    input  [  1:0] phy_rd_beat_idx,
    input          phy_rd_beat_err,
    // Return buffer
    output         dp_rb_wr_valid,
    output [  6:0] dp_rb_wr_line,
    output [  1:0] dp_rb_wr_beat,
    output [127:0] dp_rb_wr_data,
    output         dp_rb_wr_err,
    output         dp_rd_cycle
);

  // Only the timing-set layout of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Write stream
  ard_dp_wr u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .bnk_wr_issue_valid(bnk_wr_issue_valid),
      .bnk_wr_issue_wbl  (bnk_wr_issue_wbl),
      .bnk_wr_issue_mask (bnk_wr_issue_mask),
      .dp_wdlat          (csr_tim_act[ARD_T_WDLAT*ARD_TIM_W+:ARD_TIM_W]),
      .csr_bl32          (csr_bl32),
      .csr_ecc_en        (csr_ecc_en),
      .dp_wb_rd_en       (dp_wb_rd_en),
      .dp_wb_rd_line     (dp_wb_rd_line),
      .dp_wb_rd_beat     (dp_wb_rd_beat),
      .axi_wb_rd_data    (axi_wb_rd_data),
      .dp_wbl_free_valid (dp_wbl_free_valid),
      .dp_wbl_free_line  (dp_wbl_free_line),
      .dp_wr_valid       (dp_wr_valid),
      .dp_wr_data        (dp_wr_data),
      .dp_wr_mask        (dp_wr_mask)
  );

  // Read stream
  ard_dp_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .phy_rd_beat_valid(phy_rd_beat_valid),
      .phy_rd_beat_data (phy_rd_beat_data),
      .phy_rd_beat_tag  (phy_rd_beat_tag),
      .phy_rd_beat_idx  (phy_rd_beat_idx),
      .phy_rd_beat_err  (phy_rd_beat_err),
      .dp_rb_wr_valid   (dp_rb_wr_valid),
      .dp_rb_wr_line    (dp_rb_wr_line),
      .dp_rb_wr_beat    (dp_rb_wr_beat),
      .dp_rb_wr_data    (dp_rb_wr_data),
      .dp_rb_wr_err     (dp_rb_wr_err),
      .dp_rd_cycle      (dp_rd_cycle)
  );

endmodule
