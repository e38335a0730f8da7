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
  localparam RB_W = ARD_RANK_W + ARD_BANK_W;
  localparam NGRP = 4;
  localparam NSLOT = 2;
  localparam NFAW = 4;
  localparam CNT_W = 10;
  localparam SUM_W = 18;
  localparam [SUM_W-1:0] CNT_MAX = (1 << CNT_W) - 1;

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

  output reg [NSLOT-1:0] bnk_slot_valid;
  output reg [NSLOT*ARD_CMD_W-1:0] bnk_slot_code;
  output reg [NSLOT*ARD_RANK_W-1:0] bnk_slot_rank;
  output reg [NSLOT*ARD_BANK_W-1:0] bnk_slot_bank;
  output reg [NSLOT*ARD_ROW_W-1:0] bnk_slot_row;
  output reg [NSLOT*ARD_COL_W-1:0] bnk_slot_col;
  output reg [NSLOT-1:0] bnk_slot_ap;
  output reg [NSLOT*ARD_TAG_W-1:0] bnk_slot_tag;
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
  output reg [NRB-1:0] bnk_rd_soon;
  output reg [NRB-1:0] bnk_wr_soon;
  output reg [NRB-1:0] bnk_act_soon;
  output reg [NRB-1:0] bnk_pre_soon;
  output reg [NRB-1:0] bnk_rowtmr_soon;
  output reg [ARD_NRANK-1:0] bnk_prea_soon;
  output reg [ARD_NRANK-1:0] bnk_pbr_soon;

  integer i;
  integer k;
  integer j;
  genvar gb;
  genvar gr;
  genvar gg;

  // Convert a gap in cycles to a counter load
  function [CNT_W-1:0] gap_load;
    input [SUM_W-1:0] gap;
    begin
      if (gap == {SUM_W{1'b0}}) gap_load = {CNT_W{1'b0}};
      else if (gap - 1'b1 > CNT_MAX) gap_load = CNT_MAX[CNT_W-1:0];
      else gap_load = gap[CNT_W-1:0] - 1'b1;
    end
  endfunction

  function [SUM_W-1:0] field;
    input [ARD_TIM_BUS_W-1:0] tim;
    input integer pos;
    begin
      field = {{(SUM_W - ARD_TIM_W) {1'b0}}, tim[pos*ARD_TIM_W+:ARD_TIM_W]};
    end
  endfunction

  // Derive the counter loads from the active timing set
  wire [SUM_W-1:0] burst = csr_bl32 ? 18'd4 : 18'd2;
  wire [SUM_W-1:0] t_ccdl = field(csr_tim_act, ARD_T_CCDL);
  wire [SUM_W-1:0] t_ccds = field(csr_tim_act, ARD_T_CCDS);
  wire [SUM_W-1:0] t_wdlat = field(csr_tim_act, ARD_T_WDLAT);

  reg  [CNT_W-1:0] ld_rcd;
  reg  [CNT_W-1:0] ld_rppb;
  reg  [CNT_W-1:0] ld_rpab;
  reg  [CNT_W-1:0] ld_ras;
  reg  [CNT_W-1:0] ld_rc;
  reg  [CNT_W-1:0] ld_rrdl;
  reg  [CNT_W-1:0] ld_rrds;
  reg  [CNT_W-1:0] ld_faw;
  reg  [CNT_W-1:0] ld_ccdl;
  reg  [CNT_W-1:0] ld_ccds;
  reg  [CNT_W-1:0] ld_wtrl;
  reg  [CNT_W-1:0] ld_wtrs;
  reg  [CNT_W-1:0] ld_rtw;
  reg  [CNT_W-1:0] ld_rdpre;
  reg  [CNT_W-1:0] ld_wrpre;
  reg  [CNT_W-1:0] ld_ccdmw;
  reg  [CNT_W-1:0] ld_rkrd;
  reg  [CNT_W-1:0] ld_rkwr;
  reg  [CNT_W-1:0] ld_rfcab;
  reg  [CNT_W-1:0] ld_rfcpb;
  reg  [CNT_W-1:0] ld_pbr;
  reg  [CNT_W-1:0] ld_rdlat;
  reg  [CNT_W-1:0] ld_wrdat;
  reg  [CNT_W-1:0] ap_rppb;
  reg  [CNT_W-1:0] ld_xp;
  reg  [CNT_W-1:0] ld_xsr;
  reg  [CNT_W-1:0] ld_sr;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_rcd   <= {CNT_W{1'b0}};
      ld_rppb  <= {CNT_W{1'b0}};
      ld_rpab  <= {CNT_W{1'b0}};
      ld_ras   <= {CNT_W{1'b0}};
      ld_rc    <= {CNT_W{1'b0}};
      ld_rrdl  <= {CNT_W{1'b0}};
      ld_rrds  <= {CNT_W{1'b0}};
      ld_faw   <= {CNT_W{1'b0}};
      ld_ccdl  <= {CNT_W{1'b0}};
      ld_ccds  <= {CNT_W{1'b0}};
      ld_wtrl  <= {CNT_W{1'b0}};
      ld_wtrs  <= {CNT_W{1'b0}};
      ld_rtw   <= {CNT_W{1'b0}};
      ld_rdpre <= {CNT_W{1'b0}};
      ld_wrpre <= {CNT_W{1'b0}};
      ld_ccdmw <= {CNT_W{1'b0}};
      ld_rkrd  <= {CNT_W{1'b0}};
      ld_rkwr  <= {CNT_W{1'b0}};
      ld_rfcab <= {CNT_W{1'b0}};
      ld_rfcpb <= {CNT_W{1'b0}};
      ld_pbr   <= {CNT_W{1'b0}};
      ld_rdlat <= {CNT_W{1'b0}};
      ld_wrdat <= {CNT_W{1'b0}};
      ap_rppb  <= {CNT_W{1'b0}};
      ld_xp    <= {CNT_W{1'b0}};
      ld_xsr   <= {CNT_W{1'b0}};
      ld_sr    <= {CNT_W{1'b0}};
    end else begin
      ld_rcd   <= gap_load(field(csr_tim_act, ARD_T_RCD));
      ld_rppb  <= gap_load(field(csr_tim_act, ARD_T_RPPB));
      ld_rpab  <= gap_load(field(csr_tim_act, ARD_T_RPAB));
      ld_ras   <= gap_load(field(csr_tim_act, ARD_T_RAS));
      ld_rc    <= gap_load(field(csr_tim_act, ARD_T_RC));
      ld_rrdl  <= gap_load(field(csr_tim_act, ARD_T_RRDL));
      ld_rrds  <= gap_load(field(csr_tim_act, ARD_T_RRDS));
      ld_faw   <= gap_load(field(csr_tim_act, ARD_T_FAW));
      ld_ccdl  <= gap_load((t_ccdl > burst) ? t_ccdl : burst);
      ld_ccds  <= gap_load((t_ccds > burst) ? t_ccds : burst);
      ld_wtrl  <= gap_load(t_wdlat + burst + field(csr_tim_act, ARD_T_WTRL));
      ld_wtrs  <= gap_load(t_wdlat + burst + field(csr_tim_act, ARD_T_WTRS));
      ld_rtw   <= gap_load(field(csr_tim_act, ARD_T_RTW));
      ld_rdpre <= gap_load(burst + field(csr_tim_act, ARD_T_RTP));
      ld_wrpre <= gap_load(t_wdlat + burst + field(csr_tim_act, ARD_T_WR));
      ld_ccdmw <= gap_load(field(csr_tim_act, ARD_T_CCDMW));
      ld_rkrd  <= gap_load(burst + field(csr_tim_act, ARD_T_RKRD));
      ld_rkwr  <= gap_load(burst + field(csr_tim_act, ARD_T_RKWR));
      ld_rfcab <= gap_load(field(csr_tim_act, ARD_T_RFCAB));
      ld_rfcpb <= gap_load(field(csr_tim_act, ARD_T_RFCPB));
      ld_pbr   <= gap_load(field(csr_tim_act, ARD_T_PBR2PBR));
      ld_rdlat <= gap_load(field(csr_tim_act, ARD_T_RDLAT) + burst);
      ld_wrdat <= gap_load(t_wdlat + burst);
      ap_rppb  <= gap_load(field(csr_tim_act, ARD_T_RPPB) + 18'd1);
      ld_xp    <= gap_load(field(csr_tim_act, ARD_T_XP));
      ld_xsr   <= gap_load(field(csr_tim_act, ARD_T_XSR));
      ld_sr    <= gap_load(field(csr_tim_act, ARD_T_SR));
    end
  end

  // Bank state and per-bank counters
  reg [NRB-1:0] open_q;
  reg [NRB*ARD_ROW_W-1:0] open_row_q;
  wire [NRB*CNT_W-1:0] pre_cnt;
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
  reg [ARD_NRANK-1:0] pdown_q;
  reg [ARD_NRANK-1:0] sref_q;
  wire [ARD_NRANK-1:0] pwr_near;
  reg [ARD_NRANK*2-1:0] faw_ptr_q;
  wire data_zero;

  wire bg_org = (csr_bank_org == ARD_ORG_BG);
  wire pair_org = (csr_bank_org != ARD_ORG_8B);

  // Check the column candidate
  wire [RB_W-1:0] col_rb = {sch_col_rank, sch_col_bank};
  wire [1:0] col_grp = bg_org ? sch_col_bank[1:0] : 2'd0;
  wire [2:0] col_rg = {sch_col_rank, col_grp};
  wire col_full_mask = csr_bl32 ? (&sch_col_mask) : (&sch_col_mask[ARD_MASK_W/2-1:0]);
  wire col_mwr = sch_col_wr && !col_full_mask;
  wire col_row_hit = open_q[col_rb] && (open_row_q[col_rb*ARD_ROW_W+:ARD_ROW_W] == sch_col_row);
  wire col_rd_ok = rd_zero[col_rg];
  wire col_wr_ok = wr_zero[col_rg] && !txq_wq_lock[sch_col_idx[ARD_WQ_W-1:0]] &&
      (!col_mwr || mwr_zero[col_rb]);
  wire col_awake = pwr_zero[sch_col_rank] && !pdown_q[sch_col_rank];
  wire col_go = sch_col_valid && !seq_own && col_awake && col_row_hit && col_zero[col_rb] &&
      (sch_col_wr ? col_wr_ok : col_rd_ok);
  wire [ARD_CMD_W-1:0] col_code = !sch_col_wr ? ARD_CMD_RD : col_mwr ? ARD_CMD_MWR : ARD_CMD_WR;

  // Check the row candidates. A precharge that meets the column candidate's bank waits even when
  // the column command is dropped, which keeps the column check out of this path.
  reg [ARD_NRANK-1:0] row_ok;
  reg [RB_W-1:0] row_rb;
  reg [RB_W-1:0] row_pair_rb;
  reg [1:0] row_grp;
  reg [ARD_CMD_W-1:0] row_code;
  reg rank_pre_zero;
  reg rank_closed;
  reg rank_act_zero;
  reg pair_ok;
  reg row_pwr_exit;
  always @* begin
    for (k = 0; k < ARD_NRANK; k = k + 1) begin
      row_code = sch_row_code[k*ARD_CMD_W+:ARD_CMD_W];
      row_rb = {k[0], sch_row_bank[k*ARD_BANK_W+:ARD_BANK_W]};
      row_pair_rb = row_rb ^ 5'd8;
      row_grp = bg_org ? row_rb[1:0] : 2'd0;
      rank_pre_zero = 1'b1;
      rank_closed = 1'b1;
      rank_act_zero = 1'b1;
      for (j = 0; j < ARD_NBANK; j = j + 1) begin
        if (!pre_zero[k*ARD_NBANK+j]) rank_pre_zero = 1'b0;
        if (open_q[k*ARD_NBANK+j]) rank_closed = 1'b0;
        if (!act_zero[k*ARD_NBANK+j]) rank_act_zero = 1'b0;
      end
      pair_ok = !pair_org || (!open_q[row_pair_rb] && act_zero[row_pair_rb]);
      case (row_code)
        ARD_CMD_ACT:
        row_ok[k] = !open_q[row_rb] && act_zero[row_rb] && rrd_zero[{k[0], row_grp}] &&
            faw_zero[{k[0], faw_ptr_q[k*2+:2]}];
        ARD_CMD_PRE:
        row_ok[k] = open_q[row_rb] && pre_zero[row_rb] && !(sch_col_valid && col_rb == row_rb);
        ARD_CMD_PREA:
        row_ok[k] = rank_pre_zero && rfc_zero[k] && !(sch_col_valid && sch_col_rank == k[0]);
        ARD_CMD_REFAB: row_ok[k] = rank_closed && rank_act_zero;
        ARD_CMD_REFPB:
        row_ok[k] = csr_ref_per_bank && !open_q[row_rb] && act_zero[row_rb] && pair_ok &&
            pbr_zero[k];
        ARD_CMD_PDE, ARD_CMD_SRE:
        row_ok[k] = rank_pre_zero && rank_act_zero && rfc_zero[k] && data_zero &&
            (rank_closed || (row_code == ARD_CMD_PDE)) && !(sch_col_valid && sch_col_rank == k[0]);
        ARD_CMD_PDX: row_ok[k] = !sref_q[k];
        ARD_CMD_SRX: row_ok[k] = sref_q[k];
        default: row_ok[k] = 1'b0;
      endcase
      // Only the exit reaches a rank in a power state, after its minimum residency
      row_pwr_exit = (row_code == ARD_CMD_PDX) || (row_code == ARD_CMD_SRX);
      row_ok[k] = row_ok[k] && sch_row_valid[k] && !seq_own && pwr_zero[k] &&
          (pdown_q[k] == row_pwr_exit);
    end
  end

  // Order the row commands of the two ranks
  reg rr_q;
  wire row_both = row_ok[0] && row_ok[1];
  wire row_first = (sch_row_urgent[0] != sch_row_urgent[1]) ? sch_row_urgent[1] : rr_q;
  wire row_lead = row_both ? row_first : row_ok[1];
  wire [ARD_NRANK-1:0] row_go = (row_both && !col_go) ? 2'b11 :
      (row_ok != 2'b00) ? (2'b01 << row_lead) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= 1'b0;
    end else if (row_both && col_go) begin
      rr_q <= !row_lead;
    end
  end

  // Fill the slots
  always @* begin
    bnk_slot_valid = {NSLOT{1'b0}};
    bnk_slot_code  = {(NSLOT * ARD_CMD_W) {1'b0}};
    bnk_slot_rank  = {(NSLOT * ARD_RANK_W) {1'b0}};
    bnk_slot_bank  = {(NSLOT * ARD_BANK_W) {1'b0}};
    bnk_slot_row   = {(NSLOT * ARD_ROW_W) {1'b0}};
    bnk_slot_col   = {(NSLOT * ARD_COL_W) {1'b0}};
    bnk_slot_ap    = {NSLOT{1'b0}};
    bnk_slot_tag   = {(NSLOT * ARD_TAG_W) {1'b0}};
    if (col_go) begin
      bnk_slot_valid[0] = 1'b1;
      bnk_slot_code[0+:ARD_CMD_W] = col_code;
      bnk_slot_rank[0] = sch_col_rank;
      bnk_slot_bank[0+:ARD_BANK_W] = sch_col_bank;
      bnk_slot_row[0+:ARD_ROW_W] = sch_col_row;
      bnk_slot_col[0+:ARD_COL_W] = sch_col_colad;
      bnk_slot_ap[0] = sch_col_ap;
      bnk_slot_tag[0+:ARD_TAG_W] = sch_col_wr ? {ARD_TAG_W{1'b0}} : sch_col_tag;
      if (row_go != 2'b00) begin
        bnk_slot_valid[1] = 1'b1;
        bnk_slot_code[ARD_CMD_W+:ARD_CMD_W] = sch_row_code[row_lead*ARD_CMD_W+:ARD_CMD_W];
        bnk_slot_rank[1] = row_lead;
        bnk_slot_bank[ARD_BANK_W+:ARD_BANK_W] = sch_row_bank[row_lead*ARD_BANK_W+:ARD_BANK_W];
        bnk_slot_row[ARD_ROW_W+:ARD_ROW_W] = sch_row_row[row_lead*ARD_ROW_W+:ARD_ROW_W];
      end
    end else if (row_go != 2'b00) begin
      bnk_slot_valid[0] = 1'b1;
      bnk_slot_code[0+:ARD_CMD_W] = sch_row_code[row_lead*ARD_CMD_W+:ARD_CMD_W];
      bnk_slot_rank[0] = row_lead;
      bnk_slot_bank[0+:ARD_BANK_W] = sch_row_bank[row_lead*ARD_BANK_W+:ARD_BANK_W];
      bnk_slot_row[0+:ARD_ROW_W] = sch_row_row[row_lead*ARD_ROW_W+:ARD_ROW_W];
      if (row_both) begin
        bnk_slot_valid[1] = 1'b1;
        bnk_slot_code[ARD_CMD_W+:ARD_CMD_W] = sch_row_code[!row_lead*ARD_CMD_W+:ARD_CMD_W];
        bnk_slot_rank[1] = !row_lead;
        bnk_slot_bank[ARD_BANK_W+:ARD_BANK_W] = sch_row_bank[!row_lead*ARD_BANK_W+:ARD_BANK_W];
        bnk_slot_row[ARD_ROW_W+:ARD_ROW_W] = sch_row_row[!row_lead*ARD_ROW_W+:ARD_ROW_W];
      end
    end
  end

  assign bnk_wr_issue_valid = col_go && sch_col_wr;
  assign bnk_wr_issue_wbl   = sch_col_wbl;
  assign bnk_wr_issue_mask  = sch_col_mask;

  // Decode issued commands per bank
  reg [ NRB-1:0] ev_act;
  reg [ NRB-1:0] ev_pre;
  reg [ NRB-1:0] ev_prea;
  reg [ NRB-1:0] ev_refab;
  reg [ NRB-1:0] ev_refpb;
  reg [ NRB-1:0] ev_col;
  reg [RB_W-1:0] go_rb;
  always @* begin
    ev_act   = {NRB{1'b0}};
    ev_pre   = {NRB{1'b0}};
    ev_prea  = {NRB{1'b0}};
    ev_refab = {NRB{1'b0}};
    ev_refpb = {NRB{1'b0}};
    ev_col   = {NRB{1'b0}};
    if (col_go) ev_col[col_rb] = 1'b1;
    if (seq_cmd_valid && (seq_cmd_code == ARD_CMD_PREA)) begin
      ev_prea[seq_cmd_rank*ARD_NBANK+:ARD_NBANK] = {ARD_NBANK{1'b1}};
    end
    for (k = 0; k < ARD_NRANK; k = k + 1) begin
      go_rb = {k[0], sch_row_bank[k*ARD_BANK_W+:ARD_BANK_W]};
      if (row_go[k]) begin
        case (sch_row_code[k*ARD_CMD_W+:ARD_CMD_W])
          ARD_CMD_ACT: ev_act[go_rb] = 1'b1;
          ARD_CMD_PRE: ev_pre[go_rb] = 1'b1;
          ARD_CMD_PREA: ev_prea[k*ARD_NBANK+:ARD_NBANK] = {ARD_NBANK{1'b1}};
          ARD_CMD_REFAB: ev_refab[k*ARD_NBANK+:ARD_NBANK] = {ARD_NBANK{1'b1}};
          ARD_CMD_REFPB: begin
            ev_refpb[go_rb] = 1'b1;
            if (pair_org) ev_refpb[go_rb^5'd8] = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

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

  // Per-bank timers
  generate
    for (gb = 0; gb < NRB; gb = gb + 1) begin : g_bank
      wire [CNT_W-1:0] pre_dec = pre_zero[gb] ? {CNT_W{1'b0}} : pre_cnt[gb*CNT_W+:CNT_W] - 1'b1;
      wire [CNT_W-1:0] col_pre = sch_col_wr ? ld_wrpre : ld_rdpre;
      // An auto-precharge closes the bank when the precharge counter expires, so the next
      // activate may follow tRPpb after that
      wire [CNT_W-1:0] ap_close = (col_pre > pre_dec) ? col_pre : pre_dec;
      wire [CNT_W:0] ap_act_sum = {1'b0, ap_close} + {1'b0, ap_rppb};
      wire [CNT_W-1:0] ap_act = ap_act_sum[CNT_W] ? {CNT_W{1'b1}} : ap_act_sum[CNT_W-1:0];
      wire act_load = ev_act[gb] || ev_pre[gb] || ev_prea[gb] || ev_refab[gb] || ev_refpb[gb] ||
          (ev_col[gb] && sch_col_ap);
      wire [CNT_W-1:0] act_val = ev_act[gb] ? ld_rc : ev_pre[gb] ? ld_rppb : ev_prea[gb] ? ld_rpab :
          ev_refab[gb] ? ld_rfcab : ev_refpb[gb] ? ld_rfcpb : ap_act;
      wire [CNT_W-1:0] unused_act_cnt;
      wire [CNT_W-1:0] unused_col_cnt;
      wire [CNT_W-1:0] unused_mwr_cnt;
      wire unused_mwr_near;

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_act (
          .clk(clk),
          .rst_n(rst_n),
          .load(act_load),
          .load_val(act_val),
          .cnt(unused_act_cnt),
          .zero(act_zero[gb]),
          .near(act_near[gb])
      );

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_pre (
          .clk(clk),
          .rst_n(rst_n),
          .load(ev_act[gb] || ev_col[gb]),
          .load_val(ev_act[gb] ? ld_ras : col_pre),
          .cnt(pre_cnt[gb*CNT_W+:CNT_W]),
          .zero(pre_zero[gb]),
          .near(pre_near[gb])
      );

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_col (
          .clk(clk),
          .rst_n(rst_n),
          .load(ev_act[gb]),
          .load_val(ld_rcd),
          .cnt(unused_col_cnt),
          .zero(col_zero[gb]),
          .near(col_near[gb])
      );

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_mwr (
          .clk(clk),
          .rst_n(rst_n),
          .load(ev_col[gb] && col_mwr),
          .load_val(ld_ccdmw),
          .cnt(unused_mwr_cnt),
          .zero(mwr_zero[gb]),
          .near(unused_mwr_near)
      );
    end
  endgenerate

  // Per-rank column and activate spacing
  generate
    for (gr = 0; gr < ARD_NRANK; gr = gr + 1) begin : g_rank
      wire rank_hit = (sch_col_rank == gr);
      wire rank_act = row_go[gr] && (sch_row_code[gr*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_ACT);
      wire rank_refpb = row_go[gr] && (sch_row_code[gr*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_REFPB);
      wire [1:0] act_grp = bg_org ? sch_row_bank[gr*ARD_BANK_W+:2] : 2'd0;
      wire rank_refab = row_go[gr] && (sch_row_code[gr*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_REFAB);
      wire [CNT_W-1:0] unused_pbr_cnt;
      wire [CNT_W-1:0] unused_rfc_cnt;
      wire [CNT_W-1:0] unused_pwr_cnt;
      // Take the power command of the rank from the sequencer or from the row slot
      wire seq_rank = seq_cmd_valid && (seq_cmd_rank == gr);
      wire [ARD_CMD_W-1:0] pwr_code = seq_rank ? seq_cmd_code :
          row_go[gr] ? sch_row_code[gr*ARD_CMD_W+:ARD_CMD_W] : ARD_CMD_NOP;
      wire pwr_enter = (pwr_code == ARD_CMD_PDE) || (pwr_code == ARD_CMD_SRE);
      wire pwr_exit = (pwr_code == ARD_CMD_PDX) || (pwr_code == ARD_CMD_SRX);
      wire pwr_load = pwr_enter || pwr_exit;
      wire [CNT_W-1:0] pwr_val = (pwr_code == ARD_CMD_SRE) ? ld_sr :
          (pwr_code == ARD_CMD_SRX) ? ld_xsr : ld_xp;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pdown_q[gr] <= 1'b0;
          sref_q[gr]  <= 1'b0;
        end else if (pwr_enter) begin
          pdown_q[gr] <= 1'b1;
          sref_q[gr]  <= (pwr_code == ARD_CMD_SRE);
        end else if (pwr_exit) begin
          pdown_q[gr] <= 1'b0;
          sref_q[gr]  <= 1'b0;
        end
      end

      for (gg = 0; gg < NGRP; gg = gg + 1) begin : g_grp
        wire same_grp = rank_hit && (col_grp == gg);
        wire [CNT_W-1:0] rd_gap = !rank_hit ? (sch_col_wr ? ld_rkwr : ld_rkrd) :
            sch_col_wr ? (same_grp ? ld_wtrl : ld_wtrs) : (same_grp ? ld_ccdl : ld_ccds);
        wire [CNT_W-1:0] wr_gap = !sch_col_wr ? ld_rtw :
            !rank_hit ? ld_rkwr : same_grp ? ld_ccdl : ld_ccds;
        wire [CNT_W-1:0] rd_val = col_go ? rd_gap : {CNT_W{1'b0}};
        wire [CNT_W-1:0] wr_val = col_go ? wr_gap : {CNT_W{1'b0}};
        wire rd_near;
        wire wr_near;
        wire [CNT_W-1:0] rrd_val = (rank_refpb || act_grp == gg) ? ld_rrdl : ld_rrds;
        wire [CNT_W-1:0] unused_rd_cnt;
        wire [CNT_W-1:0] unused_wr_cnt;
        wire [CNT_W-1:0] unused_rrd_cnt;

        ard_bnk_cnt #(
            .W(CNT_W)
        ) u_rd (
            .clk(clk),
            .rst_n(rst_n),
            .load(col_go),
            .load_val(rd_val),
            .cnt(unused_rd_cnt),
            .zero(rd_zero[gr*NGRP+gg]),
            .near(rd_near)
        );

        ard_bnk_cnt #(
            .W(CNT_W)
        ) u_wr (
            .clk(clk),
            .rst_n(rst_n),
            .load(col_go),
            .load_val(wr_val),
            .cnt(unused_wr_cnt),
            .zero(wr_zero[gr*NGRP+gg]),
            .near(wr_near)
        );

        // Look ahead from the next counter value, so that a command issued this cycle is seen by
        // the very next pick. A gap of three cycles or more then hides the group for the
        // cycle in which a stale stage one winner would otherwise reach the slots too early.
        assign rd_next_near[gr*NGRP+gg] = rd_near && !(col_go && rd_gap > 1);
        assign wr_next_near[gr*NGRP+gg] = wr_near && !(col_go && wr_gap > 1);

        ard_bnk_cnt #(
            .W(CNT_W)
        ) u_rrd (
            .clk(clk),
            .rst_n(rst_n),
            .load(rank_act || rank_refpb),
            .load_val(rrd_val),
            .cnt(unused_rrd_cnt),
            .zero(rrd_zero[gr*NGRP+gg]),
            .near(rrd_near[gr*NGRP+gg])
        );
      end

      for (gg = 0; gg < NFAW; gg = gg + 1) begin : g_faw
        wire [CNT_W-1:0] unused_faw_cnt;
        ard_bnk_cnt #(
            .W(CNT_W)
        ) u_faw (
            .clk(clk),
            .rst_n(rst_n),
            .load(rank_act && faw_ptr_q[gr*2+:2] == gg),
            .load_val(ld_faw),
            .cnt(unused_faw_cnt),
            .zero(faw_zero[gr*NFAW+gg]),
            .near(faw_near[gr*NFAW+gg])
        );
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) faw_ptr_q[gr*2+:2] <= 2'd0;
        else if (rank_act) faw_ptr_q[gr*2+:2] <= faw_ptr_q[gr*2+:2] + 2'd1;
      end

      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_pbr (
          .clk(clk),
          .rst_n(rst_n),
          .load(rank_refpb),
          .load_val(ld_pbr),
          .cnt(unused_pbr_cnt),
          .zero(pbr_zero[gr]),
          .near(pbr_near[gr])
      );

      // Self-refresh residency and exit times of the rank
      ard_bnk_cnt #(
          .W(CNT_W)
      ) u_pwr (
          .clk(clk),
          .rst_n(rst_n),
          .load(pwr_load),
          .load_val(pwr_val),
          .cnt(unused_pwr_cnt),
          .zero(pwr_zero[gr]),
          .near(pwr_near[gr])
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
          .zero(rfc_zero[gr]),
          .near(rfc_near[gr])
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

  // Export look-ahead bits to the scheduler. A rank in a power state offers no column or
  // activate until its exit has been issued and the exit time is nearly over.
  wire [ARD_NRANK-1:0] pwr_soon = pwr_near & ~pdown_q;
  reg [1:0] soon_grp;
  reg [2:0] soon_rg;
  reg [NRB-1:0] rd_soon;
  wire [NRB-1:0] col_next_near = col_near & ~(ev_act &{NRB{ld_rcd > 1}});
  reg [NRB-1:0] wr_soon;
  reg [NRB-1:0] act_soon;
  reg [ARD_NRANK-1:0] prea_soon;
  always @* begin
    for (i = 0; i < NRB; i = i + 1) begin
      soon_grp = bg_org ? i[1:0] : 2'd0;
      soon_rg = {i[ARD_BANK_W], soon_grp};
      rd_soon[i] = col_next_near[i] && rd_next_near[soon_rg] && pwr_soon[i[ARD_BANK_W]];
      wr_soon[i] = col_next_near[i] && wr_next_near[soon_rg] && pwr_soon[i[ARD_BANK_W]];
      act_soon[i] = act_near[i] && rrd_near[soon_rg] && pwr_soon[i[ARD_BANK_W]] &&
          faw_near[{i[ARD_BANK_W], faw_ptr_q[i[ARD_BANK_W]*2+:2]}];
    end
    for (k = 0; k < ARD_NRANK; k = k + 1) begin
      prea_soon[k] = (&pre_near[k*ARD_NBANK+:ARD_NBANK]) && rfc_near[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_rd_soon <= {NRB{1'b0}};
      bnk_wr_soon <= {NRB{1'b0}};
      bnk_act_soon <= {NRB{1'b0}};
      bnk_pre_soon <= {NRB{1'b0}};
      bnk_rowtmr_soon <= {NRB{1'b0}};
      bnk_prea_soon <= {ARD_NRANK{1'b0}};
      bnk_pbr_soon <= {ARD_NRANK{1'b0}};
    end else begin
      bnk_rd_soon <= rd_soon;
      bnk_wr_soon <= wr_soon;
      bnk_act_soon <= act_soon;
      bnk_pre_soon <= pre_near;
      bnk_rowtmr_soon <= act_near;
      bnk_prea_soon <= prea_soon;
      bnk_pbr_soon <= pbr_near;
    end
  end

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
