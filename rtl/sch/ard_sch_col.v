// Column command picker

module ard_sch_col (
    clk,
    rst_n,
    csr_page_policy,
    csr_wr_hi,
    csr_wr_lo,
    csr_rank_group,
    csr_two_ranks,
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
    txq_wq_blocks_rd,
    txq_rd_dep_wr,
    qos_rq_age,
    qos_rq_due,
    qos_rq_aged,
    qos_wq_age,
    qos_wq_aged,
    bnk_rd_soon,
    bnk_wr_soon,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_col_drop_valid,
    bnk_col_drop_wr,
    bnk_col_drop_idx,
    sch_hit_multi,
    sch_bank_fresh,
    sch_due_miss,
    sch_aged_miss,
    sch_rq_own,
    sch_wq_own,
    sch_due_rd_any,
    sch_wq_due_live,
    sch_aged_off,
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
    sch_rq_busy,
    sch_wq_busy,
    sch_col_pipe_busy,
    sch_wr_pref
);

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NRB = ARD_NRANK * ARD_NBANK;
  localparam RB_W = ARD_RANK_W + ARD_BANK_W;
  localparam GRP_N = 8;
  localparam GRP_W = 3;
  localparam RQ_GRPS = ARD_RQ_N / GRP_N;
  localparam WQ_GRPS = ARD_WQ_N / GRP_N;
  localparam KEY_W = 2 + ARD_AGE_W;
  localparam HOLD_W = 2;
  localparam CNT_WQ_W = ARD_WQ_W + 1;
  localparam GROUP_CNT_W = 8;
  localparam TURN_W = 7;
  localparam [TURN_W-1:0] TURN = 7'd64;
  localparam GRP_CNT_W = 4;

  input clk;
  input rst_n;
  input [1:0] csr_page_policy;
  input [5:0] csr_wr_hi;
  input [5:0] csr_wr_lo;
  input [GROUP_CNT_W-1:0] csr_rank_group;
  input csr_two_ranks;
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
  input [ARD_WQ_N-1:0] txq_wq_blocks_rd;
  input txq_rd_dep_wr;
  input [ARD_RQ_N*ARD_AGE_W-1:0] qos_rq_age;
  input [ARD_RQ_N-1:0] qos_rq_due;
  input [ARD_RQ_N-1:0] qos_rq_aged;
  input [ARD_WQ_N*ARD_AGE_W-1:0] qos_wq_age;
  input [ARD_WQ_N-1:0] qos_wq_aged;

  input [NRB-1:0] bnk_rd_soon;
  input [NRB-1:0] bnk_wr_soon;
  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [ARD_RQ_W-1:0] bnk_col_issue_idx;
  input bnk_col_drop_valid;
  input bnk_col_drop_wr;
  input [ARD_RQ_W-1:0] bnk_col_drop_idx;
  input [NRB-1:0] sch_hit_multi;
  input [NRB-1:0] sch_bank_fresh;
  input [NRB-1:0] sch_due_miss;
  input [NRB-1:0] sch_aged_miss;
  input [ARD_RQ_N-1:0] sch_rq_own;
  input [ARD_WQ_N-1:0] sch_wq_own;
  input sch_due_rd_any;
  input [ARD_WQ_N-1:0] sch_wq_due_live;
  input sch_aged_off;

  output reg sch_col_valid;
  output reg sch_col_wr;
  output reg [ARD_RQ_W-1:0] sch_col_idx;
  output reg [ARD_RANK_W-1:0] sch_col_rank;
  output reg [ARD_BANK_W-1:0] sch_col_bank;
  output reg [ARD_ROW_W-1:0] sch_col_row;
  output reg [ARD_COL_W-1:0] sch_col_colad;
  output reg sch_col_ap;
  output reg [ARD_TAG_W-1:0] sch_col_tag;
  output reg [ARD_WBL_W-1:0] sch_col_wbl;
  output reg [ARD_MASK_W-1:0] sch_col_mask;
  output [ARD_RQ_N-1:0] sch_rq_busy;
  output [ARD_WQ_N-1:0] sch_wq_busy;
  output sch_col_pipe_busy;
  output sch_wr_pref;

  integer e;
  integer k;
  genvar g;

  // Direction, rank group and spacing state
  reg wr_mode_q;
  reg cur_rank_q;
  reg [GROUP_CNT_W-1:0] group_cnt_q;
  reg [HOLD_W-1:0] hold_q;
  reg [ARD_RQ_N-1:0] rq_sel_busy_q;
  reg [ARD_WQ_N-1:0] wq_sel_busy_q;

  // Stage one results
  reg s1_wr_q;
  reg [RQ_GRPS-1:0] s1_rq_valid_q;
  reg [RQ_GRPS*GRP_W-1:0] s1_rq_idx_q;
  reg [RQ_GRPS*KEY_W-1:0] s1_rq_key_q;
  reg [WQ_GRPS-1:0] s1_wq_valid_q;
  reg [WQ_GRPS*GRP_W-1:0] s1_wq_idx_q;
  reg [WQ_GRPS*KEY_W-1:0] s1_wq_key_q;
  reg [ARD_RQ_N-1:0] s1_rq_onehot_q;
  reg [ARD_WQ_N-1:0] s1_wq_onehot_q;
  reg [RQ_GRPS*RB_W-1:0] s1_rq_rb_q;
  reg [WQ_GRPS*RB_W-1:0] s1_wq_rb_q;

  // Priority kept across a dropped due read
  reg [KEY_W-1:0] col_key_q;
  reg due_drop_q;

  // Queue summaries for the direction and rank decisions
  reg [ARD_NRANK-1:0] rd_avail_rank_q;
  reg [ARD_NRANK-1:0] wr_avail_rank_q;
  reg [ARD_NRANK-1:0] due_rd_avail_rank_q;
  reg blocker_avail_q;
  reg aged_rd_q;
  reg aged_wr_q;
  reg dep_q;
  reg [WQ_GRPS*GRP_CNT_W-1:0] wq_grp_count_q;

  // Qualify read entries. From the cycle after a read falls due, an entry that is not due takes no
  // column command on a bank that holds a due miss, so that a stream of hits cannot keep pushing
  // out the due read's precharge. An aged miss holds its bank the same way, unless the row was
  // opened for an aged hit, and the entry whose own ACT opened the row is let through, or a held
  // owner would lose its row again and again. Held entries do not count for the direction, the rank
  // or the aged turns.
  reg [ARD_RQ_N-1:0] rq_avail;
  reg [ARD_RQ_N-1:0] rq_live;
  reg [ARD_RQ_N-1:0] rq_elig;
  reg [ARD_RQ_N*KEY_W-1:0] rq_key;
  reg [RB_W-1:0] rq_rb;
  reg rq_rank_ok;
  always @* begin
    for (e = 0; e < ARD_RQ_N; e = e + 1) begin
      rq_rb = {txq_rq_rank[e], txq_rq_bank[e*ARD_BANK_W+:ARD_BANK_W]};
      rq_rank_ok = !csr_two_ranks || (txq_rq_rank[e] == cur_rank_q);
      rq_avail[e] = txq_rq_valid[e] && txq_rq_ready[e] && txq_rq_hit[e] && !rq_sel_busy_q[e];
      rq_live[e] = rq_avail[e] && (qos_rq_due[e] || !sch_due_miss[rq_rb]) &&
          (qos_rq_due[e] || sch_rq_own[e] || !sch_aged_miss[rq_rb]);
      rq_elig[e] = rq_live[e] && !wr_mode_q && rq_rank_ok && bnk_rd_soon[rq_rb];
      rq_key[e*KEY_W+:KEY_W] = {
        qos_rq_due[e],
        qos_rq_aged[e] || (txq_rq_class[e*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_LL),
        qos_rq_age[e*ARD_AGE_W+:ARD_AGE_W]
      };
    end
  end

  // Qualify write entries
  reg [ARD_WQ_N-1:0] wq_avail;
  reg [ARD_WQ_N-1:0] wq_live;
  reg [ARD_WQ_N-1:0] wq_elig;
  reg [ARD_WQ_N*KEY_W-1:0] wq_key;
  reg [RB_W-1:0] wq_rb;
  reg wq_rank_ok;
  always @* begin
    for (e = 0; e < ARD_WQ_N; e = e + 1) begin
      wq_rb = {txq_wq_rank[e], txq_wq_bank[e*ARD_BANK_W+:ARD_BANK_W]};
      wq_rank_ok = !csr_two_ranks || (txq_wq_rank[e] == cur_rank_q);
      wq_avail[e] = txq_wq_valid[e] && txq_wq_ready[e] && txq_wq_hit[e] && !wq_sel_busy_q[e];
      wq_live[e] = wq_avail[e] && (txq_wq_blocks_rd[e] || !sch_due_miss[wq_rb]) &&
          (txq_wq_blocks_rd[e] || sch_wq_own[e] || !sch_aged_miss[wq_rb]);
      wq_elig[e] = wq_live[e] && wr_mode_q && wq_rank_ok && bnk_wr_soon[wq_rb] &&
          (!sch_due_rd_any || txq_wq_blocks_rd[e]);
      wq_key[e*KEY_W+:KEY_W] = {
        sch_due_rd_any && txq_wq_blocks_rd[e],
        qos_wq_aged[e] || (txq_wq_class[e*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_LL),
        qos_wq_age[e*ARD_AGE_W+:ARD_AGE_W]
      };
    end
  end

  // Pick a winner per group of eight
  wire [RQ_GRPS-1:0] s1_rq_valid;
  wire [ARD_RQ_N-1:0] s1_rq_hot;
  wire [RQ_GRPS*GRP_W-1:0] s1_rq_idx;
  wire [RQ_GRPS*KEY_W-1:0] s1_rq_key;
  wire [WQ_GRPS-1:0] s1_wq_valid;
  wire [ARD_WQ_N-1:0] s1_wq_hot;
  wire [WQ_GRPS*GRP_W-1:0] s1_wq_idx;
  wire [WQ_GRPS*KEY_W-1:0] s1_wq_key;

  generate
    for (g = 0; g < RQ_GRPS; g = g + 1) begin : g_rq_grp
      ard_sch_pick #(
          .N(GRP_N),
          .IDX_W(GRP_W),
          .KEY_W(KEY_W)
      ) u_pick (
          .req_valid(rq_elig[g*GRP_N+:GRP_N]),
          .req_key(rq_key[g*GRP_N*KEY_W+:GRP_N*KEY_W]),
          .pick_valid(s1_rq_valid[g]),
          .pick_hot(s1_rq_hot[g*GRP_N+:GRP_N]),
          .pick_idx(s1_rq_idx[g*GRP_W+:GRP_W]),
          .pick_key(s1_rq_key[g*KEY_W+:KEY_W])
      );
    end
    for (g = 0; g < WQ_GRPS; g = g + 1) begin : g_wq_grp
      ard_sch_pick #(
          .N(GRP_N),
          .IDX_W(GRP_W),
          .KEY_W(KEY_W)
      ) u_pick (
          .req_valid(wq_elig[g*GRP_N+:GRP_N]),
          .req_key(wq_key[g*GRP_N*KEY_W+:GRP_N*KEY_W]),
          .pick_valid(s1_wq_valid[g]),
          .pick_hot(s1_wq_hot[g*GRP_N+:GRP_N]),
          .pick_idx(s1_wq_idx[g*GRP_W+:GRP_W]),
          .pick_key(s1_wq_key[g*KEY_W+:KEY_W])
      );
    end
  endgenerate

  // Mark stage one winners for the busy export
  reg [RQ_GRPS*RB_W-1:0] s1_rq_rb;
  reg [WQ_GRPS*RB_W-1:0] s1_wq_rb;
  reg [ARD_RQ_W-1:0] s1_rq_entry;
  reg [ARD_WQ_W-1:0] s1_wq_entry;
  always @* begin
    for (k = 0; k < RQ_GRPS; k = k + 1) begin
      s1_rq_entry = {k[GRP_W-1:0], s1_rq_idx[k*GRP_W+:GRP_W]};
      s1_rq_rb[k*RB_W+:RB_W] = {
        txq_rq_rank[s1_rq_entry], txq_rq_bank[s1_rq_entry*ARD_BANK_W+:ARD_BANK_W]
      };
    end
    for (k = 0; k < WQ_GRPS; k = k + 1) begin
      s1_wq_entry = {k[GRP_W-2:0], s1_wq_idx[k*GRP_W+:GRP_W]};
      s1_wq_rb[k*RB_W+:RB_W] = {
        txq_wq_rank[s1_wq_entry], txq_wq_bank[s1_wq_entry*ARD_BANK_W+:ARD_BANK_W]
      };
    end
  end

  // Count a due write that could issue as available for the direction while a forward copy locks
  // it, so that a run of short locks does not turn the picker back to reads each time
  reg [ARD_WQ_N-1:0] wq_keep;
  always @* begin
    for (e = 0; e < ARD_WQ_N; e = e + 1) begin
      wq_keep[e] = wq_avail[e] ||
          (txq_wq_valid[e] && sch_wq_due_live[e] && txq_wq_hit[e] && !wq_sel_busy_q[e]);
    end
  end

  // Summarize the queues
  wire [ARD_WQ_N-1:0] wq_avail_now = (wq_live | (wq_keep & txq_wq_blocks_rd)) &
      (txq_wq_blocks_rd | {ARD_WQ_N{!sch_due_rd_any}});
  wire [ARD_NRANK-1:0] rd_avail_rank = {|(rq_live & txq_rq_rank), |(rq_live & ~txq_rq_rank)};
  wire [ARD_NRANK-1:0] wr_avail_rank = {
    |(wq_avail_now & txq_wq_rank), |(wq_avail_now & ~txq_wq_rank)
  };
  wire [ARD_NRANK-1:0] due_rd_avail_rank = {
    |(rq_avail & qos_rq_due & txq_rq_rank), |(rq_avail & qos_rq_due & ~txq_rq_rank)
  };
  reg [WQ_GRPS*GRP_CNT_W-1:0] wq_grp_count;
  always @* begin
    for (k = 0; k < WQ_GRPS; k = k + 1) begin
      wq_grp_count[k*GRP_CNT_W+:GRP_CNT_W] = {GRP_CNT_W{1'b0}};
      for (e = 0; e < GRP_N; e = e + 1) begin
        wq_grp_count[k*GRP_CNT_W+:GRP_CNT_W] = wq_grp_count[k*GRP_CNT_W+:GRP_CNT_W] +
            {{(GRP_CNT_W - 1) {1'b0}}, txq_wq_valid[k*GRP_N+e]};
      end
    end
  end

  // Register stage one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_wr_q <= 1'b0;
      s1_rq_valid_q <= {RQ_GRPS{1'b0}};
      s1_wq_valid_q <= {WQ_GRPS{1'b0}};
      s1_rq_onehot_q <= {ARD_RQ_N{1'b0}};
      s1_wq_onehot_q <= {ARD_WQ_N{1'b0}};
      rd_avail_rank_q <= {ARD_NRANK{1'b0}};
      wr_avail_rank_q <= {ARD_NRANK{1'b0}};
      due_rd_avail_rank_q <= {ARD_NRANK{1'b0}};
      blocker_avail_q <= 1'b0;
      aged_rd_q <= 1'b0;
      aged_wr_q <= 1'b0;
      dep_q <= 1'b0;
      wq_grp_count_q <= {(WQ_GRPS * GRP_CNT_W) {1'b0}};
    end else begin
      s1_wr_q <= wr_mode_q;
      s1_rq_valid_q <= s1_rq_valid;
      s1_wq_valid_q <= s1_wq_valid;
      s1_rq_onehot_q <= s1_rq_hot;
      s1_wq_onehot_q <= s1_wq_hot;
      rd_avail_rank_q <= rd_avail_rank;
      wr_avail_rank_q <= wr_avail_rank;
      due_rd_avail_rank_q <= due_rd_avail_rank;
      blocker_avail_q <= |(wq_keep & txq_wq_blocks_rd);
      aged_rd_q <= |(rq_live & qos_rq_aged);
      aged_wr_q <= |(wq_live & qos_wq_aged);
      dep_q <= txq_rd_dep_wr;
      wq_grp_count_q <= wq_grp_count;
    end
  end

  always @(posedge clk) begin
    s1_rq_idx_q <= s1_rq_idx;
    s1_rq_key_q <= s1_rq_key;
    s1_wq_idx_q <= s1_wq_idx;
    s1_wq_key_q <= s1_wq_key;
    s1_rq_rb_q  <= s1_rq_rb;
    s1_wq_rb_q  <= s1_wq_rb;
  end

  // Keep a dropped due read ahead of the reads it outranks. Until it can be picked again, two
  // cycles after the drop, a read group winner with a lower key may not go.
  wire due_drop = bnk_col_drop_valid && !bnk_col_drop_wr && col_key_q[KEY_W-1];
  wire due_hold = due_drop || due_drop_q;

  // Recheck group winners against the current entry state. The look-ahead bits include the
  // column command that was in the slots when stage one ran, so a winner that would reach the
  // slots inside its spacing is held back here instead of being dropped by the bank unit.
  // Each group winner's fields are read here too, beside the final pick.
  reg [RQ_GRPS-1:0] s2_rq_valid;
  reg [WQ_GRPS-1:0] s2_wq_valid;
  reg [ARD_RQ_W-1:0] s2_rq_entry;
  reg [ARD_WQ_W-1:0] s2_wq_entry;
  reg [RQ_GRPS-1:0] s2_rq_keep_open;
  reg [WQ_GRPS-1:0] s2_wq_keep_open;
  reg [RB_W-1:0] s2_group_rb;
  reg [RQ_GRPS*ARD_RQ_W-1:0] s2_rq_grp_idx;
  reg [RQ_GRPS*RB_W-1:0] s2_rq_grp_rb;
  reg [RQ_GRPS*ARD_ROW_W-1:0] s2_rq_grp_row;
  reg [RQ_GRPS*ARD_COL_W-1:0] s2_rq_grp_col;
  reg [RQ_GRPS*ARD_RBL_W-1:0] s2_rq_grp_rbl;
  reg [ARD_RQ_N-1:0] s2_rq_grp_hot;
  reg [WQ_GRPS*ARD_WQ_W-1:0] s2_wq_grp_idx;
  reg [WQ_GRPS*RB_W-1:0] s2_wq_grp_rb;
  reg [WQ_GRPS*ARD_ROW_W-1:0] s2_wq_grp_row;
  reg [WQ_GRPS*ARD_COL_W-1:0] s2_wq_grp_col;
  reg [WQ_GRPS*ARD_WBL_W-1:0] s2_wq_grp_wbl;
  reg [WQ_GRPS*ARD_MASK_W-1:0] s2_wq_grp_mask;
  reg [ARD_WQ_N-1:0] s2_wq_grp_hot;
  always @* begin
    for (k = 0; k < RQ_GRPS; k = k + 1) begin
      s2_rq_entry = {k[GRP_W-1:0], s1_rq_idx_q[k*GRP_W+:GRP_W]};
      s2_group_rb = {txq_rq_rank[s2_rq_entry], txq_rq_bank[s2_rq_entry*ARD_BANK_W+:ARD_BANK_W]};
      // Decide auto-precharge for every group winner ahead of the final pick
      s2_rq_keep_open[k] = sch_hit_multi[s2_group_rb] || sch_bank_fresh[s2_group_rb];
      s2_rq_valid[k] = s1_rq_valid_q[k] && !s1_wr_q && txq_rq_valid[s2_rq_entry] &&
          txq_rq_ready[s2_rq_entry] && txq_rq_hit[s2_rq_entry] && !rq_sel_busy_q[s2_rq_entry] &&
          bnk_rd_soon[s1_rq_rb_q[k*RB_W+:RB_W]] &&
          !(due_hold && s1_rq_key_q[k*KEY_W+:KEY_W] < col_key_q);
      s2_rq_grp_idx[k*ARD_RQ_W+:ARD_RQ_W] = s2_rq_entry;
      s2_rq_grp_rb[k*RB_W+:RB_W] = s2_group_rb;
      s2_rq_grp_row[k*ARD_ROW_W+:ARD_ROW_W] = txq_rq_row[s2_rq_entry*ARD_ROW_W+:ARD_ROW_W];
      s2_rq_grp_col[k*ARD_COL_W+:ARD_COL_W] = txq_rq_col[s2_rq_entry*ARD_COL_W+:ARD_COL_W];
      s2_rq_grp_rbl[k*ARD_RBL_W+:ARD_RBL_W] = txq_rq_rbl[s2_rq_entry*ARD_RBL_W+:ARD_RBL_W];
      for (e = 0; e < GRP_N; e = e + 1) begin
        s2_rq_grp_hot[k*GRP_N+e] = (s1_rq_idx_q[k*GRP_W+:GRP_W] == e[GRP_W-1:0]);
      end
    end
    for (k = 0; k < WQ_GRPS; k = k + 1) begin
      s2_wq_entry = {k[GRP_W-2:0], s1_wq_idx_q[k*GRP_W+:GRP_W]};
      s2_group_rb = {txq_wq_rank[s2_wq_entry], txq_wq_bank[s2_wq_entry*ARD_BANK_W+:ARD_BANK_W]};
      s2_wq_keep_open[k] = sch_hit_multi[s2_group_rb] || sch_bank_fresh[s2_group_rb];
      s2_wq_valid[k] = s1_wq_valid_q[k] && s1_wr_q && txq_wq_valid[s2_wq_entry] &&
          txq_wq_ready[s2_wq_entry] && txq_wq_hit[s2_wq_entry] && !wq_sel_busy_q[s2_wq_entry] &&
          bnk_wr_soon[s1_wq_rb_q[k*RB_W+:RB_W]];
      s2_wq_grp_idx[k*ARD_WQ_W+:ARD_WQ_W] = s2_wq_entry;
      s2_wq_grp_rb[k*RB_W+:RB_W] = s2_group_rb;
      s2_wq_grp_row[k*ARD_ROW_W+:ARD_ROW_W] = txq_wq_row[s2_wq_entry*ARD_ROW_W+:ARD_ROW_W];
      s2_wq_grp_col[k*ARD_COL_W+:ARD_COL_W] = txq_wq_col[s2_wq_entry*ARD_COL_W+:ARD_COL_W];
      s2_wq_grp_wbl[k*ARD_WBL_W+:ARD_WBL_W] = txq_wq_wbl[s2_wq_entry*ARD_WBL_W+:ARD_WBL_W];
      s2_wq_grp_mask[k*ARD_MASK_W+:ARD_MASK_W] = txq_wq_mask[s2_wq_entry*ARD_MASK_W+:ARD_MASK_W];
      for (e = 0; e < GRP_N; e = e + 1) begin
        s2_wq_grp_hot[k*GRP_N+e] = (s1_wq_idx_q[k*GRP_W+:GRP_W] == e[GRP_W-1:0]);
      end
    end
  end

  // Pick among the group winners as a one-hot, with the rule of the group pick: the larger key
  // wins and a tie goes to the lower group. The pairwise compares need only stage one registers,
  // so the late valid bits pass through one AND tree.
  wire [RQ_GRPS-1:0] s2_rq_win;
  wire [WQ_GRPS-1:0] s2_wq_win;
  genvar h;
  generate
    for (g = 0; g < RQ_GRPS; g = g + 1) begin : g_rq_final
      wire [RQ_GRPS-1:0] beats;
      for (h = 0; h < RQ_GRPS; h = h + 1) begin : g_other
        if (h < g) begin : g_lower
          assign beats[h] = !s2_rq_valid[h] ||
              (s1_rq_key_q[g*KEY_W+:KEY_W] > s1_rq_key_q[h*KEY_W+:KEY_W]);
        end else if (h > g) begin : g_higher
          assign beats[h] = !s2_rq_valid[h] ||
              (s1_rq_key_q[g*KEY_W+:KEY_W] >= s1_rq_key_q[h*KEY_W+:KEY_W]);
        end else begin : g_self
          assign beats[h] = 1'b1;
        end
      end
      assign s2_rq_win[g] = s2_rq_valid[g] && (&beats);
    end
    for (g = 0; g < WQ_GRPS; g = g + 1) begin : g_wq_final
      wire [WQ_GRPS-1:0] beats;
      for (h = 0; h < WQ_GRPS; h = h + 1) begin : g_other
        if (h < g) begin : g_lower
          assign beats[h] = !s2_wq_valid[h] ||
              (s1_wq_key_q[g*KEY_W+:KEY_W] > s1_wq_key_q[h*KEY_W+:KEY_W]);
        end else if (h > g) begin : g_higher
          assign beats[h] = !s2_wq_valid[h] ||
              (s1_wq_key_q[g*KEY_W+:KEY_W] >= s1_wq_key_q[h*KEY_W+:KEY_W]);
        end else begin : g_self
          assign beats[h] = 1'b1;
        end
      end
      assign s2_wq_win[g] = s2_wq_valid[g] && (&beats);
    end
  endgenerate

  // Select the winning entry and its fields. With no winner, group 0 is selected, as an encoded
  // pick would select it.
  wire s2_rq_pick_valid = |s2_rq_valid;
  wire s2_wq_pick_valid = |s2_wq_valid;
  wire [RQ_GRPS-1:0] s2_rq_sel = s2_rq_win | {{(RQ_GRPS - 1) {1'b0}}, !s2_rq_pick_valid};
  wire [WQ_GRPS-1:0] s2_wq_sel = s2_wq_win | {{(WQ_GRPS - 1) {1'b0}}, !s2_wq_pick_valid};
  wire s2_go = (hold_q == {HOLD_W{1'b0}}) && (s1_wr_q ? s2_wq_pick_valid : s2_rq_pick_valid);
  reg [KEY_W-1:0] s2_rq_pick_key;
  reg [ARD_RQ_W-1:0] s2_rq_idx;
  reg [RB_W-1:0] s2_rq_rb;
  reg [ARD_ROW_W-1:0] s2_rq_row;
  reg [ARD_COL_W-1:0] s2_rq_col;
  reg [ARD_RBL_W-1:0] s2_rq_rbl;
  reg [ARD_RQ_N-1:0] s2_rq_set;
  reg [ARD_WQ_W-1:0] s2_wq_idx;
  reg [RB_W-1:0] s2_wq_rb;
  reg [ARD_ROW_W-1:0] s2_wq_row;
  reg [ARD_COL_W-1:0] s2_wq_col;
  reg [ARD_WBL_W-1:0] s2_wq_wbl;
  reg [ARD_MASK_W-1:0] s2_wq_mask;
  reg [ARD_WQ_N-1:0] s2_wq_set;
  always @* begin
    s2_rq_pick_key = {KEY_W{1'b0}};
    s2_rq_idx = {ARD_RQ_W{1'b0}};
    s2_rq_rb = {RB_W{1'b0}};
    s2_rq_row = {ARD_ROW_W{1'b0}};
    s2_rq_col = {ARD_COL_W{1'b0}};
    s2_rq_rbl = {ARD_RBL_W{1'b0}};
    for (k = 0; k < RQ_GRPS; k = k + 1) begin
      s2_rq_pick_key = s2_rq_pick_key | ({KEY_W{s2_rq_win[k]}} & s1_rq_key_q[k*KEY_W+:KEY_W]);
      s2_rq_idx = s2_rq_idx | ({ARD_RQ_W{s2_rq_sel[k]}} & s2_rq_grp_idx[k*ARD_RQ_W+:ARD_RQ_W]);
      s2_rq_rb = s2_rq_rb | ({RB_W{s2_rq_sel[k]}} & s2_rq_grp_rb[k*RB_W+:RB_W]);
      s2_rq_row = s2_rq_row | ({ARD_ROW_W{s2_rq_sel[k]}} & s2_rq_grp_row[k*ARD_ROW_W+:ARD_ROW_W]);
      s2_rq_col = s2_rq_col | ({ARD_COL_W{s2_rq_sel[k]}} & s2_rq_grp_col[k*ARD_COL_W+:ARD_COL_W]);
      s2_rq_rbl = s2_rq_rbl | ({ARD_RBL_W{s2_rq_sel[k]}} & s2_rq_grp_rbl[k*ARD_RBL_W+:ARD_RBL_W]);
      s2_rq_set[k*GRP_N+:GRP_N] = {GRP_N{s2_rq_win[k]}} & s2_rq_grp_hot[k*GRP_N+:GRP_N];
    end
    s2_wq_idx = {ARD_WQ_W{1'b0}};
    s2_wq_rb = {RB_W{1'b0}};
    s2_wq_row = {ARD_ROW_W{1'b0}};
    s2_wq_col = {ARD_COL_W{1'b0}};
    s2_wq_wbl = {ARD_WBL_W{1'b0}};
    s2_wq_mask = {ARD_MASK_W{1'b0}};
    for (k = 0; k < WQ_GRPS; k = k + 1) begin
      s2_wq_idx = s2_wq_idx | ({ARD_WQ_W{s2_wq_sel[k]}} & s2_wq_grp_idx[k*ARD_WQ_W+:ARD_WQ_W]);
      s2_wq_rb = s2_wq_rb | ({RB_W{s2_wq_sel[k]}} & s2_wq_grp_rb[k*RB_W+:RB_W]);
      s2_wq_row = s2_wq_row | ({ARD_ROW_W{s2_wq_sel[k]}} & s2_wq_grp_row[k*ARD_ROW_W+:ARD_ROW_W]);
      s2_wq_col = s2_wq_col | ({ARD_COL_W{s2_wq_sel[k]}} & s2_wq_grp_col[k*ARD_COL_W+:ARD_COL_W]);
      s2_wq_wbl = s2_wq_wbl | ({ARD_WBL_W{s2_wq_sel[k]}} & s2_wq_grp_wbl[k*ARD_WBL_W+:ARD_WBL_W]);
      s2_wq_mask = s2_wq_mask |
          ({ARD_MASK_W{s2_wq_sel[k]}} & s2_wq_grp_mask[k*ARD_MASK_W+:ARD_MASK_W]);
      s2_wq_set[k*GRP_N+:GRP_N] = {GRP_N{s2_wq_win[k]}} & s2_wq_grp_hot[k*GRP_N+:GRP_N];
    end
  end

  wire [RB_W-1:0] s2_rb = s1_wr_q ? s2_wq_rb : s2_rq_rb;
  wire [ARD_RANK_W-1:0] s2_rank = s2_rb[RB_W-1-:ARD_RANK_W];
  wire [ARD_BANK_W-1:0] s2_bank = s2_rb[ARD_BANK_W-1:0];
  wire [ARD_ROW_W-1:0] s2_row = s1_wr_q ? s2_wq_row : s2_rq_row;
  wire [ARD_COL_W-1:0] s2_col = s1_wr_q ? s2_wq_col : s2_rq_col;

  // Register the column candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_col_valid <= 1'b0;
      sch_col_wr <= 1'b0;
      col_key_q <= {KEY_W{1'b0}};
      due_drop_q <= 1'b0;
    end else begin
      sch_col_valid <= s2_go;
      if (s2_go) sch_col_wr <= s1_wr_q;
      if (s2_go) col_key_q <= s1_wr_q ? {KEY_W{1'b0}} : s2_rq_pick_key;
      due_drop_q <= due_drop;
    end
  end

  always @(posedge clk) begin
    if (s2_go) begin
      sch_col_idx <= s1_wr_q ? {1'b0, s2_wq_idx} : s2_rq_idx;
      sch_col_rank <= s2_rank;
      sch_col_bank <= s2_bank;
      sch_col_row <= s2_row;
      sch_col_colad <= s2_col;
      // Every hit of a bank is to its open row, so a single hit is the last one to that row. The
      // count is not yet complete on a bank activated a cycle ago, so that bank stays open.
      sch_col_ap <= (csr_page_policy == ARD_PAGE_CLOSED) &&
          !(s1_wr_q ? |(s2_wq_sel & s2_wq_keep_open) : |(s2_rq_sel & s2_rq_keep_open));
      sch_col_tag <= {ARD_TAG_PORT, s2_rq_rbl};
      sch_col_wbl <= s2_wq_wbl;
      sch_col_mask <= s2_wq_mask;
    end
  end

  // Hold picked entries until the bank unit answers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_sel_busy_q <= {ARD_RQ_N{1'b0}};
      wq_sel_busy_q <= {ARD_WQ_N{1'b0}};
    end else begin
      if (bnk_col_issue_valid && !bnk_col_issue_wr) rq_sel_busy_q[bnk_col_issue_idx] <= 1'b0;
      if (bnk_col_issue_valid && bnk_col_issue_wr)
        wq_sel_busy_q[bnk_col_issue_idx[ARD_WQ_W-1:0]] <= 1'b0;
      if (bnk_col_drop_valid && !bnk_col_drop_wr) rq_sel_busy_q[bnk_col_drop_idx] <= 1'b0;
      if (bnk_col_drop_valid && bnk_col_drop_wr)
        wq_sel_busy_q[bnk_col_drop_idx[ARD_WQ_W-1:0]] <= 1'b0;
      for (e = 0; e < ARD_RQ_N; e = e + 1) begin
        if (s2_go && !s1_wr_q && s2_rq_set[e]) rq_sel_busy_q[e] <= 1'b1;
      end
      for (e = 0; e < ARD_WQ_N; e = e + 1) begin
        if (s2_go && s1_wr_q && s2_wq_set[e]) wq_sel_busy_q[e] <= 1'b1;
      end
    end
  end

  assign sch_rq_busy = rq_sel_busy_q | s1_rq_onehot_q;
  assign sch_wq_busy = wq_sel_busy_q | s1_wq_onehot_q;
  assign sch_col_pipe_busy = (|s1_rq_valid_q) || (|s1_wq_valid_q) || (|rq_sel_busy_q) ||
      (|wq_sel_busy_q) || sch_col_valid;

  // Space picks by one burst, the shortest gap between column commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {HOLD_W{1'b0}};
    end else if (s2_go) begin
      hold_q <= csr_bl32 ? 2'd3 : 2'd1;
    end else if (hold_q != {HOLD_W{1'b0}}) begin
      hold_q <= hold_q - 2'd1;
    end
  end

  // Count queued writes
  reg [CNT_WQ_W-1:0] wq_count;
  always @* begin
    wq_count = {CNT_WQ_W{1'b0}};
    for (k = 0; k < WQ_GRPS; k = k + 1) begin
      wq_count = wq_count + {{(CNT_WQ_W - GRP_CNT_W) {1'b0}}, wq_grp_count_q[k*GRP_CNT_W+:GRP_CNT_W]};
    end
  end

  // Choose the direction. Reads are preferred and writes go in batches between the watermarks
  // (the SDRAM controller tutorial, command generator policies).
  wire rd_avail_any = |rd_avail_rank_q;
  wire wr_avail_any = |wr_avail_rank_q;
  wire wq_at_hi = wq_count >= csr_wr_hi;
  wire wq_at_lo = wq_count <= csr_wr_lo;
  wire dep_serve = dep_q && blocker_avail_q;
  wire due_stop = sch_due_rd_any && !blocker_avail_q;

  // Give each direction a turn of TURN cycles against an aged entry of the other direction. A turn
  // entered because the direction left had nothing to issue counts as complete at once. Without the
  // turn, an aged read and an aged write would swap the direction before either turnaround passed,
  // and nothing would issue.
  reg [TURN_W-1:0] turn_q;
  reg short_q;
  wire turn_done = short_q || (turn_q == TURN);
  wire aged_on = !sch_aged_off;
  wire aged_leave = aged_on && aged_rd_q && turn_done;
  wire aged_enter = aged_on && aged_wr_q && turn_done;
  wire keep_rd = aged_on && aged_rd_q && !turn_done;
  wire keep_wr = aged_on && aged_wr_q && !turn_done;

  wire wr_enter = wr_avail_any && !due_stop &&
      (((wq_at_hi || !rd_avail_any || dep_serve) && !keep_rd) || aged_enter);
  wire wr_leave = !wr_avail_any || due_stop || (rd_avail_any && wq_at_lo && !dep_serve && !keep_wr) ||
      aged_leave;
  wire wr_flip = wr_mode_q ? wr_leave : wr_enter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_mode_q <= 1'b0;
    end else if (wr_mode_q) begin
      wr_mode_q <= !wr_leave;
    end else begin
      wr_mode_q <= wr_enter;
    end
  end

  // Count the turn
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q  <= {TURN_W{1'b0}};
      short_q <= 1'b0;
    end else if (wr_flip) begin
      turn_q  <= {TURN_W{1'b0}};
      short_q <= wr_mode_q ? !wr_avail_any : !rd_avail_any;
    end else if (turn_q != TURN) begin
      turn_q <= turn_q + 1'b1;
    end
  end

  // Ask the row sub-controllers to favor writes when a drain is due
  assign sch_wr_pref = wr_mode_q || wq_at_hi;

  // Group column commands by rank
  wire [ARD_NRANK-1:0] dir_avail_rank = wr_mode_q ? wr_avail_rank_q : rd_avail_rank_q;
  wire other_rank = !cur_rank_q;
  wire [GROUP_CNT_W-1:0] group_size = (csr_rank_group == {GROUP_CNT_W{1'b0}}) ?
      {{(GROUP_CNT_W - 1) {1'b0}}, 1'b1} : csr_rank_group;
  wire due_other = !wr_mode_q && due_rd_avail_rank_q[other_rank] &&
      !due_rd_avail_rank_q[cur_rank_q];
  wire rank_switch = csr_two_ranks && dir_avail_rank[other_rank] &&
      (!dir_avail_rank[cur_rank_q] || group_cnt_q >= group_size || due_other);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_rank_q  <= 1'b0;
      group_cnt_q <= {GROUP_CNT_W{1'b0}};
    end else if (!csr_two_ranks) begin
      cur_rank_q  <= 1'b0;
      group_cnt_q <= {GROUP_CNT_W{1'b0}};
    end else if (rank_switch) begin
      cur_rank_q  <= other_rank;
      group_cnt_q <= {GROUP_CNT_W{1'b0}};
    end else if (s2_go && group_cnt_q != {GROUP_CNT_W{1'b1}}) begin
      group_cnt_q <= group_cnt_q + {{(GROUP_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

endmodule
