// Rank column, activate and power spacing

module ard_bnk_rank (
    clk,
    rst_n,
    bg_org,
    sch_col_wr,
    sch_col_rank,
    col_grp,
    col_go,
    row_go,
    sch_row_code,
    sch_row_grp,
    seq_cmd_valid,
    seq_cmd_code,
    seq_cmd_rank,
    ld_rrdl,
    ld_rrds,
    ld_faw,
    ld_ccdl,
    ld_ccds,
    ld_wtrl,
    ld_wtrs,
    ld_rtw,
    ld_rkrd,
    ld_rkwr,
    ld_rfcab,
    ld_pbr,
    ld_xp,
    ld_xsr,
    ld_sr,
    rd_zero,
    wr_zero,
    rrd_zero,
    rd_next_near,
    wr_next_near,
    rrd_near,
    faw_zero,
    faw_near,
    faw_ptr_q,
    pbr_zero,
    pbr_near,
    rfc_zero,
    rfc_near,
    pwr_zero,
    pwr_near,
    pdown_q,
    sref_q
);

  parameter RANK = 0;

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NGRP = 4;
  localparam NFAW = 4;
  localparam CNT_W = 10;

  input clk;
  input rst_n;
  input bg_org;
  input sch_col_wr;
  input [ARD_RANK_W-1:0] sch_col_rank;
  input [1:0] col_grp;
  input col_go;
  input row_go;
  input [ARD_CMD_W-1:0] sch_row_code;
  input [1:0] sch_row_grp;
  input seq_cmd_valid;
  input [ARD_CMD_W-1:0] seq_cmd_code;
  input [ARD_RANK_W-1:0] seq_cmd_rank;
  input [CNT_W-1:0] ld_rrdl;
  input [CNT_W-1:0] ld_rrds;
  input [CNT_W-1:0] ld_faw;
  input [CNT_W-1:0] ld_ccdl;
  input [CNT_W-1:0] ld_ccds;
  input [CNT_W-1:0] ld_wtrl;
  input [CNT_W-1:0] ld_wtrs;
  input [CNT_W-1:0] ld_rtw;
  input [CNT_W-1:0] ld_rkrd;
  input [CNT_W-1:0] ld_rkwr;
  input [CNT_W-1:0] ld_rfcab;
  input [CNT_W-1:0] ld_pbr;
  input [CNT_W-1:0] ld_xp;
  input [CNT_W-1:0] ld_xsr;
  input [CNT_W-1:0] ld_sr;

  output [NGRP-1:0] rd_zero;
  output [NGRP-1:0] wr_zero;
  output [NGRP-1:0] rrd_zero;
  output [NGRP-1:0] rd_next_near;
  output [NGRP-1:0] wr_next_near;
  output [NGRP-1:0] rrd_near;
  output [NFAW-1:0] faw_zero;
  output [NFAW-1:0] faw_near;
  output reg [1:0] faw_ptr_q;
  output pbr_zero;
  output pbr_near;
  output rfc_zero;
  output rfc_near;
  output pwr_zero;
  output pwr_near;
  output reg pdown_q;
  output reg sref_q;

  genvar gg;

  wire rank_hit = (sch_col_rank == RANK);
  wire rank_act = row_go && (sch_row_code == ARD_CMD_ACT);
  wire row_refpb = (sch_row_code == ARD_CMD_REFPB);
  wire rank_refpb = row_go && row_refpb;
  wire [1:0] act_grp = bg_org ? sch_row_grp : 2'd0;
  wire rank_refab = row_go && (sch_row_code == ARD_CMD_REFAB);
  wire [CNT_W-1:0] unused_pbr_cnt;
  wire [CNT_W-1:0] unused_rfc_cnt;
  // Take the power command of the rank from the sequencer or from the row slot
  wire seq_rank = seq_cmd_valid && (seq_cmd_rank == RANK);
  wire [ARD_CMD_W-1:0] pwr_code = seq_rank ? seq_cmd_code : row_go ? sch_row_code : ARD_CMD_NOP;
  wire pwr_enter = (pwr_code == ARD_CMD_PDE) || (pwr_code == ARD_CMD_SRE);
  wire pwr_exit = (pwr_code == ARD_CMD_PDX) || (pwr_code == ARD_CMD_SRX);
  wire pwr_load = pwr_enter || pwr_exit;

  // Form the residency or exit time from each source and pick one late, so that the row go
  // reaches only the load and the selects
  wire [CNT_W-1:0] seq_pwr_val = (seq_cmd_code == ARD_CMD_SRE) ? ld_sr :
      (seq_cmd_code == ARD_CMD_SRX) ? ld_xsr : ld_xp;
  wire [CNT_W-1:0] row_pwr_val = (sch_row_code == ARD_CMD_SRE) ? ld_sr :
      (sch_row_code == ARD_CMD_SRX) ? ld_xsr : ld_xp;
  wire [CNT_W-1:0] pwr_cnt;
  wire [CNT_W-1:0] pwr_val = seq_rank ? seq_pwr_val : row_pwr_val;
  wire pwr_later = seq_rank ? (seq_pwr_val >= pwr_cnt) : (row_pwr_val >= pwr_cnt);
  wire pwr_zero_val = seq_rank ? (seq_pwr_val == {CNT_W{1'b0}}) : (row_pwr_val == {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdown_q <= 1'b0;
      sref_q  <= 1'b0;
    end else if (pwr_enter) begin
      pdown_q <= 1'b1;
      sref_q  <= (pwr_code == ARD_CMD_SRE);
    end else if (pwr_exit) begin
      pdown_q <= 1'b0;
      sref_q  <= 1'b0;
    end
  end

  // Column and activate gaps per bank group
  generate
    for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_grp
      wire same_grp = rank_hit && (col_grp == gg);
      wire [CNT_W-1:0] rd_gap = !rank_hit ? (sch_col_wr ? ld_rkwr : ld_rkrd) :
          sch_col_wr ? (same_grp ? ld_wtrl : ld_wtrs) : (same_grp ? ld_ccdl : ld_ccds);
      wire [CNT_W-1:0] wr_gap = !sch_col_wr ? ld_rtw :
          !rank_hit ? ld_rkwr : same_grp ? ld_ccdl : ld_ccds;
      wire rd_near;
      wire wr_near;
      // Select the tRRD limit from the row code alone. It is loaded only when the row slot goes,
      // so the late go stays out of the compare in front of the counter.
      wire [CNT_W-1:0] rrd_val = (row_refpb || act_grp == gg) ? ld_rrdl : ld_rrds;
      wire [CNT_W-1:0] unused_rd_cnt;
      wire [CNT_W-1:0] unused_wr_cnt;
      wire [CNT_W-1:0] unused_rrd_cnt;

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_rd (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_go),
          .load_val(rd_gap),
          .cnt(unused_rd_cnt),
          .zero(rd_zero[gg]),
          .near(rd_near)
      );

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_wr (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_go),
          .load_val(wr_gap),
          .cnt(unused_wr_cnt),
          .zero(wr_zero[gg]),
          .near(wr_near)
      );

      // Look ahead from the next counter value, so that a command issued this cycle is seen by
      // the very next pick. A gap of three cycles or more then hides the group for the
      // cycle in which a stale stage one winner would otherwise reach the slots too early.
      assign rd_next_near[gg] = rd_near && !(col_go && rd_gap > 1);
      assign wr_next_near[gg] = wr_near && !(col_go && wr_gap > 1);

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_rrd (
          .clk(clk),
          .rst_n(rst_n),
          .load(rank_act || rank_refpb),
          .load_val(rrd_val),
          .cnt(unused_rrd_cnt),
          .zero(rrd_zero[gg]),
          .near(rrd_near[gg])
      );
    end

    for (gg = 0; gg < NFAW; gg = gg + 1) begin : g_faw
      wire [CNT_W-1:0] unused_faw_cnt;
      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_faw (
          .clk(clk),
          .rst_n(rst_n),
          .load(rank_act && faw_ptr_q == gg),
          .load_val(ld_faw),
          .cnt(unused_faw_cnt),
          .zero(faw_zero[gg]),
          .near(faw_near[gg])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) faw_ptr_q <= 2'd0;
    else if (rank_act) faw_ptr_q <= faw_ptr_q + 2'd1;
  end

  ard_bnk_cnt #(
      .W(CNT_W)
  ) u_pbr (
      .clk(clk),
      .rst_n(rst_n),
      .load(rank_refpb),
      .load_val(ld_pbr),
      .cnt(unused_pbr_cnt),
      .zero(pbr_zero),
      .near(pbr_near)
  );

  // Self-refresh residency and exit times of the rank
  ard_bnk_tmr #(
      .W(CNT_W)
  ) u_pwr (
      .clk(clk),
      .rst_n(rst_n),
      .load(pwr_load),
      .load_val(pwr_val),
      .load_later(pwr_later),
      .load_zero(pwr_zero_val),
      .cnt(pwr_cnt),
      .zero(pwr_zero),
      .near(pwr_near)
  );

  // Hold off a precharge-all until the all-bank refresh is over
  ard_bnk_cnt #(
      .W(CNT_W)
  ) u_rfc (
      .clk(clk),
      .rst_n(rst_n),
      .load(rank_refab),
      .load_val(ld_rfcab),
      .cnt(unused_rfc_cnt),
      .zero(rfc_zero),
      .near(rfc_near)
  );

endmodule
