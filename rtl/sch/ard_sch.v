// Scheduler

module ard_sch (
    clk,
    rst_n,
    seq_running,
    csr_page_policy,
    csr_page_timer,
    csr_wr_hi,
    csr_wr_lo,
    csr_rank_group,
    csr_two_ranks,
    csr_bank_org,
    csr_bl32,
    txq_rq_valid,
    txq_rq_ready,
    txq_rq_hit,
    txq_rq_rank,
    txq_rq_bank,
    txq_rq_row,
    txq_rq_col,
    txq_rq_class,
    txq_rq_rbl,
    txq_wq_valid,
    txq_wq_ready,
    txq_wq_hit,
    txq_wq_rank,
    txq_wq_bank,
    txq_wq_row,
    txq_wq_col,
    txq_wq_class,
    txq_wq_wbl,
    txq_wq_mask,
    txq_wq_src,
    txq_wq_blocks_rd,
    txq_wq_ecc_wait,
    txq_rq_dep_valid,
    txq_rq_dep_idx,
    txq_wq_pred_valid,
    txq_wq_pred_idx,
    txq_rd_dep_wr,
    qos_rq_age,
    qos_rq_due,
    qos_rq_late,
    qos_rq_aged,
    qos_wq_age,
    qos_wq_aged,
    ref_req,
    ref_urgent,
    ref_pb,
    ref_bank,
    ref_pwr_valid,
    ref_pwr_code,
    ref_pwr_down,
    txq_rank_pending,
    bnk_open,
    bnk_open_row,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_col_drop_valid,
    bnk_col_drop_wr,
    bnk_col_drop_idx,
    bnk_ev_valid,
    bnk_ev_code,
    bnk_ev_rank,
    bnk_ev_bank,
    bnk_rd_soon,
    bnk_wr_soon,
    bnk_act_soon,
    bnk_pre_soon,
    bnk_rowtmr_soon,
    bnk_prea_soon,
    bnk_pbr_soon,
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
    sch_rq_busy,
    sch_wq_busy,
    sch_wq_due,
    sch_pipe_busy,
    sch_row_hit_any,
    ecc_wb_drain
);

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NRB = ARD_NRANK * ARD_NBANK;
  localparam RB_W = ARD_RANK_W + ARD_BANK_W;
  localparam ENT_N = ARD_RQ_N + ARD_WQ_N;
  localparam ENT_W = ARD_RQ_W + 1;
  localparam ENT_PAD = 128;
  localparam IDLE_W = 16;
  localparam [IDLE_W-1:0] CLOSED_IDLE = 16'd4;

  input clk;
  input rst_n;
  // Scheduling goes on while admission is off, so that a quiesce drains the queues
  /* verilator lint_off UNUSEDSIGNAL */
  input seq_running;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] csr_page_policy;
  input [IDLE_W-1:0] csr_page_timer;
  input [5:0] csr_wr_hi;
  input [5:0] csr_wr_lo;
  input [7:0] csr_rank_group;
  input csr_two_ranks;
  input [1:0] csr_bank_org;
  input csr_bl32;

  input [ARD_RQ_N-1:0] txq_rq_valid;
  input [ARD_RQ_N-1:0] txq_rq_ready;
  input [ARD_RQ_N-1:0] txq_rq_hit;
  input [ARD_RQ_N*ARD_RANK_W-1:0] txq_rq_rank;
  input [ARD_RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  input [ARD_RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  input [ARD_RQ_N*ARD_COL_W-1:0] txq_rq_col;
  input [ARD_RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  input [ARD_RQ_N*ARD_RBL_W-1:0] txq_rq_rbl;
  input [ARD_WQ_N-1:0] txq_wq_valid;
  input [ARD_WQ_N-1:0] txq_wq_ready;
  input [ARD_WQ_N-1:0] txq_wq_hit;
  input [ARD_WQ_N*ARD_RANK_W-1:0] txq_wq_rank;
  input [ARD_WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  input [ARD_WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  input [ARD_WQ_N*ARD_COL_W-1:0] txq_wq_col;
  input [ARD_WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  input [ARD_WQ_N*ARD_WBL_W-1:0] txq_wq_wbl;
  input [ARD_WQ_N*ARD_MASK_W-1:0] txq_wq_mask;
  input [ARD_WQ_N*ARD_WSRC_W-1:0] txq_wq_src;
  input [ARD_WQ_N-1:0] txq_wq_blocks_rd;
  input [ARD_WQ_N-1:0] txq_wq_ecc_wait;
  input [ARD_RQ_N-1:0] txq_rq_dep_valid;
  input [ARD_RQ_N*ARD_WQ_W-1:0] txq_rq_dep_idx;
  input [ARD_WQ_N-1:0] txq_wq_pred_valid;
  input [ARD_WQ_N*ARD_WQ_W-1:0] txq_wq_pred_idx;
  input txq_rd_dep_wr;
  input [ARD_RQ_N*ARD_AGE_W-1:0] qos_rq_age;
  input [ARD_RQ_N-1:0] qos_rq_due;
  input [ARD_RQ_N-1:0] qos_rq_late;
  input [ARD_RQ_N-1:0] qos_rq_aged;
  input [ARD_WQ_N*ARD_AGE_W-1:0] qos_wq_age;
  input [ARD_WQ_N-1:0] qos_wq_aged;

  input [ARD_NRANK-1:0] ref_req;
  input [ARD_NRANK-1:0] ref_urgent;
  input ref_pb;
  input [ARD_NRANK*ARD_BANK_W-1:0] ref_bank;
  input [ARD_NRANK-1:0] ref_pwr_valid;
  input [ARD_NRANK*ARD_CMD_W-1:0] ref_pwr_code;
  input [ARD_NRANK-1:0] ref_pwr_down;
  input [ARD_NRANK-1:0] txq_rank_pending;

  input [NRB-1:0] bnk_open;
  input [NRB*ARD_ROW_W-1:0] bnk_open_row;
  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [ARD_RQ_W-1:0] bnk_col_issue_idx;
  input bnk_col_drop_valid;
  input bnk_col_drop_wr;
  input [ARD_RQ_W-1:0] bnk_col_drop_idx;
  input [ARD_NRANK-1:0] bnk_ev_valid;
  input [ARD_NRANK*ARD_CMD_W-1:0] bnk_ev_code;
  input [ARD_NRANK*ARD_RANK_W-1:0] bnk_ev_rank;
  input [ARD_NRANK*ARD_BANK_W-1:0] bnk_ev_bank;
  input [NRB-1:0] bnk_rd_soon;
  input [NRB-1:0] bnk_wr_soon;
  input [NRB-1:0] bnk_act_soon;
  input [NRB-1:0] bnk_pre_soon;
  input [NRB-1:0] bnk_rowtmr_soon;
  input [ARD_NRANK-1:0] bnk_prea_soon;
  input [ARD_NRANK-1:0] bnk_pbr_soon;

  output sch_col_valid;
  output sch_col_wr;
  output [ARD_RQ_W-1:0] sch_col_idx;
  output [ARD_RANK_W-1:0] sch_col_rank;
  output [ARD_BANK_W-1:0] sch_col_bank;
  output [ARD_ROW_W-1:0] sch_col_row;
  output [ARD_COL_W-1:0] sch_col_colad;
  output sch_col_ap;
  output [ARD_TAG_W-1:0] sch_col_tag;
  output [ARD_WBL_W-1:0] sch_col_wbl;
  output [ARD_MASK_W-1:0] sch_col_mask;
  output [ARD_NRANK-1:0] sch_row_valid;
  output [ARD_NRANK*ARD_CMD_W-1:0] sch_row_code;
  output [ARD_NRANK*ARD_BANK_W-1:0] sch_row_bank;
  output [ARD_NRANK*ARD_ROW_W-1:0] sch_row_row;
  output [ARD_NRANK-1:0] sch_row_urgent;
  output [ARD_RQ_N-1:0] sch_rq_busy;
  output [ARD_WQ_N-1:0] sch_wq_busy;
  output [ARD_WQ_N-1:0] sch_wq_due;
  output sch_pipe_busy;
  output sch_row_hit_any;
  input ecc_wb_drain;

  integer e;
  integer b;
  integer s;
  genvar g;

  // Split the rank and bank of every entry into bit planes
  wire [ENT_N-1:0] ent_valid = {txq_wq_valid, txq_rq_valid};
  wire [ENT_N-1:0] ent_hit = {txq_wq_hit, txq_rq_hit};
  wire [ENT_N-1:0] ent_ready = {txq_wq_ready, txq_rq_ready};
  wire [ENT_N-1:0] ent_aged = {qos_wq_aged, qos_rq_aged};
  // Hold column commands to the banks of a refresh at its postponement limit. Each column command
  // restarts the bank's precharge timers, so a stream of row hits would otherwise keep the refresh
  // waiting past the next interval. Each rank's row sub-controller names the banks its refresh needs.
  wire [NRB-1:0] ref_hold;
  reg [NRB-1:0] ref_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hold_q <= {NRB{1'b0}};
    end else begin
      ref_hold_q <= ref_hold;
    end
  end

  // Find the writes that a due read waits for, and the older same-line writes that those wait
  // for, one step of the chain per cycle. Only these inherit its priority, because a write that
  // blocks some other read would otherwise hold the due read's bank open, and a blocker that
  // waits for a banned older write would never issue.
  reg [ARD_WQ_N-1:0] wq_due;
  reg [ARD_WQ_N-1:0] wq_due_q;
  integer dr;
  always @* begin
    wq_due = {ARD_WQ_N{1'b0}};
    for (dr = 0; dr < ARD_RQ_N; dr = dr + 1) begin
      if (txq_rq_valid[dr] && txq_rq_dep_valid[dr] && qos_rq_due[dr]) begin
        wq_due[txq_rq_dep_idx[dr*ARD_WQ_W+:ARD_WQ_W]] = 1'b1;
      end
    end
    wq_due = wq_due & txq_wq_blocks_rd;
    for (dr = 0; dr < ARD_WQ_N; dr = dr + 1) begin
      if (wq_due_q[dr] && txq_wq_pred_valid[dr]) begin
        wq_due[txq_wq_pred_idx[dr*ARD_WQ_W+:ARD_WQ_W]] = 1'b1;
      end
    end
  end

  // Find the same chain for late reads that are not due yet. With ECC on such a read waits for a
  // write before it asks for its check bytes, and it passes its priority on all the same. With ECC
  // off every late read is due, so this set stays empty.
  reg [ARD_WQ_N-1:0] wq_pass;
  reg [ARD_WQ_N-1:0] wq_pass_q;
  always @* begin
    wq_pass = {ARD_WQ_N{1'b0}};
    for (dr = 0; dr < ARD_RQ_N; dr = dr + 1) begin
      if (txq_rq_valid[dr] && txq_rq_dep_valid[dr] && qos_rq_late[dr] && !qos_rq_due[dr]) begin
        wq_pass[txq_rq_dep_idx[dr*ARD_WQ_W+:ARD_WQ_W]] = 1'b1;
      end
    end
    wq_pass = wq_pass & txq_wq_blocks_rd;
    for (dr = 0; dr < ARD_WQ_N; dr = dr + 1) begin
      if (wq_pass_q[dr] && txq_wq_pred_valid[dr]) begin
        wq_pass[txq_wq_pred_idx[dr*ARD_WQ_W+:ARD_WQ_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_due_q  <= {ARD_WQ_N{1'b0}};
      wq_pass_q <= {ARD_WQ_N{1'b0}};
    end else begin
      wq_due_q  <= wq_due & txq_wq_valid;
      wq_pass_q <= wq_pass & txq_wq_valid;
    end
  end

  // Count an inheriting write as due only once it has its ECC line and its RMW merge. Until then
  // its priority goes to its RMW fill, and a due write would hold its bank against the ECC fill
  // that the RMW fill may need. A write that only a late read waits for counts as a due read's
  // blocker in the pick, because no read is due yet to bar the other writes.
  wire [ARD_WQ_N-1:0] wq_inherit = wq_due_q | wq_pass_q;
  wire [ARD_WQ_N-1:0] wq_hold = wq_inherit & ~txq_wq_ecc_wait;

  // Treat an ECC write-back started for a real-time lookup as a due read's blocker. The refused
  // lookup waits for it, and other due reads would otherwise keep it behind the write bar.
  reg [ARD_WQ_N-1:0] wq_rt_wb;
  always @* begin
    for (e = 0; e < ARD_WQ_N; e = e + 1) begin
      wq_rt_wb[e] = (txq_wq_src[e*ARD_WSRC_W+:ARD_WSRC_W] == ARD_WSRC_ECCWB) &&
          (txq_wq_class[e*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_RT);
    end
  end

  // Look up the refresh state of each write's bank. The refresh command's own bank event is compared
  // with each entry directly, because it arrives late in the cycle and feeds the picks' inputs.
  reg [NRB-1:0] ref_busy_q;
  reg [NRB-1:0] ref_start;
  wire [NRB-1:0] ref_block_q = ref_hold_q | ref_busy_q;
  wire pair_org = (csr_bank_org != ARD_ORG_8B);
  reg [ARD_WQ_N-1:0] wq_ref_block;
  reg [ARD_BANK_W-1:0] wq_bank;
  reg [ARD_BANK_W-1:0] wq_ev_bank;
  reg [ARD_CMD_W-1:0] wq_ev_code;
  always @* begin
    for (e = 0; e < ARD_WQ_N; e = e + 1) begin
      wq_bank = txq_wq_bank[e*ARD_BANK_W+:ARD_BANK_W];
      wq_ref_block[e] = ref_block_q[{txq_wq_rank[e], wq_bank}];
      for (s = 0; s < ARD_NRANK; s = s + 1) begin
        wq_ev_code = bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W];
        wq_ev_bank = bnk_ev_bank[s*ARD_BANK_W+:ARD_BANK_W];
        if (bnk_ev_valid[s] && bnk_ev_rank[s] == txq_wq_rank[e] && (wq_ev_code == ARD_CMD_REFAB ||
            (wq_ev_code == ARD_CMD_REFPB &&
             (wq_ev_bank == wq_bank || (pair_org && (wq_ev_bank ^ 4'd8) == wq_bank)))))
          wq_ref_block[e] = 1'b1;
      end
    end
  end

  // Let a real-time write-back count as due, and as a due read's blocker, only while no refresh holds
  // or occupies its bank. It cannot issue then, and its write bar would hold back every other write
  // for the whole RFC.
  wire [ARD_WQ_N-1:0] wq_prio = wq_hold | (wq_rt_wb & ~wq_ref_block);

  assign sch_wq_due = wq_inherit;

  // Mark the entry whose issue is reported. It stops counting in that cycle, a cycle before the
  // queue frees it.
  reg [ENT_N-1:0] ent_issued;
  always @* begin
    ent_issued = {ENT_N{1'b0}};
    if (bnk_col_issue_valid) ent_issued[{bnk_col_issue_wr, bnk_col_issue_idx}] = 1'b1;
  end

  // Hold rows and bar writes only for due entries that can issue. An entry counts from the first
  // cycle in which it is due and ready, and keeps counting until it issues or stops being due,
  // because after that its ready flag drops only for a forward copy or the read hold after a PHY
  // fault, and both end by themselves. A due entry that waits for another entry holds nothing, so
  // whatever it waits for can take its bank.
  wire [ENT_N-1:0] ent_due_wait = {wq_prio, qos_rq_due} & ent_valid;
  reg [ENT_N-1:0] ent_live_q;
  wire [ENT_N-1:0] ent_live = ent_due_wait & (ent_ready | ent_live_q);
  wire [ENT_N-1:0] ent_due = ent_live & ~ent_issued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_live_q <= {ENT_N{1'b0}};
    end else begin
      ent_live_q <= ent_due;
    end
  end

  // Let a real-time write-back that can issue turn the column picker to writes, as a write that a
  // read depends on does. Due reads would otherwise keep the picker in read mode while the
  // write-back holds its row, and a due miss of that bank would wait for good.
  wire rt_wb_live = |(ent_due[ENT_N-1:ARD_RQ_N] & wq_rt_wb);

  // Bar the other writes while a read is due, a write inherits a late read's priority, or a
  // real-time write-back can issue
  reg wq_pass_hold_q;
  reg due_rd_any_q;
  reg rt_wb_live_q;
  wire due_any = due_rd_any_q || wq_pass_hold_q || rt_wb_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_pass_hold_q <= 1'b0;
      rt_wb_live_q <= 1'b0;
    end else begin
      wq_pass_hold_q <= |(wq_pass_q & ~txq_wq_ecc_wait);
      rt_wb_live_q <= rt_wb_live;
    end
  end

  // Switch the aged turns of the column picker off while a read is due or a write inherits a late
  // read's priority, whether or not it can issue, and while a late read meets a write drain. Such a
  // drain may be the one for a refused real-time lookup, whose write-back the bound lets wait for
  // one turnaround into write mode only.
  reg late_rd_any_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_rd_any_q <= 1'b0;
    end else begin
      late_rd_any_q <= |(txq_rq_valid & qos_rq_late);
    end
  end
  wire aged_off = due_rd_any_q || wq_pass_hold_q || rt_wb_live_q || (|wq_inherit) ||
      (late_rd_any_q && ecc_wb_drain);

  reg [RB_W*ENT_N-1:0] rb_plane;
  always @* begin
    for (e = 0; e < ARD_RQ_N; e = e + 1) begin
      for (b = 0; b < ARD_BANK_W; b = b + 1) rb_plane[b*ENT_N+e] = txq_rq_bank[e*ARD_BANK_W+b];
      rb_plane[ARD_BANK_W*ENT_N+e] = txq_rq_rank[e];
    end
    for (e = 0; e < ARD_WQ_N; e = e + 1) begin
      for (b = 0; b < ARD_BANK_W; b = b + 1) begin
        rb_plane[b*ENT_N+ARD_RQ_N+e] = txq_wq_bank[e*ARD_BANK_W+b];
      end
      rb_plane[ARD_BANK_W*ENT_N+ARD_RQ_N+e] = txq_wq_rank[e];
    end
  end

  // Mark the entry whose own ACT opened its row, until its column command issues or the row closes.
  // An aged miss may close a row for any other hit. Two aged entries of one bank then cannot close
  // each other's row, and hits queued after an aged miss never keep the row against it.
  reg [ENT_N-1:0] ent_own_q;

  // Summarize waiting entries per bank
  wire [NRB*ENT_PAD-1:0] bank_hit_vec;
  wire [NRB-1:0] bank_due_hit;
  wire [NRB-1:0] bank_due_miss;
  wire [NRB-1:0] bank_due_wait;
  wire [NRB-1:0] bank_ready_hit;
  wire [NRB-1:0] bank_aged_own;
  wire [NRB-1:0] bank_aged_miss;
  wire [NRB-1:0] bank_pend;
  generate
    for (g = 0; g < NRB; g = g + 1) begin : g_bank_sum
      localparam [RB_W-1:0] RB = g;
      wire [ENT_N-1:0] match = ent_valid &
          (rb_plane[0*ENT_N+:ENT_N] ^ {ENT_N{!RB[0]}}) & (rb_plane[1*ENT_N+:ENT_N] ^ {ENT_N{!RB[1]}}) &
          (rb_plane[2*ENT_N+:ENT_N] ^ {ENT_N{!RB[2]}}) & (rb_plane[3*ENT_N+:ENT_N] ^ {ENT_N{!RB[3]}}) &
          (rb_plane[4*ENT_N+:ENT_N] ^ {ENT_N{!RB[4]}});
      assign bank_hit_vec[g*ENT_PAD+:ENT_PAD] = {{(ENT_PAD - ENT_N) {1'b0}}, match & ent_hit};
      assign bank_due_hit[g] = |(match & ent_due & ent_hit);
      assign bank_due_miss[g] = |(match & ent_due & ~ent_hit);
      assign bank_due_wait[g] = |(match & ent_due_wait & ~ent_issued);
      assign bank_ready_hit[g] = |(match & ent_hit & ent_ready);
      assign bank_aged_own[g] = |(match & ent_hit & ent_ready & ent_aged & ent_own_q & ~ent_issued);
      assign bank_aged_miss[g] = |(match & ~ent_hit & ent_ready & ent_aged);
      assign bank_pend[g] = |match;
    end
  endgenerate

  wire [NRB-1:0] bank_hit_any;
  wire [NRB-1:0] bank_hit_multi;
  generate
    for (g = 0; g < NRB; g = g + 1) begin : g_bank_hits
      ard_sch_any2 #(
          .N(ENT_PAD)
      ) u_hits (
          .req  (bank_hit_vec[g*ENT_PAD+:ENT_PAD]),
          .any  (bank_hit_any[g]),
          .multi(bank_hit_multi[g])
      );
    end
  endgenerate

  // Let a due hit read its open row while the urgent refresh waits for that row's tRAS anyway.
  // Holding it there would close the row it was just opened for and add tRAS, tRPab, tRFCab and
  // tRCD to the due read. The window is the row's tRC from its ACT, which column commands do not
  // extend, so a run of due hits delays the refresh by at most tRC + B + tRTP from that ACT.
  reg [NRB-1:0] ref_hold_rd_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hold_rd_q <= {NRB{1'b0}};
    end else begin
      ref_hold_rd_q <= ref_hold & ~(bank_due_hit & ~bnk_rowtmr_soon);
    end
  end

  reg [NRB-1:0] bank_hit_any_q;
  reg [NRB-1:0] bank_hit_multi_q;
  reg [NRB-1:0] bank_due_hit_q;
  reg [NRB-1:0] bank_due_miss_q;
  reg [NRB-1:0] bank_due_wait_q;
  reg [NRB-1:0] bank_ready_hit_q;
  reg [NRB-1:0] bank_aged_own_q;
  reg [NRB-1:0] bank_aged_miss_q;
  reg [NRB-1:0] bank_pend_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_hit_any_q <= {NRB{1'b0}};
      bank_hit_multi_q <= {NRB{1'b0}};
      bank_due_hit_q <= {NRB{1'b0}};
      bank_due_miss_q <= {NRB{1'b0}};
      bank_due_wait_q <= {NRB{1'b0}};
      bank_ready_hit_q <= {NRB{1'b0}};
      bank_aged_own_q <= {NRB{1'b0}};
      bank_aged_miss_q <= {NRB{1'b0}};
      bank_pend_q <= {NRB{1'b0}};
      due_rd_any_q <= 1'b0;
    end else begin
      bank_hit_any_q <= bank_hit_any;
      bank_hit_multi_q <= bank_hit_multi;
      bank_due_hit_q <= bank_due_hit;
      bank_due_miss_q <= bank_due_miss;
      bank_due_wait_q <= bank_due_wait;
      bank_ready_hit_q <= bank_ready_hit;
      bank_aged_own_q <= bank_aged_own;
      bank_aged_miss_q <= bank_aged_miss;
      bank_pend_q <= bank_pend;
      due_rd_any_q <= |(txq_rq_valid & qos_rq_due);
    end
  end

  // Count idle cycles of every open bank
  reg [NRB-1:0] bank_touch;
  always @* begin
    bank_touch = {NRB{1'b0}};
    for (s = 0; s < ARD_NRANK; s = s + 1) begin
      if (bnk_ev_valid[s] && (bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_ACT ||
                              bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_RD ||
                              bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_WR ||
                              bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_MWR))
        bank_touch[{bnk_ev_rank[s], bnk_ev_bank[s*ARD_BANK_W+:ARD_BANK_W]}] = 1'b1;
    end
  end

  reg [NRB*IDLE_W-1:0] idle_cnt_q;
  reg [NRB-1:0] bank_idle_close;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cnt_q <= {(NRB * IDLE_W) {1'b0}};
    end else begin
      for (b = 0; b < NRB; b = b + 1) begin
        if (bank_touch[b] || !bnk_open[b]) idle_cnt_q[b*IDLE_W+:IDLE_W] <= {IDLE_W{1'b0}};
        else if (idle_cnt_q[b*IDLE_W+:IDLE_W] != {IDLE_W{1'b1}})
          idle_cnt_q[b*IDLE_W+:IDLE_W] <= idle_cnt_q[b*IDLE_W+:IDLE_W] + 1'b1;
      end
    end
  end

  always @* begin
    for (b = 0; b < NRB; b = b + 1) begin
      case (csr_page_policy)
        ARD_PAGE_CLOSED: bank_idle_close[b] = idle_cnt_q[b*IDLE_W+:IDLE_W] >= CLOSED_IDLE;
        ARD_PAGE_TIMER:  bank_idle_close[b] = idle_cnt_q[b*IDLE_W+:IDLE_W] >= csr_page_timer;
        default:         bank_idle_close[b] = 1'b0;
      endcase
    end
  end

  // Treat the entry whose activate was just issued as a hit one cycle before the queue does
  wire [ARD_NRANK-1:0] row_own;
  wire [ARD_NRANK*ENT_W-1:0] row_entry;
  reg [ARD_NRANK-1:0] row_own_q;
  reg [ARD_NRANK*ENT_W-1:0] row_entry_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_own_q   <= {ARD_NRANK{1'b0}};
      row_entry_q <= {(ARD_NRANK * ENT_W) {1'b0}};
    end else begin
      row_own_q   <= row_own & sch_row_valid;
      row_entry_q <= row_entry;
    end
  end

  reg [ENT_N-1:0] ent_act_hit;
  reg ev_rank;
  always @* begin
    ent_act_hit = {ENT_N{1'b0}};
    for (s = 0; s < ARD_NRANK; s = s + 1) begin
      ev_rank = bnk_ev_rank[s];
      if (bnk_ev_valid[s] && bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_ACT && row_own_q[ev_rank])
        ent_act_hit[row_entry_q[ev_rank*ENT_W+:ENT_W]] = 1'b1;
    end
  end
  // Keep the owner mark through the cycle in which the queue's hit flag follows the ACT
  reg [ENT_N-1:0] ent_act_hit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_act_hit_q <= {ENT_N{1'b0}};
      ent_own_q <= {ENT_N{1'b0}};
    end else begin
      ent_act_hit_q <= ent_act_hit;
      ent_own_q <= ent_act_hit | (ent_own_q & ent_valid & ~ent_issued & (ent_hit | ent_act_hit_q));
    end
  end

  // Flag banks that a refresh occupies, from its REFAB or REFPB until the bank's own ACT timer runs
  // out. The look-ahead of the timer trails the refresh by a cycle, so it is not read in the cycle
  // after the refresh.
  reg [NRB-1:0] ref_start_q;
  reg [ARD_CMD_W-1:0] ev_code;
  reg [ARD_BANK_W-1:0] ev_bank;
  always @* begin
    ref_start = {NRB{1'b0}};
    for (s = 0; s < ARD_NRANK; s = s + 1) begin
      ev_code = bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W];
      ev_bank = bnk_ev_bank[s*ARD_BANK_W+:ARD_BANK_W];
      if (bnk_ev_valid[s] && ev_code == ARD_CMD_REFAB) begin
        for (b = 0; b < ARD_NBANK; b = b + 1) ref_start[{bnk_ev_rank[s], b[ARD_BANK_W-1:0]}] = 1'b1;
      end
      if (bnk_ev_valid[s] && ev_code == ARD_CMD_REFPB) begin
        ref_start[{bnk_ev_rank[s], ev_bank}] = 1'b1;
        if (pair_org) ref_start[{bnk_ev_rank[s], ev_bank ^ 4'd8}] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_start_q <= {NRB{1'b0}};
      ref_busy_q  <= {NRB{1'b0}};
    end else begin
      ref_start_q <= ref_start;
      ref_busy_q  <= ref_start | (ref_busy_q & ~(bnk_rowtmr_soon & ~ref_start_q));
    end
  end

  // Mark banks activated in the last two cycles, whose hit summaries are not yet complete
  reg [NRB-1:0] bank_act_ev;
  always @* begin
    bank_act_ev = {NRB{1'b0}};
    for (s = 0; s < ARD_NRANK; s = s + 1) begin
      if (bnk_ev_valid[s] && bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_ACT)
        bank_act_ev[{bnk_ev_rank[s], bnk_ev_bank[s*ARD_BANK_W+:ARD_BANK_W]}] = 1'b1;
    end
  end

  // Flag each rank whose row sub-controller had a PRE or ACT issued in the previous cycle
  reg [ARD_NRANK-1:0] row_taken;
  always @* begin
    row_taken = {ARD_NRANK{1'b0}};
    for (s = 0; s < ARD_NRANK; s = s + 1) begin
      if (bnk_ev_valid[s] && (bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_ACT ||
                              bnk_ev_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_PRE))
        row_taken[bnk_ev_rank[s]] = 1'b1;
    end
  end

  reg [NRB-1:0] bank_fresh_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_fresh_q <= {NRB{1'b0}};
    else bank_fresh_q <= bank_act_ev;
  end
  wire [NRB-1:0] bank_fresh = bank_act_ev | bank_fresh_q;

  wire [ARD_RQ_N-1:0] col_rq_hit = txq_rq_hit | ent_act_hit[ARD_RQ_N-1:0];
  wire [ARD_WQ_N-1:0] col_wq_hit = txq_wq_hit | ent_act_hit[ENT_N-1:ARD_RQ_N];

  // Column picker
  wire col_pipe_busy;
  wire wr_pref;
  ard_sch_col u_col (
      .clk(clk),
      .rst_n(rst_n),
      .csr_page_policy(csr_page_policy),
      // Drain writes for an ECC write-back that lookups wait for, whatever the watermarks
      .csr_wr_hi(ecc_wb_drain ? 6'd0 : csr_wr_hi),
      .csr_wr_lo(ecc_wb_drain ? 6'd0 : csr_wr_lo),
      .csr_rank_group(csr_rank_group),
      .csr_two_ranks(csr_two_ranks),
      .csr_bl32(csr_bl32),
      .txq_rq_valid(txq_rq_valid),
      .txq_rq_ready(txq_rq_ready),
      .txq_rq_hit(col_rq_hit),
      .txq_rq_rank(txq_rq_rank),
      .txq_rq_bank(txq_rq_bank),
      .txq_rq_row(txq_rq_row),
      .txq_rq_col(txq_rq_col),
      .txq_rq_class(txq_rq_class),
      .txq_rq_rbl(txq_rq_rbl),
      .txq_wq_valid(txq_wq_valid),
      .txq_wq_ready(txq_wq_ready),
      .txq_wq_hit(col_wq_hit),
      .txq_wq_rank(txq_wq_rank),
      .txq_wq_bank(txq_wq_bank),
      .txq_wq_row(txq_wq_row),
      .txq_wq_col(txq_wq_col),
      .txq_wq_class(txq_wq_class),
      .txq_wq_wbl(txq_wq_wbl),
      .txq_wq_mask(txq_wq_mask),
      .txq_wq_blocks_rd(wq_prio),
      .txq_rd_dep_wr(txq_rd_dep_wr || rt_wb_live),
      .qos_rq_age(qos_rq_age),
      .qos_rq_due(qos_rq_due),
      .qos_rq_aged(qos_rq_aged),
      .qos_wq_age(qos_wq_age),
      .qos_wq_aged(qos_wq_aged),
      .bnk_rd_soon(bnk_rd_soon & ~ref_hold_rd_q),
      .bnk_wr_soon(bnk_wr_soon & ~ref_hold_q),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(bnk_col_issue_wr),
      .bnk_col_issue_idx(bnk_col_issue_idx),
      .bnk_col_drop_valid(bnk_col_drop_valid),
      .bnk_col_drop_wr(bnk_col_drop_wr),
      .bnk_col_drop_idx(bnk_col_drop_idx),
      .sch_hit_multi(bank_hit_multi_q),
      .sch_bank_fresh(bank_fresh_q),
      .sch_due_miss(bank_due_miss_q),
      .sch_aged_miss(bank_aged_miss_q & ~bank_aged_own_q & bnk_open),
      .sch_rq_own(ent_own_q[ARD_RQ_N-1:0]),
      .sch_wq_own(ent_own_q[ENT_N-1:ARD_RQ_N]),
      .sch_due_rd_any(due_any),
      .sch_wq_due_live(ent_live_q[ENT_N-1:ARD_RQ_N]),
      .sch_aged_off(aged_off),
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
      .sch_rq_busy(sch_rq_busy),
      .sch_wq_busy(sch_wq_busy),
      .sch_col_pipe_busy(col_pipe_busy),
      .sch_wr_pref(wr_pref)
  );

  // Row sub-controllers, one per rank, so that one rank precharges, activates and refreshes
  // while the other transfers data (the packet-buffer thesis, section 6.2). Their due flags are
  // those of the entries that can issue, so a due entry that waits neither opens nor closes a row.
  generate
    for (g = 0; g < ARD_NRANK; g = g + 1) begin : g_rank
      ard_sch_row #(
          .RANK(g)
      ) u_row (
          .clk(clk),
          .rst_n(rst_n),
          .csr_bank_org(csr_bank_org),
          .txq_rq_valid(txq_rq_valid),
          .txq_rq_ready(txq_rq_ready),
          .txq_rq_hit(txq_rq_hit),
          .txq_rq_rank(txq_rq_rank),
          .txq_rq_bank(txq_rq_bank),
          .txq_rq_row(txq_rq_row),
          .txq_rq_class(txq_rq_class),
          .txq_wq_valid(txq_wq_valid),
          .txq_wq_ready(txq_wq_ready),
          .txq_wq_hit(txq_wq_hit),
          .txq_wq_rank(txq_wq_rank),
          .txq_wq_bank(txq_wq_bank),
          .txq_wq_row(txq_wq_row),
          .txq_wq_class(txq_wq_class),
          .txq_wq_blocks_rd(ent_live[ENT_N-1:ARD_RQ_N]),
          .qos_rq_age(qos_rq_age),
          .qos_rq_due(ent_live[ARD_RQ_N-1:0]),
          .qos_rq_aged(qos_rq_aged),
          .qos_wq_age(qos_wq_age),
          .qos_wq_aged(qos_wq_aged),
          .sch_due_rd_any(due_any),
          .sch_wr_pref(wr_pref),
          .bank_hit_any(bank_hit_any_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_ready_hit(bank_ready_hit_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_aged_own(bank_aged_own_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_due_hit(bank_due_hit_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_due_miss(bank_due_miss_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_due_wait(bank_due_wait_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_pend(bank_pend_q[g*ARD_NBANK+:ARD_NBANK]),
          .bank_idle_close(bank_idle_close[g*ARD_NBANK+:ARD_NBANK]),
          .bank_fresh(bank_fresh[g*ARD_NBANK+:ARD_NBANK]),
          .bank_open(bnk_open[g*ARD_NBANK+:ARD_NBANK]),
          .bank_open_row(bnk_open_row[g*ARD_NBANK*ARD_ROW_W+:ARD_NBANK*ARD_ROW_W]),
          .bank_act_soon(bnk_act_soon[g*ARD_NBANK+:ARD_NBANK]),
          .bank_pre_soon(bnk_pre_soon[g*ARD_NBANK+:ARD_NBANK]),
          .bank_rowtmr_soon(bnk_rowtmr_soon[g*ARD_NBANK+:ARD_NBANK]),
          .rank_prea_soon(bnk_prea_soon[g]),
          .rank_pbr_soon(bnk_pbr_soon[g]),
          .ref_req(ref_req[g]),
          .ref_urgent(ref_urgent[g]),
          .ref_pb(ref_pb),
          .ref_bank(ref_bank[g*ARD_BANK_W+:ARD_BANK_W]),
          .pwr_valid(ref_pwr_valid[g]),
          .pwr_code(ref_pwr_code[g*ARD_CMD_W+:ARD_CMD_W]),
          .pwr_down(ref_pwr_down[g]),
          .rank_pending(txq_rank_pending[g]),
          .row_taken(row_taken[g]),
          .row_valid(sch_row_valid[g]),
          .row_code(sch_row_code[g*ARD_CMD_W+:ARD_CMD_W]),
          .row_bank(sch_row_bank[g*ARD_BANK_W+:ARD_BANK_W]),
          .row_row(sch_row_row[g*ARD_ROW_W+:ARD_ROW_W]),
          .row_urgent(sch_row_urgent[g]),
          .row_own(row_own[g]),
          .row_entry(row_entry[g*ENT_W+:ENT_W]),
          .row_ref_hold(ref_hold[g*ARD_NBANK+:ARD_NBANK])
      );
    end
  endgenerate

  assign sch_pipe_busy = col_pipe_busy;

  // Counter tap: some queued entry has its row open
  assign sch_row_hit_any = |bank_hit_any_q;

endmodule
