// Frequency switch and power-state tests

  // Start a switch to one set and wait for STATUS to show it done
  task automatic freq_switch_to(input int target, input int budget, output bit done);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] ints;
    longint start = cycle;
    apb_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_FREQ_DONE);
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (target << ARD_CTRL_FREQ_TARGET_LSB));
    do apb_read(ARD_REG_STATUS, status);
    while ((status[ARD_STATUS_FREQ_BUSY] || status[5:4] != target) && cycle - start < budget);
    apb_read(ARD_REG_INT_STATUS, ints);
    done = !status[ARD_STATUS_FREQ_BUSY] && status[5:4] == target;
    $display("cycle %0d: switch to set %0d %s after %0d cycles, STATUS 0x%08h", cycle, target,
             done ? "done" : "not done", cycle - start, status);
    check(done, $sformatf("STATUS after the switch to set %0d: 0x%08h", target, status));
    check(ints[ARD_INT_FREQ_DONE], $sformatf("INT_STATUS.FREQ_DONE after the switch to set %0d", target));
    check(status[ARD_STATUS_RUNNING], "STATUS.RUNNING after the switch");
    check(u_dram.active_set == target, $sformatf("device runs set %0d after the switch to set %0d",
                                                 u_dram.active_set, target));
  endtask

  // Several switches among the three sets under random traffic on all eight ports
  task automatic test_freq_multi();
    /*verilator no_inline_task*/
    int targets[6] = '{1, 2, 0, 2, 1, 0};
    int changes;
    bit done;
    cfg_two_ranks = $test$plusargs("two_ranks");
    bring_up();
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 500, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    changes = u_dram.freq_changes;
    foreach (targets[i]) begin
      repeat (800 + $urandom_range(1200)) @(posedge clk);
      $display("cycle %0d: switch %0d to set %0d under traffic", cycle, i, targets[i]);
      freq_switch_to(targets[i], 20000, done);
      if (!done) break;
    end
    check(u_dram.freq_changes - changes == $size(targets), $sformatf(
          "%0d frequency changes at the device", u_dram.freq_changes - changes));
    wait fork;
    wait_idle(200000, "traffic across frequency switches");
  endtask

  // A switch while refreshes sit at the postponement limit and a real-time read nears its deadline
  task automatic test_freq_ref_rt();
    /*verilator no_inline_task*/
    int deadline = 96;
    bit done;
    cfg_ref_pb = 1;
    bring_up();
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_CFG, ARD_CLASS_RT);
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_DEADLINE, deadline);
    rt_bound = rt_bound_of(0, deadline, 1, 0, 1, 0, 1);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(0, 0, 0, 0, 100, 100, 1);

    // Saturate the rank until refreshes are postponed to the limit
    traffic_stop = 0;
    for (int p = 1; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        saturating_traffic(pp);
      join_none
    end
    for (int n = 0; n < 40 * tset[0][ARD_T_REFIPB] && u_dram.owed_refreshes(0) < 8; n++) @(posedge clk);
    $display("cycle %0d: %0d per-bank refreshes so far, %0d owed", cycle, u_dram.n_cmd[ARD_CMD_REFPB],
             u_dram.owed_refreshes(0));
    check(u_dram.owed_refreshes(0) >= 8, "refreshes postponed to the limit before the switch");

    // Issue a real-time read and start the switch shortly before it becomes due
    rt_on = 1;
    post_read(0, random_line(), 3, 4, ARD_AXI_INCR, 1);
    repeat (deadline - 10) @(posedge clk);
    $display("cycle %0d: switch started with %0d refreshes owed", cycle, u_dram.owed_refreshes(0));
    fork
      freq_switch_to(1, 40000, done);
      begin
        repeat (2000) @(posedge clk);
        traffic_stop = 1;
      end
    join
    wait fork;
    wait_idle(100000, "traffic after the switch");
    rt_on = 0;
    $display("real-time reads %0d, worst %0d cycles, bound %0d at set 0", rt_reads, rt_worst, rt_bound);
    check(rt_reads >= 1, "the real-time read completed");
    figure("rt_latency_across_switch", rt_worst, "cycles", "<=", rt_bound);
  endtask

  // Reset in the middle of a switch, then an access in the first cycle after reset
  task automatic test_freq_reset();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int polls = 0;
    bring_up();
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 1000, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    repeat (1000) @(posedge clk);
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (2 << ARD_CTRL_FREQ_TARGET_LSB));

    // Wait until the switch reaches the handshake or runs a while, then reset
    while (!phy_freq_req && polls < 4000) begin
      @(posedge clk);
      polls++;
    end
    check(phy_freq_req, "the switch reached the frequency-change handshake");
    repeat (5) @(posedge clk);
    $display("cycle %0d: reset asserted during the switch", cycle);
    disable fork;
    @(negedge clk);
    rst_n = 0;
    ard_tb_ref_model::reset();
    repeat (30) @(negedge clk);
    for (int p = 0; p < NPORT; p++) cmdq[p].delete();
    set_all_knobs(0, 0, 0, 100, 100, 8);

    // Present accesses in the first cycle after reset, then initialize again
    rst_n = 1;
    post_write(0, 64'h5000, 3, 4, ARD_AXI_INCR, 1);
    post_read(2, 64'h9000, 3, 4, ARD_AXI_INCR, 2);
    $display("cycle %0d: reset released, accesses presented", cycle);
    repeat (5) @(posedge clk);
    program_controller();
    start_controller();
    apb_read(ARD_REG_STATUS, status);
    check(status[5:4] == 0 && !status[ARD_STATUS_FREQ_BUSY], $sformatf("STATUS after reset 0x%08h", status));
    wait_idle(20000, "accesses from the first cycle after reset");
    post_read(3, 64'h5000, 3, 4, ARD_AXI_INCR, 0);
    wait_idle(20000, "read back");
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 100, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(100000, "traffic after reset");
  endtask

  // Power-down and self-refresh under bursty traffic with idle gaps
  task automatic test_pwr_states();
    /*verilator no_inline_task*/
    int pd_idle = 24;
    int sr_idle = 400;
    cfg_two_ranks = $test$plusargs("two_ranks");
    cfg_ref_pb = $test$plusargs("per_bank");
    bring_up();
    apb_write(ARD_REG_PWR, (sr_idle << ARD_PWR_SR_IDLE_LSB) | pd_idle);
    random_knobs();
    for (int burst = 0; burst < 24; burst++) begin
      int ports = $urandom_range(1, 3);
      int gap = (burst % 3 == 0) ? $urandom_range(sr_idle + 100, 3 * sr_idle) : $urandom_range(5, 2 * pd_idle);
      for (int i = 0; i < ports; i++) begin
        automatic int pp = $urandom_range(NPORT - 1);
        automatic longint base = ((pp % 2 && cfg_two_ranks) ? capacity / 2 : 0) + 64'h100_0000 + pp * 64'h40_0000;
        fork
          random_traffic(pp, $urandom_range(4, 30), 64'h40_0000, base);
        join_none
      end
      wait fork;
      wait_idle(50000, "burst");
      repeat (gap) @(posedge clk);
    end

    // Report the power states each rank went through
    for (int r = 0; r < (cfg_two_ranks ? 2 : 1); r++) begin
      $display("rank %0d: %0d power-downs (%0d cycles), %0d self-refreshes (%0d cycles, shortest %0d)", r,
               u_dram.pd_entries[r], u_dram.pd_cycles[r], u_dram.sr_entries[r], u_dram.sr_cycles[r],
               u_dram.sr_min_stay[r]);
      $display("rank %0d: shortest gap to the first command %0d after PDX (XP %0d), %0d after SRX (XSR %0d)", r,
               u_dram.xp_min_gap[r], tset[0][ARD_T_XP], u_dram.xsr_min_gap[r], tset[0][ARD_T_XSR]);
      check(u_dram.pd_entries[r] > 0, $sformatf("rank %0d entered power-down", r));
      check(u_dram.sr_entries[r] > 0, $sformatf("rank %0d entered self-refresh", r));
    end
  endtask

  // Idle page-hit read latency with power-down off and on
  task automatic test_pwr_latency();
    /*verilator no_inline_task*/
    int pd_idle = 16;
    int worst[2] = '{-1, -1};
    int wake_cost;
    bring_up();
    for (int mode = 0; mode < 2; mode++) begin
      apb_write(ARD_REG_PWR, mode ? pd_idle : 0);
      for (int i = 0; i < 8; i++) begin
        longint a = 64'h10_0000 + i * 64'h2_0040 + mode * 64'h40_0000;
        int acts;
        int pdx;
        post_read(0, a, 3, 4, ARD_AXI_INCR, 1);
        wait_idle(2000, "row-opening read");
        repeat (10 * pd_idle) @(posedge clk);
        acts = u_dram.n_cmd[ARD_CMD_ACT];
        pdx = u_dram.n_cmd[ARD_CMD_PDX];
        post_read(0, a + 1024, 3, 4, ARD_AXI_INCR, 1);
        wait_idle(2000, "page-hit read");
        $display("cycle %0d: power-down %s, read latency %0d cycles, %0d ACT, %0d PDX", cycle,
                 mode ? "on" : "off", lat_last[0], u_dram.n_cmd[ARD_CMD_ACT] - acts,
                 u_dram.n_cmd[ARD_CMD_PDX] - pdx);
        if (u_dram.n_cmd[ARD_CMD_ACT] == acts && lat_last[0] - tset[0][ARD_T_RDLAT] > worst[mode])
          worst[mode] = lat_last[0] - tset[0][ARD_T_RDLAT];
        if (mode == 1) check(u_dram.n_cmd[ARD_CMD_PDX] > pdx, "the read woke the rank from power-down");
      end
    end

    // Take the wake-up cost of a read from power-down from the specification, XP cycles
    wake_cost = tset[0][ARD_T_XP];
    $display("FIGURE %s idle_read_wake_cost %0d cycles, specification %0d cycles", test_name,
             worst[1] - worst[0], wake_cost);
    check(worst[0] >= 0 && worst[1] >= 0, "page-hit samples with power-down off and on");
    figure("read_latency_beyond_rdlat_pd_off", worst[0], "cycles", "<=", 12);
    figure("read_latency_beyond_rdlat_pd_on", worst[1], "cycles", "<=", 12 + wake_cost);
  endtask

  // Wait for a queued access of the rank, then for the queue of the rank to empty
  task automatic wait_queue_empty(input int rank);
    /*verilator no_inline_task*/
`ifndef ARD_GATE_NETLIST
    int n = 0;
    while (!u_dut.txq_rank_pending[rank] && n < 4000) begin
      @(posedge clk);
      n++;
    end
    while (u_dut.txq_rank_pending[rank] && n < 4000) begin
      @(posedge clk);
      n++;
    end
    check(n < 4000, $sformatf("the queue of rank %0d emptied", rank));
`else
    fail("wait_queue_empty needs the RTL's internal signals");
`endif
  endtask

  // Slot-interface and AR events of rank 0 and port 0, by issue cycle. An entry is logged as twice its
  // cycle plus one for an SRE.
  longint pwr_entries[$];
  longint pwr_rd_at = -1;
  longint pwr_ref_at = -1;
  longint pwr_ar_at = -1;

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      logic [ARD_CMD_W-1:0] code;
      code = phy_cmd_code[s*ARD_CMD_W+:ARD_CMD_W];
      if (phy_cmd_valid[s] && phy_cmd_rank[s] == 1'b0) begin
        if (code == ARD_CMD_PDE) pwr_entries.push_back(2 * cycle);
        if (code == ARD_CMD_SRE) pwr_entries.push_back(2 * cycle + 1);
        if (code == ARD_CMD_RD) pwr_rd_at = cycle;
        if (code == ARD_CMD_REFAB || code == ARD_CMD_REFPB) pwr_ref_at = cycle;
      end
    end
    if (s_arvalid[0] && s_arready[0]) pwr_ar_at = cycle;
  end

  // First logged PDE (mode 0) or SRE (mode 1) after a cycle, or -1
  function automatic longint pwr_entry_after(input int mode, input longint after);
    foreach (pwr_entries[i])
      if (pwr_entries[i] % 2 == mode && pwr_entries[i] / 2 > after) return pwr_entries[i] / 2;
    return -1;
  endfunction

  // Open a row, then queue a page-hit read of it near the PDE (mode 0) or SRE (mode 1) of rank 0 that
  // follows. The first delays count from the entry seen on the slot interface, which the test notices a
  // cycle late, so the AR handshake lands two or more cycles after the entry. The last ones count from
  // the entry cycle predicted by those samples, so the handshake also lands in the cycle of the entry,
  // the one after and the two before.
  task automatic pwr_after_entry(input int mode, input int bound, output int worst, output int asserted,
                                 output int early);
    /*verilator no_inline_task*/
    int exit_wait = mode ? tset[0][ARD_T_SR] : tset[0][ARD_T_XP];
    string name = mode ? "SRE" : "PDE";
    int lead = -1;
    int delays[$];
    bit predicted[$];
    worst = -1;
    asserted = 0;
    early = 0;
    for (int d = 0; d <= exit_wait + 2; d++) begin
      delays.push_back(d);
      predicted.push_back(0);
    end
    for (int d = 1; d >= -3; d--) begin
      delays.push_back(d);
      predicted.push_back(1);
    end

    foreach (delays[k]) begin
      int delay = delays[k];
      bit done = 0;
      for (int tries = 0; tries < 3 && !done; tries++) begin
        longint a = 64'h80_0000 + mode * 64'h40_0000 + (k * 3 + tries) * 64'h2_0040;
        longint opened;
        longint entry;
        longint ar_offset;
        int n = 0;
        int wake;
        bit refreshed;

        // Open the row and wait for its RD
        pwr_entries.delete();
        opened = pwr_rd_at;
        post_read(0, a, 3, 4, ARD_AXI_INCR, 1);
        while (pwr_rd_at == opened && n < 4000) begin
          @(posedge clk);
          n++;
        end
        check(n < 4000, "RD of the row-opening read");
        if (n >= 4000) return;
        opened = pwr_rd_at;

        // Queue the page-hit read relative to the entry seen or predicted
        if (!predicted[k]) begin
          n = 0;
          while (pwr_entry_after(mode, opened) < 0 && n < 4000) begin
            @(posedge clk);
            n++;
          end
          check(n < 4000, $sformatf("%s of rank 0 after the row-opening read", name));
          if (n >= 4000) return;
          while (cycle < pwr_entry_after(mode, opened) + delay) @(posedge clk);
        end else begin
          if (lead < 0) break;
          while (cycle < opened + lead + delay) @(posedge clk);
        end
        post_read(0, a + 1024, 3, 4, ARD_AXI_INCR, 1);
        wait_idle(4000, $sformatf("reads near the %s", name));
        wake = lat_last[0] - tset[0][ARD_T_RDLAT];
        entry = pwr_entry_after(mode, opened);
        ar_offset = pwr_ar_at - entry;

        // Skip a power-down sample whose row a refresh closed; self-refresh restarts the count at SRX
        refreshed = (mode == 0) && pwr_ref_at > opened;
        if (entry < 0) begin
          $display("cycle %0d: no %s after the row-opening read, latency beyond RDLAT %0d", cycle, name,
                   wake);
        end else begin
          $display("cycle %0d: %s at cycle %0d, AR handshake %0d cycles %s it, latency beyond RDLAT %0d%s",
                   cycle, name, entry, ar_offset < 0 ? -ar_offset : ar_offset,
                   ar_offset < 0 ? "before" : "after", wake,
                   refreshed ? ", refresh in the window, not counted" : "");
        end
        repeat (4 * tset[0][ARD_T_XP]) @(posedge clk);
        if (refreshed) continue;
        done = 1;
        if (!predicted[k]) lead = int'(entry - opened);
        if (entry < 0 || ar_offset < -exit_wait) continue;

        // Hold the read to the bound of a read queued after the entry. A read whose AR handshake comes
        // shortly before the entry may be queued on either side of it, so it is held to the larger bound.
        check(wake <= bound, $sformatf(
              "read with its AR handshake %0d cycles %s the %s took %0d cycles beyond RDLAT, bound %0d",
              ar_offset < 0 ? -ar_offset : ar_offset, ar_offset < 0 ? "before" : "after", name, wake, bound));
        if (ar_offset < 0) continue;
        asserted++;
        if (ar_offset < exit_wait) early++;
        if (wake > worst) worst = wake;
      end
      if (!predicted[k])
        check(done, $sformatf("a sample without refresh %0d cycles after the %s", delay, name));
    end
  endtask

  // A read queued in the last cycle before a waiting PDE or SRE is taken
  task automatic test_pwr_entry_race();
    /*verilator no_inline_task*/
    int idle_count = 16;
    int bound[2];
    int window_hits[2] = '{0, 0};
    int over_queue[2] = '{0, 0};
    int worst[2] = '{-1, -1};
    bit pending_last = 0;
    bit stop_watch = 0;
    bit entry_seen;
    bit sample_hit;
    int after_bound[2];
    int exit_wait[2];
    int after_worst[2] = '{-1, -1};
    int after_asserted[2];
    int after_early[2];
    int phase_worst;
`ifdef ARD_GATE_NETLIST
    fail("pwr_entry_race needs the RTL's internal signals");
`else
    bring_up();
    bound[0] = 12 + tset[0][ARD_T_XP];
    bound[1] = 12 + tset[0][ARD_T_XSR] + tset[0][ARD_T_RCD];
    after_bound[0] = 12 + 2 * tset[0][ARD_T_XP];
    after_bound[1] = 12 + tset[0][ARD_T_SR] + tset[0][ARD_T_XSR] + tset[0][ARD_T_RCD];
    exit_wait[0] = tset[0][ARD_T_XP];
    exit_wait[1] = tset[0][ARD_T_SR];

    // Watch for entry commands offered over a queued access, and mark a read queued while an entry
    // is requested and not yet issued
    fork
      while (!stop_watch) begin
        logic [ARD_CMD_W-1:0] row_code;
        logic [ARD_CMD_W-1:0] pwr_code;
        @(posedge clk);
        row_code = u_dut.sch_row_code[ARD_CMD_W-1:0];
        pwr_code = u_dut.ref_pwr_code[ARD_CMD_W-1:0];
        if (u_dut.sch_row_valid[0] && (row_code == ARD_CMD_PDE || row_code == ARD_CMD_SRE) &&
            u_dut.txq_rank_pending[0]) begin
          $display("cycle %0d: %s offered with an access of rank 0 queued", cycle,
                   row_code == ARD_CMD_PDE ? "PDE" : "SRE");
          over_queue[row_code == ARD_CMD_SRE]++;
        end
        if (u_dut.u_ref.ref_pde_ev[0] || u_dut.u_ref.ref_sre_ev[0]) entry_seen = 1;
        if (u_dut.ref_pwr_valid[0] && !u_dut.ref_pwr_down[0] && !entry_seen &&
            u_dut.txq_rank_pending[0] && !pending_last &&
            (pwr_code == ARD_CMD_PDE || pwr_code == ARD_CMD_SRE))
          sample_hit = 1;
        pending_last = u_dut.txq_rank_pending[0];
      end
    join_none

    for (int mode = 0; mode < 2; mode++) begin
      int lead = -1;
      logic [ARD_CMD_W-1:0] entry_code = mode ? ARD_CMD_SRE : ARD_CMD_PDE;
      apb_write(ARD_REG_PWR, mode ? (idle_count << ARD_PWR_SR_IDLE_LSB) : idle_count);

      // Find how long after the queue of the rank empties the entry is chosen
      for (int tries = 0; tries < 3; tries++) begin
        int n = 0;
        post_read(0, 64'h10_0000 + tries * 64'h2_0040, 3, 4, ARD_AXI_INCR, 1);
        wait_queue_empty(0);
        while (n < 4000 && !(u_dut.sch_row_valid[0] &&
               u_dut.sch_row_code[ARD_CMD_W-1:0] == entry_code)) begin
          @(posedge clk);
          n++;
        end
        lead = (n < 4000) ? n : -1;
        wait_idle(4000, "calibration read");
      end
      $display("cycle %0d: %s chosen %0d cycles after the queue of rank 0 empties", cycle,
               mode ? "SRE" : "PDE", lead);
      check(lead >= idle_count, $sformatf("calibration found the %s", mode ? "SRE" : "PDE"));
      if (lead < idle_count) continue;

      // Sweep the second read across the cycles before the entry
      for (int pass = 0; pass < 2; pass++) begin
        for (int offset = 12; offset >= -2; offset--) begin
          longint a = 64'h10_0000 + (offset + 2) * 64'h2_0040 + pass * 64'h40_0000;
          longint started;
          longint entry;
          longint ar_offset;
          int wake;
          started = cycle;
          post_read(0, a, 3, 4, ARD_AXI_INCR, 1);
          wait_queue_empty(0);
          entry_seen = 0;
          sample_hit = 0;
          repeat (lead - offset) @(posedge clk);
          post_read(0, a + 1024, 3, 4, ARD_AXI_INCR, 1);
          wait_idle(4000, "read before the entry");
          wake = lat_last[0] - tset[0][ARD_T_RDLAT];
          entry = pwr_entry_after(mode, started);
          ar_offset = pwr_ar_at - entry;
          $display("cycle %0d: %s, read posted %0d cycles ahead of the entry, %s, latency beyond RDLAT %0d",
                   cycle, mode ? "SRE" : "PDE", offset, sample_hit ? "race" : "no race", wake);
          if (sample_hit) begin
            window_hits[mode]++;
            if (wake > worst[mode]) worst[mode] = wake;
          end

          // Hold a read that meets an issued entry to the larger bound, as in the phase below
          if (entry >= 0 && ar_offset >= -exit_wait[mode] && pwr_ref_at <= started) begin
            string side = $sformatf("%0d cycles %s the %s", ar_offset < 0 ? -ar_offset : ar_offset,
                                    ar_offset < 0 ? "before" : "after", mode ? "SRE" : "PDE");
            $display("cycle %0d: AR handshake %s on the slot interface", cycle, side);
            check(wake <= after_bound[mode], $sformatf(
                  "read with its AR handshake %s took %0d cycles beyond RDLAT, bound %0d", side, wake,
                  after_bound[mode]));
            if (ar_offset >= 0 && wake > after_worst[mode]) after_worst[mode] = wake;
          end
          repeat (4 * idle_count) @(posedge clk);
        end
      end
      apb_write(ARD_REG_PWR, 0);
      wait_idle(4000, "power states off");
    end
    stop_watch = 1;

    // Take the bounds from the wake-up table of the specification
    for (int mode = 0; mode < 2; mode++) begin
      check(window_hits[mode] > 0, $sformatf("a read reached the %s race window", mode ? "SRE" : "PDE"));
      check(over_queue[mode] == 0, $sformatf("%0d %s over a queued access", over_queue[mode],
                                             mode ? "SRE" : "PDE"));
    end
    figure("race_read_latency_beyond_rdlat_pd", worst[0], "cycles", "<=", bound[0]);
    figure("race_read_latency_beyond_rdlat_sr", worst[1], "cycles", "<=", bound[1]);

    // Queue reads after the entry has issued, at every cycle of the exit wait and two beyond
    for (int mode = 0; mode < 2; mode++) begin
      apb_write(ARD_REG_PWR, mode ? (idle_count << ARD_PWR_SR_IDLE_LSB) : idle_count);
      pwr_after_entry(mode, after_bound[mode], phase_worst, after_asserted[mode], after_early[mode]);
      if (phase_worst > after_worst[mode]) after_worst[mode] = phase_worst;
      apb_write(ARD_REG_PWR, 0);
      wait_idle(4000, "power states off");
      $display("cycle %0d: %0d reads asserted after the %s, %0d of them within its exit wait", cycle,
               after_asserted[mode], mode ? "SRE" : "PDE", after_early[mode]);
      check(after_early[mode] > 0, $sformatf("a read handshaked within the exit wait after the %s",
                                              mode ? "SRE" : "PDE"));
    end
    figure("after_entry_read_latency_beyond_rdlat_pd", after_worst[0], "cycles", "<=", after_bound[0]);
    figure("after_entry_read_latency_beyond_rdlat_sr", after_worst[1], "cycles", "<=", after_bound[1]);
`endif
  endtask
