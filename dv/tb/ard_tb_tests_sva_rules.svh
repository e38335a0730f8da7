// Refresh hold, power-state and due-read cases

  // Watch the owed count of each rank at the slot interface outside self-refresh
  bit rules_on;
  int rules_owed_peak[2];

  always @(posedge clk) begin
    if (rst_n && rules_on) begin
      for (int r = 0; r < (cfg_two_ranks ? 2 : 1); r++) begin
        int owed;
        if (u_dram.pstate[r] == 2) continue;
        owed = u_dram.owed_refreshes(r);
        if (owed > rules_owed_peak[r]) rules_owed_peak[r] = owed;
      end
    end
  end

  // Follow every PREA in per-bank mode to the SRE of its rank. Only further PREA and refresh commands
  // may come between. Count every PDX taken while no access is queued that is followed by a refresh
  // as the next command of its rank.
  bit rules_idle;
  bit rules_prea_open[2];
  bit rules_pdx_open[2];
  int rules_prea_sre;
  int rules_pdx_ref;

  always @(posedge clk) begin
    if (rst_n && rules_on) begin
      for (int s = 0; s < 2; s++) begin
        logic [ARD_CMD_W-1:0] code;
        int r;
        code = phy_cmd_code[s*ARD_CMD_W+:ARD_CMD_W];
        r = phy_cmd_rank[s];
        if (phy_cmd_valid[s]) begin
          if (rules_prea_open[r] && code == ARD_CMD_SRE) begin
            rules_prea_sre++;
            rules_prea_open[r] = 0;
          end else if (rules_prea_open[r] && code != ARD_CMD_PREA && code != ARD_CMD_REFPB) begin
            fail($sformatf("rank %0d took command %0d between a PREA in per-bank mode and its SRE", r, code));
            rules_prea_open[r] = 0;
          end
          if (cfg_ref_pb && code == ARD_CMD_PREA) rules_prea_open[r] = 1;
          if (rules_pdx_open[r] && (code == ARD_CMD_REFAB || code == ARD_CMD_REFPB)) rules_pdx_ref++;
          rules_pdx_open[r] = rules_idle && code == ARD_CMD_PDX;
        end
      end
    end
  end

  task automatic rules_start();
    for (int r = 0; r < 2; r++) begin
      rules_owed_peak[r] = 0;
      rules_prea_open[r] = 0;
      rules_pdx_open[r] = 0;
    end
    rules_prea_sre = 0;
    rules_pdx_ref = 0;
    rules_idle = 0;
    rules_on = 1;
  endtask

  // Check the owed count of every rank against REF.LIMIT, where a limit of 0 lets it reach 1
  task automatic rules_owed_check(input int limit, input string what);
    for (int r = 0; r < (cfg_two_ranks ? 2 : 1); r++) begin
      $display("%s: rank %0d owed at most %0d refreshes, REF.LIMIT %0d", what, r, rules_owed_peak[r], limit);
      check(rules_owed_peak[r] <= ((limit == 0) ? 1 : limit), $sformatf(
            "%s: rank %0d owed %0d refreshes, past REF.LIMIT %0d", what, r, rules_owed_peak[r], limit));
    end
  endtask

  // Reset and initialize with the refresh limit programmed before the count starts
  task automatic rules_bring_up(input int limit);
    /*verilator no_inline_task*/
    apply_reset(20);
    repeat (5) @(posedge clk);
    program_controller();
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | limit);
    start_controller();
  endtask

  // Random traffic of a few ports, checked against the reference model
  task automatic rules_traffic(input int ports, input int per_port);
    /*verilator no_inline_task*/
    for (int p = 0; p < ports; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, per_port, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
  endtask

  // A frequency switch under traffic whose handshake outlasts enough refresh intervals to take the
  // held count from its lowest value to the limit
  task automatic test_freq_ref_hold();
    /*verilator no_inline_task*/
    int limit = 0;
    int interval;
    int refs;
    bit done;
    void'($value$plusargs("ref_limit=%d", limit));
    cfg_ref_pb = $test$plusargs("per_bank");
    rules_bring_up(limit);
    interval = tset[0][cfg_ref_pb ? ARD_T_REFIPB : ARD_T_REFI];
    u_dram.freq_delay = (2 * limit + 1) * interval + 64;
    $display("cycle %0d: REF.LIMIT %0d, %s refresh, acknowledge %0d cycles after the request", cycle, limit,
             cfg_ref_pb ? "per-bank" : "all-bank", u_dram.freq_delay);
    rules_start();
    random_knobs();
    fork
      rules_traffic(4, 60);
      begin
        repeat (600) @(posedge clk);
        freq_switch_to(1, 4 * u_dram.freq_delay + 8000, done);
      end
    join
    wait_idle(50000, "traffic around the switch");

    // Let two intervals of the new set pass, so refresh is seen to run again
    refs = u_dram.n_cmd[ARD_CMD_REFAB] + u_dram.n_cmd[ARD_CMD_REFPB];
    repeat (2 * tset[1][cfg_ref_pb ? ARD_T_REFIPB : ARD_T_REFI] + 64) @(posedge clk);
    check(u_dram.n_cmd[ARD_CMD_REFAB] + u_dram.n_cmd[ARD_CMD_REFPB] > refs, "refreshes after the switch");
    rules_owed_check(limit, "switch");
  endtask

  // Per-bank refresh at limit 1 with power-down on idle, so intervals end while the rank is down
  task automatic test_pwr_pd_owed();
    /*verilator no_inline_task*/
    int limit = 1;
    int pd_idle = 65;
    int pdx;
    cfg_ref_pb = 1;
    rules_bring_up(limit);
    apb_write(ARD_REG_PWR, pd_idle);
    rules_start();
    random_knobs();
    pdx = u_dram.n_cmd[ARD_CMD_PDX];
    for (int burst = 0; burst < 3; burst++) begin
      rules_traffic(2, 10);
      wait_idle(20000, "burst");
      rules_idle = 1;
      repeat (2 * tset[0][ARD_T_REFIPB]) @(posedge clk);
      rules_idle = 0;
    end
    rules_owed_check(limit, "power-down");
    $display("rank 0: %0d power-downs, %0d PDX, %0d of them on idle for a refresh", u_dram.pd_entries[0],
             u_dram.n_cmd[ARD_CMD_PDX] - pdx, rules_pdx_ref);
    check(u_dram.pd_entries[0] > 0, "rank 0 entered power-down");
    check(rules_pdx_ref > 0, "rank 0 left power-down on idle for an owed refresh");
  endtask

  // Self-refresh on idle with per-bank refresh and rows left open
  task automatic test_pwr_sre_prea();
    /*verilator no_inline_task*/
    bit one_rank = $test$plusargs("one_rank");
    int pd_idle = one_rank ? 65 : 0;
    int sr_idle = one_rank ? 422 : 159;
    cfg_ref_pb = 1;
    cfg_two_ranks = !one_rank;
    cfg_page = ARD_PAGE_OPEN;
    rules_bring_up(4);
    apb_write(ARD_REG_PWR, (sr_idle << ARD_PWR_SR_IDLE_LSB) | pd_idle);
    rules_start();

    // Open rows in eight banks of each rank, then leave the controller idle
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 8; k++) begin
        longint a = 64'h10_0000 + k * 64'h2_0040 + round * 64'h40;
        post_write(k % 4, a, 3, 4, ARD_AXI_INCR, 1);
        if (cfg_two_ranks) post_write(4 + k % 4, capacity / 2 + a, 3, 4, ARD_AXI_INCR, 1);
      end
      wait_idle(20000, "writes");
      for (int k = 0; k < 8; k++) begin
        longint a = 64'h10_0000 + k * 64'h2_0040 + round * 64'h40;
        post_read(k % 4, a, 3, 4, ARD_AXI_INCR, 2);
        if (cfg_two_ranks) post_read(4 + k % 4, capacity / 2 + a, 3, 4, ARD_AXI_INCR, 2);
      end
      wait_idle(20000, "reads");
      $display("cycle %0d: idle for %0d cycles", cycle, sr_idle + 800);
      repeat (sr_idle + 800) @(posedge clk);
    end
    for (int r = 0; r < (cfg_two_ranks ? 2 : 1); r++) begin
      $display("rank %0d: %0d self-refreshes, %0d power-downs", r, u_dram.sr_entries[r], u_dram.pd_entries[r]);
      check(u_dram.sr_entries[r] > 0, $sformatf("rank %0d entered self-refresh", r));
    end
    $display("PREA in per-bank mode followed by an SRE: %0d", rules_prea_sre);
    check(rules_prea_sre > 0, "open banks closed by a PREA before an SRE in per-bank mode");
  endtask

  localparam int RULES_IDLE_ROUNDS = 6;
  localparam int RULES_IDLE_BURSTS = 6;

  // Random traffic on both ranks, then rank 1 left idle into self-refresh while rank 0 stays busy
  task automatic test_pwr_rank_idle();
    /*verilator no_inline_task*/
    int limit = 8;
    int sr_idle = 400;
    int sre[2];
    longint start;
    void'($value$plusargs("ref_limit=%d", limit));
    void'($value$plusargs("sr_idle=%d", sr_idle));
    cfg_two_ranks = $test$plusargs("two_ranks");
    cfg_ref_pb = $test$plusargs("per_bank");
    cfg_page = ARD_PAGE_OPEN;
    if (!cfg_two_ranks) begin
      fail("pwr_rank_idle needs +two_ranks");
      return;
    end
    rules_bring_up(limit);
    apb_write(ARD_REG_PWR, sr_idle << ARD_PWR_SR_IDLE_LSB);
    rules_start();
    random_knobs();
    $display("cycle %0d: REF.LIMIT %0d, %s refresh, SR_IDLE %0d", cycle, limit,
             cfg_ref_pb ? "per-bank" : "all-bank", sr_idle);

    // Run random traffic on both ranks, odd ports on rank 1
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      automatic longint base = (pp % 2) ? capacity / 2 : 0;
      fork
        random_traffic(pp, 60, base + 64'h40_0000, base + 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(100000, "traffic on both ranks");

    // Keep rank 0 busy while rank 1 goes through rounds of traffic and idle into self-refresh
    for (int r = 0; r < 2; r++) sre[r] = u_dram.sr_entries[r];
    traffic_stop = 0;
    for (int p = 0; p < NPORT; p += 2) begin
      automatic int pp = p;
      fork
        while (!traffic_stop) random_traffic(pp, 1, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    for (int round = 0; round < RULES_IDLE_ROUNDS; round++) begin
      int entries = u_dram.sr_entries[1];

      // Give rank 1 a few short bursts with gaps below SR_IDLE, in which it pulls refreshes in
      for (int burst = 0; burst < RULES_IDLE_BURSTS; burst++) begin
        int p = 1 + 2 * $urandom_range(NPORT / 2 - 1);
        bit busy = 1;
        random_traffic(p, $urandom_range(1, 3), capacity / 2 + 64'h40_0000,
                       capacity / 2 + 64'h100_0000 + p * 64'h40_0000);
        while (busy) begin
          @(posedge clk);
          busy = 0;
          for (int q = 1; q < NPORT; q += 2) if (cmdq[q].size() != 0 || outstanding[q] != 0) busy = 1;
        end
        if (burst < RULES_IDLE_BURSTS - 1) repeat ($urandom_range(sr_idle / 8, sr_idle / 3)) @(posedge clk);
      end
      start = cycle;
      while (u_dram.sr_entries[1] == entries && cycle - start < 4 * sr_idle + 20000) @(posedge clk);
      $display("cycle %0d: round %0d, rank 1 %s self-refresh %0d cycles after its last response", cycle,
               round, (u_dram.sr_entries[1] > entries) ? "entered" : "did not enter", cycle - start);
      check(u_dram.sr_entries[1] > entries, $sformatf("rank 1 entered self-refresh in round %0d", round));
    end
    traffic_stop = 1;
    wait fork;
    wait_idle(50000, "traffic on rank 0");
    check(u_dram.sr_entries[0] == sre[0], $sformatf("rank 0 entered self-refresh %0d times under traffic",
                                                    u_dram.sr_entries[0] - sre[0]));

    // Wake rank 1 with a last burst
    for (int p = 1; p < NPORT; p += 2)
      random_traffic(p, 4, capacity / 2 + 64'h40_0000, capacity / 2 + 64'h100_0000 + p * 64'h40_0000);
    wait_idle(50000, "traffic on rank 1 after self-refresh");

    // Check the owed count and the closing PREA
    rules_owed_check(limit, "rank 1 idle");
    $display("rank 1: %0d self-refreshes, PREA in per-bank mode followed by an SRE: %0d",
             u_dram.sr_entries[1] - sre[1], rules_prea_sre);
    if (cfg_ref_pb) check(rules_prea_sre > 0, "open banks closed by a PREA before an SRE in per-bank mode");
  endtask

  // A real-time read falls due on an open row while writes drain, and its port then turns best-effort
  localparam int RULES_READER = 7;

  // Note the last AR handshake of the reader and the last RD to bank 0, which only the reader uses
  longint rules_ar_at;
  longint rules_rd_at;
  always @(posedge clk) begin
    if (s_arvalid[RULES_READER] && s_arready[RULES_READER]) rules_ar_at = cycle;
    for (int s = 0; s < 2; s++)
      if (phy_cmd_valid[s] && phy_cmd_code[s*ARD_CMD_W+:ARD_CMD_W] == ARD_CMD_RD && phy_cmd_bg[s*2+:2] == 0 &&
          phy_cmd_ba[s*4+:4] == 0)
        rules_rd_at = cycle;
  end

  task automatic test_rt_due_class();
    /*verilator no_inline_task*/
    int deadline = 100;
    int age = 1024;
    int classes[NPORT];
    longint line = bg_line(0, 40, 0);
    longint age_read;
    longint queued;
    longint scheduled;
    longint due_at = -1;
    bit started = 0;
    cfg_page = ARD_PAGE_OPEN;
    rules_bring_up(8);
    for (int p = 0; p < NPORT; p++) classes[p] = (p == RULES_READER) ? ARD_CLASS_RT : ARD_CLASS_BE;
    bound_classes(classes);
    set_port_qos(RULES_READER, ARD_CLASS_RT, 0, deadline, 0, 16);
    apb_write(ARD_REG_AGE, age);
    bound_aging(age_read, queued, scheduled);
    set_all_knobs(0, 0, 0, 100, 100, 8);
    set_knobs(RULES_READER, 0, 0, 0, 100, 100, 1);

    // Keep the write queue above its high watermark with row hits in banks 4 to 15
    traffic_stop = 0;
    for (int p = 0; p < 6; p++) begin
      automatic int pp = p;
      fork
        while (!traffic_stop)
          post_write(pp, bg_line(4 + $urandom_range(11), 50 + pp, $urandom_range(31)), 3, 4, ARD_AXI_INCR, 0);
      join_none
    end
    repeat (400) @(posedge clk);

    // Open the row, then queue a second read of it
    post_read(RULES_READER, line, 3, 4, ARD_AXI_INCR, 1);
    while (outstanding[RULES_READER] != 0 || cmdq[RULES_READER].size() != 0) @(posedge clk);
    post_read(RULES_READER, bg_line(0, 40, 1), 3, 4, ARD_AXI_INCR, 1);
    rules_rd_at = -1;
    repeat (deadline / 2) @(posedge clk);

    // Turn the port best-effort as soon as the read is due
`ifndef ARD_GATE_NETLIST
    for (int n = 0; n < 4000 && due_at < 0; n++) begin
      logic [63:0] due;
      @(posedge clk);
      due = u_dut.qos_rq_due & u_dut.txq_rq_valid;
      if (due != 0) begin
        due_at  = cycle;
        started = |(due & u_dut.txq_rq_ready & u_dut.txq_rq_hit);
      end
    end
`else
    fail("the due-read case needs the RTL's internal signals");
`endif
    check(due_at >= 0, "the real-time read fell due");
    check(started, "the read was due, ready and on an open row");
    $display("cycle %0d: read due on an open row, port %0d turns best-effort", due_at, RULES_READER);
    apb_write(ARD_REG_QOS_BASE + RULES_READER * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, ARD_CLASS_BE);
    repeat (3) @(posedge clk);
`ifndef ARD_GATE_NETLIST
    check((u_dut.qos_rq_due & u_dut.txq_rq_valid) == 0 && rules_rd_at < 0, "the read waits and is no longer due");
`endif

    // Wait for the read as a best-effort read
    while (outstanding[RULES_READER] != 0 || cmdq[RULES_READER].size() != 0) @(posedge clk);
    $display("cycle %0d: RD %0d cycles after the read fell due, last beat %0d cycles after the AR", rules_rd_at,
             rules_rd_at - due_at, cycle - rules_ar_at);
    check(rules_rd_at - due_at > 512, "the read waited more than 512 cycles after it fell due");
    figure("best_effort_read_wait", cycle - rules_ar_at, "cycles", "<=", scheduled);
    traffic_stop = 1;
    wait fork;
    wait_idle(50000, "writes");
  endtask

  task automatic run_sva_rules_test(input string name, output bit known);
    known = 1;
    case (name)
      "freq_ref_hold": test_freq_ref_hold();
      "pwr_pd_owed": test_pwr_pd_owed();
      "pwr_sre_prea": test_pwr_sre_prea();
      "pwr_rank_idle": test_pwr_rank_idle();
      "rt_due_class": test_rt_due_class();
      default: known = 0;
    endcase
  endtask
