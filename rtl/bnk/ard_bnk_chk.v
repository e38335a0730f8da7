// Command checks and slot fill of the bank unit

module ard_bnk_chk (
    clk,
    rst_n,
    csr_bank_org,
    csr_bl32,
    csr_ref_per_bank,
    seq_own,
    seq_cmd_valid,
    seq_cmd_code,
    seq_cmd_rank,
    sch_col_valid,
    sch_col_wr,
    sch_col_wq_idx,
    sch_col_rank,
    sch_col_bank,
    sch_col_row,
    sch_col_colad,
    sch_col_ap,
    sch_col_tag,
    sch_col_mask,
    sch_row_valid,
    sch_row_code,
    sch_row_bank,
    sch_row_row,
    sch_row_urgent,
    txq_wq_lock,
    open_q,
    open_row_q,
    act_zero,
    pre_zero,
    col_zero,
    mwr_zero,
    rd_zero,
    wr_zero,
    rrd_zero,
    faw_zero,
    faw_ptr_q,
    pbr_zero,
    rfc_zero,
    pwr_zero,
    pdown_q,
    sref_q,
    data_zero,
    col_go,
    col_mwr,
    row_go,
    bnk_slot_valid,
    bnk_slot_code,
    bnk_slot_rank,
    bnk_slot_bank,
    bnk_slot_row,
    bnk_slot_col,
    bnk_slot_ap,
    bnk_slot_tag,
    ev_act,
    ev_pre,
    ev_prea,
    ev_refab,
    ev_refpb,
    ev_col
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

  input clk;
  input rst_n;
  input [1:0] csr_bank_org;
  input csr_bl32;
  input csr_ref_per_bank;
  input seq_own;
  input seq_cmd_valid;
  input [ARD_CMD_W-1:0] seq_cmd_code;
  input [ARD_RANK_W-1:0] seq_cmd_rank;
  input sch_col_valid;
  input sch_col_wr;
  input [ARD_WQ_W-1:0] sch_col_wq_idx;
  input [ARD_RANK_W-1:0] sch_col_rank;
  input [ARD_BANK_W-1:0] sch_col_bank;
  input [ARD_ROW_W-1:0] sch_col_row;
  input [ARD_COL_W-1:0] sch_col_colad;
  input sch_col_ap;
  input [ARD_TAG_W-1:0] sch_col_tag;
  input [ARD_MASK_W-1:0] sch_col_mask;
  input [ARD_NRANK-1:0] sch_row_valid;
  input [ARD_NRANK*ARD_CMD_W-1:0] sch_row_code;
  input [ARD_NRANK*ARD_BANK_W-1:0] sch_row_bank;
  input [ARD_NRANK*ARD_ROW_W-1:0] sch_row_row;
  input [ARD_NRANK-1:0] sch_row_urgent;
  input [ARD_WQ_N-1:0] txq_wq_lock;
  input [NRB-1:0] open_q;
  input [NRB*ARD_ROW_W-1:0] open_row_q;
  input [NRB-1:0] act_zero;
  input [NRB-1:0] pre_zero;
  input [NRB-1:0] col_zero;
  input [NRB-1:0] mwr_zero;
  input [ARD_NRANK*NGRP-1:0] rd_zero;
  input [ARD_NRANK*NGRP-1:0] wr_zero;
  input [ARD_NRANK*NGRP-1:0] rrd_zero;
  input [ARD_NRANK*NFAW-1:0] faw_zero;
  input [ARD_NRANK*2-1:0] faw_ptr_q;
  input [ARD_NRANK-1:0] pbr_zero;
  input [ARD_NRANK-1:0] rfc_zero;
  input [ARD_NRANK-1:0] pwr_zero;
  input [ARD_NRANK-1:0] pdown_q;
  input [ARD_NRANK-1:0] sref_q;
  input data_zero;

  output col_go;
  output col_mwr;
  output [ARD_NRANK-1:0] row_go;
  output reg [NSLOT-1:0] bnk_slot_valid;
  output reg [NSLOT*ARD_CMD_W-1:0] bnk_slot_code;
  output reg [NSLOT*ARD_RANK_W-1:0] bnk_slot_rank;
  output reg [NSLOT*ARD_BANK_W-1:0] bnk_slot_bank;
  output reg [NSLOT*ARD_ROW_W-1:0] bnk_slot_row;
  output reg [NSLOT*ARD_COL_W-1:0] bnk_slot_col;
  output reg [NSLOT-1:0] bnk_slot_ap;
  output reg [NSLOT*ARD_TAG_W-1:0] bnk_slot_tag;
  output reg [NRB-1:0] ev_act;
  output reg [NRB-1:0] ev_pre;
  output reg [NRB-1:0] ev_prea;
  output reg [NRB-1:0] ev_refab;
  output reg [NRB-1:0] ev_refpb;
  output reg [NRB-1:0] ev_col;

  integer k;
  integer j;

  wire bg_org = (csr_bank_org == ARD_ORG_BG);
  wire pair_org = (csr_bank_org != ARD_ORG_8B);

  // Check the column candidate
  wire [RB_W-1:0] col_rb = {sch_col_rank, sch_col_bank};
  wire [1:0] col_grp = bg_org ? sch_col_bank[1:0] : 2'd0;
  wire [2:0] col_rg = {sch_col_rank, col_grp};
  wire col_full_mask = csr_bl32 ? (&sch_col_mask) : (&sch_col_mask[ARD_MASK_W/2-1:0]);
  assign col_mwr = sch_col_wr && !col_full_mask;
  wire col_row_hit = open_q[col_rb] && (open_row_q[col_rb*ARD_ROW_W+:ARD_ROW_W] == sch_col_row);
  wire col_rd_ok = rd_zero[col_rg];
  wire col_wr_ok = wr_zero[col_rg] && !txq_wq_lock[sch_col_wq_idx] &&
      (!col_mwr || mwr_zero[col_rb]);
  wire col_awake = pwr_zero[sch_col_rank] && !pdown_q[sch_col_rank];
  assign col_go = sch_col_valid && !seq_own && col_awake && col_row_hit && col_zero[col_rb] &&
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
  assign row_go = (row_both && !col_go) ? 2'b11 :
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

  // Decode issued commands per bank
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

endmodule
