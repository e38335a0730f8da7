// Aged row and real-time write-back checker

module ard_sch_aged_sva #(
    parameter int RQ_N = 64,
    parameter int WQ_N = 32,
    parameter int NRANK = 2,
    parameter int NBANK = 16,
    parameter int BANK_W = 4,
    parameter int CMD_W = 4,
    parameter logic [1:0] ORG_8B = 2'd0,
    parameter logic [CMD_W-1:0] CMD_ACT = 4'd1,
    parameter logic [CMD_W-1:0] CMD_PRE = 4'd5,
    parameter logic [CMD_W-1:0] CMD_PREA = 4'd6,
    parameter logic [CMD_W-1:0] CMD_REFAB = 4'd7,
    parameter logic [CMD_W-1:0] CMD_REFPB = 4'd8
) (
    input                      clk,
    input                      rst_n,
    input [               1:0] csr_bank_org,
    input [          RQ_N-1:0] txq_rq_valid,
    input [          RQ_N-1:0] txq_rq_ready,
    input [          RQ_N-1:0] txq_rq_hit,
    input [          RQ_N-1:0] txq_rq_rank,
    input [   RQ_N*BANK_W-1:0] txq_rq_bank,
    input [          RQ_N-1:0] qos_rq_due,
    input [          RQ_N-1:0] qos_rq_aged,
    input [          WQ_N-1:0] txq_wq_valid,
    input [          WQ_N-1:0] txq_wq_ready,
    input [          WQ_N-1:0] txq_wq_hit,
    input [          WQ_N-1:0] txq_wq_rank,
    input [   WQ_N*BANK_W-1:0] txq_wq_bank,
    input [          WQ_N-1:0] qos_wq_aged,
    input [          WQ_N-1:0] sch_wq_due,
    input [          WQ_N-1:0] wq_rt_wb,
    input [     RQ_N+WQ_N-1:0] ent_act_hit,
    input [         NRANK-1:0] ref_req,
    input [         NRANK-1:0] ref_urgent,
    input                      ref_pb,
    input [  NRANK*BANK_W-1:0] ref_bank,
    input [         NRANK-1:0] ref_pwr_down,
    input [   NRANK*NBANK-1:0] bnk_open,
    input [   NRANK*NBANK-1:0] bnk_pre_soon,
    input [   NRANK*NBANK-1:0] bnk_rowtmr_soon,
    input [         NRANK-1:0] bnk_ev_valid,
    input [   NRANK*CMD_W-1:0] bnk_ev_code,
    input [         NRANK-1:0] bnk_ev_rank,
    input [  NRANK*BANK_W-1:0] bnk_ev_bank,
    input                      bnk_col_issue_valid,
    input                      bnk_col_issue_wr,
    input [$clog2(RQ_N)-1:0]   bnk_col_issue_idx,
    input [         NRANK-1:0] sch_row_valid,
    input [   NRANK*CMD_W-1:0] sch_row_code,
    input [  NRANK*BANK_W-1:0] sch_row_bank,
    input [         NRANK-1:0] sch_row_urgent,
    input                      sch_col_valid,
    input                      sch_col_wr,
    input [$clog2(RQ_N)-1:0]   sch_col_idx,
    input                      sch_col_rank,
    input [        BANK_W-1:0] sch_col_bank,
    input                      due_any,
    input                      due_rd_any_q,
    input                      wq_pass_hold_q,
    input                      rt_wb_live_q,
    input                      aged_off
);

  localparam int ENT_N = RQ_N + WQ_N;
  localparam int NRB = NRANK * NBANK;
  localparam int RUN_W = 4;
  localparam int WAIT_W = 8;

  // A row decision uses the state of three cycles before its offer (summary register, two pick
  // stages), so a state counts once it has held for one cycle more than that
  localparam int SETTLE = 5;

  // Once its PRE is allowed, an aged miss reaches the row candidate through the summary register and
  // the two pick stages. Only cycles in which no rank offers or issues a row command and no refresh is
  // urgent are counted, because a group of eight whose winner's command waits in the bank unit offers
  // nothing else, and such a wait ends within the longest activate window (64 cycles or less in every
  // timing set).
  localparam int PRE_LIMIT = 4 + 64;

  // Flatten both queues into entry planes
  wire [ENT_N-1:0] ent_valid = {txq_wq_valid, txq_rq_valid};
  wire [ENT_N-1:0] ent_ready = {txq_wq_ready, txq_rq_ready};
  wire [ENT_N-1:0] ent_hit = {txq_wq_hit, txq_rq_hit};
  wire [ENT_N-1:0] ent_aged = {qos_wq_aged, qos_rq_aged};
  wire [ENT_N-1:0] ent_due = {sch_wq_due | wq_rt_wb, qos_rq_due};

  reg [ENT_N*6-1:0] ent_rb;
  always @(*) begin
    for (int e = 0; e < RQ_N; e++) ent_rb[e*6+:6] = 6'(txq_rq_rank[e] * NBANK + txq_rq_bank[e*BANK_W+:BANK_W]);
    for (int e = 0; e < WQ_N; e++)
      ent_rb[(RQ_N+e)*6+:6] = 6'(txq_wq_rank[e] * NBANK + txq_wq_bank[e*BANK_W+:BANK_W]);
  end

  reg [ENT_N-1:0] ent_issued;
  always @(*) begin
    ent_issued = '0;
    if (bnk_col_issue_valid) ent_issued[bnk_col_issue_wr ? RQ_N + 32'(bnk_col_issue_idx) : 32'(bnk_col_issue_idx)] = 1'b1;
  end

  // Follow the owner of each open row: the entry whose own ACT opened it, until its column command
  // issues, it leaves, or its bank closes
  reg [NRB-1:0] open_q;
  reg [ENT_N-1:0] own_q;
  reg [ENT_N-1:0] closed;
  always @(*) begin
    for (int e = 0; e < ENT_N; e++) closed[e] = open_q[ent_rb[e*6+:6]] && !bnk_open[ent_rb[e*6+:6]];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      own_q  <= '0;
    end else begin
      open_q <= bnk_open;
      own_q  <= ent_act_hit | (own_q & ent_valid & ~ent_issued & ~closed);
    end
  end

  // Summarize per bank: the lock of an aged ready owner hit, aged ready misses, and due entries
  reg [NRB-1:0] lock;
  reg [NRB-1:0] aged_miss;
  reg [NRB-1:0] due_bank;
  always @(*) begin
    lock = '0;
    aged_miss = '0;
    due_bank = '0;
    for (int e = 0; e < ENT_N; e++) begin
      if (own_q[e] && ent_valid[e] && ent_hit[e] && ent_ready[e] && ent_aged[e] && !ent_issued[e])
        lock[ent_rb[e*6+:6]] = 1'b1;
      if (ent_valid[e] && !ent_hit[e] && ent_ready[e] && ent_aged[e]) aged_miss[ent_rb[e*6+:6]] = 1'b1;
      if (ent_valid[e] && ent_due[e]) due_bank[ent_rb[e*6+:6]] = 1'b1;
    end
  end

  // Banks that a pending refresh needs, and banks that a refresh holds or occupies
  wire pair_org = csr_bank_org != ORG_8B;
  reg [NRB-1:0] ref_need;
  reg [NRB-1:0] ref_hold;
  reg [NRB-1:0] ref_start;
  always @(*) begin
    ref_need = '0;
    ref_start = '0;
    for (int r = 0; r < NRANK; r++) begin
      for (int b = 0; b < NBANK; b++) begin
        if (!ref_pb) ref_need[r*NBANK+b] = pair_org || b < NBANK / 2;
        else
          ref_need[r*NBANK+b] = (b == ref_bank[r*BANK_W+:BANK_W]) ||
              (pair_org && b == (ref_bank[r*BANK_W+:BANK_W] ^ (NBANK / 2)));
      end
    end
    for (int s = 0; s < NRANK; s++) begin
      if (bnk_ev_valid[s] && bnk_ev_code[s*CMD_W+:CMD_W] == CMD_REFAB)
        for (int b = 0; b < NBANK; b++)
          if (pair_org || b < NBANK / 2) ref_start[bnk_ev_rank[s]*NBANK+b] = 1'b1;
      if (bnk_ev_valid[s] && bnk_ev_code[s*CMD_W+:CMD_W] == CMD_REFPB) begin
        ref_start[bnk_ev_rank[s]*NBANK+bnk_ev_bank[s*BANK_W+:BANK_W]] = 1'b1;
        if (pair_org) ref_start[bnk_ev_rank[s]*NBANK+(bnk_ev_bank[s*BANK_W+:BANK_W]^(NBANK/2))] = 1'b1;
      end
    end
    for (int r = 0; r < NRANK; r++)
      ref_hold[r*NBANK+:NBANK] = {NBANK{ref_req[r] && ref_urgent[r]}} & ref_need[r*NBANK+:NBANK];
  end

  // A refresh occupies its banks from its issue until each bank's own row timer allows an ACT. A hold
  // counts from its second cycle, because the scheduler registers it before it reaches the due flags.
  reg [NRB-1:0] ref_busy_q;
  reg [NRB-1:0] ref_hold_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_busy_q <= '0;
      ref_hold_q <= '0;
    end else begin
      ref_busy_q <= (ref_busy_q & ~bnk_rowtmr_soon) | ref_start;
      ref_hold_q <= ref_hold;
    end
  end
  wire [NRB-1:0] ref_block = (ref_hold & ref_hold_q) | ref_start | ref_busy_q;

  // Count the cycles for which each bank's lock and aged-miss hold have lasted
  wire [NRB-1:0] col_hold = bnk_open & aged_miss & ~lock;
  reg [NRB*RUN_W-1:0] lock_run_q;
  reg [NRB*RUN_W-1:0] hold_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_run_q <= '0;
      hold_run_q <= '0;
    end else begin
      for (int b = 0; b < NRB; b++) begin
        if (!lock[b]) lock_run_q[b*RUN_W+:RUN_W] <= '0;
        else if (lock_run_q[b*RUN_W+:RUN_W] != '1) lock_run_q[b*RUN_W+:RUN_W] <= lock_run_q[b*RUN_W+:RUN_W] + 1'b1;
        if (!col_hold[b]) hold_run_q[b*RUN_W+:RUN_W] <= '0;
        else if (hold_run_q[b*RUN_W+:RUN_W] != '1) hold_run_q[b*RUN_W+:RUN_W] <= hold_run_q[b*RUN_W+:RUN_W] + 1'b1;
      end
    end
  end

  // Find a PRE that is not urgent offered for a bank whose lock has settled
  reg lock_broken;
  reg [5:0] lock_rb;
  always @(*) begin
    lock_broken = 1'b0;
    lock_rb = '0;
    for (int r = 0; r < NRANK; r++) begin
      if (sch_row_valid[r] && !sch_row_urgent[r] && sch_row_code[r*CMD_W+:CMD_W] == CMD_PRE &&
          32'(lock_run_q[(r*NBANK+32'(sch_row_bank[r*BANK_W+:BANK_W]))*RUN_W+:RUN_W]) >= SETTLE) begin
        lock_broken = 1'b1;
        lock_rb = 6'(r * NBANK + 32'(sch_row_bank[r*BANK_W+:BANK_W]));
      end
    end
  end

  a_aged_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !lock_broken)
  else $error("PRE offered for rank %0d bank %0d, whose row was opened for an aged ready hit that has not issued",
              lock_rb / NBANK, lock_rb % NBANK);

  // Find a column command that is not due for a bank whose aged-miss hold has settled. The entry whose
  // own ACT opened the row is let through, or a held owner would lose its row again and again. An
  // entry that was due or owner in one of the three cycles of the column pick counts as such, because
  // a read can take a write's priority for a few cycles only.
  reg [ENT_N-1:0] due_q1;
  reg [ENT_N-1:0] due_q2;
  reg [ENT_N-1:0] due_q3;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q1 <= '0;
      due_q2 <= '0;
      due_q3 <= '0;
    end else begin
      due_q1 <= ent_due | own_q;
      due_q2 <= due_q1;
      due_q3 <= due_q2;
    end
  end
  wire [ENT_N-1:0] due_recent = ent_due | own_q | due_q1 | due_q2 | due_q3;
  wire [5:0] col_rb = 6'(32'(sch_col_rank) * NBANK + 32'(sch_col_bank));
  wire col_due = sch_col_wr ? due_recent[RQ_N+32'(sch_col_idx[$clog2(WQ_N)-1:0])] : due_recent[sch_col_idx];
  wire col_in_hold = sch_col_valid && !col_due && 32'(hold_run_q[32'(col_rb)*RUN_W+:RUN_W]) >= SETTLE;

  a_aged_miss_col_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !col_in_hold)
  else $error("column command of %s entry %0d to rank %0d bank %0d while an aged miss waits for that bank",
              sch_col_wr ? "write" : "read", sch_col_idx, sch_col_rank, sch_col_bank);

  // Count, per bank, the idle cycles of the row picks in which an aged ready miss waits with its PRE
  // allowed, no owner lock and no due entry. A PRE or PREA offer for the bank ends the wait.
  reg [NRB-1:0] pre_wait;
  reg [NRB-1:0] pre_offer;
  reg [NRB-1:0] act_ev;
  reg [NRB-1:0] act_ev_q;
  reg [NRANK-1:0] row_issue;
  always @(*) begin
    act_ev = '0;
    row_issue = '0;
    for (int s = 0; s < NRANK; s++) begin
      if (bnk_ev_valid[s] && bnk_ev_code[s*CMD_W+:CMD_W] == CMD_ACT)
        act_ev[bnk_ev_rank[s]*NBANK+bnk_ev_bank[s*BANK_W+:BANK_W]] = 1'b1;
      if (bnk_ev_valid[s] && (bnk_ev_code[s*CMD_W+:CMD_W] == CMD_ACT || bnk_ev_code[s*CMD_W+:CMD_W] == CMD_PRE ||
          bnk_ev_code[s*CMD_W+:CMD_W] == CMD_PREA || bnk_ev_code[s*CMD_W+:CMD_W] == CMD_REFAB ||
          bnk_ev_code[s*CMD_W+:CMD_W] == CMD_REFPB))
        row_issue[bnk_ev_rank[s]] = 1'b1;
    end
    for (int r = 0; r < NRANK; r++) begin
      for (int b = 0; b < NBANK; b++) begin
        pre_offer[r*NBANK+b] = sch_row_valid[r] && (sch_row_code[r*CMD_W+:CMD_W] == CMD_PREA ||
            (sch_row_code[r*CMD_W+:CMD_W] == CMD_PRE && sch_row_bank[r*BANK_W+:BANK_W] == b[BANK_W-1:0]));
        pre_wait[r*NBANK+b] = bnk_open[r*NBANK+b] && aged_miss[r*NBANK+b] && !lock[r*NBANK+b] &&
            !due_bank[r*NBANK+b] && !ref_hold[r*NBANK+b] && !ref_pwr_down[r] &&
            !act_ev[r*NBANK+b] && !act_ev_q[r*NBANK+b];
      end
    end
  end


  reg [NRB*WAIT_W-1:0] pre_wait_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_wait_q <= '0;
      act_ev_q <= '0;
    end else begin
      act_ev_q <= act_ev;
      for (int b = 0; b < NRB; b++) begin
        if (!pre_wait[b] || pre_offer[b]) pre_wait_q[b*WAIT_W+:WAIT_W] <= '0;
        else if (bnk_pre_soon[b] && !(|row_issue) && !(|sch_row_valid) && !(|(ref_req & ref_urgent)) &&
                 pre_wait_q[b*WAIT_W+:WAIT_W] != '1)
          pre_wait_q[b*WAIT_W+:WAIT_W] <= pre_wait_q[b*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  reg pre_late;
  reg [5:0] pre_late_rb;
  always @(*) begin
    pre_late = 1'b0;
    pre_late_rb = '0;
    for (int b = 0; b < NRB; b++) begin
      if (32'(pre_wait_q[b*WAIT_W+:WAIT_W]) >= PRE_LIMIT) begin
        pre_late = 1'b1;
        pre_late_rb = 6'(b);
      end
    end
  end

  a_aged_miss_pre_offered :
  assert property (@(posedge clk) disable iff (!rst_n) !pre_late)
  else $error("aged miss of rank %0d bank %0d without a PRE offer in %0d cycles of its allowed PRE",
              pre_late_rb / NBANK, pre_late_rb % NBANK, PRE_LIMIT);

  // Note whether a real-time write-back could issue in the previous cycle, in which the scheduler
  // registered its due flag. A write-back that also inherits a read's priority counts as able.
  reg [WQ_N-1:0] wb_free;
  always @(*) begin
    for (int w = 0; w < WQ_N; w++)
      wb_free[w] = txq_wq_valid[w] && wq_rt_wb[w] && (sch_wq_due[w] || !ref_block[ent_rb[(RQ_N+w)*6+:6]]);
  end

  reg wb_free_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_free_q <= 1'b0;
    else wb_free_q <= |wb_free;
  end

  a_rt_wb_bar_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (due_any && !due_rd_any_q && !wq_pass_hold_q) |-> wb_free_q)
  else $error("write bar raised by a real-time write-back whose bank a refresh holds or occupies");

  a_rt_wb_aged_off :
  assert property (@(posedge clk) disable iff (!rst_n) rt_wb_live_q |-> aged_off)
  else $error("aged turn rules on while a real-time write-back counts as due");

  // Mark real-time write-backs that wait while a refresh holds or occupies their bank, and cover the
  // issue of one
  reg [WQ_N-1:0] wb_ref_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_ref_q <= '0;
    else
      for (int w = 0; w < WQ_N; w++)
        wb_ref_q[w] <= txq_wq_valid[w] && wq_rt_wb[w] && (wb_ref_q[w] || ref_block[ent_rb[(RQ_N+w)*6+:6]]);
  end

  c_rt_wb_through_refresh :
  cover property (@(posedge clk) disable iff (!rst_n)
      bnk_col_issue_valid && bnk_col_issue_wr && wb_ref_q[bnk_col_issue_idx[$clog2(WQ_N)-1:0]]);

  c_aged_owner_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(lock & aged_miss & bnk_open & bnk_pre_soon));

endmodule
