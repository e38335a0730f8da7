// Real-time read bound checker

module ard_sch_due_sva #(
    parameter int RQ_N  = 64,
    parameter int WQ_N  = 32,
    parameter int CHK   = RQ_N,
    parameter int SEEN  = 3,
    parameter int CNT_W = 12,
    parameter int REF_RULE = 1,
    parameter int REF_PICK = 4,
    parameter int DUE_PICK = 6,
    parameter int OLDER_K = RQ_N - 1,
    parameter int CHAIN_N = WQ_N - 1
) (
    clk,
    rst_n,
    csr_tim_act,
    csr_bl32,
    csr_ref_per_bank,
    csr_two_ranks,
    csr_bank_org,
    txq_rq_valid,
    txq_rq_ready,
    txq_rq_rank,
    txq_rq_bank,
    qos_rq_due,
    txq_wq_valid,
    txq_wq_ready,
    txq_wq_rank,
    txq_wq_lock,
    txq_wq_blocks_rd,
    txq_wq_src,
    txq_wq_class,
    ref_req,
    bnk_ev_valid,
    bnk_ev_rank,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    sch_row_valid,
    sch_row_code,
    sch_row_bank,
    sch_row_urgent
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [ARD_TIM_BUS_W-1:0] csr_tim_act;
  input csr_bl32;
  input csr_ref_per_bank;
  input csr_two_ranks;
  input [1:0] csr_bank_org;
  input [RQ_N-1:0] txq_rq_valid;
  input [RQ_N-1:0] txq_rq_ready;
  input [RQ_N-1:0] txq_rq_rank;
  input [RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  input [RQ_N-1:0] qos_rq_due;
  input [WQ_N-1:0] txq_wq_valid;
  input [WQ_N-1:0] txq_wq_ready;
  input [WQ_N-1:0] txq_wq_rank;
  input [WQ_N-1:0] txq_wq_lock;
  input [WQ_N-1:0] txq_wq_blocks_rd;
  input [WQ_N*ARD_WSRC_W-1:0] txq_wq_src;
  input [WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  input [ARD_NRANK-1:0] ref_req;
  input [1:0] bnk_ev_valid;
  input [1:0] bnk_ev_rank;
  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [ARD_RQ_W-1:0] bnk_col_issue_idx;
  input [ARD_NRANK-1:0] sch_row_valid;
  input [ARD_NRANK*ARD_CMD_W-1:0] sch_row_code;
  input [ARD_NRANK*ARD_BANK_W-1:0] sch_row_bank;
  input [ARD_NRANK-1:0] sch_row_urgent;

  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [CNT_W-1:0] EXTRA_MAX = {1'b0, {(CNT_W - 1) {1'b1}}};

  // Take the fields of the bound from the programmed set
  wire [CNT_W-1:0] t_rcd = csr_tim_act[ARD_T_RCD*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rppb = csr_tim_act[ARD_T_RPPB*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_ras = csr_tim_act[ARD_T_RAS*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_faw = csr_tim_act[ARD_T_FAW*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_ccdl = csr_tim_act[ARD_T_CCDL*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_wtrl = csr_tim_act[ARD_T_WTRL*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_wr = csr_tim_act[ARD_T_WR*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rkrd = csr_tim_act[ARD_T_RKRD*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rfcab = csr_tim_act[ARD_T_RFCAB*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rfcpb = csr_tim_act[ARD_T_RFCPB*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_wdlat = csr_tim_act[ARD_T_WDLAT*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rtw = csr_tim_act[ARD_T_RTW*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_ccdmw = csr_tim_act[ARD_T_CCDMW*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rpab = csr_tim_act[ARD_T_RPAB*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rc = csr_tim_act[ARD_T_RC*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rtp = csr_tim_act[ARD_T_RTP*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_pbr2pbr = csr_tim_act[ARD_T_PBR2PBR*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_xp = csr_tim_act[ARD_T_XP*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_xsr = csr_tim_act[ARD_T_XSR*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_mrw = csr_tim_act[ARD_T_MRW*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_mrd = csr_tim_act[ARD_T_MRD*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rrdl = csr_tim_act[ARD_T_RRDL*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_sr = csr_tim_act[ARD_T_SR*ARD_TIM_W+:CNT_W];
  wire [CNT_W-1:0] t_rkwr = csr_tim_act[ARD_T_RKWR*ARD_TIM_W+:CNT_W];

  wire [CNT_W-1:0] burst = csr_bl32 ? 12'd4 : 12'd2;
  wire [CNT_W-1:0] col_slot = (burst > t_ccdl) ? burst : t_ccdl;
  wire [CNT_W-1:0] refresh = csr_ref_per_bank ? t_rfcpb : t_rfcab;
  wire [CNT_W-1:0] pre_act = t_wdlat + burst + t_wr + t_rppb + t_faw + t_rcd;
  wire [CNT_W-1:0] turn = t_wdlat + burst + t_wtrl;
  wire [CNT_W-1:0] rank_switch = csr_two_ranks ? burst + t_rkrd : 12'd0;
  wire [CNT_W-1:0] base = 12'd4 + col_slot + col_slot + refresh + pre_act + turn + rank_switch;
  wire [CNT_W-1:0] per_other = t_ras + t_rppb;

  // Blocking write with the older reads of its line and, with ECC off, a same-line write chain. A
  // harness whose writes never wait for a read or form a chain sets OLDER_K and CHAIN_N to zero.
  localparam int OLDER_STEPS = (OLDER_K > 1) ? OLDER_K - 1 : 0;
  localparam int CHAIN_STEPS = CHAIN_N;
  wire [CNT_W-1:0] mask_slot = (burst > t_ccdmw) ? burst : t_ccdmw;
  wire [CNT_W-1:0] older_reads = (OLDER_K > 0) ?
      12'd1 + OLDER_STEPS[CNT_W-1:0] * col_slot + t_rtw : 12'd0;
  wire [CNT_W-1:0] write_chain = CHAIN_STEPS[CNT_W-1:0] * (12'd1 + mask_slot);
  wire [CNT_W-1:0] blocking = turn + older_reads + write_chain;

  // ECC write-backs of real-time lookups pass the write bar: both buffers' WRs with the turnarounds
  // and their precharge-activates, for a read that meets one during its wait
  wire [CNT_W-1:0] rt_wb_term = t_rtw + mask_slot + mask_slot + turn + pre_act + pre_act;
  reg rt_wb_any;
  integer wb;
  always @(*) begin
    rt_wb_any = 1'b0;
    for (wb = 0; wb < WQ_N; wb = wb + 1)
      if (txq_wq_valid[wb] && txq_wq_src[wb*ARD_WSRC_W+:ARD_WSRC_W] == ARD_WSRC_ECCWB &&
          txq_wq_class[wb*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_RT)
        rt_wb_any = 1'b1;
  end

  // Mark the read whose RD is reported this cycle
  reg [RQ_N-1:0] issue_rd;
  always @(*) begin
    issue_rd = {RQ_N{1'b0}};
    if (bnk_col_issue_valid && !bnk_col_issue_wr) issue_rd[bnk_col_issue_idx] = 1'b1;
  end

  // Follow each due read from the cycle it becomes due to its RD, and ignore it after the RD until it
  // leaves. Start again when it falls due again, because a change of its port's class or deadline can
  // take the due flag away while it waits, and a forwarded read can leave and its entry be refilled
  // with no idle cycle between.
  reg [RQ_N-1:0] wait_q;
  reg [RQ_N-1:0] done_q;
  wire [RQ_N-1:0] start = txq_rq_valid & qos_rq_due & ~wait_q & ~done_q;
  wire [RQ_N-1:0] waiting = wait_q | start;
  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= {RQ_N{1'b0}};
      done_q <= {RQ_N{1'b0}};
    end else begin
      for (j = 0; j < RQ_N; j = j + 1) begin
        if (!txq_rq_valid[j] || !qos_rq_due[j]) begin
          wait_q[j] <= 1'b0;
          done_q[j] <= 1'b0;
        end else if (issue_rd[j]) begin
          wait_q[j] <= 1'b0;
          done_q[j] <= 1'b1;
        end else begin
          wait_q[j] <= waiting[j];
        end
      end
    end
  end

  // Count the other due reads that start before or during each wait
  reg [CNT_W-1:0] start_cnt;
  reg [CNT_W-1:0] wait_cnt_all;
  always @(*) begin
    start_cnt = {CNT_W{1'b0}};
    wait_cnt_all = {CNT_W{1'b0}};
    for (j = 0; j < RQ_N; j = j + 1) begin
      start_cnt = start_cnt + {{(CNT_W - 1) {1'b0}}, start[j]};
      wait_cnt_all = wait_cnt_all + {{(CNT_W - 1) {1'b0}}, waiting[j]};
    end
  end

  // Stop the count while a read waits for a write that the queue holds back. The bound covers
  // the blocking write from the cycle it can issue, not the arrival of its data.
  wire blocker_held = !(|(txq_wq_valid & txq_wq_ready & ~txq_wq_lock & txq_wq_blocks_rd));

  // Add a term per other due read and one for a blocking write
  reg [CNT_W-1:0] age_q[0:CHK-1];
  reg [CNT_W-1:0] extra_q[0:CHK-1];
  reg [CHK-1:0] blocked_q;
  reg [CHK-1:0] rt_wb_q;
  reg [CNT_W-1:0] others;
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= {CHK{1'b0}};
      rt_wb_q <= {CHK{1'b0}};
      for (e = 0; e < CHK; e = e + 1) begin
        age_q[e]   <= {CNT_W{1'b0}};
        extra_q[e] <= {CNT_W{1'b0}};
      end
    end else begin
      for (e = 0; e < CHK; e = e + 1) begin
        others = start[e] ? wait_cnt_all - 1'b1 : start_cnt;
        if (start[e]) begin
          age_q[e]   <= 12'd1;
          extra_q[e] <= (others < 12'd32) ? others * per_other : EXTRA_MAX;
          blocked_q[e] <= |txq_wq_blocks_rd;
          rt_wb_q[e] <= rt_wb_any;
        end else if (wait_q[e]) begin
          if (age_q[e] != CNT_MAX && (txq_rq_ready[e] || !blocker_held))
            age_q[e] <= age_q[e] + 1'b1;
          if (others < 12'd32 && extra_q[e] + others * per_other < EXTRA_MAX)
            extra_q[e] <= extra_q[e] + others * per_other;
          else extra_q[e] <= EXTRA_MAX;
          if (|txq_wq_blocks_rd) blocked_q[e] <= 1'b1;
          if (rt_wb_any) rt_wb_q[e] <= 1'b1;
        end
      end
    end
  end

  // Flag a read that is still waiting past its bound
  reg late;
  reg [ARD_RQ_W-1:0] late_idx;
  reg [CNT_W:0] late_bound;
  reg [CNT_W:0] bound;
  always @(*) begin
    late = 1'b0;
    late_idx = {ARD_RQ_W{1'b0}};
    late_bound = {1'b0, base};
    for (e = CHK - 1; e >= 0; e = e - 1) begin
      bound = {1'b0, base} + {1'b0, extra_q[e]} + {1'b0, blocked_q[e] ? blocking : 12'd0} +
          {1'b0, rt_wb_q[e] ? rt_wb_term : 12'd0};
      if (wait_q[e] && {1'b0, age_q[e]} > bound) begin
        late = 1'b1;
        late_idx = e[ARD_RQ_W-1:0];
        late_bound = bound;
      end
    end
  end

  a_due_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !late)
  else
    $error(
        "due read %0d still waits after its bound of %0d cycles (base %0d, ready %0d, rank %0d, bank %0d)",
        late_idx,
        late_bound,
        base,
        txq_rq_ready[late_idx],
        txq_rq_rank[late_idx],
        txq_rq_bank[late_idx*ARD_BANK_W+:ARD_BANK_W]
    );

  // Flag a refresh that is not urgent yet goes ahead of a read due for SEEN cycles in its banks.
  // Count an entry only while it is still valid, due and not reported issued, because an entry freed
  // on its issue report can take a new read at once, which must not inherit its predecessor's wait.
  reg early_ref;
  reg [ARD_CMD_W-1:0] code;
  reg [ARD_BANK_W-1:0] ref_bank;
  reg [ARD_BANK_W-1:0] read_bank;
  reg hit_bank;
  integer s;
  always @(*) begin
    early_ref = 1'b0;
    for (s = 0; s < ARD_NRANK; s = s + 1) begin
      code = sch_row_code[s*ARD_CMD_W+:ARD_CMD_W];
      ref_bank = sch_row_bank[s*ARD_BANK_W+:ARD_BANK_W];
      for (e = 0; e < CHK; e = e + 1) begin
        read_bank = txq_rq_bank[e*ARD_BANK_W+:ARD_BANK_W];
        hit_bank = (code == ARD_CMD_REFAB) || (read_bank == ref_bank) ||
            (csr_bank_org != ARD_ORG_8B && (read_bank ^ 4'd8) == ref_bank);
        if (sch_row_valid[s] && !sch_row_urgent[s] && (code == ARD_CMD_REFAB ||
            code == ARD_CMD_REFPB) && wait_q[e] && age_q[e] >= SEEN && txq_rq_valid[e] &&
            qos_rq_due[e] && !issue_rd[e] && txq_rq_rank[e] == s[0] && hit_bank)
          early_ref = 1'b1;
      end
    end
  end

  a_refresh_urgent_only :
  assert property (@(posedge clk) disable iff (!rst_n) REF_RULE == 0 || !early_ref)
  else $error("refresh that is not urgent chosen ahead of a due read");

  // Take the longest timer that one command can start before the next command of its rank may follow:
  // a write or a read with auto-precharge and its precharge, a row cycle, a turnaround, a refresh, a
  // power state or a mode-register command
  function [CNT_W-1:0] longer;
    input [CNT_W-1:0] first;
    input [CNT_W-1:0] second;
    begin
      longer = (first > second) ? first : second;
    end
  endfunction

  wire [CNT_W-1:0] settle_col = longer(longer(t_wdlat + burst + t_wr + t_rppb, t_rtp + burst + t_rppb),
      longer(longer(turn, t_rtw), longer(col_slot, mask_slot)));
  wire [CNT_W-1:0] settle_row = longer(longer(t_ras + t_rppb, t_rc), longer(longer(t_rcd, t_faw),
      longer(t_rrdl, t_rpab)));
  wire [CNT_W-1:0] settle_ref = longer(longer(t_rfcab, t_rfcpb), longer(t_pbr2pbr, burst + longer(t_rkrd, t_rkwr)));
  wire [CNT_W-1:0] settle_pwr = longer(longer(t_xp, t_xsr), longer(t_sr, longer(t_mrw, t_mrd)));
  wire [CNT_W-1:0] settle = longer(longer(settle_col, settle_row), longer(settle_ref, settle_pwr));

  // Mark the ranks that hold a queued read or write
  reg [ARD_NRANK-1:0] rank_busy;
  always @(*) begin
    rank_busy = {ARD_NRANK{1'b0}};
    for (j = 0; j < RQ_N; j = j + 1) if (txq_rq_valid[j]) rank_busy[txq_rq_rank[j]] = 1'b1;
    for (j = 0; j < WQ_N; j = j + 1) if (txq_wq_valid[j]) rank_busy[txq_wq_rank[j]] = 1'b1;
  end

  // Count per rank the cycles since its last command, and the cycles that a refresh request of an
  // idle rank has gone without a refresh or precharge offer. The quiet count starts saturated,
  // because reset leaves every bank timer expired.
  reg [CNT_W-1:0] quiet_q[0:ARD_NRANK-1];
  reg [CNT_W-1:0] ref_wait_q[0:ARD_NRANK-1];
  reg [ARD_NRANK-1:0] ref_offer;
  reg [ARD_NRANK-1:0] ref_idle_late;
  reg [ARD_CMD_W-1:0] offer_code;
  integer r;
  always @(*) begin
    for (r = 0; r < ARD_NRANK; r = r + 1) begin
      offer_code = sch_row_code[r*ARD_CMD_W+:ARD_CMD_W];
      ref_offer[r] = sch_row_valid[r] && (offer_code == ARD_CMD_REFAB ||
          offer_code == ARD_CMD_REFPB || offer_code == ARD_CMD_PREA || offer_code == ARD_CMD_PRE);
      ref_idle_late[r] = ref_req[r] && !rank_busy[r] && !ref_offer[r] &&
          ref_wait_q[r] >= REF_PICK && quiet_q[r] > settle + 12'd2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (r = 0; r < ARD_NRANK; r = r + 1) begin
        quiet_q[r] <= CNT_MAX;
        ref_wait_q[r] <= {CNT_W{1'b0}};
      end
    end else begin
      for (r = 0; r < ARD_NRANK; r = r + 1) begin
        if ((bnk_ev_valid[0] && bnk_ev_rank[0] == r[0]) || (bnk_ev_valid[1] && bnk_ev_rank[1] == r[0]))
          quiet_q[r] <= {CNT_W{1'b0}};
        else if (quiet_q[r] != CNT_MAX) quiet_q[r] <= quiet_q[r] + 1'b1;
        if (ref_req[r] && !rank_busy[r] && !ref_offer[r]) begin
          if (ref_wait_q[r] != CNT_MAX) ref_wait_q[r] <= ref_wait_q[r] + 1'b1;
        end else begin
          ref_wait_q[r] <= {CNT_W{1'b0}};
        end
      end
    end
  end

  a_refresh_idle_served :
  assert property (@(posedge clk) disable iff (!rst_n) REF_RULE == 0 || !(|ref_idle_late))
  else $error("refresh requested on an idle, settled rank not offered within %0d cycles", REF_PICK);

  // Count the cycles that a ready due read has waited with no command issued and no refresh
  // requested. With every timer expired, its PRE, ACT or RD must issue within DUE_PICK cycles.
  reg [CNT_W-1:0] quiet_all_q;
  reg [CNT_W-1:0] due_idle_q;
  wire due_ready_any = |(txq_rq_valid & txq_rq_ready & qos_rq_due);
  wire due_idle = due_ready_any && !(|ref_req) && !(|bnk_ev_valid);
  wire due_idle_late = due_idle && due_idle_q >= DUE_PICK && quiet_all_q > settle + 12'd2;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_all_q <= CNT_MAX;
      due_idle_q  <= {CNT_W{1'b0}};
    end else begin
      if (|bnk_ev_valid) quiet_all_q <= {CNT_W{1'b0}};
      else if (quiet_all_q != CNT_MAX) quiet_all_q <= quiet_all_q + 1'b1;
      if (due_idle) begin
        if (due_idle_q != CNT_MAX) due_idle_q <= due_idle_q + 1'b1;
      end else begin
        due_idle_q <= {CNT_W{1'b0}};
      end
    end
  end

  a_due_read_served :
  assert property (@(posedge clk) disable iff (!rst_n) REF_RULE == 0 || !due_idle_late)
  else $error("ready due read on a settled controller without a command for %0d cycles", DUE_PICK);

endmodule
