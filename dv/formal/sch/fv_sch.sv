// Deadline progress proof harness: scheduler and bank unit, one rank, four banks

module fv_sch #(
    parameter int LIMIT = 16,
    parameter int QN = 2,
    parameter int DUE_N = 1,
    parameter int REF_ON = 0,
    parameter int TICK_MIN = 64,
    parameter int REF_RULE = 1,
    parameter int SHORT_SET = 0,
    parameter int DEP_ON = 0,
    parameter int LONG_WAIT = 16,
    parameter int BL32_ON = 1
) (
    clk,
    fv_policy,
    fv_timer,
    fv_wr_hi,
    fv_wr_lo,
    fv_org,
    fv_bl32,
    fv_rd_ins,
    fv_rd_ins_idx,
    fv_rd_ins_bank,
    fv_rd_ins_row,
    fv_rd_ins_dep,
    fv_rd_ins_dep_idx,
    fv_wr_ins,
    fv_wr_ins_idx,
    fv_wr_ins_bank,
    fv_wr_ins_row,
    fv_wr_ins_full,
    fv_wr_ins_war,
    fv_wr_ins_war_idx,
    fv_rd_ins_class,
    fv_wr_ins_ll,
    fv_rd_aged_set,
    fv_wr_aged_set,
    fv_due_set,
    fv_ref_pb,
    fv_ref_limit,
    fv_ref_credit,
    fv_ref_tick,
    fv_ref_early
);

  `include "ard_defs.vh"

  input clk;
  input [1:0] fv_policy;
  input [3:0] fv_timer;
  input [2:0] fv_wr_hi;
  input [2:0] fv_wr_lo;
  input [1:0] fv_org;
  input fv_bl32;
  input fv_rd_ins;
  input [1:0] fv_rd_ins_idx;
  input [1:0] fv_rd_ins_bank;
  input fv_rd_ins_row;
  input fv_rd_ins_dep;
  input [1:0] fv_rd_ins_dep_idx;
  input fv_wr_ins;
  input [1:0] fv_wr_ins_idx;
  input [1:0] fv_wr_ins_bank;
  input fv_wr_ins_row;
  input fv_wr_ins_full;
  input fv_wr_ins_war;
  input [1:0] fv_wr_ins_war_idx;
  input [1:0] fv_rd_ins_class;
  input fv_wr_ins_ll;
  input [QN-1:0] fv_rd_aged_set;
  input [QN-1:0] fv_wr_aged_set;
  input [QN-1:0] fv_due_set;
  input fv_ref_pb;
  input [1:0] fv_ref_limit;
  input [3:0] fv_ref_credit;
  input fv_ref_tick;
  input fv_ref_early;

  // Hold reset for the first cycle only
  reg fv_init_q = 1'b1;
  reg [1:0] fv_age_q = 2'd0;
  always @(posedge clk) begin
    fv_init_q <= 1'b0;
    if (fv_age_q != 2'd3) fv_age_q <= fv_age_q + 2'd1;
  end
  wire rst_n = !fv_init_q;
  wire fv_live = (fv_age_q >= 2'd2);

  // Static settings
  reg [1:0] policy_q;
  reg [3:0] timer_q;
  reg [2:0] wr_hi_q;
  reg [2:0] wr_lo_q;
  reg [1:0] org_q;
  reg bl32_q;
  reg ref_pb_q;
  reg [1:0] ref_limit_q;
  always @(posedge clk) begin
    ref_pb_q <= ref_pb_q;
    ref_limit_q <= ref_limit_q;
    policy_q <= policy_q;
    timer_q <= timer_q;
    wr_hi_q <= wr_hi_q;
    wr_lo_q <= wr_lo_q;
    org_q <= org_q;
    bl32_q <= bl32_q;
  end
  always @(*) begin
    assume (policy_q != 2'd3);
    assume (ref_limit_q <= 2'd2);
    assume (org_q != 2'd3);
    assume (wr_lo_q < wr_hi_q);
    assume (BL32_ON != 0 || !bl32_q);
  end

  // One small timing set in which every rule can bind
  `include "fv_timing.vh"

  // Short set of the real-time jobs, with timers of 1 to 3 cycles so that the bound fits the depth
  localparam [ARD_TIM_W-1:0] RT_RCD = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RPPB = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RPAB = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_RAS = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RC = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_RRDL = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RRDS = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_FAW = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_CCDL = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_CCDS = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_WTRL = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_WTRS = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RTW = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_WR = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RTP = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_CCDMW = 16'd3;
  localparam [ARD_TIM_W-1:0] RT_RKRD = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RKWR = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RFCAB = 16'd3;
  localparam [ARD_TIM_W-1:0] RT_RFCPB = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_PBR2PBR = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_REFI = 16'd3;
  localparam [ARD_TIM_W-1:0] RT_REFIPB = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_XP = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_XSR = 16'd3;
  localparam [ARD_TIM_W-1:0] RT_SR = 16'd2;
  localparam [ARD_TIM_W-1:0] RT_MRW = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_MRD = 16'd1;
  localparam [ARD_TIM_W-1:0] RT_RDLAT = 16'd3;
  localparam [ARD_TIM_W-1:0] RT_WDLAT = 16'd1;
  localparam [30*ARD_TIM_W-1:0] RT_TIMING_SET = {
    RT_WDLAT,
    RT_RDLAT,
    RT_MRD,
    RT_MRW,
    RT_SR,
    RT_XSR,
    RT_XP,
    RT_REFIPB,
    RT_REFI,
    RT_PBR2PBR,
    RT_RFCPB,
    RT_RFCAB,
    RT_RKWR,
    RT_RKRD,
    RT_CCDMW,
    RT_RTP,
    RT_WR,
    RT_RTW,
    RT_WTRS,
    RT_WTRL,
    RT_CCDS,
    RT_CCDL,
    RT_FAW,
    RT_RRDS,
    RT_RRDL,
    RT_RC,
    RT_RAS,
    RT_RPAB,
    RT_RPPB,
    RT_RCD
  };
  wire [ARD_TIM_BUS_W-1:0] fv_tim = {
    {(ARD_TIM_BUS_W - 30 * ARD_TIM_W) {1'b0}}, (SHORT_SET != 0) ? RT_TIMING_SET : FV_TIMING_SET
  };

  // Bound of one due read in the short set, term by term as the design document derives it, from
  // the cycle the read falls due to its RD. Front end, deadline, read latency and return path fall
  // outside that span, and one rank has no rank switch.
  localparam int BOUND_PICK = 4;
  localparam int BOUND_COLUMNS_BL16 = 2 * ((RT_CCDL > 2) ? RT_CCDL : 2);
  localparam int BOUND_COLUMNS_BL32 = 2 * ((RT_CCDL > 4) ? RT_CCDL : 4);
  localparam int BOUND_PRE_ACT_BL16 = RT_WDLAT + 2 + RT_WR + RT_RPPB + RT_FAW + RT_RCD;
  localparam int BOUND_PRE_ACT_BL32 = RT_WDLAT + 4 + RT_WR + RT_RPPB + RT_FAW + RT_RCD;
  localparam int BOUND_TURN_BL16 = RT_WDLAT + 2 + RT_WTRL;
  localparam int BOUND_TURN_BL32 = RT_WDLAT + 4 + RT_WTRL;
  localparam int BOUND_OTHER = RT_RAS + RT_RPPB;

  // Worst case in the harness: all-bank refresh, a blocking write and DUE_N - 1 other due reads
  localparam int BOUND_MAX = (BL32_ON != 0) ?
      BOUND_PICK + BOUND_COLUMNS_BL32 + RT_RFCAB + BOUND_PRE_ACT_BL32 + 2 * BOUND_TURN_BL32 +
      (DUE_N - 1) * BOUND_OTHER :
      BOUND_PICK + BOUND_COLUMNS_BL16 + RT_RFCAB + BOUND_PRE_ACT_BL16 + 2 * BOUND_TURN_BL16 +
      (DUE_N - 1) * BOUND_OTHER;

  // Space refresh ticks by more than the longest wait plus one refresh, as a real interval is far
  // longer than the bound. A closer tick would put a second refresh in one wait, which the bound
  // does not cover.
  localparam int TICK_GAP = (SHORT_SET != 0) ? BOUND_MAX + RT_RFCAB + 1 : TICK_MIN;

  wire [11:0] bound_columns = bl32_q ? BOUND_COLUMNS_BL32 : BOUND_COLUMNS_BL16;
  wire [11:0] bound_refresh = ref_pb_q ? RT_RFCPB[11:0] : RT_RFCAB[11:0];
  wire [11:0] bound_pre_act = bl32_q ? BOUND_PRE_ACT_BL32 : BOUND_PRE_ACT_BL16;
  wire [11:0] bound_turn = bl32_q ? BOUND_TURN_BL32 : BOUND_TURN_BL16;
  wire [11:0] bound_one = BOUND_PICK + bound_columns + bound_refresh + bound_pre_act + bound_turn;

  // Bank and scheduler outputs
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
  wire sch_col_valid;
  wire sch_col_wr;
  wire [5:0] sch_col_idx;
  wire sch_col_rank;
  wire [3:0] sch_col_bank;
  wire [17:0] sch_col_row;
  wire [5:0] sch_col_colad;
  wire sch_col_ap;
  wire [8:0] sch_col_tag;
  wire [6:0] sch_col_wbl;
  wire [63:0] sch_col_mask;
  wire [1:0] sch_row_valid;
  wire [7:0] sch_row_code;
  wire [7:0] sch_row_bank;
  wire [35:0] sch_row_row;
  wire [1:0] sch_row_urgent;
  wire [63:0] sch_rq_busy;
  wire [31:0] sch_wq_busy;
  wire sch_pipe_busy;

  // Queue model: four reads and four writes, each ready, with hit flags kept from bank events
  reg [QN-1:0] rq_valid_q;
  reg [QN-1:0] rq_due_q;
  reg [QN-1:0] rq_aged_q;
  reg [1:0] rq_class_q[0:QN-1];
  reg [QN-1:0] rq_hit_q;
  reg [1:0] rq_bank_q[0:QN-1];
  reg [QN-1:0] rq_row_q;
  reg [7:0] rq_age_q[0:QN-1];
  reg [QN-1:0] rq_dep_q;
  reg [QN-1:0] rq_dep_seen_q;
  reg [1:0] rq_dep_idx_q[0:QN-1];
  reg [QN-1:0] wq_valid_q;
  reg [QN-1:0] wq_blocks_q;
  reg [QN-1:0] wq_hit_q;
  reg [1:0] wq_bank_q[0:QN-1];
  reg [QN-1:0] wq_row_q;
  reg [QN-1:0] wq_full_q;
  reg [QN-1:0] wq_war_q;
  reg [1:0] wq_war_idx_q[0:QN-1];
  reg [QN-1:0] wq_ll_q;
  reg [QN-1:0] wq_aged_q;
  reg [7:0] wq_age_q[0:QN-1];

  function hit_next;
    input hit_now;
    input [1:0] bank;
    input row;
    integer slot;
    reg [3:0] code;
    begin
      hit_next = hit_now;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        code = bnk_ev_code[slot*4+:4];
        if (bnk_ev_valid[slot]) begin
          if (code == ARD_CMD_PREA || code == ARD_CMD_REFAB) hit_next = 1'b0;
          else if (bnk_ev_bank[slot*4+:4] == {2'b00, bank}) begin
            if (code == ARD_CMD_ACT) hit_next = (bnk_ev_row[slot*18] == row);
            else if (code == ARD_CMD_PRE) hit_next = 1'b0;
            else if ((code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR) &&
                     bnk_ev_ap[slot])
              hit_next = 1'b0;
          end
        end
      end
    end
  endfunction

  function hit_at_insert;
    input [1:0] bank;
    input row;
    begin
      hit_at_insert = hit_next(bnk_open[bank] && bnk_open_row[bank*18] == row, bank, row);
    end
  endfunction

  wire rd_ins_ok = fv_live && fv_rd_ins && fv_rd_ins_idx < QN && !rq_valid_q[fv_rd_ins_idx];
  wire wr_ins_ok = fv_live && fv_wr_ins && fv_wr_ins_idx < QN && !wq_valid_q[fv_wr_ins_idx];
  integer e;

  // Let a new read wait for a queued write of its line, which it takes the bank and row of. The
  // write must not issue in the same cycle, because the queue would not record the wait then.
  wire wr_issue_now = bnk_col_issue_valid && bnk_col_issue_wr;
  wire rd_ins_dep = DEP_ON != 0 && fv_rd_ins_dep && fv_rd_ins_dep_idx < QN &&
      wq_valid_q[fv_rd_ins_dep_idx] &&
      !(wr_issue_now && bnk_col_issue_idx == {4'd0, fv_rd_ins_dep_idx});
  wire [1:0] rd_ins_bank = rd_ins_dep ? wq_bank_q[fv_rd_ins_dep_idx] : fv_rd_ins_bank;
  wire rd_ins_row = rd_ins_dep ? wq_row_q[fv_rd_ins_dep_idx] : fv_rd_ins_row;

  // Let a new write wait for an older queued read of its line, one link of a same-line chain, which
  // keeps it from issuing until that read's RD. A read that waits for a write is never the one
  // waited for, so the link cannot close a loop. The read is marked due in the cycle after the write
  // inherits a due read's priority, as the queue marks it with ECC off.
  wire rd_issue_now = bnk_col_issue_valid && !bnk_col_issue_wr;
  wire wr_ins_war = DEP_ON != 0 && fv_wr_ins_war && fv_wr_ins_war_idx < QN &&
      rq_valid_q[fv_wr_ins_war_idx] && !rq_dep_q[fv_wr_ins_war_idx] &&
      !(rd_issue_now && bnk_col_issue_idx == {4'd0, fv_wr_ins_war_idx});
  wire [1:0] wr_ins_bank = wr_ins_war ? rq_bank_q[fv_wr_ins_war_idx] : fv_wr_ins_bank;
  wire wr_ins_row = wr_ins_war ? rq_row_q[fv_wr_ins_war_idx] : fv_wr_ins_row;
  wire [ARD_WQ_N-1:0] sch_wq_due;

  // Let only real-time reads fall due, at most DUE_N at a time
  reg [QN-1:0] rq_rt;
  reg [3:0] due_cnt;
  always @(*) begin
    due_cnt = 4'd0;
    for (e = 0; e < QN; e = e + 1) begin
      rq_rt[e] = rq_class_q[e] == ARD_CLASS_RT;
      due_cnt = due_cnt + {3'd0, rq_due_q[e] || (fv_due_set[e] && rq_valid_q[e] && rq_rt[e])};
    end
    assume (due_cnt <= DUE_N);
    assume (fv_rd_ins_class != 2'd3);
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_q <= {QN{1'b0}};
      rq_due_q   <= {QN{1'b0}};
      rq_hit_q   <= {QN{1'b0}};
      rq_aged_q  <= {QN{1'b0}};
      rq_dep_q   <= {QN{1'b0}};
      rq_dep_seen_q <= {QN{1'b0}};
      wq_valid_q <= {QN{1'b0}};
      wq_blocks_q <= {QN{1'b0}};
      wq_war_q   <= {QN{1'b0}};
      wq_hit_q   <= {QN{1'b0}};
      wq_aged_q  <= {QN{1'b0}};
      for (e = 0; e < QN; e = e + 1) begin
        rq_age_q[e] <= 8'd0;
        wq_age_q[e] <= 8'd0;
      end
    end else begin
      for (e = 0; e < QN; e = e + 1) begin
        rq_hit_q[e] <= hit_next(rq_hit_q[e], rq_bank_q[e], rq_row_q[e]);
        wq_hit_q[e] <= hit_next(wq_hit_q[e], wq_bank_q[e], wq_row_q[e]);
        if (rq_age_q[e] != 8'hff) rq_age_q[e] <= rq_age_q[e] + 8'd1;
        if (wq_age_q[e] != 8'hff) wq_age_q[e] <= wq_age_q[e] + 8'd1;
        if (rq_valid_q[e] && fv_due_set[e] && rq_rt[e]) rq_due_q[e] <= 1'b1;
        // Keep the open-row job to its original stimulus, without aged entries
        if (REF_ON != 0 && rq_valid_q[e] && fv_rd_aged_set[e]) rq_aged_q[e] <= 1'b1;
        if (REF_ON != 0 && wq_valid_q[e] && fv_wr_aged_set[e]) wq_aged_q[e] <= 1'b1;
        if (bnk_col_issue_valid && !bnk_col_issue_wr && bnk_col_issue_idx == e) begin
          rq_valid_q[e] <= 1'b0;
          rq_due_q[e]   <= 1'b0;
        end
        if (wr_issue_now && bnk_col_issue_idx == e) begin
          wq_valid_q[e]  <= 1'b0;
          wq_blocks_q[e] <= 1'b0;
        end
        if (wr_issue_now && bnk_col_issue_idx == {4'd0, rq_dep_idx_q[e]}) rq_dep_q[e] <= 1'b0;
        if (rd_issue_now && bnk_col_issue_idx == {4'd0, wq_war_idx_q[e]}) wq_war_q[e] <= 1'b0;
        if (wq_valid_q[e] && wq_war_q[e] && sch_wq_due[e] && rq_valid_q[wq_war_idx_q[e]] &&
            !(rd_issue_now && bnk_col_issue_idx == {4'd0, wq_war_idx_q[e]}))
          rq_due_q[wq_war_idx_q[e]] <= 1'b1;
      end
      if (rd_ins_ok) begin
        rq_valid_q[fv_rd_ins_idx] <= 1'b1;
        rq_due_q[fv_rd_ins_idx]   <= 1'b0;
        rq_aged_q[fv_rd_ins_idx]  <= 1'b0;
        rq_class_q[fv_rd_ins_idx] <= (REF_ON != 0) ? fv_rd_ins_class : ARD_CLASS_RT;
        rq_bank_q[fv_rd_ins_idx]  <= rd_ins_bank;
        rq_row_q[fv_rd_ins_idx]   <= rd_ins_row;
        rq_age_q[fv_rd_ins_idx]   <= 8'd0;
        rq_hit_q[fv_rd_ins_idx]   <= hit_at_insert(rd_ins_bank, rd_ins_row);
        rq_dep_q[fv_rd_ins_idx]   <= rd_ins_dep;
        rq_dep_seen_q[fv_rd_ins_idx] <= rd_ins_dep;
        rq_dep_idx_q[fv_rd_ins_idx] <= fv_rd_ins_dep_idx;
        if (rd_ins_dep) wq_blocks_q[fv_rd_ins_dep_idx] <= 1'b1;
      end
      if (wr_ins_ok) begin
        wq_valid_q[fv_wr_ins_idx] <= 1'b1;
        wq_bank_q[fv_wr_ins_idx]  <= wr_ins_bank;
        wq_row_q[fv_wr_ins_idx]   <= wr_ins_row;
        wq_war_q[fv_wr_ins_idx]   <= wr_ins_war;
        wq_war_idx_q[fv_wr_ins_idx] <= fv_wr_ins_war_idx;
        wq_full_q[fv_wr_ins_idx]  <= fv_wr_ins_full;
        wq_ll_q[fv_wr_ins_idx]    <= (REF_ON != 0) && fv_wr_ins_ll;
        wq_aged_q[fv_wr_ins_idx]  <= 1'b0;
        wq_age_q[fv_wr_ins_idx]   <= 8'd0;
        wq_hit_q[fv_wr_ins_idx]   <= hit_at_insert(wr_ins_bank, wr_ins_row);
      end
    end
  end

  // Expand the model onto the full queue buses; entries 4 and up stay empty
  reg [ ARD_RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  reg [  ARD_RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  reg [ARD_RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  reg [  ARD_RQ_N*ARD_AGE_W-1:0] qos_rq_age;
  reg [ ARD_WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  reg [  ARD_WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  reg [ ARD_WQ_N*ARD_MASK_W-1:0] txq_wq_mask;
  reg [  ARD_WQ_N*ARD_AGE_W-1:0] qos_wq_age;
  reg [ARD_WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  always @(*) begin
    txq_rq_bank  = {ARD_RQ_N * ARD_BANK_W{1'b0}};
    txq_rq_row   = {ARD_RQ_N * ARD_ROW_W{1'b0}};
    txq_rq_class = {ARD_RQ_N * ARD_CLASS_W{1'b0}};
    qos_rq_age   = {ARD_RQ_N * ARD_AGE_W{1'b0}};
    txq_wq_bank  = {ARD_WQ_N * ARD_BANK_W{1'b0}};
    txq_wq_row   = {ARD_WQ_N * ARD_ROW_W{1'b0}};
    txq_wq_mask  = {ARD_WQ_N * ARD_MASK_W{1'b0}};
    qos_wq_age   = {ARD_WQ_N * ARD_AGE_W{1'b0}};
    txq_wq_class = {ARD_WQ_N * ARD_CLASS_W{1'b0}};
    for (e = 0; e < QN; e = e + 1) begin
      txq_rq_bank[e*ARD_BANK_W+:ARD_BANK_W] = {2'b00, rq_bank_q[e]};
      txq_rq_row[e*ARD_ROW_W] = rq_row_q[e];
      txq_rq_class[e*ARD_CLASS_W+:ARD_CLASS_W] = (REF_ON != 0 || rq_due_q[e]) ? rq_class_q[e] :
          ARD_CLASS_BE;
      txq_wq_class[e*ARD_CLASS_W+:ARD_CLASS_W] = wq_ll_q[e] ? ARD_CLASS_LL : ARD_CLASS_BE;
      qos_rq_age[e*ARD_AGE_W+:ARD_AGE_W] = rq_age_q[e];
      txq_wq_bank[e*ARD_BANK_W+:ARD_BANK_W] = {2'b00, wq_bank_q[e]};
      txq_wq_row[e*ARD_ROW_W] = wq_row_q[e];
      txq_wq_mask[e*ARD_MASK_W+:ARD_MASK_W] = wq_full_q[e] ? {ARD_MASK_W{1'b1}} : {ARD_MASK_W{1'b0}};
      qos_wq_age[e*ARD_AGE_W+:ARD_AGE_W] = wq_age_q[e];
    end
  end
  wire [ARD_RQ_N-1:0] txq_rq_valid = {{(ARD_RQ_N - QN) {1'b0}}, rq_valid_q};
  wire [ARD_RQ_N-1:0] txq_rq_hit = {{(ARD_RQ_N - QN) {1'b0}}, rq_hit_q};
  wire [ARD_RQ_N-1:0] qos_rq_due = {{(ARD_RQ_N - QN) {1'b0}}, rq_due_q};
  wire [ARD_WQ_N-1:0] txq_wq_valid = {{(ARD_WQ_N - QN) {1'b0}}, wq_valid_q};
  wire [ARD_WQ_N-1:0] txq_wq_ready = {{(ARD_WQ_N - QN) {1'b0}}, wq_valid_q & ~wq_war_q};
  wire [ARD_WQ_N-1:0] txq_wq_hit = {{(ARD_WQ_N - QN) {1'b0}}, wq_hit_q};
  wire [ARD_RQ_N-1:0] qos_rq_aged = {{(ARD_RQ_N - QN) {1'b0}}, rq_aged_q};
  wire [ARD_WQ_N-1:0] qos_wq_aged = {{(ARD_WQ_N - QN) {1'b0}}, wq_aged_q};
  wire [ARD_RQ_N-1:0] txq_rq_ready = {{(ARD_RQ_N - QN) {1'b0}}, rq_valid_q & ~rq_dep_q};
  wire [ARD_RQ_N-1:0] txq_rq_dep_valid = {{(ARD_RQ_N - QN) {1'b0}}, rq_dep_q};
  wire [ARD_WQ_N-1:0] txq_wq_blocks_rd = {{(ARD_WQ_N - QN) {1'b0}}, wq_blocks_q};
  wire txq_rd_dep_wr = |(rq_valid_q & rq_dep_q);
  reg [ARD_RQ_N*ARD_WQ_W-1:0] txq_rq_dep_idx;
  always @(*) begin
    txq_rq_dep_idx = {(ARD_RQ_N * ARD_WQ_W) {1'b0}};
    for (e = 0; e < QN; e = e + 1) txq_rq_dep_idx[e*ARD_WQ_W+:2] = rq_dep_idx_q[e];
  end

  // Refresh source: one credit per tick, urgent at the postponement limit, early requests free.
  // Ticks are kept TICK_GAP cycles apart, longer than any bound checked here, because a real
  // refresh interval is far longer than the bound. The credit starts anywhere within the limits.
  reg ref_req_q;
  reg ref_urgent_q;
  reg [2:0] ref_rot_q;
  reg signed [3:0] ref_credit_q;
  reg [7:0] ref_gap_q;
  reg [1:0] ref_done;
  reg ref_pb_done;
  reg [2:0] ref_pb_next;
  integer slot;
  always @(*) begin
    ref_done = 2'd0;
    ref_pb_done = 1'b0;
    ref_pb_next = ref_rot_q;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (bnk_ev_valid[slot] && (bnk_ev_code[slot*4+:4] == ARD_CMD_REFAB ||
                                 bnk_ev_code[slot*4+:4] == ARD_CMD_REFPB)) begin
        ref_done = ref_done + 2'd1;
        if (bnk_ev_code[slot*4+:4] == ARD_CMD_REFPB) begin
          ref_pb_done = 1'b1;
          ref_pb_next = bnk_ev_bank[slot*4+:3] + 3'd1;
        end
      end
    end
  end

  wire ref_tick = REF_ON != 0 && fv_live && fv_ref_tick && ref_gap_q >= TICK_GAP;
  wire signed [3:0] ref_limit = $signed({2'b00, ref_limit_q});
  wire signed [3:0] ref_credit_nx = ref_credit_q - $signed({2'b00, ref_done}) +
      $signed({3'b000, ref_tick});
  always @(*) begin
    if (!rst_n) begin
      assume ($signed(fv_ref_credit) <= ref_limit && $signed(fv_ref_credit) >= -ref_limit);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_req_q <= 1'b0;
      ref_urgent_q <= 1'b0;
      ref_rot_q <= 3'd0;
      ref_credit_q <= $signed(fv_ref_credit);
      ref_gap_q <= 8'hff;
    end else begin
      ref_credit_q <= ref_credit_nx;
      if (ref_tick) ref_gap_q <= 8'd0;
      else if (ref_gap_q != 8'hff) ref_gap_q <= ref_gap_q + 8'd1;
      if (ref_pb_done) ref_rot_q <= ref_pb_next;
      ref_req_q <= REF_ON != 0 && fv_live &&
          (ref_credit_nx > 4'sd0 || (fv_ref_early && ref_credit_nx > -ref_limit));
      ref_urgent_q <= REF_ON != 0 && fv_live && ref_credit_nx > 4'sd0 &&
          ref_credit_nx >= ref_limit;
    end
  end

  ard_sch u_sch (
      .clk(clk),
      .rst_n(rst_n),
      .seq_running(1'b1),
      .csr_page_policy(policy_q),
      .csr_page_timer({12'd0, timer_q}),
      .ecc_wb_drain(1'b0),
      .csr_wr_hi({3'd0, wr_hi_q}),
      .csr_wr_lo({3'd0, wr_lo_q}),
      .csr_rank_group(8'd4),
      .csr_two_ranks(1'b0),
      .csr_bank_org(org_q),
      .csr_bl32(bl32_q),
      .txq_rq_valid(txq_rq_valid),
      .txq_rq_ready(txq_rq_ready),
      .txq_rq_hit(txq_rq_hit),
      .txq_rq_rank({ARD_RQ_N{1'b0}}),
      .txq_rq_bank(txq_rq_bank),
      .txq_rq_row(txq_rq_row),
      .txq_rq_col({ARD_RQ_N * ARD_COL_W{1'b0}}),
      .txq_rq_class(txq_rq_class),
      .txq_rq_rbl({ARD_RQ_N * ARD_RBL_W{1'b0}}),
      .txq_wq_valid(txq_wq_valid),
      .txq_wq_ready(txq_wq_ready),
      .txq_wq_hit(txq_wq_hit),
      .txq_wq_rank({ARD_WQ_N{1'b0}}),
      .txq_wq_bank(txq_wq_bank),
      .txq_wq_row(txq_wq_row),
      .txq_wq_col({ARD_WQ_N * ARD_COL_W{1'b0}}),
      .txq_wq_class(txq_wq_class),
      .txq_wq_wbl({ARD_WQ_N * ARD_WBL_W{1'b0}}),
      .txq_wq_mask(txq_wq_mask),
      .txq_wq_src({ARD_WQ_N * ARD_WSRC_W{1'b0}}),
      .txq_wq_blocks_rd(txq_wq_blocks_rd),
      .txq_wq_ecc_wait({ARD_WQ_N{1'b0}}),
      .txq_rq_dep_valid(txq_rq_dep_valid),
      .txq_rq_dep_idx(txq_rq_dep_idx),
      .txq_wq_pred_valid({ARD_WQ_N{1'b0}}),
      .txq_wq_pred_idx({(ARD_WQ_N * ARD_WQ_W) {1'b0}}),
      .txq_rd_dep_wr(txq_rd_dep_wr),
      .qos_rq_age(qos_rq_age),
      .qos_rq_due(qos_rq_due),
      .qos_rq_late(qos_rq_due),
      .qos_rq_aged(qos_rq_aged),
      .qos_wq_age(qos_wq_age),
      .qos_wq_aged(qos_wq_aged),
      .ref_req({1'b0, ref_req_q}),
      .ref_urgent({1'b0, ref_urgent_q}),
      .ref_pb(ref_pb_q),
      .ref_bank({4'd0, 1'b0, ref_rot_q}),
      .ref_pwr_valid(2'b00),
      .ref_pwr_code(8'd0),
      .ref_pwr_down(2'b00),
      .txq_rank_pending({1'b0, |txq_rq_valid || |txq_wq_valid}),
      .bnk_open(bnk_open),
      .bnk_open_row(bnk_open_row),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(bnk_col_issue_wr),
      .bnk_col_issue_idx(bnk_col_issue_idx),
      .bnk_col_drop_valid(bnk_col_drop_valid),
      .bnk_col_drop_wr(bnk_col_drop_wr),
      .bnk_col_drop_idx(bnk_col_drop_idx),
      .bnk_ev_valid(bnk_ev_valid),
      .bnk_ev_code(bnk_ev_code),
      .bnk_ev_rank(bnk_ev_rank),
      .bnk_ev_bank(bnk_ev_bank),
      .bnk_rd_soon(bnk_rd_soon),
      .bnk_wr_soon(bnk_wr_soon),
      .bnk_act_soon(bnk_act_soon),
      .bnk_pre_soon(bnk_pre_soon),
      .bnk_rowtmr_soon(bnk_rowtmr_soon),
      .bnk_prea_soon(bnk_prea_soon),
      .bnk_pbr_soon(bnk_pbr_soon),
      .sch_col_valid(sch_col_valid),
      .sch_col_wr(sch_col_wr),
      .sch_col_idx(sch_col_idx),
      .sch_col_rank(sch_col_rank),
      .sch_col_bank(sch_col_bank),
      .sch_col_row(sch_col_row),
      .sch_col_colad(sch_col_colad),
      .sch_col_ap(sch_col_ap),
      .sch_col_tag(sch_col_tag),
      .sch_col_wbl(sch_col_wbl),
      .sch_col_mask(sch_col_mask),
      .sch_row_valid(sch_row_valid),
      .sch_row_code(sch_row_code),
      .sch_row_bank(sch_row_bank),
      .sch_row_row(sch_row_row),
      .sch_row_urgent(sch_row_urgent),
      .sch_rq_busy(sch_rq_busy),
      .sch_wq_busy(sch_wq_busy),
      .sch_wq_due(sch_wq_due),
      .sch_pipe_busy(sch_pipe_busy)
  );

  ard_bnk u_bnk (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(fv_tim),
      .csr_bank_org(org_q),
      .csr_bl32(bl32_q),
      .csr_ref_per_bank(ref_pb_q),
      .seq_own(1'b0),
      .seq_cmd_valid(1'b0),
      .seq_cmd_code(4'd0),
      .seq_cmd_rank(1'b0),
      .sch_col_valid(sch_col_valid),
      .sch_col_wr(sch_col_wr),
      .sch_col_idx(sch_col_idx),
      .sch_col_rank(sch_col_rank),
      .sch_col_bank(sch_col_bank),
      .sch_col_row(sch_col_row),
      .sch_col_colad(sch_col_colad),
      .sch_col_ap(sch_col_ap),
      .sch_col_tag(sch_col_tag),
      .sch_col_wbl(sch_col_wbl),
      .sch_col_mask(sch_col_mask),
      .sch_row_valid(sch_row_valid),
      .sch_row_code(sch_row_code),
      .sch_row_bank(sch_row_bank),
      .sch_row_row(sch_row_row),
      .sch_row_urgent(sch_row_urgent),
      .sch_pipe_busy(sch_pipe_busy),
      .txq_wq_lock({ARD_WQ_N{1'b0}}),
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

  generate
    if (REF_ON == 0) begin : g_hit
      // Deadline progress of a due read on an open row. A model entry stays empty for a cycle
      // before it takes a new read, so the checker needs no allocation input here.
      ard_sch_open_sva #(
          .RQ_N (ARD_RQ_N),
          .CHK  (QN),
          .LIMIT(LIMIT)
      ) u_fv_sva (
          .clk(clk),
          .rst_n(rst_n),
          .txq_rq_valid(txq_rq_valid),
          .txq_rq_ready(txq_rq_ready),
          .txq_rq_hit(txq_rq_hit),
          .qos_rq_due(qos_rq_due),
          .txq_rd_alloc_valid(1'b0),
          .txq_rd_alloc_idx(6'd0),
          .bnk_col_issue_valid(bnk_col_issue_valid),
          .bnk_col_issue_wr(bnk_col_issue_wr),
          .bnk_col_issue_idx(bnk_col_issue_idx)
      );

      // Reach a long wait and an issue after one
      always @(*) begin
        if (rst_n) begin
          c_wait_ten : cover (u_fv_sva.wait_cnt[0] == 10'd10);
          c_wait_issue :
          cover (u_fv_sva.started_q[1] && bnk_col_issue_valid && !bnk_col_issue_wr &&
                 bnk_col_issue_idx == 6'd1 && u_fv_sva.wait_cnt[1] >= 10'd6);
        end
      end
    end else begin : g_bound
      // Real-time read bound and the refresh rule, the checker the simulator also runs. A blocking
      // write can wait for one older read of its line, so it adds one turnaround, that read's RD and
      // a read-to-write turnaround.
      ard_sch_due_sva #(
          .RQ_N(ARD_RQ_N),
          .WQ_N(ARD_WQ_N),
          .CHK(QN),
          .REF_RULE(REF_RULE),
          .OLDER_K(DEP_ON != 0 ? 1 : 0),
          .CHAIN_N(0)
      ) u_due (
          .clk(clk),
          .rst_n(rst_n),
          .csr_tim_act(fv_tim),
          .csr_bl32(bl32_q),
          .csr_ref_per_bank(ref_pb_q),
          .csr_two_ranks(1'b0),
          .csr_bank_org(org_q),
          .txq_rq_valid(txq_rq_valid),
          .txq_rq_ready(txq_rq_ready),
          .txq_rq_rank({ARD_RQ_N{1'b0}}),
          .txq_rq_bank(txq_rq_bank),
          .qos_rq_due(qos_rq_due),
          .txq_wq_valid(txq_wq_valid),
          .txq_wq_ready(txq_wq_ready),
          .txq_wq_rank({ARD_WQ_N{1'b0}}),
          .txq_wq_lock({ARD_WQ_N{1'b0}}),
          .txq_wq_blocks_rd(txq_wq_blocks_rd),
          .txq_wq_src({ARD_WQ_N * ARD_WSRC_W{1'b0}}),
          .txq_wq_class({ARD_WQ_N * ARD_CLASS_W{1'b0}}),
          .ref_req({1'b0, ref_req_q}),
          .bnk_ev_valid(bnk_ev_valid),
          .bnk_ev_rank(bnk_ev_rank),
          .bnk_col_issue_valid(bnk_col_issue_valid),
          .bnk_col_issue_wr(bnk_col_issue_wr),
          .bnk_col_issue_idx(bnk_col_issue_idx),
          .sch_row_valid(sch_row_valid),
          .sch_row_code(sch_row_code),
          .sch_row_bank(sch_row_bank),
          .sch_row_urgent(sch_row_urgent)
      );

      // Check that the checker adds up the same terms as the harness
      always @(*) begin
        if (rst_n && SHORT_SET != 0) begin
          a_bound_terms :
          assert (u_due.base == bound_one && u_due.per_other == BOUND_OTHER &&
                  u_due.turn == bound_turn &&
                  u_due.blocking == bound_turn + ((DEP_ON != 0) ? 12'd1 + RT_RTW : 12'd0));
        end
      end

      // Check that no PRE chosen for an entry reaches the slot in the two cycles after an ACT to
      // its bank, before the hit flags of the new row reach the bank summaries
      reg [3:0] act_new;
      reg [3:0] act_one_q;
      reg [3:0] act_two_q;
      reg pre_early;
      integer k;
      always @(*) begin
        act_new   = 4'd0;
        pre_early = 1'b0;
        for (k = 0; k < 2; k = k + 1) begin
          if (bnk_slot_valid[k] && bnk_slot_code[k*4+:4] == ARD_CMD_ACT)
            act_new[bnk_slot_bank[k*4+:2]] = 1'b1;
          if (bnk_slot_valid[k] && bnk_slot_code[k*4+:4] == ARD_CMD_PRE &&
              u_sch.g_rank[0].u_row.row_entry_cmd_q && (act_one_q[bnk_slot_bank[k*4+:2]] ||
              act_two_q[bnk_slot_bank[k*4+:2]]))
            pre_early = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          act_one_q <= 4'd0;
          act_two_q <= 4'd0;
        end else begin
          act_one_q <= act_new;
          act_two_q <= act_one_q;
        end
      end

      always @(*) begin
        if (rst_n) begin
          a_pre_after_act : assert (!pre_early);
        end
      end

      // Note that a write waited for an older read of its line
      reg wq_war_seen_q;
      always @(posedge clk) begin
        if (!rst_n) wq_war_seen_q <= 1'b0;
        else if (|(wq_valid_q & wq_war_q)) wq_war_seen_q <= 1'b1;
      end

      // Reach two due reads, an urgent refresh during a wait, a due read that waited for a write, one
      // whose write waited for an older read, and a long wait
      always @(*) begin
        if (rst_n) begin
          c_two_due : cover (u_due.wait_q[0] && u_due.wait_q[1]);
          c_urgent_ref :
          cover (u_due.wait_q[0] && bnk_ev_valid[0] && bnk_ev_code[3:0] == ARD_CMD_REFAB);
          c_blocked_read :
          cover (u_due.wait_q[0] && rq_dep_seen_q[0] && bnk_col_issue_valid && !bnk_col_issue_wr &&
                 bnk_col_issue_idx == 6'd0);
          c_war_chain :
          cover (u_due.wait_q[0] && rq_dep_seen_q[0] && wq_war_seen_q && bnk_col_issue_valid &&
                 !bnk_col_issue_wr && bnk_col_issue_idx == 6'd0);
          c_long_wait :
          cover (u_due.wait_q[1] && bnk_col_issue_valid && !bnk_col_issue_wr &&
                 bnk_col_issue_idx == 6'd1 && u_due.age_q[1] >= LONG_WAIT);
        end
      end
    end
  endgenerate

endmodule
