// Real-time lookups behind ECC write-backs under due reads

  localparam int BAR_HOT_LINES = 4;
  localparam int BAR_HOT_BANKS = 2;
  localparam int BAR_HOT_OPEN = 6;
  localparam int BAR_TABLE = 4;
  localparam int BAR_DIRTY = 12;
  localparam int BAR_READS = 4;
  localparam int BAR_WARM_UP = 300;
  localparam longint BAR_HOT_BASE = 64'h20_0000;

  typedef struct {
    int id;
    longint t_ar;
    longint t_table;
    longint window_end;
    longint ahead;
    longint beats_at_ar;
    int write_backs_at_ar;
    int fills_at_ar;
    longint t_write_back;
    bit over;
  } bar_read_t;

  bit bar_on;
  bit bar_stop;
  int bar_deadline[NPORT] = '{2, 2, 3, 4, 2, 3, 4, 2};
  longint bar_hot[BAR_HOT_LINES];
  longint bar_lines[$];
  bit bar_blocks[longint];

  // Open read bursts per port in AR order, and the read accesses of every port in flight
  bar_read_t bar_open[NPORT][$];
  longint bar_flight;
  longint bar_beats[NPORT];

  // Bound of one read at each port's deadline, the addition of each read ahead, and the window after the AR
  // handshake in which a read of another port can still fall due ahead of it
  longint bar_base[NPORT];
  longint bar_further;
  longint bar_window[NPORT];

  // Results
  int bar_reads[NPORT];
  int bar_over;
  longint bar_worst[NPORT];
  longint bar_worst_bound[NPORT];
  longint bar_slack_least;
  int bar_met_write_back;
  longint bar_write_back_wait;

  function automatic longint bar_bound_of(input int p, input bar_read_t r);
    return bar_base[p] + (r.ahead - 1) * bar_further + (bar_beats[p] - r.beats_at_ar);
  endfunction

  function automatic void bar_over_bound(input int p, input bar_read_t r, input longint bound);
    bar_over++;
    fail($sformatf("port %0d read ID %0d (AR at cycle %0d, %0d reads ahead) still waits %0d cycles after it reached the burst table, bound %0d",
                   p, r.id, r.t_ar, r.ahead - 1, cycle - r.t_table, bound));
    $display("cycle %0d: %0d ECC-region writes and %0d ECC-region reads at the device since its AR, %0d RD in all",
             cycle, u_dram.n_ecc_wr - r.write_backs_at_ar, u_dram.n_ecc_rd - r.fills_at_ar, u_dram.n_cmd[ARD_CMD_RD]);
  endfunction

  // Score a read burst at its RLAST
  function automatic void bar_done(input int p, input bar_read_t r);
    longint bound = bar_bound_of(p, r);
    longint wait_cycles = cycle - r.t_table;
    bar_reads[p]++;
    bar_flight--;
    if (!r.over && wait_cycles > bound) bar_over_bound(p, r, bound);
    if (wait_cycles > bar_worst[p]) begin
      bar_worst[p] = wait_cycles;
      bar_worst_bound[p] = bound;
    end
    if (bound - wait_cycles < bar_slack_least) bar_slack_least = bound - wait_cycles;
    if (p == 0 && r.t_write_back >= 0) begin
      bar_met_write_back++;
      if (r.t_write_back - r.t_ar > bar_write_back_wait) bar_write_back_wait = r.t_write_back - r.t_ar;
    end
  endfunction

  // Follow every read burst from its AR handshake to its RLAST and hold it to its bound
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) bar_open[p].delete();
      bar_flight = 0;
    end else if (bar_on) begin
      for (int p = 0; p < NPORT; p++) begin
        // Close the oldest open burst of the ID at its RLAST
        if (s_rvalid[p] && s_rready[p]) begin
          bar_beats[p]++;
          if (s_rlast[p]) begin
            automatic int found = -1;
            for (int i = 0; i < bar_open[p].size() && found < 0; i++)
              if (bar_open[p][i].id == s_rid[p*8+:8]) found = i;
            if (found < 0) begin
              fail($sformatf("port %0d RLAST with ID %0d and no open burst", p, s_rid[p*8+:8]));
            end else begin
              bar_done(p, bar_open[p][found]);
              bar_open[p].delete(found);
            end
          end
        end

        // Count a new read as ahead of every open read whose window it falls in, then open it
        if (s_arvalid[p] && s_arready[p]) begin
          bar_read_t r;
          bar_flight++;
          for (int q = 0; q < NPORT; q++)
            for (int i = 0; i < bar_open[q].size(); i++)
              if (cycle <= bar_open[q][i].window_end) bar_open[q][i].ahead++;
          r.id = s_arid[p*8+:8];
          r.t_ar = cycle;
          r.t_table = -1;
          r.window_end = cycle + bar_window[p];
          r.ahead = bar_flight;
          r.beats_at_ar = bar_beats[p];
          r.write_backs_at_ar = u_dram.n_ecc_wr;
          r.fills_at_ar = u_dram.n_ecc_rd;
          r.t_write_back = -1;
          r.over = 0;
          bar_open[p].push_back(r);
        end

        // Start a burst's clock once fewer than four older bursts are open, since it waits in the AR FIFO
        // until a slot of the burst table is free, and check the waits
        for (int i = 0; i < bar_open[p].size(); i++) begin
          if (bar_open[p][i].t_table < 0 && i < BAR_TABLE) bar_open[p][i].t_table = cycle;
          if (bar_open[p][i].t_write_back < 0 && u_dram.n_ecc_wr != bar_open[p][i].write_backs_at_ar)
            bar_open[p][i].t_write_back = cycle;
          if (bar_open[p][i].t_table >= 0 && !bar_open[p][i].over) begin
            automatic longint bound = bar_bound_of(p, bar_open[p][i]);
            if (cycle - bar_open[p][i].t_table > bound) begin
              bar_over_bound(p, bar_open[p][i], bound);
              bar_open[p][i].over = 1;
            end
          end
        end
      end
    end
  end

  // Take each port's bound from the design document's ECC-on bound at its deadline
  task automatic bar_bounds();
    /*verilator no_inline_task*/
    longint one = rt_bound_of_mode(0, 0, cfg_ref_pb, cfg_two_ranks, 1, 0, 1);
    longint two = rt_bound_of_mode(0, 0, cfg_ref_pb, cfg_two_ranks, 2, 0, 1);
    longint three = rt_bound_of_mode(0, 0, cfg_ref_pb, cfg_two_ranks, 3, 0, 1);
    longint front = 2 + 2 * rt_port_count();
    bar_further = two - one;
    check(one > 0 && three - two == bar_further,
          $sformatf("the bound grows by one step per read (%0d, %0d, %0d)", one, two, three));
    for (int p = 0; p < NPORT; p++) begin
      bar_base[p] = one + bar_deadline[p];
      bar_window[p] = front + bar_deadline[p];
    end
    $display("real-time bound: %0d cycles at deadline 0, %0d more for each read ahead, %0d real-time ports",
             one, bar_further, rt_port_count());
  endtask

  // Pick a random line whose 512-byte block, and so whose ECC line, no other line of the case uses, and
  // whose data and ECC line both lie outside the hot banks. A due miss in a hot bank waits behind the due
  // hits of the hot row as long as they keep coming, which is not what this case measures.
  function automatic longint bar_new_line();
    longint line;
    do line = random_line();
    while (bar_blocks.exists(line >> 9) || ((line >> 6) & 15) < BAR_HOT_BANKS || ((line >> 9) & 15) < BAR_HOT_BANKS);
    bar_blocks[line >> 9] = 1;
    bar_lines.push_back(line);
    return line;
  endfunction

  // Keep six 64 B reads of the hot lines waiting or outstanding on one port until told to stop, taking the
  // lines in turn from the port's own start, so that every hot line has reads queued nearly all the time
  task automatic bar_hot_port(input int p);
    /*verilator no_inline_task*/
    int k = p;
    while (!bar_stop) begin
      if (cmdq[p].size() + outstanding[p] < BAR_HOT_OPEN) begin
        post_read(p, bar_hot[k % BAR_HOT_LINES], 3, 4, ARD_AXI_INCR, k % 4);
        k++;
      end else @(posedge clk);
    end
  endtask

  function automatic bit bar_port_idle(input int p);
    return cmdq[p].size() == 0 && outstanding[p] == 0;
  endfunction

  task automatic test_rt_wb_bar();
    /*verilator no_inline_task*/
    int rounds;
    longint reads_of[BAR_READS];
    logic [31:0] value;
    if (!$value$plusargs("bar_rounds=%d", rounds)) rounds = 8;
    cfg_page = ARD_PAGE_OPEN;
    ecc_bring_up();
    for (int p = 0; p < NPORT; p++) set_port_qos(p, ARD_CLASS_RT, 0, bar_deadline[p], 0, 16);
    $display("deadlines %0d %0d %0d %0d %0d %0d %0d %0d", bar_deadline[0], bar_deadline[1], bar_deadline[2],
             bar_deadline[3], bar_deadline[4], bar_deadline[5], bar_deadline[6], bar_deadline[7]);
    bar_bounds();

    // Place the hot lines in one row of banks 0 and 1, each in an ECC line of its own in bank 4, 6, 8 or 10,
    // and give them data
    set_all_knobs(0, 0, 0, 100, 100, BAR_HOT_OPEN);
    set_knobs(0, 0, 0, 0, 100, 100, BAR_READS);
    for (int i = 0; i < BAR_HOT_LINES; i++) begin
      bar_hot[i] = BAR_HOT_BASE + (longint'(4 + 2 * i) << 9) + (longint'(i % BAR_HOT_BANKS) << 6);
      bar_blocks[bar_hot[i] >> 9] = 1;
      bar_lines.push_back(bar_hot[i]);
      post_write(1 + i, bar_hot[i], 3, 4, ARD_AXI_INCR, 0);
      $display("hot line %0d: 0x%0h, ECC line 0x%0h", i, bar_hot[i], ecc_line_of(bar_hot[i]));
    end

    // Write every line that port 0 will read, then flush, so that its ECC lines are not cached
    for (int r = 0; r < rounds; r++)
      for (int j = 0; j < BAR_READS; j++)
        post_write(1 + (r + j) % (NPORT - 1), bar_new_line(), 3, 4, ARD_AXI_INCR, j);
    wait_idle(50000, "writes of the read lines");
    ecc_flush("writes of the read lines");

    bar_over = 0;
    bar_met_write_back = 0;
    bar_write_back_wait = 0;
    bar_slack_least = 64'h7fff_ffff_ffff_ffff;
    for (int p = 0; p < NPORT; p++) begin
      bar_reads[p] = 0;
      bar_worst[p] = 0;
    end

    for (int r = 0; r < rounds && bar_over == 0; r++) begin
      int fills;
      int write_backs;
      longint t_reads;

      // Make twelve ECC lines dirty with full-line writes while nothing is due, so that twelve lines are taken
      for (int i = 0; i < BAR_DIRTY; i++)
        post_write(0, bar_new_line(), 3, 4, ARD_AXI_INCR, i % 4);
      wait_idle(50000, "dirtying writes");
      wait_quiet(10);
      $display("cycle %0d: round %0d, %0d ECC lines made dirty, %0d ECC-region writes and %0d reads so far", cycle, r,
               BAR_DIRTY, u_dram.n_ecc_wr, u_dram.n_ecc_rd);

      // Start the hot reads, which keep the four other lines pinned by real-time reads and a due read queued
      bar_on = 1;
      bar_stop = 0;
      for (int p = 1; p < NPORT; p++) begin
        automatic int pp = p;
        fork
          bar_hot_port(pp);
        join_none
      end
      repeat (BAR_WARM_UP) @(posedge clk);

      // Read four lines in four ECC lines that are not cached, which needs lines that only write-backs free
      fills = u_dram.n_ecc_rd;
      write_backs = u_dram.n_ecc_wr;
      t_reads = cycle;
      for (int j = 0; j < BAR_READS; j++) begin
        reads_of[j] = bar_lines[BAR_HOT_LINES + r * BAR_READS + j];
        post_read(0, reads_of[j], 3, 4, ARD_AXI_INCR, j);
      end
      $display("cycle %0d: port 0 reads 0x%0h, 0x%0h, 0x%0h and 0x%0h", cycle, reads_of[0], reads_of[1],
               reads_of[2], reads_of[3]);

      // Keep the hot reads going until port 0 is done or a read has passed its bound
      while (!bar_port_idle(0) && bar_over == 0) @(posedge clk);
      $display("cycle %0d: round %0d, port 0 done after %0d cycles, %0d ECC fills and %0d ECC write-backs at the device",
               cycle, r, cycle - t_reads, u_dram.n_ecc_rd - fills, u_dram.n_ecc_wr - write_backs);
      bar_stop = 1;
      if (bar_over != 0) break;
      wait fork;
      wait_idle(50000, "hot reads");
      bar_on = 0;
      check(u_dram.n_ecc_wr > write_backs, $sformatf("round %0d: ECC write-backs issued while only reads were queued",
                                                     r));
    end
    if (bar_over != 0) begin
      $display("cycle %0d: a real-time read passed its bound, port 0 worst %0d cycles", cycle, bar_worst[0]);
      finish_test();
    end

    for (int p = 0; p < NPORT; p++)
      $display("port %0d: %0d reads, worst %0d cycles from the burst table to RLAST, bound %0d", p, bar_reads[p],
               bar_worst[p], bar_worst_bound[p]);
    $display("port 0 reads that met an ECC write-back: %0d, longest wait from AR to that write-back %0d cycles",
             bar_met_write_back, bar_write_back_wait);
    check(bar_reads[0] == rounds * BAR_READS, $sformatf("%0d of %0d port 0 reads measured", bar_reads[0],
                                                        rounds * BAR_READS));
    check(bar_met_write_back > 0, "ECC write-backs issued while port 0 reads waited");
    figure("rt_reads_over_bound", bar_over, "reads", "<=", 0);
    report_figure("rt_port0_worst_read_wait", bar_worst[0], "cycles");
    report_figure("rt_least_slack", bar_slack_least, "cycles");
    report_figure("rt_port0_write_back_wait", bar_write_back_wait, "cycles");

    // Check the error counts, flush and compare the check bytes of every line the case wrote
    apb_read(ARD_REG_ERR_CE_COUNT, value);
    check(value == 0, $sformatf("%0d corrected errors with no bit flipped", value));
    apb_read(ARD_REG_ERR_UE_COUNT, value);
    check(value == 0, $sformatf("%0d uncorrectable errors with no bit flipped", value));
    ecc_flush("real-time reads behind write-backs");
    begin
      int words = 0;
      int bad = 0;
      foreach (bar_lines[i]) bad += rt_line_check_errors(bar_lines[i], words);
      $display("cycle %0d: %0d stored check bytes of the written lines compared with their data", cycle, words);
      check(words > 0 && bad == 0, $sformatf("%0d of %0d stored check bytes disagree with their data", bad, words));
    end
  endtask

  // Dispatch
  task automatic run_rt_wb_test(input string name, output bit known);
    known = 1;
    case (name)
      "rt_wb_bar": test_rt_wb_bar();
      default: known = 0;
    endcase
  endtask
