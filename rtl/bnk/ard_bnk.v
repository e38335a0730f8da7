// Bank state, timers and command slots

module ard_bnk (
    clk,
    rst_n,
    csr_tim_act,
    csr_bank_org,
    csr_bl32,
    csr_ref_per_bank,
    seq_own,
    seq_cmd_valid,
    seq_cmd_code,
    seq_cmd_rank,
    sch_col_valid,
    sch_col_wr,
    sch_col_idx,
    sch_col_rank,
    sch_col_bank,
    sch_col_row,
    sch_col_colad,
    sch_col_ap,
    sch_col_tag,
    sch_col_wbl,
    sch_col_mask,
    sch_row_valid,
    sch_row_code,
    sch_row_bank,
    sch_row_row,
    sch_row_urgent,
    sch_pipe_busy,
    txq_wq_lock,
    bnk_slot_valid,
    bnk_slot_code,
    bnk_slot_rank,
    bnk_slot_bank,
    bnk_slot_row,
    bnk_slot_col,
    bnk_slot_ap,
    bnk_slot_tag,
    bnk_wr_issue_valid,
    bnk_wr_issue_wbl,
    bnk_wr_issue_mask,
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    bnk_ev_row,
    bnk_ev_ap,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_col_drop_valid,
    bnk_col_drop_wr,
    bnk_col_drop_idx,
    bnk_open,
    bnk_open_row,
    bnk_idle,
    bnk_quiet,
    bnk_rd_soon,
    bnk_wr_soon,
    bnk_act_soon,
    bnk_pre_soon,
    bnk_rowtmr_soon,
    bnk_prea_soon,
    bnk_pbr_soon
);

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NRB = ARD_NRANK * ARD_NBANK;
  localparam NGRP = 4;
  localparam NSLOT = 2;
  localparam NFAW = 4;
  localparam CNT_W = 10;

  input clk;
  input rst_n;
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  input [1:0] csr_bank_org;
  input csr_bl32;
  input csr_ref_per_bank;
  input seq_own;
  input seq_cmd_valid;
  input [ARD_CMD_W-1:0] seq_cmd_code;
  input [ARD_RANK_W-1:0] seq_cmd_rank;

  input sch_col_valid;
  input sch_col_wr;
  input [ARD_RQ_W-1:0] sch_col_idx;
  input [ARD_RANK_W-1:0] sch_col_rank;
  input [ARD_BANK_W-1:0] sch_col_bank;
  input [ARD_ROW_W-1:0] sch_col_row;
  input [ARD_COL_W-1:0] sch_col_colad;
  input sch_col_ap;
  input [ARD_TAG_W-1:0] sch_col_tag;
  input [ARD_WBL_W-1:0] sch_col_wbl;
  input [ARD_MASK_W-1:0] sch_col_mask;
  input [ARD_NRANK-1:0] sch_row_valid;
  input [ARD_NRANK*ARD_CMD_W-1:0] sch_row_code;
  input [ARD_NRANK*ARD_BANK_W-1:0] sch_row_bank;
  input [ARD_NRANK*ARD_ROW_W-1:0] sch_row_row;
  input [ARD_NRANK-1:0] sch_row_urgent;
  input sch_pipe_busy;
  input [ARD_WQ_N-1:0] txq_wq_lock;

  output [NSLOT-1:0] bnk_slot_valid;
  output [NSLOT*ARD_CMD_W-1:0] bnk_slot_code;
  output [NSLOT*ARD_RANK_W-1:0] bnk_slot_rank;
  output [NSLOT*ARD_BANK_W-1:0] bnk_slot_bank;
  output [NSLOT*ARD_ROW_W-1:0] bnk_slot_row;
  output [NSLOT*ARD_COL_W-1:0] bnk_slot_col;
  output [NSLOT-1:0] bnk_slot_ap;
  output [NSLOT*ARD_TAG_W-1:0] bnk_slot_tag;
  output bnk_wr_issue_valid;
  output [ARD_WBL_W-1:0] bnk_wr_issue_wbl;
  output [ARD_MASK_W-1:0] bnk_wr_issue_mask;
  output reg [NSLOT-1:0] bnk_ev_valid;
  output reg [NSLOT*ARD_CMD_W-1:0] bnk_ev_code;
  output reg [NSLOT*ARD_RANK_W-1:0] bnk_ev_rank;
  output reg [NSLOT*ARD_BANK_W-1:0] bnk_ev_bank;
  output reg [NSLOT*ARD_ROW_W-1:0] bnk_ev_row;
  output reg [NSLOT-1:0] bnk_ev_ap;
  output reg bnk_col_issue_valid;
  output reg bnk_col_issue_wr;
  output reg [ARD_RQ_W-1:0] bnk_col_issue_idx;
  output reg bnk_col_drop_valid;
  output reg bnk_col_drop_wr;
  output reg [ARD_RQ_W-1:0] bnk_col_drop_idx;
  output [NRB-1:0] bnk_open;
  output [NRB*ARD_ROW_W-1:0] bnk_open_row;
  output reg bnk_idle;
  output reg bnk_quiet;
  output [NRB-1:0] bnk_rd_soon;
  output [NRB-1:0] bnk_wr_soon;
  output [NRB-1:0] bnk_act_soon;
  output [NRB-1:0] bnk_pre_soon;
  output [NRB-1:0] bnk_rowtmr_soon;
  output [ARD_NRANK-1:0] bnk_prea_soon;
  output [ARD_NRANK-1:0] bnk_pbr_soon;

  integer i;
  genvar gb;
  genvar gr;

  // Timer loads from the active timing set
  wire [CNT_W-1:0] ld_rcd;
  wire [CNT_W-1:0] ld_rppb;
  wire [CNT_W-1:0] ld_rpab;
  wire [CNT_W-1:0] ld_ras;
  wire [CNT_W-1:0] ld_rc;
  wire [CNT_W-1:0] ld_rrdl;
  wire [CNT_W-1:0] ld_rrds;
  wire [CNT_W-1:0] ld_faw;
  wire [CNT_W-1:0] ld_ccdl;
  wire [CNT_W-1:0] ld_ccds;
  wire [CNT_W-1:0] ld_wtrl;
  wire [CNT_W-1:0] ld_wtrs;
  wire [CNT_W-1:0] ld_rtw;
  wire [CNT_W-1:0] ld_rdpre;
  wire [CNT_W-1:0] ld_wrpre;
  wire [CNT_W-1:0] ld_ccdmw;
  wire [CNT_W-1:0] ld_rkrd;
  wire [CNT_W-1:0] ld_rkwr;
  wire [CNT_W-1:0] ld_rfcab;
  wire [CNT_W-1:0] ld_rfcpb;
  wire [CNT_W-1:0] ld_pbr;
  wire [CNT_W-1:0] ld_rdlat;
  wire [CNT_W-1:0] ld_wrdat;
  wire [CNT_W-1:0] ap_rppb;
  wire [CNT_W-1:0] ld_xp;
  wire [CNT_W-1:0] ld_xsr;
  wire [CNT_W-1:0] ld_sr;
  wire [CNT_W-1:0] ld_rdap;
  wire [CNT_W-1:0] ld_wrap;
  wire [  CNT_W:0] ap_rppb_dec;

  ard_bnk_load u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr_tim_act(csr_tim_act),
      .csr_bl32   (csr_bl32),
      .ld_rcd     (ld_rcd),
      .ld_rppb    (ld_rppb),
      .ld_rpab    (ld_rpab),
      .ld_ras     (ld_ras),
      .ld_rc      (ld_rc),
      .ld_rrdl    (ld_rrdl),
      .ld_rrds    (ld_rrds),
      .ld_faw     (ld_faw),
      .ld_ccdl    (ld_ccdl),
      .ld_ccds    (ld_ccds),
      .ld_wtrl    (ld_wtrl),
      .ld_wtrs    (ld_wtrs),
      .ld_rtw     (ld_rtw),
      .ld_rdpre   (ld_rdpre),
      .ld_wrpre   (ld_wrpre),
      .ld_ccdmw   (ld_ccdmw),
      .ld_rkrd    (ld_rkrd),
      .ld_rkwr    (ld_rkwr),
      .ld_rfcab   (ld_rfcab),
      .ld_rfcpb   (ld_rfcpb),
      .ld_pbr     (ld_pbr),
      .ld_rdlat   (ld_rdlat),
      .ld_wrdat   (ld_wrdat),
      .ap_rppb    (ap_rppb),
      .ld_xp      (ld_xp),
      .ld_xsr     (ld_xsr),
      .ld_sr      (ld_sr),
      .ld_rdap    (ld_rdap),
      .ld_wrap    (ld_wrap),
      .ap_rppb_dec(ap_rppb_dec)
  );

  // Bank state and per-bank counters
  reg [NRB-1:0] open_q;
  reg [NRB*ARD_ROW_W-1:0] open_row_q;
  wire [NRB-1:0] act_zero;
  wire [NRB-1:0] pre_zero;
  wire [NRB-1:0] col_zero;
  wire [NRB-1:0] mwr_zero;
  wire [NRB-1:0] act_near;
  wire [NRB-1:0] pre_near;
  wire [NRB-1:0] col_near;

  // Per-rank counters
  wire [ARD_NRANK*NGRP-1:0] rd_zero;
  wire [ARD_NRANK*NGRP-1:0] wr_zero;
  wire [ARD_NRANK*NGRP-1:0] rrd_zero;
  wire [ARD_NRANK*NGRP-1:0] rd_next_near;
  wire [ARD_NRANK*NGRP-1:0] wr_next_near;
  wire [ARD_NRANK*NGRP-1:0] rrd_near;
  wire [ARD_NRANK*NFAW-1:0] faw_zero;
  wire [ARD_NRANK*NFAW-1:0] faw_near;
  wire [ARD_NRANK-1:0] pbr_zero;
  wire [ARD_NRANK-1:0] pbr_near;
  wire [ARD_NRANK-1:0] rfc_zero;
  wire [ARD_NRANK-1:0] rfc_near;
  wire [ARD_NRANK-1:0] pwr_zero;
  wire [ARD_NRANK-1:0] pdown_q;
  wire [ARD_NRANK-1:0] sref_q;
  wire [ARD_NRANK-1:0] pwr_near;
  wire [ARD_NRANK*2-1:0] faw_ptr_q;
  wire data_zero;

  wire bg_org = (csr_bank_org == ARD_ORG_BG);

  // Column candidate fields used by the timers
  wire [1:0] col_grp = bg_org ? sch_col_bank[1:0] : 2'd0;
  // The bound checker reads the column group
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] col_rg = {sch_col_rank, col_grp};
  /* verilator lint_on UNUSEDSIGNAL */
  wire col_go;
  wire col_mwr;
  wire [ARD_NRANK-1:0] row_go;
  wire [NRB-1:0] ev_act;
  wire [NRB-1:0] ev_pre;
  wire [NRB-1:0] ev_prea;
  wire [NRB-1:0] ev_refab;
  wire [NRB-1:0] ev_refpb;
  wire [NRB-1:0] ev_col;

  // Check the candidates and fill the slots
  ard_bnk_chk u_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_bank_org    (csr_bank_org),
      .csr_bl32        (csr_bl32),
      .csr_ref_per_bank(csr_ref_per_bank),
      .seq_own         (seq_own),
      .seq_cmd_valid   (seq_cmd_valid),
      .seq_cmd_code    (seq_cmd_code),
      .seq_cmd_rank    (seq_cmd_rank),
      .sch_col_valid   (sch_col_valid),
      .sch_col_wr      (sch_col_wr),
      .sch_col_wq_idx  (sch_col_idx[ARD_WQ_W-1:0]),
      .sch_col_rank    (sch_col_rank),
      .sch_col_bank    (sch_col_bank),
      .sch_col_row     (sch_col_row),
      .sch_col_colad   (sch_col_colad),
      .sch_col_ap      (sch_col_ap),
      .sch_col_tag     (sch_col_tag),
      .sch_col_mask    (sch_col_mask),
      .sch_row_valid   (sch_row_valid),
      .sch_row_code    (sch_row_code),
      .sch_row_bank    (sch_row_bank),
      .sch_row_row     (sch_row_row),
      .sch_row_urgent  (sch_row_urgent),
      .txq_wq_lock     (txq_wq_lock),
      .open_q          (open_q),
      .open_row_q      (open_row_q),
      .act_zero        (act_zero),
      .pre_zero        (pre_zero),
      .col_zero        (col_zero),
      .mwr_zero        (mwr_zero),
      .rd_zero         (rd_zero),
      .wr_zero         (wr_zero),
      .rrd_zero        (rrd_zero),
      .faw_zero        (faw_zero),
      .faw_ptr_q       (faw_ptr_q),
      .pbr_zero        (pbr_zero),
      .rfc_zero        (rfc_zero),
      .pwr_zero        (pwr_zero),
      .pdown_q         (pdown_q),
      .sref_q          (sref_q),
      .data_zero       (data_zero),
      .col_go          (col_go),
      .col_mwr         (col_mwr),
      .row_go          (row_go),
      .bnk_slot_valid  (bnk_slot_valid),
      .bnk_slot_code   (bnk_slot_code),
      .bnk_slot_rank   (bnk_slot_rank),
      .bnk_slot_bank   (bnk_slot_bank),
      .bnk_slot_row    (bnk_slot_row),
      .bnk_slot_col    (bnk_slot_col),
      .bnk_slot_ap     (bnk_slot_ap),
      .bnk_slot_tag    (bnk_slot_tag),
      .ev_act          (ev_act),
      .ev_pre          (ev_pre),
      .ev_prea         (ev_prea),
      .ev_refab        (ev_refab),
      .ev_refpb        (ev_refpb),
      .ev_col          (ev_col)
  );

  assign bnk_wr_issue_valid = col_go && sch_col_wr;
  assign bnk_wr_issue_wbl   = sch_col_wbl;
  assign bnk_wr_issue_mask  = sch_col_mask;

  // Update the bank state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {NRB{1'b0}};
    end else begin
      for (i = 0; i < NRB; i = i + 1) begin
        if (ev_act[i]) open_q[i] <= 1'b1;
        else if (ev_pre[i] || ev_prea[i] || (ev_col[i] && sch_col_ap)) open_q[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NRB; i = i + 1) begin
      if (ev_act[i])
        open_row_q[i*ARD_ROW_W+:ARD_ROW_W] <= sch_row_row[i/ARD_NBANK*ARD_ROW_W+:ARD_ROW_W];
    end
  end

  assign bnk_open = open_q;
  assign bnk_open_row = open_row_q;

  // Precharge limits plus tRPpb - 1, shared by every bank's auto-precharge counter
  wire [CNT_W:0] ap_ras_sum = {1'b0, ld_ras} + ap_rppb_dec;
  wire [CNT_W:0] ap_rdpre_sum = {1'b0, ld_rdpre} + ap_rppb_dec;
  wire [CNT_W:0] ap_wrpre_sum = {1'b0, ld_wrpre} + ap_rppb_dec;

  // Per-bank timers
  generate
    for (gb = 0; gb < NRB; gb = gb + 1) begin : g_bank
      ard_bnk_bank #(
          .CNT_W(CNT_W)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .sch_col_wr  (sch_col_wr),
          .sch_col_ap  (sch_col_ap),
          .col_mwr     (col_mwr),
          .ev_act      (ev_act[gb]),
          .ev_pre      (ev_pre[gb]),
          .ev_prea     (ev_prea[gb]),
          .ev_refab    (ev_refab[gb]),
          .ev_refpb    (ev_refpb[gb]),
          .ev_col      (ev_col[gb]),
          .ld_rcd      (ld_rcd),
          .ld_rppb     (ld_rppb),
          .ld_rpab     (ld_rpab),
          .ld_ras      (ld_ras),
          .ld_rc       (ld_rc),
          .ld_rdpre    (ld_rdpre),
          .ld_wrpre    (ld_wrpre),
          .ld_ccdmw    (ld_ccdmw),
          .ld_rfcab    (ld_rfcab),
          .ld_rfcpb    (ld_rfcpb),
          .ap_rppb     (ap_rppb),
          .ld_rdap     (ld_rdap),
          .ld_wrap     (ld_wrap),
          .ap_ras_sum  (ap_ras_sum),
          .ap_rdpre_sum(ap_rdpre_sum),
          .ap_wrpre_sum(ap_wrpre_sum),
          .act_zero    (act_zero[gb]),
          .act_near    (act_near[gb]),
          .pre_zero    (pre_zero[gb]),
          .pre_near    (pre_near[gb]),
          .col_zero    (col_zero[gb]),
          .col_near    (col_near[gb]),
          .mwr_zero    (mwr_zero[gb])
      );
    end
  endgenerate

  // Per-rank column and activate spacing
  generate
    for (gr = 0; gr < ARD_NRANK; gr = gr + 1) begin : g_rank
      ard_bnk_rank #(
          .RANK(gr)
      ) u_rank (
          .clk          (clk),
          .rst_n        (rst_n),
          .bg_org       (bg_org),
          .sch_col_wr   (sch_col_wr),
          .sch_col_rank (sch_col_rank),
          .col_grp      (col_grp),
          .col_go       (col_go),
          .row_go       (row_go[gr]),
          .sch_row_code (sch_row_code[gr*ARD_CMD_W+:ARD_CMD_W]),
          .sch_row_grp  (sch_row_bank[gr*ARD_BANK_W+:2]),
          .seq_cmd_valid(seq_cmd_valid),
          .seq_cmd_code (seq_cmd_code),
          .seq_cmd_rank (seq_cmd_rank),
          .ld_rrdl      (ld_rrdl),
          .ld_rrds      (ld_rrds),
          .ld_faw       (ld_faw),
          .ld_ccdl      (ld_ccdl),
          .ld_ccds      (ld_ccds),
          .ld_wtrl      (ld_wtrl),
          .ld_wtrs      (ld_wtrs),
          .ld_rtw       (ld_rtw),
          .ld_rkrd      (ld_rkrd),
          .ld_rkwr      (ld_rkwr),
          .ld_rfcab     (ld_rfcab),
          .ld_pbr       (ld_pbr),
          .ld_xp        (ld_xp),
          .ld_xsr       (ld_xsr),
          .ld_sr        (ld_sr),
          .rd_zero      (rd_zero[gr*NGRP+:NGRP]),
          .wr_zero      (wr_zero[gr*NGRP+:NGRP]),
          .rrd_zero     (rrd_zero[gr*NGRP+:NGRP]),
          .rd_next_near (rd_next_near[gr*NGRP+:NGRP]),
          .wr_next_near (wr_next_near[gr*NGRP+:NGRP]),
          .rrd_near     (rrd_near[gr*NGRP+:NGRP]),
          .faw_zero     (faw_zero[gr*NFAW+:NFAW]),
          .faw_near     (faw_near[gr*NFAW+:NFAW]),
          .faw_ptr_q    (faw_ptr_q[gr*2+:2]),
          .pbr_zero     (pbr_zero[gr]),
          .pbr_near     (pbr_near[gr]),
          .rfc_zero     (rfc_zero[gr]),
          .rfc_near     (rfc_near[gr]),
          .pwr_zero     (pwr_zero[gr]),
          .pwr_near     (pwr_near[gr]),
          .pdown_q      (pdown_q[gr]),
          .sref_q       (sref_q[gr])
      );
    end
  endgenerate

  // Data in flight
  wire [CNT_W-1:0] unused_data_cnt;
  wire unused_data_near;
  ard_bnk_cnt #(
      .W(CNT_W)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .load(col_go),
      .load_val(sch_col_wr ? ld_wrdat : ld_rdlat),
      .cnt(unused_data_cnt),
      .zero(data_zero),
      .near(unused_data_near)
  );

  // Export look-ahead bits to the scheduler
  ard_bnk_soon u_soon (
      .clk            (clk),
      .rst_n          (rst_n),
      .bg_org         (bg_org),
      .ld_rcd         (ld_rcd),
      .ev_act         (ev_act),
      .col_near       (col_near),
      .act_near       (act_near),
      .pre_near       (pre_near),
      .rd_next_near   (rd_next_near),
      .wr_next_near   (wr_next_near),
      .rrd_near       (rrd_near),
      .faw_near       (faw_near),
      .faw_ptr_q      (faw_ptr_q),
      .pbr_near       (pbr_near),
      .rfc_near       (rfc_near),
      .pwr_near       (pwr_near),
      .pdown_q        (pdown_q),
      .bnk_rd_soon    (bnk_rd_soon),
      .bnk_wr_soon    (bnk_wr_soon),
      .bnk_act_soon   (bnk_act_soon),
      .bnk_pre_soon   (bnk_pre_soon),
      .bnk_rowtmr_soon(bnk_rowtmr_soon),
      .bnk_prea_soon  (bnk_prea_soon),
      .bnk_pbr_soon   (bnk_pbr_soon)
  );

  // Report issued commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_ev_valid <= {NSLOT{1'b0}};
      bnk_col_issue_valid <= 1'b0;
      bnk_col_drop_valid <= 1'b0;
      bnk_idle <= 1'b0;
      bnk_quiet <= 1'b0;
    end else begin
      bnk_ev_valid <= bnk_slot_valid;
      bnk_col_issue_valid <= col_go;
      bnk_col_drop_valid <= sch_col_valid && !col_go;
      bnk_idle <= !sch_pipe_busy && !sch_col_valid && (sch_row_valid == 2'b00) && data_zero;
      bnk_quiet <= (&pre_zero) && (&act_zero) && (&rfc_zero) && (&pwr_zero) && data_zero &&
          !(|bnk_slot_valid) && !seq_cmd_valid;
    end
  end

  always @(posedge clk) begin
    bnk_ev_code <= bnk_slot_code;
    bnk_ev_rank <= bnk_slot_rank;
    bnk_ev_bank <= bnk_slot_bank;
    bnk_ev_row <= bnk_slot_row;
    bnk_ev_ap <= bnk_slot_ap;
    bnk_col_issue_wr <= sch_col_wr;
    bnk_col_issue_idx <= sch_col_idx;
    bnk_col_drop_wr <= sch_col_wr;
    bnk_col_drop_idx <= sch_col_idx;
  end

endmodule
