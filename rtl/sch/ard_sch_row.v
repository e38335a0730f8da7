// Row command sub-controller of one rank

module ard_sch_row (
    clk,
    rst_n,
    csr_bank_org,
    txq_rq_valid,
    txq_rq_ready,
    txq_rq_hit,
    txq_rq_rank,
    txq_rq_bank,
    txq_rq_row,
    txq_rq_class,
    txq_wq_valid,
    txq_wq_ready,
    txq_wq_hit,
    txq_wq_rank,
    txq_wq_bank,
    txq_wq_row,
    txq_wq_class,
    txq_wq_blocks_rd,
    qos_rq_age,
    qos_rq_due,
    qos_rq_aged,
    qos_wq_age,
    qos_wq_aged,
    sch_due_rd_any,
    sch_wr_pref,
    bank_hit_any,
    bank_ready_hit,
    bank_aged_own,
    bank_due_hit,
    bank_due_miss,
    bank_due_wait,
    bank_pend,
    bank_idle_close,
    bank_fresh,
    bank_open,
    bank_open_row,
    bank_act_soon,
    bank_pre_soon,
    bank_rowtmr_soon,
    rank_prea_soon,
    rank_pbr_soon,
    ref_req,
    ref_urgent,
    ref_pb,
    ref_bank,
    pwr_valid,
    pwr_code,
    pwr_down,
    rank_pending,
    row_taken,
    row_valid,
    row_code,
    row_bank,
    row_row,
    row_urgent,
    row_own,
    row_entry,
    row_ref_hold
);

  // Shared definitions, of which each unit uses a part
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter RANK = 0;

  localparam GRP_N = 8;
  localparam GRP_W = 3;
  localparam ENT_N = ARD_RQ_N + ARD_WQ_N;
  localparam ENT_W = ARD_RQ_W + 1;
  localparam GRPS = ENT_N / GRP_N;
  localparam GRPS_PAD = 16;
  localparam GSEL_W = 4;
  localparam KEY_W = 3 + ARD_AGE_W;

  input clk;
  input rst_n;
  input [1:0] csr_bank_org;

  input [ARD_RQ_N-1:0] txq_rq_valid;
  input [ARD_RQ_N-1:0] txq_rq_ready;
  input [ARD_RQ_N-1:0] txq_rq_hit;
  input [ARD_RQ_N*ARD_RANK_W-1:0] txq_rq_rank;
  input [ARD_RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  input [ARD_RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  input [ARD_RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  input [ARD_WQ_N-1:0] txq_wq_valid;
  input [ARD_WQ_N-1:0] txq_wq_ready;
  input [ARD_WQ_N-1:0] txq_wq_hit;
  input [ARD_WQ_N*ARD_RANK_W-1:0] txq_wq_rank;
  input [ARD_WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  input [ARD_WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  input [ARD_WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  input [ARD_WQ_N-1:0] txq_wq_blocks_rd;
  input [ARD_RQ_N*ARD_AGE_W-1:0] qos_rq_age;
  input [ARD_RQ_N-1:0] qos_rq_due;
  input [ARD_RQ_N-1:0] qos_rq_aged;
  input [ARD_WQ_N*ARD_AGE_W-1:0] qos_wq_age;
  input [ARD_WQ_N-1:0] qos_wq_aged;
  input sch_due_rd_any;
  input sch_wr_pref;

  input [ARD_NBANK-1:0] bank_hit_any;
  input [ARD_NBANK-1:0] bank_ready_hit;
  input [ARD_NBANK-1:0] bank_aged_own;
  input [ARD_NBANK-1:0] bank_due_hit;
  input [ARD_NBANK-1:0] bank_due_miss;
  input [ARD_NBANK-1:0] bank_due_wait;
  input [ARD_NBANK-1:0] bank_pend;
  input [ARD_NBANK-1:0] bank_idle_close;
  input [ARD_NBANK-1:0] bank_fresh;
  input [ARD_NBANK-1:0] bank_open;
  input [ARD_NBANK*ARD_ROW_W-1:0] bank_open_row;
  input [ARD_NBANK-1:0] bank_act_soon;
  input [ARD_NBANK-1:0] bank_pre_soon;
  input [ARD_NBANK-1:0] bank_rowtmr_soon;
  input rank_prea_soon;
  input rank_pbr_soon;

  input ref_req;
  input ref_urgent;
  input ref_pb;
  input [ARD_BANK_W-1:0] ref_bank;
  input pwr_valid;
  input [ARD_CMD_W-1:0] pwr_code;
  input pwr_down;
  input rank_pending;
  // The PRE or ACT offered in the previous cycle was issued
  input row_taken;

  output row_valid;
  output reg [ARD_CMD_W-1:0] row_code;
  output reg [ARD_BANK_W-1:0] row_bank;
  output reg [ARD_ROW_W-1:0] row_row;
  output reg row_urgent;
  // Entry whose activate is the candidate
  output reg row_own;
  output reg [ENT_W-1:0] row_entry;
  // Banks held from column commands for an urgent refresh
  output [ARD_NBANK-1:0] row_ref_hold;

  integer e;
  integer k;
  integer slot;
  integer hb;
  genvar g;

  // Banks a pending refresh needs
  wire pair_org = (csr_bank_org != ARD_ORG_8B);
  wire [ARD_NBANK-1:0] all_banks = pair_org ? {ARD_NBANK{1'b1}} : {{(ARD_NBANK / 2) {1'b0}},
      {(ARD_NBANK / 2) {1'b1}}};
  wire [ARD_BANK_W-1:0] pair_bank = ref_bank ^ 4'd8;
  reg [ARD_NBANK-1:0] ref_need;
  always @* begin
    if (!ref_pb) begin
      ref_need = all_banks;
    end else begin
      ref_need = {ARD_NBANK{1'b0}};
      ref_need[ref_bank] = 1'b1;
      if (pair_org) ref_need[pair_bank] = 1'b1;
    end
  end

  assign row_ref_hold = {ARD_NBANK{ref_req && ref_urgent}} & ref_need;

  // Flatten both queues into one entry list
  reg [ENT_N-1:0] ent_valid;
  reg [ENT_N-1:0] ent_ready;
  reg [ENT_N-1:0] ent_hit;
  reg [ENT_N-1:0] ent_rank;
  reg [ENT_N*ARD_BANK_W-1:0] ent_bank;
  reg [ENT_N*ARD_ROW_W-1:0] ent_row;
  reg [ENT_N-1:0] ent_due;
  reg [ENT_N-1:0] ent_aged;
  reg [ENT_N-1:0] ent_ll;
  reg [ENT_N*ARD_AGE_W-1:0] ent_age;
  always @* begin
    for (e = 0; e < ARD_RQ_N; e = e + 1) begin
      ent_valid[e] = txq_rq_valid[e];
      ent_ready[e] = txq_rq_ready[e];
      ent_hit[e] = txq_rq_hit[e];
      ent_rank[e] = txq_rq_rank[e];
      ent_bank[e*ARD_BANK_W+:ARD_BANK_W] = txq_rq_bank[e*ARD_BANK_W+:ARD_BANK_W];
      ent_row[e*ARD_ROW_W+:ARD_ROW_W] = txq_rq_row[e*ARD_ROW_W+:ARD_ROW_W];
      ent_due[e] = qos_rq_due[e];
      ent_aged[e] = qos_rq_aged[e];
      ent_ll[e] = txq_rq_class[e*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_LL;
      ent_age[e*ARD_AGE_W+:ARD_AGE_W] = qos_rq_age[e*ARD_AGE_W+:ARD_AGE_W];
    end
    for (e = 0; e < ARD_WQ_N; e = e + 1) begin
      ent_valid[ARD_RQ_N+e] = txq_wq_valid[e];
      ent_ready[ARD_RQ_N+e] = txq_wq_ready[e];
      ent_hit[ARD_RQ_N+e] = txq_wq_hit[e];
      ent_rank[ARD_RQ_N+e] = txq_wq_rank[e];
      ent_bank[(ARD_RQ_N+e)*ARD_BANK_W+:ARD_BANK_W] = txq_wq_bank[e*ARD_BANK_W+:ARD_BANK_W];
      ent_row[(ARD_RQ_N+e)*ARD_ROW_W+:ARD_ROW_W] = txq_wq_row[e*ARD_ROW_W+:ARD_ROW_W];
      ent_due[ARD_RQ_N+e] = sch_due_rd_any && txq_wq_blocks_rd[e];
      ent_aged[ARD_RQ_N+e] = qos_wq_aged[e];
      ent_ll[ARD_RQ_N+e] = txq_wq_class[e*ARD_CLASS_W+:ARD_CLASS_W] == ARD_CLASS_LL;
      ent_age[(ARD_RQ_N+e)*ARD_AGE_W+:ARD_AGE_W] = qos_wq_age[e*ARD_AGE_W+:ARD_AGE_W];
    end
  end

  // Drop the ban of a due hit once its bank is closed. The hit flags trail the precharge by a
  // few cycles, and a stale ban would hold back the activate of the next due read.
  wire [ARD_NBANK-1:0] live_due_hit = bank_due_hit & bank_open;

  // Qualify entries that need a row change in this rank. The due flags are those of entries that
  // can issue, which may open their row in the few cycles of a forward copy or a PHY-fault hold.
  reg [ENT_N-1:0] ent_elig;
  reg [ENT_N*KEY_W-1:0] ent_key;
  reg [ARD_BANK_W-1:0] eb;
  reg ent_ban;
  reg ent_pre_ok;
  reg ent_act_ok;
  always @* begin
    for (e = 0; e < ENT_N; e = e + 1) begin
      eb = ent_bank[e*ARD_BANK_W+:ARD_BANK_W];
      ent_ban = live_due_hit[eb] || (bank_due_miss[eb] && !ent_due[e]);
      // A bank activated in the last two cycles may have hits that the summary does not show yet.
      // Hits that are not ready keep no row open against a ready miss, because with ECC on they
      // may wait for the very fill that needs this bank. An aged miss closes ready hits, but not an
      // aged hit whose own ACT opened the row, or two aged entries of one bank could close each
      // other's row for good.
      ent_pre_ok = bank_open[eb] && bank_pre_soon[eb] && !bank_fresh[eb] &&
          (!bank_ready_hit[eb] || ent_due[e] || (ent_aged[e] && !bank_aged_own[eb]));
      ent_act_ok = !bank_open[eb] && bank_act_soon[eb] && !(ref_req && ref_urgent && ref_need[eb]);
      ent_elig[e] = ent_valid[e] && (ent_ready[e] || ent_due[e]) && !ent_hit[e] &&
          (ent_rank[e] == RANK[0]) && !ent_ban && (ent_pre_ok || ent_act_ok);
      ent_key[e*KEY_W+:KEY_W] = {
        ent_due[e],
        ent_aged[e] || ent_ll[e],
        (e >= ARD_RQ_N) == sch_wr_pref,
        ent_age[e*ARD_AGE_W+:ARD_AGE_W]
      };
    end
  end

  // Hold entries whose own command is offered or has just issued out of the picks (formed below the
  // candidate registers)
  reg [ENT_N-1:0] ent_offered;
  reg [GRPS_PAD-1:0] grp_drop;

  // Pick a winner per group of eight
  wire [GRPS-1:0] r1_valid;
  wire [ENT_N-1:0] r1_hot;
  wire [GRPS*GRP_W-1:0] r1_idx;
  wire [GRPS*KEY_W-1:0] r1_key;
  generate
    for (g = 0; g < GRPS; g = g + 1) begin : g_grp
      ard_sch_pick #(
          .N(GRP_N),
          .IDX_W(GRP_W),
          .KEY_W(KEY_W)
      ) u_pick (
          .req_valid(ent_elig[g*GRP_N+:GRP_N] & ~ent_offered[g*GRP_N+:GRP_N]),
          .req_key(ent_key[g*GRP_N*KEY_W+:GRP_N*KEY_W]),
          .pick_valid(r1_valid[g]),
          .pick_hot(r1_hot[g*GRP_N+:GRP_N]),
          .pick_idx(r1_idx[g*GRP_W+:GRP_W]),
          .pick_key(r1_key[g*KEY_W+:KEY_W])
      );
    end
  endgenerate

  // Decode the bank of every entry beside the pick
  reg [ENT_N*ARD_NBANK-1:0] ent_bank_hot;
  always @* begin
    for (e = 0; e < ENT_N; e = e + 1) begin
      for (hb = 0; hb < ARD_NBANK; hb = hb + 1) begin
        ent_bank_hot[e*ARD_NBANK+hb] = ent_bank[e*ARD_BANK_W+:ARD_BANK_W] == hb[ARD_BANK_W-1:0];
      end
    end
  end

  // Take the one-hot bank and the row of each group winner. The one-hot winner selects them, so
  // neither the index encoder nor a bank mux lies between the entry banks and these registers, and
  // stage two looks banks up without a decode. With no winner both are zero, and stage two ignores
  // them.
  reg [GRPS*ARD_NBANK-1:0] r1_bank_hot;
  reg [GRPS*ARD_ROW_W-1:0] r1_row;
  integer n;
  always @* begin
    r1_bank_hot = {(GRPS * ARD_NBANK) {1'b0}};
    r1_row = {(GRPS * ARD_ROW_W) {1'b0}};
    for (k = 0; k < GRPS; k = k + 1) begin
      for (n = 0; n < GRP_N; n = n + 1) begin
        r1_bank_hot[k*ARD_NBANK+:ARD_NBANK] = r1_bank_hot[k*ARD_NBANK+:ARD_NBANK] |
            ({ARD_NBANK{r1_hot[k*GRP_N+n]}} & ent_bank_hot[(k*GRP_N+n)*ARD_NBANK+:ARD_NBANK]);
        r1_row[k*ARD_ROW_W+:ARD_ROW_W] = r1_row[k*ARD_ROW_W+:ARD_ROW_W] |
            ({ARD_ROW_W{r1_hot[k*GRP_N+n]}} & ent_row[(k*GRP_N+n)*ARD_ROW_W+:ARD_ROW_W]);
      end
    end
  end

  reg [GRPS-1:0] r1_valid_q;
  reg [GRPS*ARD_NBANK-1:0] r1_bank_hot_q;
  reg [GRPS*ARD_ROW_W-1:0] r1_row_q;
  reg [GRPS*KEY_W-1:0] r1_key_q;
  reg [GRPS*GRP_W-1:0] r1_idx_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= {GRPS{1'b0}};
    end else begin
      r1_valid_q <= r1_valid;
    end
  end

  always @(posedge clk) begin
    r1_bank_hot_q <= r1_bank_hot;
    r1_row_q <= r1_row;
    r1_key_q  <= r1_key;
    r1_idx_q  <= r1_idx;
  end

  // Rotate the group priority each cycle so that equal keys take turns. Groups at or above the
  // rotation point get a low tie-break bit, which gives the order of a rotated list without
  // moving any key.
  reg [GSEL_W-1:0] rot_q;
  reg [GRPS_PAD-1:0] rot_first_q;
  wire [GSEL_W-1:0] rot_next = rot_q + 1'b1;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_q <= {GSEL_W{1'b0}};
      rot_first_q <= {GRPS_PAD{1'b1}};
    end else begin
      rot_q <= rot_next;
      for (slot = 0; slot < GRPS_PAD; slot = slot + 1) begin
        rot_first_q[slot] <= (slot[GSEL_W-1:0] >= rot_next);
      end
    end
  end

  // Keep the bank states that stage one saw
  reg [ARD_NBANK-1:0] bank_open_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_open_q <= {ARD_NBANK{1'b0}};
    else bank_open_q <= bank_open;
  end

  // Check each group winner against the bank summaries while the final pick runs
  reg [GRPS_PAD-1:0] grp_valid;
  reg [GRPS_PAD*(KEY_W+1)-1:0] grp_key;
  reg [GRPS_PAD-1:0] grp_open;
  reg [GRPS_PAD-1:0] grp_go;
  reg [GRPS_PAD-1:0] grp_ref_need;
  reg [GRPS*ARD_BANK_W-1:0] grp_bank;
  reg [ARD_NBANK-1:0] gh;
  reg [ARD_ROW_W-1:0] grp_open_row;
  reg grp_stale;
  reg grp_opened;
  reg grp_ref_block;
  reg grp_ban;
  always @* begin
    grp_valid = {GRPS_PAD{1'b0}};
    grp_key = {(GRPS_PAD * (KEY_W + 1)) {1'b0}};
    grp_open = {GRPS_PAD{1'b0}};
    grp_go = {GRPS_PAD{1'b0}};
    grp_ref_need = {GRPS_PAD{1'b0}};
    grp_bank = {(GRPS * ARD_BANK_W) {1'b0}};
    for (k = 0; k < GRPS; k = k + 1) begin
      gh = r1_bank_hot_q[k*ARD_NBANK+:ARD_NBANK];
      grp_open_row = {ARD_ROW_W{1'b0}};
      for (hb = 0; hb < ARD_NBANK; hb = hb + 1) begin
        grp_bank[k*ARD_BANK_W+:ARD_BANK_W] = grp_bank[k*ARD_BANK_W+:ARD_BANK_W] |
            ({ARD_BANK_W{gh[hb]}} & hb[ARD_BANK_W-1:0]);
        grp_open_row = grp_open_row | ({ARD_ROW_W{gh[hb]}} & bank_open_row[hb*ARD_ROW_W+:ARD_ROW_W]);
      end
      grp_valid[k] = r1_valid_q[k];
      grp_key[k*(KEY_W+1)+:KEY_W+1] = {r1_key_q[k*KEY_W+:KEY_W], rot_first_q[k]};
      grp_open[k] = |(gh & bank_open);
      grp_ref_need[k] = |(gh & ref_need);
      // Skip a winner whose hit flag lags an activate of its own row
      grp_stale = grp_open[k] && (grp_open_row == r1_row_q[k*ARD_ROW_W+:ARD_ROW_W]);
      // Skip a winner picked as an ACT whose bank has opened since. Turned into a PRE, it would
      // close the new row before its hit flags reach the summaries, and pass none of the checks of
      // a PRE in stage one.
      grp_opened = grp_open[k] && !(|(gh & bank_open_q));
      grp_ref_block = !grp_open[k] && ref_req && ref_urgent && grp_ref_need[k];
      // Recheck the due-read ban with summaries one cycle newer than stage one saw
      grp_ban = |(gh & live_due_hit) || (|(gh & bank_due_miss) && !r1_key_q[k*KEY_W+KEY_W-1]);
      grp_go[k] = !grp_stale && !grp_opened && !grp_ref_block && !grp_ban;
    end
  end

  // Pick the rank winner
  wire r2_valid;
  wire [GRPS_PAD-1:0] r2_grp_hot;
  wire [GSEL_W-1:0] r2_grp;
  wire [KEY_W:0] r2_key;
  ard_sch_pick #(
      .N(GRPS_PAD),
      .IDX_W(GSEL_W),
      .KEY_W(KEY_W + 1)
  ) u_final (
      .req_valid(grp_valid & ~grp_drop),
      .req_key(grp_key),
      .pick_valid(r2_valid),
      .pick_hot(r2_grp_hot),
      .pick_idx(r2_grp),
      .pick_key(r2_key)
  );

  // Select the rank winner's fields with its one-hot group. With no winner they are zero, and no
  // candidate is taken from them.
  reg [ARD_BANK_W-1:0] r2_bank;
  reg [ARD_NBANK-1:0] r2_hot;
  reg [ARD_ROW_W-1:0] r2_row;
  always @* begin
    r2_bank = {ARD_BANK_W{1'b0}};
    r2_hot  = {ARD_NBANK{1'b0}};
    r2_row  = {ARD_ROW_W{1'b0}};
    for (k = 0; k < GRPS; k = k + 1) begin
      r2_bank = r2_bank | ({ARD_BANK_W{r2_grp_hot[k]}} & grp_bank[k*ARD_BANK_W+:ARD_BANK_W]);
      r2_hot  = r2_hot | ({ARD_NBANK{r2_grp_hot[k]}} & r1_bank_hot_q[k*ARD_NBANK+:ARD_NBANK]);
      r2_row  = r2_row | ({ARD_ROW_W{r2_grp_hot[k]}} & r1_row_q[k*ARD_ROW_W+:ARD_ROW_W]);
    end
  end

  wire [GRPS_PAD*GRP_W-1:0] pad_idx = {{((GRPS_PAD - GRPS) * GRP_W) {1'b0}}, r1_idx_q};
  wire [ENT_W-1:0] r2_entry = {r2_grp, pad_idx[r2_grp*GRP_W+:GRP_W]};
  wire r2_open = |(r2_grp_hot & grp_open);
  wire entry_go = r2_valid && |(r2_grp_hot & grp_go);
  wire entry_urgent = r2_key[KEY_W];

  // Prepare the refresh command
  wire [ARD_NBANK-1:0] ref_open = bank_open & ref_need;
  wire ref_any_open = |ref_open;
  wire ref_pair_tmr = !pair_org || bank_rowtmr_soon[pair_bank];
  reg [ARD_BANK_W-1:0] ref_pre_bank;
  always @* begin
    ref_pre_bank = ref_bank;
    if (!bank_open[ref_bank]) ref_pre_bank = pair_bank;
  end

  reg [ARD_CMD_W-1:0] ref_code;
  reg [ARD_BANK_W-1:0] ref_cmd_bank;
  reg ref_ready;
  always @* begin
    if (!ref_pb) begin
      ref_code = ref_any_open ? ARD_CMD_PREA : ARD_CMD_REFAB;
      ref_cmd_bank = {ARD_BANK_W{1'b0}};
      ref_ready = ref_any_open ? rank_prea_soon : &(bank_rowtmr_soon | ~all_banks);
    end else if (ref_any_open) begin
      ref_code = ARD_CMD_PRE;
      ref_cmd_bank = ref_pre_bank;
      ref_ready = bank_pre_soon[ref_pre_bank];
    end else begin
      ref_code = ARD_CMD_REFPB;
      ref_cmd_bank = ref_bank;
      ref_ready = bank_rowtmr_soon[ref_bank] && ref_pair_tmr && rank_pbr_soon;
    end
  end

  // Refresh early only where no entry waits, or when the banks are already closed, and never ahead
  // of a due read of its banks unless the refresh is at its postponement limit
  wire ref_due_wait = |(bank_due_wait & ref_need);
  wire ref_allowed = ref_req && (ref_urgent || (!ref_due_wait && (!(|(bank_pend & ref_need)) ||
      (!ref_any_open && !(|(r2_grp_hot & grp_ref_need))))));

  // Close idle banks under the timer and closed policies
  // A bank activated in the last two cycles is left open, because its hits may not be in the summary yet.
  // With a zero idle timer a close could otherwise follow every ACT of a due read, which then never issues.
  reg idle_valid;
  reg [ARD_BANK_W-1:0] idle_bank;
  always @* begin
    idle_valid = 1'b0;
    idle_bank  = {ARD_BANK_W{1'b0}};
    for (k = ARD_NBANK - 1; k >= 0; k = k - 1) begin
      if (bank_idle_close[k] && bank_open[k] && !bank_fresh[k] && !bank_hit_any[k] && bank_pre_soon[k]) begin
        idle_valid = 1'b1;
        idle_bank  = k[ARD_BANK_W-1:0];
      end
    end
  end

  // Close every bank before self-refresh entry
  wire pwr_pre = (pwr_code == ARD_CMD_SRE) && (|(bank_open & all_banks));

  // Register the row candidate. A rank in a power state takes only its exit.
  reg row_valid_q;
  reg row_act_q;
  reg row_entry_cmd_q;
  reg row_early_ref_q;
  reg row_pwr_entry_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= 1'b0;
      row_code <= ARD_CMD_NOP;
      row_urgent <= 1'b0;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= 1'b0;
    end else if (pwr_down) begin
      row_valid_q <= pwr_valid;
      row_code <= pwr_code;
      row_urgent <= 1'b0;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= 1'b0;
    end else if (ref_allowed && ref_urgent && ref_ready) begin
      row_valid_q <= 1'b1;
      row_code <= ref_code;
      row_urgent <= 1'b1;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= 1'b0;
    end else if (entry_go) begin
      row_valid_q <= 1'b1;
      row_code <= r2_open ? ARD_CMD_PRE : ARD_CMD_ACT;
      row_urgent <= entry_urgent;
      row_own <= !r2_open;
      row_act_q <= !r2_open;
      row_entry_cmd_q <= 1'b1;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= 1'b0;
    end else if (ref_allowed && ref_ready) begin
      row_valid_q <= 1'b1;
      row_code <= ref_code;
      row_urgent <= ref_urgent;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b1;
      row_pwr_entry_q <= 1'b0;
    end else if (idle_valid) begin
      row_valid_q <= 1'b1;
      row_code <= ARD_CMD_PRE;
      row_urgent <= 1'b0;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= 1'b0;
    end else if (pwr_valid && (!pwr_pre || rank_prea_soon)) begin
      row_valid_q <= 1'b1;
      row_code <= pwr_pre ? ARD_CMD_PREA : pwr_code;
      row_urgent <= 1'b0;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= !pwr_pre;
    end else begin
      row_valid_q <= 1'b0;
      row_urgent <= 1'b0;
      row_own <= 1'b0;
      row_act_q <= 1'b0;
      row_entry_cmd_q <= 1'b0;
      row_early_ref_q <= 1'b0;
      row_pwr_entry_q <= 1'b0;
    end
  end

  reg [ARD_NBANK-1:0] row_hot_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_hot_q <= {ARD_NBANK{1'b0}};
    else row_hot_q <= r2_hot;
  end

  // Keep the entry of the offered PRE or ACT, and of the one issued in the previous cycle, out of the
  // picks. Both stages see an issue on their inputs one or two cycles late and would offer the command
  // again in cycles that another entry could use. Only a lowest-class entry (not due, aged or
  // low-latency) is kept out before its issue is known, so due and aged commands keep their order.
  reg offer_cmd_q;
  reg [ENT_W-1:0] offer_entry_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_cmd_q   <= 1'b0;
      offer_entry_q <= {ENT_W{1'b0}};
    end else begin
      offer_cmd_q   <= row_valid && row_entry_cmd_q;
      offer_entry_q <= row_entry;
    end
  end

  wire offered = row_valid_q && row_entry_cmd_q;
  wire [ENT_N-1:0] ent_plain = ~(ent_due | ent_aged | ent_ll);
  reg [ENT_W-1:0] grp_entry;
  always @* begin
    ent_offered = {ENT_N{1'b0}};
    for (e = 0; e < ENT_N; e = e + 1) begin
      ent_offered[e] = offered && (row_entry == e[ENT_W-1:0]) && ent_plain[e];
    end
    grp_drop = {GRPS_PAD{1'b0}};
    for (k = 0; k < GRPS; k = k + 1) begin
      grp_entry = {k[GSEL_W-1:0], r1_idx_q[k*GRP_W+:GRP_W]};
      grp_drop[k] = (row_taken && offer_cmd_q && (grp_entry == offer_entry_q)) ||
          (offered && (grp_entry == row_entry) && (r1_key_q[k*KEY_W+KEY_W-2+:2] == 2'b00));
    end
  end

  // Withdraw the candidate in its issue cycle when the state it was chosen on has moved: an ACT to
  // a bank of a refresh that has just become urgent, an entry's PRE or ACT to a bank where a read
  // has just fallen due, or an early refresh of such a bank. Stage two saw the refresh flags and the
  // due summaries one cycle before the issue, so without this the command would break both rules.
  wire cancel_ref = row_act_q && ref_req && ref_urgent && |(row_hot_q & ref_need);
  wire cancel_due = row_entry_cmd_q && (|(row_hot_q & live_due_hit) ||
      (!row_urgent && |(row_hot_q & bank_due_miss)));
  wire cancel_early = row_early_ref_q && |(bank_due_wait & ref_need);

  // Withdraw a PDE or SRE while an access of this rank is queued. The power request trails the
  // queue by a cycle and an entry may wait several cycles to become legal, so without this the
  // rank could enter the state over a waiting access and pay the minimum residency before its exit.
  wire cancel_pwr = row_pwr_entry_q && rank_pending;
  assign row_valid = row_valid_q && !cancel_ref && !cancel_due && !cancel_early && !cancel_pwr;

  // Register the bank, row and entry of the candidate. Power commands use none of them, so these
  // fields follow the other candidates only and the power terms stay off their select path.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_bank  <= {ARD_BANK_W{1'b0}};
      row_row   <= {ARD_ROW_W{1'b0}};
      row_entry <= {ENT_W{1'b0}};
    end else if (ref_allowed && ref_urgent && ref_ready) begin
      row_bank <= ref_cmd_bank;
    end else if (entry_go) begin
      row_bank  <= r2_bank;
      row_row   <= r2_row;
      row_entry <= r2_entry;
    end else if (ref_allowed && ref_ready) begin
      row_bank <= ref_cmd_bank;
    end else if (idle_valid) begin
      row_bank <= idle_bank;
    end
  end

endmodule
