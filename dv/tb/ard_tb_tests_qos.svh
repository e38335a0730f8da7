// QoS and per-ID return tests

  // Column commands seen on the slots, with the rows of reads at or above a threshold
  bit qos_mon_on;
  int qos_row_min;
  longint qos_col_t[$];
  longint qos_rd_high_t[$];

  always @(posedge clk) begin
    if (rst_n && qos_mon_on)
      for (int s = 0; s < 2; s++)
        if (phy_cmd_valid[s]) begin
          automatic logic [3:0] code = phy_cmd_code[s*4+:4];
          if (code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR) qos_col_t.push_back(cycle);
          if (code == ARD_CMD_RD && int'(phy_cmd_row[s*18+:18]) >= qos_row_min) qos_rd_high_t.push_back(cycle);
        end
  end

  // Address of a 64 B line in the interleaved BG map with 16 row bits
  function automatic longint bg_line(input int bank, input int row, input int col_pair);
    return (longint'(row) << 15) | (longint'(col_pair) << 10) | (longint'(bank) << 6);
  endfunction

  task automatic set_port_qos(input int p, input int cls, input int max_rd, input int deadline,
                              input int rate, input int depth);
    /*verilator no_inline_task*/
    apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, (max_rd << ARD_QOS_MAX_RD_LSB) | cls);
    apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_DEADLINE, deadline);
    apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_TOKEN,
              (depth << ARD_QOS_DEPTH_LSB) | rate);
  endtask

  // Check column commands against the depth plus the tokens added since a flood began
  function automatic int bucket_excess(input longint t0, input int rate, input int depth);
    int over = 0;
    foreach (qos_col_t[i]) begin
      longint allowed = depth + ((qos_col_t[i] - t0) * rate) / 256;
      if (i + 1 > allowed) begin
        over++;
        if (over <= 5)
          fail($sformatf("access %0d at cycle %0d exceeds the bucket, %0d allowed", i + 1, qos_col_t[i],
                         allowed));
      end
    end
    return over;
  endfunction

  // Token bucket: grants never exceed the depth plus the tokens added, and the rate is kept
  task automatic test_qos_token();
    /*verilator no_inline_task*/
    int rate = 16;
    int depth = 8;
    int accesses = 320;
    longint t0;
    longint steady_from;
    int steady;
    int expected;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    for (int p = 0; p < NPORT; p++) set_port_qos(p, ARD_CLASS_BE, 0, 256, 0, 16);
    set_port_qos(2, ARD_CLASS_BE, 0, 256, rate, depth);

    // Turn refresh off so that pulled-in refreshes do not delay the burst; the run stays far below the
    // eight intervals after which the device model would flag the missing refreshes
    apb_write(ARD_REG_REF, 32'd8);
    set_knobs(2, 0, 0, 0, 100, 100, 32);

    // Open the rows, let the bucket fill, then read 2 x depth row hits: the first depth reads go at once
    for (int k = 0; k < 2 * depth; k++) post_read(2, bg_line(k % 16, 40, 31), 3, 4, ARD_AXI_INCR, 0);
    wait_idle(20000, "row opening");
    repeat (depth * 256 / rate + 200) @(posedge clk);
    qos_col_t.delete();
    qos_mon_on = 1;
    t0 = cycle;
    $display("cycle %0d: port 2 reads %0d lines at rate %0d/256 per cycle, depth %0d", cycle, 2 * depth,
             rate, depth);
    for (int k = 0; k < 2 * depth; k++) post_read(2, bg_line(k % 16, 40, k / 16), 3, 4, ARD_AXI_INCR, 0);
    wait_idle(20000, "burst of reads");
    qos_mon_on = 0;
    $display("first %0d reads issued within %0d cycles of the burst", depth,
             qos_col_t.size() >= depth ? qos_col_t[depth-1] - t0 : -1);
    check(qos_col_t.size() == 2 * depth && qos_col_t[depth-1] - t0 <= 80, "the full bucket is granted at once");
    check(bucket_excess(t0, rate, depth) == 0, "burst of reads within the bucket");

    // Refill, then flood alternating reads and writes
    repeat (depth * 256 / rate + 200) @(posedge clk);
    qos_col_t.delete();
    qos_mon_on = 1;
    t0 = cycle;
    $display("cycle %0d: port 2 floods %0d reads and writes", cycle, accesses);
    for (int k = 0; k < accesses; k++) begin
      longint line = bg_line(k % 16, 41 + k / 512, (k / 16) % 32);
      if (k % 2) post_write(2, line, 3, 4, ARD_AXI_INCR, k % 4);
      else post_read(2, line, 3, 4, ARD_AXI_INCR, k % 4);
    end
    wait_idle(200000, "regulated flood");
    qos_mon_on = 0;
    check(qos_col_t.size() == accesses, $sformatf("%0d column commands for %0d accesses", qos_col_t.size(),
                                                  accesses));
    check(bucket_excess(t0, rate, depth) == 0, "reads and writes within the bucket");

    // Measure the rate after the burst
    steady_from = t0 + 1000;
    steady = 0;
    foreach (qos_col_t[i]) if (qos_col_t[i] >= steady_from) steady++;
    expected = int'(((qos_col_t[$] - steady_from) * rate) / 256);
    $display("FIGURE %s regulated_rate %0.4f accesses per cycle target %0.4f", test_name,
             real'(steady) / real'(qos_col_t[$] - steady_from), real'(rate) / 256.0);
    check(steady >= expected - 1 && steady <= expected + 2, $sformatf(
          "%0d accesses from cycle %0d to %0d, %0d expected from the rate", steady, steady_from, qos_col_t[$],
          expected));
  endtask

  // Aging: a best-effort read finishes under saturating low-latency traffic
  task automatic test_qos_aging();
    /*verilator no_inline_task*/
    int age = 256;
    int bound;
    int worst = 0;
    int reads = 0;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    apb_write(ARD_REG_AGE, age);
    for (int p = 0; p < NPORT; p++) set_port_qos(p, (p == 4) ? ARD_CLASS_BE : ARD_CLASS_LL, 0, 256, 0, 16);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(4, 0, 0, 0, 100, 100, 1);

    // Bound proposed for the specification: front end, age, 63 older entries of one bank each
    // taking RC, and the terms after a read becomes due
    bound = age + 63 * tset[0][ARD_T_RC] + rt_bound_of(0, 0, 0, 0, 1, 0, 0);
    traffic_stop = 0;
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      if (pp != 4)
        fork
          saturating_traffic(pp);
        join_none
    end
    repeat (1000) @(posedge clk);
    $display("cycle %0d: best-effort reads on port 4 under low-latency saturation", cycle);
    for (int k = 0; k < 40; k++) begin
      post_read(4, random_line(), 3, 4, ARD_AXI_INCR, k % 2);
      for (int n = 0; n < 4 * bound && (outstanding[4] != 0 || cmdq[4].size() != 0); n++) @(posedge clk);
      if (outstanding[4] != 0) begin
        fail($sformatf("best-effort read %0d still waits after %0d cycles", k, 4 * bound));
        break;
      end
      reads++;
      if (lat_last[4] + 3 > worst) worst = lat_last[4] + 3;
    end
    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "aging traffic");
    $display("best-effort reads %0d, worst %0d cycles to the last beat (first beat plus 3), proposed bound %0d",
             reads, worst, bound);
    figure("be_read_latency_max", worst, "cycles", "<=", bound);
  endtask

  // Outstanding-read limit: reads of port 5 in flight at the PHY never exceed MAX_RD
  task automatic test_qos_max_rd();
    /*verilator no_inline_task*/
    int max_rd = 2;
    int peak = 0;
    longint ends[$];
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    set_port_qos(5, ARD_CLASS_BE, max_rd, 256, 0, 16);
    set_all_knobs(0, 0, 0, 100, 100, 8);
    qos_row_min = 16'h8000;
    qos_rd_high_t.delete();
    qos_mon_on = 1;

    // Port 5 reads rows at 0x8000 and above, the other ports stay below
    for (int p = 1; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        for (int k = 0; k < 200; k++) begin
          longint line = {$urandom_range(16'h7fff), 15'h0} | (longint'($urandom_range(511)) << 6);
          if (pp == 5) post_read(5, line | (longint'(1) << 30), 3, 4, ARD_AXI_INCR, k % 4);
          else if (k % 3 == 0) post_write(pp, line, 3, 4, ARD_AXI_INCR, k % 4);
          else post_read(pp, line, 3, 4, ARD_AXI_INCR, k % 4);
        end
      join_none
    end
    wait fork;
    wait_idle(200000, "limited reads");
    qos_mon_on = 0;

    // Count reads between their RD and their last data beat at the PHY
    foreach (qos_rd_high_t[i]) begin
      longint t = qos_rd_high_t[i];
      while (ends.size() > 0 && ends[0] <= t) void'(ends.pop_front());
      ends.push_back(t + tset[0][ARD_T_RDLAT] + 4);
      if (ends.size() > peak) peak = ends.size();
    end
    $display("port 5: %0d reads, at most %0d in flight at the PHY, limit %0d", qos_rd_high_t.size(), peak, max_rd);
    check(qos_rd_high_t.size() == 200, $sformatf("%0d port 5 reads at the device", qos_rd_high_t.size()));
    check(peak <= max_rd, $sformatf("%0d port 5 reads in flight, limit %0d", peak, max_rd));
  endtask

  // Low-latency read latency under best-effort saturation
  task automatic test_qos_ll_latency();
    /*verilator no_inline_task*/
    longint be_sum = 0;
    int be_count = 0;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    for (int p = 0; p < NPORT; p++) set_port_qos(p, (p == 1) ? ARD_CLASS_LL : ARD_CLASS_BE, 0, 256, 0, 16);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(1, 0, 0, 0, 100, 100, 2);
    traffic_stop = 0;
    for (int p = 2; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        saturating_traffic(pp);
      join_none
    end
    repeat (1000) @(posedge clk);
    clear_latency();
    fork
      for (int k = 0; k < 300; k++) begin
        post_read(1, random_line(), 3, 4, ARD_AXI_INCR, k % 4);
        repeat ($urandom_range(40)) @(posedge clk);
      end
    join
    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "best-effort saturation");
    for (int p = 2; p < NPORT; p++) begin
      be_sum += lat_sum[p];
      be_count += lat_count[p];
    end
    $display("FIGURE %s ll_read_latency max %0d mean %0d cycles (first beat), best-effort mean %0d cycles",
             test_name, lat_max[1], lat_sum[1] / lat_count[1], be_sum / be_count);
    check(lat_count[1] == 300, $sformatf("%0d low-latency reads measured", lat_count[1]));
    check(lat_sum[1] / lat_count[1] < be_sum / be_count, "low-latency reads are faster than best-effort reads");
  endtask

  // Per-ID return: a row-hit read with ID 2 overtakes an older row-missing read with ID 1
  int idr_order[$];
  bit idr_on;
  int idr_burst_id;
  bit idr_in_burst;

  always @(posedge clk) begin
    if (rst_n && idr_on && s_rvalid[3] && s_rready[3]) begin
      if (idr_in_burst && s_rid[3*8+:8] != idr_burst_id)
        fail($sformatf("port 3 R burst of ID %0d interleaved with ID %0d", idr_burst_id, s_rid[3*8+:8]));
      if (!idr_in_burst) idr_order.push_back(s_rid[3*8+:8]);
      idr_in_burst = !s_rlast[3];
      idr_burst_id = s_rid[3*8+:8];
    end
  end

  task automatic test_id_return();
    /*verilator no_inline_task*/
    int ahead = 0;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    apb_write(ARD_REG_REF, 32'd0);
    set_all_knobs(0, 0, 0, 100, 100, 8);
    for (int round = 0; round < 4; round++) begin
      int open_row = 100 + round * 4;
      int miss_row = 101 + round * 4;
      int hit_row = 102 + round * 4;

      // Preload, then open the hit row in bank 1 and another row in bank 0
      post_write(4, bg_line(0, miss_row, 0), 3, 4, ARD_AXI_INCR, 0);
      post_write(4, bg_line(1, hit_row, 1), 3, 4, ARD_AXI_INCR, 0);
      post_write(4, bg_line(1, hit_row, 2), 3, 4, ARD_AXI_INCR, 0);
      wait_idle(5000, "preload");
      post_read(4, bg_line(0, open_row, 3), 3, 4, ARD_AXI_INCR, 0);
      post_read(4, bg_line(1, hit_row, 3), 3, 4, ARD_AXI_INCR, 0);
      wait_idle(5000, "row opening");

      // Row-missing read with ID 1, row-hit read with ID 2, then a row hit with ID 1
      idr_order.delete();
      idr_on = 1;
      post_read(3, bg_line(0, miss_row, 0), 3, 4, ARD_AXI_INCR, 1);
      post_read(3, bg_line(1, hit_row, 1), 3, 4, ARD_AXI_INCR, 2);
      post_read(3, bg_line(1, hit_row, 2), 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "per-ID reads");
      idr_on = 0;
      $display("round %0d: port 3 returned IDs %p", round, idr_order);
      if (idr_order.size() == 3 && idr_order[0] == 2) ahead++;
    end
    figure("id2_ahead_of_older_id1", ahead, "rounds of 4", ">=", 4);
  endtask
