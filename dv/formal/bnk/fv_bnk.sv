// Timer safety proof harness: one rank, four banks

module fv_bnk (
    clk,
    fv_seq_own,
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
  input fv_seq_own;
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

  // One small timing set in which every rule can bind
  `include "fv_timing.vh"
  wire [ARD_TIM_BUS_W-1:0] fv_tim = {{(ARD_TIM_BUS_W - 30 * ARD_TIM_W) {1'b0}}, FV_TIMING_SET};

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

  ard_bnk u_bnk (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(fv_tim),
      .csr_bank_org(fv_org_q),
      .csr_bl32(fv_bl32_q),
      .csr_ref_per_bank(fv_per_bank_q),
      .seq_own(fv_seq_own),
      .seq_cmd_valid(1'b0),
      .seq_cmd_code(4'd0),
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
      .bnk_quiet(),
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

  // Timing rules at the slot outputs
  ard_bnk_fv_sva #(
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
      .bnk_slot_ap(bnk_slot_ap)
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
  always @(*) begin
    cnt_act[0] = u_bnk.g_bank[0].u_act.cnt;
    cnt_act[1] = u_bnk.g_bank[1].u_act.cnt;
    cnt_act[2] = u_bnk.g_bank[2].u_act.cnt;
    cnt_act[3] = u_bnk.g_bank[3].u_act.cnt;
    cnt_pre[0] = u_bnk.g_bank[0].u_pre.cnt;
    cnt_pre[1] = u_bnk.g_bank[1].u_pre.cnt;
    cnt_pre[2] = u_bnk.g_bank[2].u_pre.cnt;
    cnt_pre[3] = u_bnk.g_bank[3].u_pre.cnt;
    cnt_col[0] = u_bnk.g_bank[0].u_col.cnt;
    cnt_col[1] = u_bnk.g_bank[1].u_col.cnt;
    cnt_col[2] = u_bnk.g_bank[2].u_col.cnt;
    cnt_col[3] = u_bnk.g_bank[3].u_col.cnt;
    cnt_mwr[0] = u_bnk.g_bank[0].u_mwr.cnt;
    cnt_mwr[1] = u_bnk.g_bank[1].u_mwr.cnt;
    cnt_mwr[2] = u_bnk.g_bank[2].u_mwr.cnt;
    cnt_mwr[3] = u_bnk.g_bank[3].u_mwr.cnt;
    cnt_rd[0]  = u_bnk.g_rank[0].g_grp[0].u_rd.cnt;
    cnt_rd[1]  = u_bnk.g_rank[0].g_grp[1].u_rd.cnt;
    cnt_rd[2]  = u_bnk.g_rank[0].g_grp[2].u_rd.cnt;
    cnt_rd[3]  = u_bnk.g_rank[0].g_grp[3].u_rd.cnt;
    cnt_wr[0]  = u_bnk.g_rank[0].g_grp[0].u_wr.cnt;
    cnt_wr[1]  = u_bnk.g_rank[0].g_grp[1].u_wr.cnt;
    cnt_wr[2]  = u_bnk.g_rank[0].g_grp[2].u_wr.cnt;
    cnt_wr[3]  = u_bnk.g_rank[0].g_grp[3].u_wr.cnt;
    cnt_rrd[0] = u_bnk.g_rank[0].g_grp[0].u_rrd.cnt;
    cnt_rrd[1] = u_bnk.g_rank[0].g_grp[1].u_rrd.cnt;
    cnt_rrd[2] = u_bnk.g_rank[0].g_grp[2].u_rrd.cnt;
    cnt_rrd[3] = u_bnk.g_rank[0].g_grp[3].u_rrd.cnt;
    cnt_faw[0] = u_bnk.g_rank[0].g_faw[0].u_faw.cnt;
    cnt_faw[1] = u_bnk.g_rank[0].g_faw[1].u_faw.cnt;
    cnt_faw[2] = u_bnk.g_rank[0].g_faw[2].u_faw.cnt;
    cnt_faw[3] = u_bnk.g_rank[0].g_faw[3].u_faw.cnt;
  end

  integer hb;
  integer hg;
  integer hj;
  always @(*) begin
    if (fv_init_q) assert (fv_age_q == 2'd0);
    if (rst_n && fv_live) begin
      assert (u_bnk.ld_rcd == u_fv_sva.g_rcd - 1 && u_bnk.ld_rppb == u_fv_sva.g_rppb - 1);
      assert (u_bnk.ld_rpab == u_fv_sva.g_rpab - 1 && u_bnk.ld_ras == u_fv_sva.g_ras - 1);
      assert (u_bnk.ld_rc == u_fv_sva.g_rc - 1 && u_bnk.ld_rrdl == u_fv_sva.g_rrdl - 1);
      assert (u_bnk.ld_rrds == u_fv_sva.g_rrds - 1 && u_bnk.ld_faw == u_fv_sva.g_faw - 1);
      assert (u_bnk.ld_ccdl == u_fv_sva.g_ccdl - 1 && u_bnk.ld_ccds == u_fv_sva.g_ccds - 1);
      assert (u_bnk.ld_wtrl == u_fv_sva.g_wtrl - 1 && u_bnk.ld_wtrs == u_fv_sva.g_wtrs - 1);
      assert (u_bnk.ld_rtw == u_fv_sva.g_rtw - 1 && u_bnk.ld_rdpre == u_fv_sva.g_rdpre - 1);
      assert (u_bnk.ld_wrpre == u_fv_sva.g_wrpre - 1 && u_bnk.ld_ccdmw == u_fv_sva.g_ccdmw - 1);
      assert (u_bnk.ld_rfcab == u_fv_sva.g_rfcab - 1 && u_bnk.ld_rfcpb == u_fv_sva.g_rfcpb - 1);
      assert (u_bnk.ld_pbr == u_fv_sva.g_pbr - 1 && u_bnk.ap_rppb == u_fv_sva.g_rppb);
      assert (u_bnk.ld_xp == u_fv_sva.g_xp - 1 && u_bnk.ld_xsr == u_fv_sva.g_xsr - 1);
      assert (u_bnk.ld_sr == u_fv_sva.g_sr - 1);
    end
    if (rst_n) begin
      if (any_open) assert (u_fv_sva.s_refab[0] >= u_fv_sva.g_rfcab);
      if (fv_any_open_q) assert (u_fv_sva.s_refab[0] >= u_fv_sva.g_rfcab);
      for (hb = 0; hb < 4; hb = hb + 1) begin
        assert (u_bnk.open_q[hb] == u_fv_sva.open_q[hb]);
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
      assert (covers(u_bnk.g_rank[0].u_pbr.cnt, u_fv_sva.s_refpb[0], u_fv_sva.g_pbr));
      assert (u_bnk.pdown_q[0] == u_fv_sva.pd_q[0] && u_bnk.sref_q[0] == u_fv_sva.sr_q[0]);
      assert (covers(u_bnk.g_rank[0].u_pwr.cnt, u_fv_sva.s_pde[0], u_fv_sva.g_xp));
      assert (covers(u_bnk.g_rank[0].u_pwr.cnt, u_fv_sva.s_pdx[0], u_fv_sva.g_xp));
      assert (covers(u_bnk.g_rank[0].u_pwr.cnt, u_fv_sva.s_sre[0], u_fv_sva.g_sr));
      assert (covers(u_bnk.g_rank[0].u_pwr.cnt, u_fv_sva.s_srx[0], u_fv_sva.g_xsr));
      if (u_fv_sva.pd_q[0] && u_fv_sva.sr_q[0]) assert (!any_open);
    end
  end

  // Reach the binding cases
  always @(*) begin
    if (rst_n) begin
      c_faw_binds :
      cover ((u_fv_sva.is_act[0] || u_fv_sva.is_act[1]) && u_fv_sva.s_faw[3] == fv_tim[ARD_T_FAW*ARD_TIM_W+:6]);
      c_rd_after_wr : cover (u_fv_sva.is_rd[0] && u_fv_sva.s_wr_grp[0] == u_fv_sva.g_wtrl[5:0]);
      c_ap_then_act :
      cover (u_fv_sva.is_act[0] && u_fv_sva.s_ap[fv_row_bank] ==
                             u_fv_sva.ap_need[fv_row_bank][5:0] && u_fv_sva.ap_need[fv_row_bank] > u_fv_sva.g_rppb + u_fv_sva.g_rdpre);
      c_refpb : cover (u_fv_sva.is_refpb[0] && fv_org_q == 2'd1);
      c_act_after_srx : cover (u_fv_sva.is_act[0] && u_fv_sva.s_srx[0] == u_fv_sva.g_xsr[5:0]);
      c_pdx_after_pde : cover (u_fv_sva.is_exit[0] && u_fv_sva.s_pde[0] == u_fv_sva.g_xp[5:0]);
    end
  end

endmodule
