// Timer safety proof harness: one rank, four banks

module fv_bnk (
    clk,
    fv_seq_go,
    fv_switch,
    fv_col_valid,
    fv_col_wr,
    fv_col_idx,
    fv_col_bank,
    fv_col_row,
    fv_col_colad,
    fv_col_ap,
    fv_col_full,
    fv_row_valid,
    fv_row_code,
    fv_row_bank,
    fv_row_row,
    fv_row_urgent,
    fv_pipe_busy,
    fv_wq_lock
);

  `include "ard_defs.vh"

  input clk;
  input fv_seq_go;
  input fv_switch;
  input fv_col_valid;
  input fv_col_wr;
  input [ARD_RQ_W-1:0] fv_col_idx;
  input [1:0] fv_col_bank;
  input fv_col_row;
  input [ARD_COL_W-1:0] fv_col_colad;
  input fv_col_ap;
  input fv_col_full;
  input fv_row_valid;
  input [ARD_CMD_W-1:0] fv_row_code;
  input [1:0] fv_row_bank;
  input fv_row_row;
  input fv_row_urgent;
  input fv_pipe_busy;
  input [ARD_WQ_N-1:0] fv_wq_lock;

  // Hold reset for the first cycle, then count two cycles while the timer loads settle
  reg fv_init_q = 1'b1;
  reg [1:0] fv_age_q = 2'd0;
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
    if (fv_age_q != 2'd3) fv_age_q <= fv_age_q + 2'd1;
  end
  wire rst_n = !fv_init_q;
  wire fv_live = (fv_age_q >= 2'd2);

  // Static settings, free in the first cycle and held after it
  reg [1:0] fv_org_q;
  reg fv_bl32_q;
  reg fv_per_bank_q;
  always @(posedge clk) begin
    fv_org_q <= fv_org_q;
    fv_bl32_q <= fv_bl32_q;
    fv_per_bank_q <= fv_per_bank_q;
  end
  always @(*) assume (fv_org_q != 2'd3);

  wire [1:0] bnk_slot_valid;
  wire [7:0] bnk_slot_code;
  wire [1:0] bnk_slot_rank;
  wire [7:0] bnk_slot_bank;
  wire [35:0] bnk_slot_row;
  wire [11:0] bnk_slot_col;
  wire [1:0] bnk_slot_ap;
  wire [17:0] bnk_slot_tag;
  wire bnk_wr_issue_valid;
  wire [ARD_WBL_W-1:0] bnk_wr_issue_wbl;
  wire [ARD_MASK_W-1:0] bnk_wr_issue_mask;
  wire [1:0] bnk_ev_valid;
  wire [7:0] bnk_ev_code;
  wire [1:0] bnk_ev_rank;
  wire [7:0] bnk_ev_bank;
  wire [35:0] bnk_ev_row;
  wire [1:0] bnk_ev_ap;
  wire bnk_col_issue_valid;
  wire bnk_col_issue_wr;
  wire [5:0] bnk_col_issue_idx;
  wire bnk_col_drop_valid;
  wire bnk_col_drop_wr;
  wire [5:0] bnk_col_drop_idx;
  wire [31:0] bnk_open;
  wire [32*18-1:0] bnk_open_row;
  wire bnk_idle;
  wire [31:0] bnk_rd_soon;
  wire [31:0] bnk_wr_soon;
  wire [31:0] bnk_act_soon;
  wire [31:0] bnk_pre_soon;
  wire [31:0] bnk_rowtmr_soon;
  wire [1:0] bnk_prea_soon;
  wire [1:0] bnk_pbr_soon;

  // Two free timing sets, held after the first cycle. Each field holds 0 to 7 cycles, and WDLAT
  // keeps its register range of 4 to 17, cut at the same bound.
  localparam int FIELD_W = 3;
  reg [30*FIELD_W-1:0] fv_set_a_q;
  reg [30*FIELD_W-1:0] fv_set_b_q;
  always @(posedge clk) begin
    fv_set_a_q <= fv_set_a_q;
    fv_set_b_q <= fv_set_b_q;
  end
  always @(*) begin
    assume (fv_set_a_q[ARD_T_WDLAT*FIELD_W+FIELD_W-1]);
    assume (fv_set_b_q[ARD_T_WDLAT*FIELD_W+FIELD_W-1]);
  end

  // Widen the fields to the active-set layout
  reg [ARD_TIM_BUS_W-1:0] fv_tim_a;
  reg [ARD_TIM_BUS_W-1:0] fv_tim_b;
  integer field;
  always @(*) begin
    fv_tim_a = {ARD_TIM_BUS_W{1'b0}};
    fv_tim_b = {ARD_TIM_BUS_W{1'b0}};
    for (field = 0; field < 30; field = field + 1) begin
      fv_tim_a[field*ARD_TIM_W+:FIELD_W] = fv_set_a_q[field*FIELD_W+:FIELD_W];
      fv_tim_b[field*ARD_TIM_W+:FIELD_W] = fv_set_b_q[field*FIELD_W+:FIELD_W];
    end
  end

  // Model the frequency switch of the sequencer. It takes the slots from an awake rank, issues
  // PREA and SRE once the bank unit is quiet, may swap the active set while the rank is in
  // self-refresh, and issues SRX no earlier than SR of the new set after the swap.
  localparam [2:0] SQ_RUN = 3'd0;
  localparam [2:0] SQ_PREA = 3'd1;
  localparam [2:0] SQ_SRE = 3'd2;
  localparam [2:0] SQ_SR = 3'd3;
  localparam [2:0] SQ_EXIT = 3'd4;
  reg [2:0] fv_sq_q;
  reg fv_sel_q;
  reg fv_changed_q;
  reg [5:0] fv_since_q;
  wire bnk_quiet;
  wire [ARD_TIM_BUS_W-1:0] fv_tim = fv_sel_q ? fv_tim_b : fv_tim_a;
  wire [15:0] fv_sr_new = fv_tim[ARD_T_SR*ARD_TIM_W+:ARD_TIM_W];
  wire fv_srx_ok = !fv_changed_q || (fv_since_q >= 6'd2 && {10'd0, fv_since_q} >= fv_sr_new);
  wire fv_entering = bnk_slot_valid[0] &&
      (bnk_slot_code[3:0] == ARD_CMD_PDE || bnk_slot_code[3:0] == ARD_CMD_SRE);

  wire fv_seq_own = (fv_sq_q != SQ_RUN);
  reg fv_seq_valid;
  reg [3:0] fv_seq_code;
  always @(*) begin
    fv_seq_valid = 1'b0;
    fv_seq_code  = ARD_CMD_NOP;
    if (fv_seq_go && bnk_quiet) begin
      case (fv_sq_q)
        SQ_PREA: begin
          fv_seq_valid = 1'b1;
          fv_seq_code  = ARD_CMD_PREA;
        end
        SQ_SRE: begin
          fv_seq_valid = 1'b1;
          fv_seq_code  = ARD_CMD_SRE;
        end
        SQ_SR: begin
          fv_seq_valid = fv_srx_ok;
          fv_seq_code  = ARD_CMD_SRX;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_sq_q <= SQ_RUN;
      fv_sel_q <= 1'b0;
      fv_changed_q <= 1'b0;
      fv_since_q <= 6'd0;
    end else begin
      if (fv_since_q != 6'd62) fv_since_q <= fv_since_q + 6'd1;
      case (fv_sq_q)
        SQ_RUN: if (fv_seq_go && fv_live && !u_bnk.pdown_q[0] && !fv_entering) fv_sq_q <= SQ_PREA;
        SQ_PREA: if (fv_seq_valid) fv_sq_q <= SQ_SRE;
        SQ_SRE: if (fv_seq_valid) fv_sq_q <= SQ_SR;
        SQ_SR: begin
          if (fv_seq_valid) begin
            fv_sq_q <= SQ_EXIT;
            fv_changed_q <= 1'b0;
          end else if (fv_switch && !fv_changed_q) begin
            fv_sel_q <= !fv_sel_q;
            fv_changed_q <= 1'b1;
            fv_since_q <= 6'd0;
          end
        end
        SQ_EXIT: if (fv_seq_go && bnk_quiet) fv_sq_q <= SQ_RUN;
        default: fv_sq_q <= SQ_RUN;
      endcase
    end
  end

  // Keep the last cycle's set, which the registered timer loads follow
  reg fv_sel_last_q;
  always @(posedge clk) fv_sel_last_q <= fv_sel_q;
  wire [ARD_TIM_BUS_W-1:0] fv_tim_q = fv_sel_last_q ? fv_tim_b : fv_tim_a;

  // Candidates only for rank 0, banks 0 to 3, and none before the timer loads settle
  wire sch_col_valid = fv_col_valid && fv_live;
  wire [ARD_NRANK-1:0] sch_row_valid = {1'b0, fv_row_valid && fv_live};
  wire [ARD_BANK_W-1:0] sch_col_bank = {2'b00, fv_col_bank};
  wire [ARD_ROW_W-1:0] sch_col_row = {{(ARD_ROW_W - 1) {1'b0}}, fv_col_row};
  wire [ARD_MASK_W-1:0] sch_col_mask = fv_col_full ? {ARD_MASK_W{1'b1}} : {ARD_MASK_W{1'b0}};
  wire [ARD_NRANK*ARD_CMD_W-1:0] sch_row_code = {4'd0, fv_row_code};
  wire [ARD_NRANK*ARD_BANK_W-1:0] sch_row_bank = {4'd0, 2'b00, fv_row_bank};
  wire [ARD_NRANK*ARD_ROW_W-1:0] sch_row_row = {
    {ARD_ROW_W{1'b0}}, {(ARD_ROW_W - 1) {1'b0}}, fv_row_row
  };


  ard_bnk u_bnk (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(fv_tim),
      .csr_bank_org(fv_org_q),
      .csr_bl32(fv_bl32_q),
      .csr_ref_per_bank(fv_per_bank_q),
      .seq_own(fv_seq_own),
      .seq_cmd_valid(fv_seq_valid),
      .seq_cmd_code(fv_seq_code),
      .seq_cmd_rank(1'b0),
      .sch_col_valid(sch_col_valid),
      .sch_col_wr(fv_col_wr),
      .sch_col_idx(fv_col_idx),
      .sch_col_rank(1'b0),
      .sch_col_bank(sch_col_bank),
      .sch_col_row(sch_col_row),
      .sch_col_colad(fv_col_colad),
      .sch_col_ap(fv_col_ap),
      .sch_col_tag({ARD_TAG_W{1'b0}}),
      .sch_col_wbl({ARD_WBL_W{1'b0}}),
      .sch_col_mask(sch_col_mask),
      .sch_row_valid(sch_row_valid),
      .sch_row_code(sch_row_code),
      .sch_row_bank(sch_row_bank),
      .sch_row_row(sch_row_row),
      .sch_row_urgent({1'b0, fv_row_urgent}),
      .sch_pipe_busy(fv_pipe_busy),
      .txq_wq_lock(fv_wq_lock),
      .bnk_slot_valid(bnk_slot_valid),
      .bnk_slot_code(bnk_slot_code),
      .bnk_slot_rank(bnk_slot_rank),
      .bnk_slot_bank(bnk_slot_bank),
      .bnk_slot_row(bnk_slot_row),
      .bnk_slot_col(bnk_slot_col),
      .bnk_slot_ap(bnk_slot_ap),
      .bnk_slot_tag(bnk_slot_tag),
      .bnk_wr_issue_valid(bnk_wr_issue_valid),
      .bnk_wr_issue_wbl(bnk_wr_issue_wbl),
      .bnk_wr_issue_mask(bnk_wr_issue_mask),
      .bnk_ev_valid(bnk_ev_valid),
      .bnk_ev_code(bnk_ev_code),
      .bnk_ev_rank(bnk_ev_rank),
      .bnk_ev_bank(bnk_ev_bank),
      .bnk_ev_row(bnk_ev_row),
      .bnk_ev_ap(bnk_ev_ap),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(bnk_col_issue_wr),
      .bnk_col_issue_idx(bnk_col_issue_idx),
      .bnk_col_drop_valid(bnk_col_drop_valid),
      .bnk_col_drop_wr(bnk_col_drop_wr),
      .bnk_col_drop_idx(bnk_col_drop_idx),
      .bnk_open(bnk_open),
      .bnk_open_row(bnk_open_row),
      .bnk_idle(bnk_idle),
      .bnk_quiet(bnk_quiet),
      .bnk_rd_soon(bnk_rd_soon),
      .bnk_wr_soon(bnk_wr_soon),
      .bnk_act_soon(bnk_act_soon),
      .bnk_pre_soon(bnk_pre_soon),
      .bnk_rowtmr_soon(bnk_rowtmr_soon),
      .bnk_prea_soon(bnk_prea_soon),
      .bnk_pbr_soon(bnk_pbr_soon)
  );

  // Offer PREA only when the scheduler saw an open bank, as its refresh path does
  reg fv_any_open_q;
  always @(posedge clk) fv_any_open_q <= |bnk_open[3:0];
  always @(*) begin
    if (fv_row_valid && fv_row_code == ARD_CMD_PREA) assume (fv_any_open_q);
  end

  // Timing rules at the slot outputs, with the sequencer's commands merged in
  ard_bnk_timing_sva #(
      .NRANK(1),
      .NBANK(4),
      .W(6),
      .ROW_W(1)
  ) u_fv_sva (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(fv_tim),
      .csr_bank_org(fv_org_q),
      .csr_bl32(fv_bl32_q),
      .bnk_slot_valid(bnk_slot_valid),
      .bnk_slot_code(bnk_slot_code),
      .bnk_slot_rank(bnk_slot_rank),
      .bnk_slot_bank(bnk_slot_bank),
      .bnk_slot_row(bnk_slot_row),
      .bnk_slot_ap(bnk_slot_ap),
      .seq_cmd_valid(fv_seq_valid),
      .seq_cmd_code(fv_seq_code),
      .seq_cmd_rank(1'b0)
  );

  // Induction helpers: every bank-unit counter covers the gap still owed to each command
  // that loaded it, and the bank state and counter loads match the checker's view
  function automatic bit covers(input [9:0] cnt, input [5:0] since, input [19:0] gap);
    covers = ({14'd0, since} >= gap) || ({10'd0, cnt} + {14'd0, since} >= gap);
  endfunction

  wire [19:0] gap_ccd_l = u_fv_sva.g_ccdl;
  wire [19:0] gap_ccd_s = u_fv_sva.g_ccds;
  wire [1:0] faw_ptr = u_bnk.faw_ptr_q[1:0];
  wire any_open = |u_fv_sva.open_q[3:0];
  reg [9:0] cnt_act[0:3];
  reg [9:0] cnt_pre[0:3];
  reg [9:0] cnt_col[0:3];
  reg [9:0] cnt_mwr[0:3];
  reg [9:0] cnt_rd[0:3];
  reg [9:0] cnt_wr[0:3];
  reg [9:0] cnt_rrd[0:3];
  reg [9:0] cnt_faw[0:3];
  reg [10:0] sum_pre[0:3];
  always @(*) begin
    sum_pre[0] = u_bnk.g_bank[0].u_bank.pre_sum_q;
    sum_pre[1] = u_bnk.g_bank[1].u_bank.pre_sum_q;
    sum_pre[2] = u_bnk.g_bank[2].u_bank.pre_sum_q;
    sum_pre[3] = u_bnk.g_bank[3].u_bank.pre_sum_q;
    cnt_act[0] = u_bnk.g_bank[0].u_bank.u_act.cnt;
    cnt_act[1] = u_bnk.g_bank[1].u_bank.u_act.cnt;
    cnt_act[2] = u_bnk.g_bank[2].u_bank.u_act.cnt;
    cnt_act[3] = u_bnk.g_bank[3].u_bank.u_act.cnt;
    cnt_pre[0] = u_bnk.g_bank[0].u_bank.u_pre.cnt;
    cnt_pre[1] = u_bnk.g_bank[1].u_bank.u_pre.cnt;
    cnt_pre[2] = u_bnk.g_bank[2].u_bank.u_pre.cnt;
    cnt_pre[3] = u_bnk.g_bank[3].u_bank.u_pre.cnt;
    cnt_col[0] = u_bnk.g_bank[0].u_bank.u_col.cnt;
    cnt_col[1] = u_bnk.g_bank[1].u_bank.u_col.cnt;
    cnt_col[2] = u_bnk.g_bank[2].u_bank.u_col.cnt;
    cnt_col[3] = u_bnk.g_bank[3].u_bank.u_col.cnt;
    cnt_mwr[0] = u_bnk.g_bank[0].u_bank.u_mwr.cnt;
    cnt_mwr[1] = u_bnk.g_bank[1].u_bank.u_mwr.cnt;
    cnt_mwr[2] = u_bnk.g_bank[2].u_bank.u_mwr.cnt;
    cnt_mwr[3] = u_bnk.g_bank[3].u_bank.u_mwr.cnt;
    cnt_rd[0]  = u_bnk.g_rank[0].u_rank.g_grp[0].u_rd.cnt;
    cnt_rd[1]  = u_bnk.g_rank[0].u_rank.g_grp[1].u_rd.cnt;
    cnt_rd[2]  = u_bnk.g_rank[0].u_rank.g_grp[2].u_rd.cnt;
    cnt_rd[3]  = u_bnk.g_rank[0].u_rank.g_grp[3].u_rd.cnt;
    cnt_wr[0]  = u_bnk.g_rank[0].u_rank.g_grp[0].u_wr.cnt;
    cnt_wr[1]  = u_bnk.g_rank[0].u_rank.g_grp[1].u_wr.cnt;
    cnt_wr[2]  = u_bnk.g_rank[0].u_rank.g_grp[2].u_wr.cnt;
    cnt_wr[3]  = u_bnk.g_rank[0].u_rank.g_grp[3].u_wr.cnt;
    cnt_rrd[0] = u_bnk.g_rank[0].u_rank.g_grp[0].u_rrd.cnt;
    cnt_rrd[1] = u_bnk.g_rank[0].u_rank.g_grp[1].u_rrd.cnt;
    cnt_rrd[2] = u_bnk.g_rank[0].u_rank.g_grp[2].u_rrd.cnt;
    cnt_rrd[3] = u_bnk.g_rank[0].u_rank.g_grp[3].u_rrd.cnt;
    cnt_faw[0] = u_bnk.g_rank[0].u_rank.g_faw[0].u_faw.cnt;
    cnt_faw[1] = u_bnk.g_rank[0].u_rank.g_faw[1].u_faw.cnt;
    cnt_faw[2] = u_bnk.g_rank[0].u_rank.g_faw[2].u_faw.cnt;
    cnt_faw[3] = u_bnk.g_rank[0].u_rank.g_faw[3].u_faw.cnt;
  end

  // Gaps of the last cycle's set, which the registered timer loads follow
  function automatic [9:0] pf(input integer f);
    pf = fv_tim_q[f*ARD_TIM_W+:10];
  endfunction

  function automatic [9:0] ldv(input [9:0] gap);
    ldv = (gap == 10'd0) ? 10'd0 : gap - 10'd1;
  endfunction

  wire [9:0] p_burst = fv_bl32_q ? 10'd4 : 10'd2;
  wire [9:0] p_wdlat = pf(ARD_T_WDLAT);
  wire [9:0] p_ccdl = (pf(ARD_T_CCDL) > p_burst) ? pf(ARD_T_CCDL) : p_burst;
  wire [9:0] p_ccds = (pf(ARD_T_CCDS) > p_burst) ? pf(ARD_T_CCDS) : p_burst;
  wire [9:0] p_rdpre = p_burst + pf(ARD_T_RTP);
  wire [9:0] p_wrpre = p_wdlat + p_burst + pf(ARD_T_WR);

  integer hb;
  integer hg;
  integer hj;
  always @(*) begin
    if (fv_init_q) assert (fv_age_q == 2'd0);
    if (rst_n && fv_live) begin
      assert (u_bnk.ld_rcd == ldv(pf(ARD_T_RCD)) && u_bnk.ld_rppb == ldv(pf(ARD_T_RPPB)));
      assert (u_bnk.ld_rpab == ldv(pf(ARD_T_RPAB)) && u_bnk.ld_ras == ldv(pf(ARD_T_RAS)));
      assert (u_bnk.ld_rc == ldv(pf(ARD_T_RC)) && u_bnk.ld_rrdl == ldv(pf(ARD_T_RRDL)));
      assert (u_bnk.ld_rrds == ldv(pf(ARD_T_RRDS)) && u_bnk.ld_faw == ldv(pf(ARD_T_FAW)));
      assert (u_bnk.ld_ccdl == ldv(p_ccdl) && u_bnk.ld_ccds == ldv(p_ccds));
      assert (u_bnk.ld_wtrl == ldv(p_wdlat + p_burst + pf(ARD_T_WTRL)));
      assert (u_bnk.ld_wtrs == ldv(p_wdlat + p_burst + pf(ARD_T_WTRS)));
      assert (u_bnk.ld_rtw == ldv(pf(ARD_T_RTW)) && u_bnk.ld_rdpre == ldv(p_rdpre));
      assert (u_bnk.ld_wrpre == ldv(p_wrpre) && u_bnk.ld_ccdmw == ldv(pf(ARD_T_CCDMW)));
      assert (u_bnk.ld_rkrd == ldv(p_burst + pf(ARD_T_RKRD)));
      assert (u_bnk.ld_rkwr == ldv(p_burst + pf(ARD_T_RKWR)));
      assert (u_bnk.ld_rfcab == ldv(pf(ARD_T_RFCAB)) && u_bnk.ld_rfcpb == ldv(pf(ARD_T_RFCPB)));
      assert (u_bnk.ld_pbr == ldv(pf(ARD_T_PBR2PBR)) && u_bnk.ap_rppb == pf(ARD_T_RPPB));
      assert (u_bnk.ld_xp == ldv(pf(ARD_T_XP)) && u_bnk.ld_xsr == ldv(pf(ARD_T_XSR)));
      assert (u_bnk.ld_sr == ldv(pf(ARD_T_SR)));
      assert (u_bnk.ld_rdap == ldv(p_rdpre) + pf(ARD_T_RPPB));
      assert (u_bnk.ld_wrap == ldv(p_wrpre) + pf(ARD_T_RPPB));
      assert (u_bnk.ap_rppb_dec == {1'b0, pf(ARD_T_RPPB)} - 11'd1);
      assert (u_bnk.ld_rdlat == ldv(pf(ARD_T_RDLAT) + p_burst));
      assert (u_bnk.ld_wrdat == ldv(p_wdlat + p_burst));
    end

    // Tie the switch model to the rank's power state
    if (rst_n) begin
      if (bnk_quiet) begin
        assert (&u_bnk.pre_zero && &u_bnk.act_zero && &u_bnk.rfc_zero && &u_bnk.pwr_zero);
        assert (u_bnk.data_zero);
      end
      if (fv_sq_q == SQ_SR) begin
        assert (u_bnk.pdown_q[0] && u_bnk.sref_q[0]);
      end else if (fv_sq_q != SQ_RUN) begin
        assert (!u_bnk.pdown_q[0]);
      end
      if (fv_live && !(fv_changed_q && fv_since_q == 6'd0)) assert (fv_sel_last_q == fv_sel_q);
      if (fv_changed_q) begin
        assert (fv_sq_q == SQ_SR);
        assert ({1'b0, u_fv_sva.s_sre[0]} > {1'b0, fv_since_q});
      end
      if (fv_sq_q == SQ_SRE || fv_sq_q == SQ_SR) assert (!any_open);
      if (fv_sq_q == SQ_SRE || fv_sq_q == SQ_SR) assert (&u_bnk.pre_zero);

      // Self-refresh leaves no history behind
      if (u_fv_sva.sr_q[0]) assert (u_fv_sva.pd_q[0]);
      if (u_fv_sva.sr_q[0]) begin
        assert (u_fv_sva.s_prea[0] == 6'h3f && u_fv_sva.s_refab[0] == 6'h3f);
        assert (u_fv_sva.s_refpb[0] == 6'h3f && u_fv_sva.s_pde[0] == 6'h3f);
        assert (u_fv_sva.s_pdx[0] == 6'h3f && u_fv_sva.s_srx[0] == 6'h3f);
        for (hb = 0; hb < 4; hb = hb + 1) begin
          assert (u_fv_sva.s_act[hb] == 6'h3f && u_fv_sva.s_pre[hb] == 6'h3f);
          assert (u_fv_sva.s_rd[hb] == 6'h3f && u_fv_sva.s_wr[hb] == 6'h3f);
          assert (u_fv_sva.s_mwr[hb] == 6'h3f && u_fv_sva.s_ap[hb] == 6'h3f);
          assert (u_fv_sva.s_pbk[hb] == 6'h3f);
          assert (u_fv_sva.s_rd_grp[hb] == 6'h3f && u_fv_sva.s_wr_grp[hb] == 6'h3f);
          assert (u_fv_sva.s_act_grp[hb] == 6'h3f && u_fv_sva.s_faw[hb] == 6'h3f);
        end
      end
    end
    if (rst_n) begin
      if (any_open) assert (u_fv_sva.s_refab[0] >= u_fv_sva.g_rfcab);
      if (fv_any_open_q) assert (u_fv_sva.s_refab[0] >= u_fv_sva.g_rfcab);
      for (hb = 0; hb < 4; hb = hb + 1) begin
        assert (u_bnk.open_q[hb] == u_fv_sva.open_q[hb]);
        if (!u_bnk.pre_zero[hb]) assert (sum_pre[hb] == {1'b0, cnt_pre[hb]} + u_bnk.ap_rppb_dec);
        if (u_fv_sva.open_q[hb]) assert (u_bnk.open_row_q[hb*18] == u_fv_sva.row_q[hb]);
        if (u_fv_sva.open_q[hb]) assert (u_fv_sva.s_pbk[hb] >= u_fv_sva.g_rfcpb);
        assert (u_fv_sva.ap_need[hb] < 20'd60);
        assert (covers(cnt_act[hb], u_fv_sva.s_act[hb], u_fv_sva.g_rc));
        assert (covers(cnt_act[hb], u_fv_sva.s_pre[hb], u_fv_sva.g_rppb));
        assert (covers(cnt_act[hb], u_fv_sva.s_prea[0], u_fv_sva.g_rpab));
        assert (covers(cnt_act[hb], u_fv_sva.s_refab[0], u_fv_sva.g_rfcab));
        assert (covers(cnt_act[hb], u_fv_sva.s_pbk[hb], u_fv_sva.g_rfcpb));
        assert (covers(cnt_act[hb], u_fv_sva.s_ap[hb], u_fv_sva.ap_need[hb]));
        assert (covers(cnt_pre[hb], u_fv_sva.s_act[hb], u_fv_sva.g_ras));
        assert (covers(cnt_pre[hb], u_fv_sva.s_rd[hb], u_fv_sva.g_rdpre));
        assert (covers(cnt_pre[hb], u_fv_sva.s_wr[hb], u_fv_sva.g_wrpre));
        if (u_fv_sva.s_ap[hb] != 6'h3f)
          assert (covers(cnt_pre[hb], u_fv_sva.s_ap[hb], u_fv_sva.ap_need[hb] - u_fv_sva.g_rppb));
        assert (covers(cnt_col[hb], u_fv_sva.s_act[hb], u_fv_sva.g_rcd));
        assert (covers(cnt_mwr[hb], u_fv_sva.s_mwr[hb], u_fv_sva.g_ccdmw));
      end
      for (hg = 0; hg < 4; hg = hg + 1) begin
        if (fv_org_q != 2'd2 && hg != 0) begin
          assert (u_fv_sva.s_rd_grp[hg] == 6'h3f && u_fv_sva.s_wr_grp[hg] == 6'h3f);
          assert (u_fv_sva.s_act_grp[hg] == 6'h3f);
        end
        for (hj = 0; hj < 4; hj = hj + 1) begin
          assert (covers(cnt_rd[hg], u_fv_sva.s_rd_grp[hj], (hj == hg) ? gap_ccd_l : gap_ccd_s));
          assert (covers(
              cnt_rd[hg], u_fv_sva.s_wr_grp[hj], (hj == hg) ? u_fv_sva.g_wtrl : u_fv_sva.g_wtrs
          ));
          assert (covers(cnt_wr[hg], u_fv_sva.s_rd_grp[hj], u_fv_sva.g_rtw));
          assert (covers(cnt_wr[hg], u_fv_sva.s_wr_grp[hj], (hj == hg) ? gap_ccd_l : gap_ccd_s));
          assert (covers(
              cnt_rrd[hg], u_fv_sva.s_act_grp[hj], (hj == hg) ? u_fv_sva.g_rrdl : u_fv_sva.g_rrds
          ));
          assert (covers(cnt_faw[(faw_ptr-1-hj)&3], u_fv_sva.s_faw[hj], u_fv_sva.g_faw));
        end
        assert (covers(cnt_rrd[hg], u_fv_sva.s_refpb[0], u_fv_sva.g_rrdl));
      end
      assert (covers(u_bnk.g_rank[0].u_rank.u_pbr.cnt, u_fv_sva.s_refpb[0], u_fv_sva.g_pbr));
      assert (u_bnk.pdown_q[0] == u_fv_sva.pd_q[0] && u_bnk.sref_q[0] == u_fv_sva.sr_q[0]);
      assert (covers(u_bnk.g_rank[0].u_rank.u_pwr.cnt, u_fv_sva.s_pde[0], u_fv_sva.g_xp));
      assert (covers(u_bnk.g_rank[0].u_rank.u_pwr.cnt, u_fv_sva.s_pdx[0], u_fv_sva.g_xp));
      if (u_fv_sva.pd_q[0] && u_fv_sva.sr_q[0] && !fv_changed_q)
        assert (covers(u_bnk.g_rank[0].u_rank.u_pwr.cnt, u_fv_sva.s_sre[0], u_fv_sva.g_sr));
      assert (covers(u_bnk.g_rank[0].u_rank.u_pwr.cnt, u_fv_sva.s_srx[0], u_fv_sva.g_xsr));
      if (u_fv_sva.pd_q[0] && u_fv_sva.sr_q[0]) assert (!any_open);
    end
  end

  // Reach the binding cases
  always @(*) begin
    if (rst_n) begin
      c_faw_binds :
      cover ((u_fv_sva.is_act[0] || u_fv_sva.is_act[1]) && u_fv_sva.s_faw[3] == u_fv_sva.g_faw[5:0] &&
             u_fv_sva.g_faw > 20'd4);
      c_rd_after_wr : cover (u_fv_sva.is_rd[0] && u_fv_sva.s_wr_grp[0] == u_fv_sva.g_wtrl[5:0]);
      c_ap_then_act :
      cover (u_fv_sva.is_act[0] && u_fv_sva.s_ap[fv_row_bank] ==
                             u_fv_sva.ap_need[fv_row_bank][5:0] && u_fv_sva.ap_need[fv_row_bank] > u_fv_sva.g_rppb + u_fv_sva.g_rdpre);
      c_refpb : cover (u_fv_sva.is_refpb[0] && fv_org_q == 2'd1);
      c_act_after_srx : cover (u_fv_sva.is_act[0] && u_fv_sva.s_srx[0] == u_fv_sva.g_xsr[5:0]);
      c_pdx_after_pde : cover (u_fv_sva.is_exit[0] && u_fv_sva.s_pde[0] == u_fv_sva.g_xp[5:0]);
      c_act_new_set :
      cover (u_fv_sva.is_act[0] && fv_sel_q && u_fv_sva.s_srx[0] == u_fv_sva.g_xsr[5:0] &&
             u_fv_sva.g_xsr != {17'd0, fv_set_a_q[ARD_T_XSR*FIELD_W+:FIELD_W]});
      c_srx_new_sr :
      cover (fv_seq_valid && fv_seq_code == ARD_CMD_SRX && fv_changed_q &&
             fv_since_q == u_fv_sva.g_sr[5:0] && u_fv_sva.g_sr > 20'd2);
    end
  end

endmodule
