// Refresh unit testbench

module tb_ref;

  `include "ard_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [ARD_TIM_BUS_W-1:0] csr_tim_act;
  logic csr_ref_en;
  logic [3:0] csr_ref_limit;
  logic csr_ref_per_bank;
  logic csr_two_ranks;
  logic [1:0] csr_bank_org;
  logic seq_running;
  logic [1:0] bnk_ev_valid;
  logic [7:0] bnk_ev_code;
  logic [1:0] bnk_ev_rank;
  logic [7:0] bnk_ev_bank;
  logic [1:0] txq_rank_pending;
  wire [1:0] ref_req;
  wire [1:0] ref_urgent;
  wire ref_pb;
  wire [7:0] ref_bank;
  logic [15:0] csr_pd_idle = 16'd0;
  logic [15:0] csr_sr_idle = 16'd0;
  wire ref_owed;
  wire ref_interval_near;
  wire [1:0] ref_pwr_valid;
  wire [7:0] ref_pwr_code;
  wire [1:0] ref_pwr_down;

  ard_ref dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_tim_act(csr_tim_act),
      .csr_ref_en(csr_ref_en),
      .csr_ref_limit(csr_ref_limit),
      .csr_ref_per_bank(csr_ref_per_bank),
      .csr_two_ranks(csr_two_ranks),
      .csr_bank_org(csr_bank_org),
      .csr_pd_idle(csr_pd_idle),
      .csr_sr_idle(csr_sr_idle),
      .seq_running(seq_running),
      .seq_ref_hold(1'b0),
      .seq_ref_restart(1'b0),
      .bnk_ev_valid(bnk_ev_valid),
      .bnk_ev_code(bnk_ev_code),
      .bnk_ev_rank(bnk_ev_rank),
      .bnk_ev_bank(bnk_ev_bank),
      .txq_rank_pending(txq_rank_pending),
      .ref_req(ref_req),
      .ref_urgent(ref_urgent),
      .ref_pb(ref_pb),
      .ref_bank(ref_bank),
      .ref_owed(ref_owed),
      .ref_interval_near(ref_interval_near),
      .ref_pwr_valid(ref_pwr_valid),
      .ref_pwr_code(ref_pwr_code),
      .ref_pwr_down(ref_pwr_down)
  );

  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned rnd_state = 32'h2545_f491;
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  // Seeded generator shared by every process
  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // Reference model state
  bit mdl_started;
  bit mdl_prev_running;
  bit mdl_pb;
  int mdl_elapsed[2];
  int mdl_credit[2];
  int mdl_next_bank[2];
  bit mdl_req[2];
  bit mdl_urgent[2];
  int mdl_first_tick[2];
  int mdl_start_cyc;
  int max_credit[2];
  int min_credit[2];
  int urgent_cycles[2];
  int refreshes[2];

  // Interval ends of the model, whose near flag must be up from two cycles before to one after.
  // An end that follows REF.EN set within three cycles cannot be seen ahead.
  int near_due[$];
  int near_low = -1;
  int near_en_low = -1;
  int near_checked = 0;

  // Per-pair window of per-bank mode: rotations of eight intervals minus the pair's refreshes
  int mdl_ticks[2];
  int mdl_pair_refs[2][8];
  int pair_owed_max;
  int pair_owed_min;

  // Power-state model: state 0 on, 1 power-down, 2 self-refresh
  int mdl_pwr[2];
  int mdl_idle[2];
  int mdl_ofs[2];
  bit mdl_pwr_valid[2];
  logic [3:0] mdl_pwr_code[2];
  bit mdl_pwr_down[2];
  int pwr_entries[2][3];

  // Stimulus controls
  int interval_ab = 60;
  int interval_pb = 16;
  int busy_pct = 50;
  bit sch_on = 1;
  bit sch_lazy = 0;
  int sch_wait[2];
  int bank_seen[2][8];

  function automatic int limit_of();
    return (csr_ref_limit > 8) ? 8 : int'(csr_ref_limit);
  endfunction

  function automatic int interval_of();
    return csr_ref_per_bank ? interval_pb : interval_ab;
  endfunction

  task automatic model_reset();
    mdl_started = 0;
    mdl_prev_running = 0;
    mdl_pb = 0;
    for (int r = 0; r < 2; r++) begin
      mdl_elapsed[r] = 0;
      mdl_credit[r] = 0;
      mdl_next_bank[r] = 0;
      mdl_req[r] = 0;
      mdl_urgent[r] = 0;
      mdl_first_tick[r] = -1;
      mdl_ticks[r] = 0;
      for (int p = 0; p < 8; p++) mdl_pair_refs[r][p] = 0;
      sch_wait[r] = 0;
      mdl_pwr[r] = 0;
      mdl_idle[r] = 0;
      mdl_ofs[r] = (r == 0) ? 0 : -1;
      mdl_pwr_valid[r] = 0;
      mdl_pwr_code[r] = ARD_CMD_NOP;
      mdl_pwr_down[r] = 0;
    end
  endtask

  // Advance the model over the cycle that just ended
  task automatic model_step();
    int lim;
    int period;
    bit present;
    lim = limit_of();
    period = interval_of();
    for (int r = 0; r < 2; r++) begin
      int ofs;
      bit wake;
      bit pd_due;
      bit sr_due;
      bit pde_ev;
      bit sre_ev;
      bit exit_ev;
      present = (r == 0) || csr_two_ranks;
      ofs = (mdl_ofs[r] < 0) ? period / 2 : mdl_ofs[r];
      if (mdl_started && csr_ref_en && present && mdl_pwr[r] != 2) begin
        mdl_elapsed[r]++;
        if (ofs == 0 ? (mdl_elapsed[r] % period == 0) :
            (mdl_elapsed[r] >= ofs && (mdl_elapsed[r] - ofs) % period == 0)) begin
          mdl_credit[r]++;
          mdl_ticks[r]++;
          near_due.push_back(cyc);
          if (mdl_first_tick[r] < 0) mdl_first_tick[r] = cyc - mdl_start_cyc;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (bnk_ev_valid[s] && bnk_ev_rank[s] == 1'(r) &&
            (bnk_ev_code[s*4+:4] == ARD_CMD_REFAB || bnk_ev_code[s*4+:4] == ARD_CMD_REFPB)) begin
          mdl_credit[r]--;
          refreshes[r]++;
          if (bnk_ev_code[s*4+:4] == ARD_CMD_REFPB) begin
            mdl_next_bank[r] = (int'(bnk_ev_bank[s*4+:3]) + 1) % 8;
            mdl_pair_refs[r][bnk_ev_bank[s*4+:3]]++;
          end
        end
      end
      if (mdl_credit[r] > max_credit[r]) max_credit[r] = mdl_credit[r];
      if (mdl_credit[r] < min_credit[r]) min_credit[r] = mdl_credit[r];
      mdl_req[r] = mdl_started && csr_ref_en && present && mdl_pwr[r] == 0 &&
          (mdl_credit[r] > 0 || (!txq_rank_pending[r] && mdl_credit[r] > -lim &&
                                 (csr_pd_idle == 0 || (csr_sr_idle != 0 && mdl_idle[r] >= int'(csr_sr_idle)))));
      mdl_urgent[r] = mdl_started && csr_ref_en && present && mdl_pwr[r] == 0 &&
          mdl_credit[r] > 0 && mdl_credit[r] >= lim;

      // Power requests from the state before this cycle's events
      pde_ev = 0;
      sre_ev = 0;
      exit_ev = 0;
      for (int s = 0; s < 2; s++) begin
        if (bnk_ev_valid[s] && bnk_ev_rank[s] == 1'(r)) begin
          if (bnk_ev_code[s*4+:4] == ARD_CMD_PDE) pde_ev = 1;
          if (bnk_ev_code[s*4+:4] == ARD_CMD_SRE) sre_ev = 1;
          if (bnk_ev_code[s*4+:4] == ARD_CMD_PDX || bnk_ev_code[s*4+:4] == ARD_CMD_SRX) exit_ev = 1;
        end
      end
      wake = txq_rank_pending[r] || !seq_running;
      pd_due = csr_pd_idle != 0 && mdl_idle[r] >= int'(csr_pd_idle);
      sr_due = csr_sr_idle != 0 && mdl_idle[r] >= int'(csr_sr_idle);
      mdl_pwr_down[r] = mdl_pwr[r] != 0 && !exit_ev;
      mdl_pwr_valid[r] = 0;
      mdl_pwr_code[r] = ARD_CMD_NOP;
      if (mdl_pwr[r] == 1 && (wake || sr_due || mdl_credit[r] > 0)) begin
        mdl_pwr_valid[r] = !exit_ev;
        mdl_pwr_code[r]  = ARD_CMD_PDX;
      end else if (mdl_pwr[r] == 2 && wake) begin
        mdl_pwr_valid[r] = !exit_ev;
        mdl_pwr_code[r]  = ARD_CMD_SRX;
      end else if (mdl_pwr[r] == 0 && !wake && (sr_due || pd_due) && !pde_ev && !sre_ev &&
                   mdl_credit[r] <= 0) begin
        mdl_pwr_valid[r] = 1;
        mdl_pwr_code[r]  = sr_due ? ARD_CMD_SRE : ARD_CMD_PDE;
      end

      // Leaving self-refresh restarts the interval and the credit
      if (exit_ev) begin
        if (mdl_pwr[r] == 2) begin
          mdl_credit[r] = 0;
          mdl_elapsed[r] = 0;
          mdl_ofs[r] = 0;
          mdl_ticks[r] = 0;
          for (int p = 0; p < 8; p++) mdl_pair_refs[r][p] = 0;
        end
        mdl_pwr[r] = 0;
      end else if (pde_ev) begin
        mdl_pwr[r] = 1;
        pwr_entries[r][1]++;
      end else if (sre_ev) begin
        mdl_pwr[r] = 2;
        pwr_entries[r][2]++;
      end
      if (wake || !present) mdl_idle[r] = 0;
      else if (mdl_idle[r] < 65535) mdl_idle[r]++;
    end
    if (seq_running && !mdl_prev_running && !mdl_started) begin
      mdl_started   = 1;
      mdl_start_cyc = cyc;
    end
    mdl_prev_running = seq_running;
    mdl_pb = csr_ref_per_bank;
  endtask

  // Check every pair against the window of the specification, -2 to 1 rotations owed
  task automatic pair_window_check();
    for (int r = 0; r < 2; r++) begin
      for (int p = 0; p < 8; p++) begin
        int owed = mdl_ticks[r] / 8 - mdl_pair_refs[r][p];
        if (owed > pair_owed_max) pair_owed_max = owed;
        if (owed < pair_owed_min) pair_owed_min = owed;
        if (owed > 1 || owed < -2) begin
          check(0, $sformatf("rank %0d pair %0d owes %0d rotations", r, p, owed));
        end
      end
    end
  endtask

  // Compare outputs, then step the model
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      near_due.delete();
    end else begin
      if (!ref_interval_near) near_low = cyc;
      if (!csr_ref_en) near_en_low = cyc;
      while (near_due.size() > 0 && near_due[0] + 1 <= cyc) begin
        if (near_en_low < near_due[0] - 3) begin
          check(near_low < near_due[0] - 2, $sformatf(
                "interval end in cycle %0d, near flag low in cycle %0d", near_due[0], near_low));
          near_checked++;
        end
        void'(near_due.pop_front());
      end
      for (int r = 0; r < 2; r++) begin
        check(ref_req[r] == mdl_req[r], $sformatf(
              "rank %0d req %b want %b (credit %0d)", r, ref_req[r], mdl_req[r], mdl_credit[r]));
        check(ref_urgent[r] == mdl_urgent[r], $sformatf(
              "rank %0d urgent %b want %b (credit %0d)",
              r,
              ref_urgent[r],
              mdl_urgent[r],
              mdl_credit[r]
              ));
        if (ref_urgent[r]) urgent_cycles[r]++;
        if (csr_ref_per_bank) begin
          check(ref_bank[r*4+:4] == 4'(mdl_next_bank[r]), $sformatf(
                "rank %0d bank %0d want %0d", r, ref_bank[r*4+:4], mdl_next_bank[r]));
        end
      end
      for (int r = 0; r < 2; r++) begin
        check(ref_pwr_valid[r] == mdl_pwr_valid[r] && ref_pwr_down[r] == mdl_pwr_down[r] &&
              (!mdl_pwr_valid[r] || ref_pwr_code[r*4+:4] == mdl_pwr_code[r]), $sformatf(
              "rank %0d power request %b code %0d down %b, want %b code %0d down %b", r,
              ref_pwr_valid[r], ref_pwr_code[r*4+:4], ref_pwr_down[r], mdl_pwr_valid[r],
              mdl_pwr_code[r], mdl_pwr_down[r]));
      end
      check(ref_pb == mdl_pb, "per-bank flag");
      if (mdl_pb) pair_window_check();
      model_step();
    end
  end

  // Scheduler stand-in: refresh when urgent, or when the rank is idle
  always @(negedge clk) begin
    cyc++;
    bnk_ev_valid = '0;
    bnk_ev_code  = '0;
    bnk_ev_rank  = '0;
    bnk_ev_bank  = '0;
    for (int r = 0; r < 2; r++) begin
      if ((rnd() % 100) < 3) txq_rank_pending[r] = ((rnd() % 100) < busy_pct);
      if (sch_wait[r] > 0) sch_wait[r]--;
      if (rst_n && sch_on && ref_pwr_valid[r] && sch_wait[r] == 0 && (rnd() % 4) == 0) begin
        bnk_ev_valid[r] = 1'b1;
        bnk_ev_code[r*4+:4] = ref_pwr_code[r*4+:4];
        bnk_ev_rank[r] = 1'(r);
        sch_wait[r] = 2 + int'(rnd() % 4);
      end else if (rst_n && sch_on && ref_req[r] && sch_wait[r] == 0 &&
          (ref_urgent[r] || (!sch_lazy && !txq_rank_pending[r]) || (rnd() % 100) < 2)) begin
        bnk_ev_valid[r] = 1'b1;
        bnk_ev_code[r*4+:4] = csr_ref_per_bank ? ARD_CMD_REFPB : ARD_CMD_REFAB;
        bnk_ev_rank[r] = 1'(r);
        bnk_ev_bank[r*4+:4] = csr_ref_per_bank ? ref_bank[r*4+:4] : 4'd0;
        if (csr_ref_per_bank && csr_bank_org != 2'd0 && (rnd() % 2) == 0) begin
          bnk_ev_bank[r*4+3] = 1'b1;
        end
        if (csr_ref_per_bank) bank_seen[r][ref_bank[r*4+:3]]++;

        // Refresh recovery keeps the next refresh of the rank away
        sch_wait[r] = 4 + int'(rnd() % 4);
      end
    end
  end

  task automatic configure(input bit per_bank, input bit two_ranks, input int limit,
                           input logic [1:0] org);
    csr_ref_per_bank = per_bank;
    csr_two_ranks = two_ranks;
    csr_ref_limit = 4'(limit);
    csr_bank_org = org;
    csr_tim_act = '0;
    csr_tim_act[ARD_T_REFI*ARD_TIM_W+:ARD_TIM_W] = 16'(interval_ab);
    csr_tim_act[ARD_T_REFIPB*ARD_TIM_W+:ARD_TIM_W] = 16'(interval_pb);
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n = 1'b0;
    seq_running = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int r = 0; r < 2; r++) begin
      max_credit[r] = 0;
      min_credit[r] = 0;
      urgent_cycles[r] = 0;
      refreshes[r] = 0;
      for (int b = 0; b < 8; b++) bank_seen[r][b] = 0;
      pair_owed_max = 0;
      pair_owed_min = 0;
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    seq_running = 1'b1;
  endtask

  task automatic report(input string name);
    $display(
        "tb_ref: %s: credit rank0 %0d..%0d rank1 %0d..%0d, pair owed %0d..%0d, refreshes %0d/%0d, %0d passed, %0d failed",
        name, min_credit[0], max_credit[0], min_credit[1], max_credit[1], pair_owed_min,
        pair_owed_max, refreshes[0], refreshes[1], passed, failed);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = seed * 32'h9e37_79b9 + 32'h2545_f491;
    $display("tb_ref: seed %0d", seed);
    seq_running = 1'b0;
    csr_ref_en = 1'b1;
    txq_rank_pending = 2'b00;
    configure(1'b0, 1'b1, 8, 2'd2);

    // Rank stagger: first interval ends after one interval on rank 0, half on rank 1
    sch_on   = 0;
    busy_pct = 100;
    restart();
    repeat (interval_ab * 3) @(posedge clk);
    check(mdl_first_tick[0] == interval_ab, $sformatf("rank 0 first interval %0d", mdl_first_tick[0]
          ));
    check(mdl_first_tick[1] == interval_ab / 2, $sformatf(
          "rank 1 first interval %0d", mdl_first_tick[1]));
    report("stagger");

    // Postponement while busy until urgent, no refresh at all
    repeat (interval_ab * 8) @(posedge clk);
    check(max_credit[0] >= 8 && max_credit[1] >= 8, "credit reaches the limit");
    check(urgent_cycles[0] > 0 && urgent_cycles[1] > 0, "urgent at the limit");
    report("postpone to urgent");

    // Busy ranks refreshed only when urgent keep the credit at the limit
    sch_on   = 1;
    sch_lazy = 1;
    restart();
    repeat (interval_ab * 30) @(posedge clk);
    check(max_credit[0] <= 8 && max_credit[1] <= 8, "credit stays within the limit");
    check(refreshes[0] > 10 && refreshes[1] > 10, "urgent refreshes issued");
    report("busy ranks");

    // Idle ranks pull in down to the limit
    busy_pct = 0;
    sch_lazy = 0;
    restart();
    repeat (interval_ab * 20) @(posedge clk);
    check(min_credit[0] == -8 && min_credit[1] == -8, "pull-in reaches the limit");
    report("idle pull-in");

    // Mixed load with a smaller limit and an out-of-range limit
    busy_pct = 50;
    configure(1'b0, 1'b1, 3, 2'd1);
    restart();
    repeat (interval_ab * 40) @(posedge clk);
    check(max_credit[0] <= 3 && min_credit[0] >= -3, "limit 3 holds on rank 0");
    report("limit 3");
    configure(1'b0, 1'b1, 13, 2'd1);
    restart();
    repeat (interval_ab * 40) @(posedge clk);
    check(max_credit[0] <= 8 && min_credit[0] >= -8, "limit clamps at 8");
    report("limit 13");

    // Limit 0 refreshes only what is owed, and every owed refresh is urgent
    configure(1'b0, 1'b1, 0, 2'd2);
    restart();
    repeat (interval_ab * 20) @(posedge clk);
    check(max_credit[0] <= 1 && min_credit[0] == 0 && urgent_cycles[0] > 0, "limit 0");
    report("limit 0");

    // Per-bank mode rotates over eight targets
    configure(1'b1, 1'b1, 8, 2'd2);
    restart();
    repeat (interval_pb * 200) @(posedge clk);
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < 8; b++) begin
        check(bank_seen[r][b] > 10, $sformatf("rank %0d bank %0d refreshed", r, b));
      end
    end
    check(pair_owed_min == -2, $sformatf("pull-in reaches -2 rotations on a pair (%0d)", pair_owed_min));
    report("per-bank BG");
    configure(1'b1, 1'b1, 4, 2'd0);
    restart();
    busy_pct = 90;
    sch_lazy = 1;
    repeat (interval_pb * 200) @(posedge clk);
    check(max_credit[0] <= 4 && refreshes[0] > 100, "per-bank 8B at limit 4");
    check(pair_owed_max == 1, $sformatf("a postponed pair owes 1 rotation (%0d)", pair_owed_max));
    report("per-bank 8B busy");
    sch_lazy = 0;
    busy_pct = 50;

    // One rank only
    configure(1'b0, 1'b0, 8, 2'd2);
    restart();
    repeat (interval_ab * 20) @(posedge clk);
    check(refreshes[1] == 0 && max_credit[1] == 0, "rank 1 absent");
    report("one rank");

    // Refresh disabled, then enabled again
    configure(1'b0, 1'b1, 8, 2'd2);
    restart();
    repeat (interval_ab * 3) @(posedge clk);
    @(negedge clk);
    csr_ref_en = 1'b0;
    repeat (interval_ab * 5) @(posedge clk);
    @(negedge clk);
    csr_ref_en = 1'b1;
    repeat (interval_ab * 5) @(posedge clk);
    report("enable off and on");

    // Quiesce drops seq_running without restarting the intervals
    @(negedge clk);
    seq_running = 1'b0;
    repeat (interval_ab * 2 + 7) @(posedge clk);
    @(negedge clk);
    seq_running = 1'b1;
    repeat (interval_ab * 5) @(posedge clk);
    report("quiesce");

    // Power-down and self-refresh on idle, on two ranks, then one
    configure(1'b0, 1'b1, 8, 2'd2);
    csr_pd_idle = 16'd20;
    csr_sr_idle = 16'd200;
    busy_pct = 5;
    for (int r = 0; r < 2; r++) for (int k = 0; k < 3; k++) pwr_entries[r][k] = 0;
    restart();
    repeat (interval_ab * 150) @(posedge clk);
    check(pwr_entries[0][1] > 0 && pwr_entries[0][2] > 0 && pwr_entries[1][1] > 0 &&
          pwr_entries[1][2] > 0, $sformatf("power states entered: PD %0d/%0d, SR %0d/%0d",
          pwr_entries[0][1], pwr_entries[1][1], pwr_entries[0][2], pwr_entries[1][2]));
    report("power states");

    // Change the static settings only in reset
    @(negedge clk);
    rst_n = 1'b0;
    configure(1'b1, 1'b0, 4, 2'd0);
    csr_pd_idle = 16'd5;
    csr_sr_idle = 16'd3;
    busy_pct = 10;
    for (int r = 0; r < 2; r++) for (int k = 0; k < 3; k++) pwr_entries[r][k] = 0;
    restart();
    repeat (interval_pb * 300) @(posedge clk);
    check(pwr_entries[0][2] > 0 && pwr_entries[0][1] == 0 && pwr_entries[1][2] == 0, $sformatf(
          "straight to self-refresh, rank 1 absent: PD %0d, SR %0d/%0d", pwr_entries[0][1],
          pwr_entries[0][2], pwr_entries[1][2]));
    report("self-refresh below power-down");
    csr_pd_idle = 16'd0;
    csr_sr_idle = 16'd0;
    busy_pct = 50;
    @(negedge clk);
    rst_n = 1'b0;
    configure(1'b0, 1'b1, 8, 2'd2);

    // Reset in mid-run restarts from the next rise of seq_running
    repeat (17) @(posedge clk);
    restart();
    repeat (interval_ab * 5) @(posedge clk);
    check(mdl_first_tick[0] == interval_ab, "restart after reset");
    report("reset in mid-run");

    check(near_checked > 0, $sformatf("%0d interval ends checked against the near flag", near_checked));
    $display("tb_ref: %0d interval ends checked against the near flag", near_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ref failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 60000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_ref: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_ref: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_ref: %0d cycles", wd_cycles);

endmodule
