// Real-time reads of every port on hot lines, ECC on

  localparam longint HOT_WINDOW = 64'h20_0000;
  localparam longint HOT_WINDOW_BYTES = 64'h4_0000;
  localparam int HOT_OPEN = 6;
  localparam int HOT_TABLE = 4;
  localparam int HOT_PHASE_CYCLES = 4000;

  typedef struct {
    int id;
    longint t_ar;
    longint t_table;
    int accesses;
    longint flight_at_ar;
    longint arrivals_at_ar;
    longint rready_low_at_ar;
    longint beats_at_ar;
    bit over;
  } hot_read_t;

  bit hot_on;
  bit hot_stop;
  int hot_deadline[NPORT] = '{10, 14, 11, 2, 3, 10, 10, 4};
  longint hot_lines[$];
  int hot_posted;

  // Open read bursts per port in AR order, and the accesses of every port's bursts
  hot_read_t hot_open[NPORT][$];
  longint hot_flight;
  longint hot_arrivals;
  longint hot_rready_low[NPORT];
  longint hot_beats[NPORT];
  longint hot_last_command;
  longint hot_last_column;

  // Bound of one read access at each port's deadline, and the addition of each further access
  longint hot_base[NPORT];
  longint hot_further;

  // Results
  int hot_reads;
  int hot_over;
  longint hot_worst;
  longint hot_worst_bound;
  longint hot_slack_least;

  // Count the accesses of a read burst, taking a wrap inside one access as a second access
  function automatic int hot_accesses(input longint addr, input int len, input int size, input int burst);
    longint access = cfg_bl32 ? 64 : 32;
    int count = 0;
    longint last = -1;
    for (int n = 0; n <= len; n++) begin
      longint a = beat_addr(addr, size, len, burst, n);
      if (n == 0 || a / access != last / access || a < last) count++;
      last = a;
    end
    return count;
  endfunction

  // Bound of an open burst now: one access at the port's deadline, each further read access that was in
  // flight at its AR or arrived since, the cycles with RREADY low and the R beats of the port
  function automatic longint hot_bound_of(input int p, input hot_read_t r);
    longint reads = r.flight_at_ar + (hot_arrivals - r.arrivals_at_ar);
    return hot_base[p] + (reads - 1) * hot_further + (hot_rready_low[p] - r.rready_low_at_ar) +
        (hot_beats[p] - r.beats_at_ar);
  endfunction

  function automatic void hot_over_bound(input int p, input hot_read_t r, input longint bound);
    hot_over++;
    fail($sformatf("port %0d read ID %0d (AR at cycle %0d, %0d accesses) still waits %0d cycles after it reached the burst table, bound %0d",
                   p, r.id, r.t_ar, r.accesses, cycle - r.t_table, bound));
    $display("cycle %0d: last RD, WR or MWR at the PHY in cycle %0d, last command in cycle %0d, %0d read accesses in flight or arrived during the wait",
             cycle, hot_last_column, hot_last_command, r.flight_at_ar + hot_arrivals - r.arrivals_at_ar);
  endfunction

  // Follow every read burst from its AR handshake to its RLAST and hold it to its bound
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) hot_open[p].delete();
      hot_flight = 0;
    end else if (hot_on) begin
      for (int s = 0; s < 2; s++)
        if (phy_cmd_valid[s]) begin
          automatic logic [3:0] code = phy_cmd_code[s*4+:4];
          hot_last_command = cycle;
          if (code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR) hot_last_column = cycle;
        end
      for (int p = 0; p < NPORT; p++) begin
        if (!s_rready[p]) hot_rready_low[p]++;

        // Close the burst of an RLAST, the oldest open one of its ID
        if (s_rvalid[p] && s_rready[p]) begin
          hot_beats[p]++;
          if (s_rlast[p]) begin
            automatic int found = -1;
            for (int i = 0; i < hot_open[p].size() && found < 0; i++)
              if (hot_open[p][i].id == s_rid[p*8+:8]) found = i;
            if (found < 0) begin
              fail($sformatf("port %0d RLAST with ID %0d and no open burst", p, s_rid[p*8+:8]));
            end else begin
              automatic hot_read_t r = hot_open[p][found];
              automatic longint bound = hot_bound_of(p, r);
              automatic longint wait_cycles = cycle - r.t_table;
              hot_reads++;
              hot_flight -= r.accesses;
              if (!r.over && r.t_table >= 0 && wait_cycles > bound) hot_over_bound(p, r, bound);
              if (cycle - r.t_ar > hot_worst) begin
                hot_worst = cycle - r.t_ar;
                hot_worst_bound = bound + (r.t_table - r.t_ar);
              end
              if (r.t_table >= 0 && bound - wait_cycles < hot_slack_least) hot_slack_least = bound - wait_cycles;
              hot_open[p].delete(found);
            end
          end
        end

        // Open a burst at its AR handshake
        if (s_arvalid[p] && s_arready[p]) begin
          hot_read_t r;
          r.id = s_arid[p*8+:8];
          r.t_ar = cycle;
          r.t_table = -1;
          r.accesses = hot_accesses(longint'(s_araddr[p*33+:33]), int'(s_arlen[p*8+:8]), int'(s_arsize[p*3+:3]),
                                    int'(s_arburst[p*2+:2]));
          hot_flight += r.accesses;
          hot_arrivals += r.accesses;
          r.flight_at_ar = hot_flight;
          r.arrivals_at_ar = hot_arrivals;
          r.rready_low_at_ar = hot_rready_low[p];
          r.beats_at_ar = hot_beats[p];
          r.over = 0;
          hot_open[p].push_back(r);
        end

        // Start the clock of a burst once fewer than four older bursts are open, since it waits in the AR
        // FIFO until a slot of the burst table is free, and check the waits
        for (int i = 0; i < hot_open[p].size(); i++) begin
          if (hot_open[p][i].t_table < 0 && i < HOT_TABLE) hot_open[p][i].t_table = cycle;
          if (hot_open[p][i].t_table >= 0 && !hot_open[p][i].over) begin
            automatic longint bound = hot_bound_of(p, hot_open[p][i]);
            if (cycle - hot_open[p][i].t_table > bound) begin
              hot_over_bound(p, hot_open[p][i], bound);
              hot_open[p][i].over = 1;
            end
          end
        end
      end
    end
  end

  // Take the bound of each port from the design document's ECC-on bound with the blocking-write terms
  task automatic hot_bounds();
    /*verilator no_inline_task*/
    longint one;
    longint two;
    longint three;
    one = rt_bound_of_mode(0, 0, cfg_ref_pb, cfg_two_ranks, 1, 1, 1);
    two = rt_bound_of_mode(0, 0, cfg_ref_pb, cfg_two_ranks, 2, 1, 1);
    three = rt_bound_of_mode(0, 0, cfg_ref_pb, cfg_two_ranks, 3, 1, 1);
    hot_further = two - one;
    check(one > 0 && three - two == hot_further,
          $sformatf("the bound grows by one step per read (%0d, %0d, %0d)", one, two, three));
    for (int p = 0; p < NPORT; p++) hot_base[p] = one + hot_deadline[p];
    $display("real-time bound: %0d cycles at deadline 0 for one access, %0d more for each further access, %0d real-time ports",
             one, hot_further, rt_port_count());
  endtask

  // Build a burst of 1 to 8 beats, 60% of them on a hot line and the rest anywhere in the window
  function automatic cmd_t hot_cmd(input bit wr);
    cmd_t c;
    int strobes = $urandom_range(99);
    longint line;
    c.wr = wr;
    c.resp = 0;
    c.id = $urandom_range(3);
    c.strb_pct = 100;
    c.size = ($urandom_range(1) == 0) ? 4 : $urandom_range(3);
    if ($urandom_range(4) == 0) begin
      c.burst = ARD_AXI_WRAP;
      c.len = (2 << $urandom_range(2)) - 1;
    end else begin
      c.burst = ARD_AXI_INCR;
      c.len = $urandom_range(7);
    end

    // Pick the strobes of a write: a quarter random, then whole words, single bytes or all lanes
    if (wr && strobes < 25) begin
      c.strb_pct = $urandom_range(20, 95);
    end else if (wr && strobes < 45) begin
      c.strb_pct = STRB_WORDS;
      if (c.size < 3) c.size = 3 + $urandom_range(1);
    end else if (wr && strobes < 60) begin
      c.strb_pct = STRB_BYTE;
    end

    if ($urandom_range(99) < 60) line = hot_lines[$urandom_range(hot_lines.size() - 1)];
    else line = HOT_WINDOW + (longint'($urandom_range(int'(HOT_WINDOW_BYTES / 64) - 1)) << 6);
    c.addr = line + $urandom_range(63);
    if (c.burst == ARD_AXI_WRAP || c.strb_pct == STRB_WORDS) c.addr = c.addr & ~((longint'(1) << c.size) - 1);

    // Keep INCR bursts inside their 4 KB page
    if (c.burst == ARD_AXI_INCR) begin
      longint last = (c.addr & ~((longint'(1) << c.size) - 1)) + (longint'(c.len + 1) << c.size) - 1;
      if ((last >> 12) != (c.addr >> 12)) c.addr = ((c.addr >> 12) << 12) + 4096 - (longint'(c.len + 1) << c.size);
    end
    return c;
  endfunction

  // Keep up to six bursts waiting or outstanding on one port, two reads to one write
  task automatic hot_port(input int p, input int count);
    /*verilator no_inline_task*/
    for (int k = 0; k < count; k++) begin
      while (cmdq[p].size() + outstanding[p] >= HOT_OPEN) @(posedge clk);
      post(p, hot_cmd($urandom_range(2) == 0));
      hot_posted++;
    end
  endtask

  // Change RREADY and BREADY of every port in phases: ready, slow or held
  function automatic int hot_ready_pct();
    int mode = $urandom_range(99);
    if (mode < 60) return 100;
    if (mode < 85) return $urandom_range(10, 60);
    return 0;
  endfunction

  // End the phases once every burst is posted or after a given number of cycles, so that a stalled run
  // does not keep adding RREADY-low cycles to the bounds
  task automatic hot_phases(input int bursts, input longint cycles);
    /*verilator no_inline_task*/
    longint t_end = cycle + cycles;
    while (!hot_stop && hot_posted < bursts && cycle < t_end) begin
      for (int p = 0; p < NPORT; p++) begin
        r_ready_pct[p] = hot_ready_pct();
        b_ready_pct[p] = hot_ready_pct();
      end
      for (int n = $urandom_range(50, 400); n > 0 && !hot_stop && hot_posted < bursts; n--) @(posedge clk);
    end
    for (int p = 0; p < NPORT; p++) begin
      r_ready_pct[p] = 100;
      b_ready_pct[p] = 100;
    end
  endtask

  function automatic bit hot_idle();
    for (int p = 0; p < NPORT; p++) if (cmdq[p].size() != 0 || outstanding[p] != 0) return 0;
    return 1;
  endfunction

  task automatic test_rt_hot();
    /*verilator no_inline_task*/
    int bursts;
    int hot_count;
    if (!$value$plusargs("hot_bursts=%d", bursts)) bursts = 120;
    cfg_page = ARD_PAGE_OPEN;
    ecc_bring_up();
    for (int p = 0; p < NPORT; p++) set_port_qos(p, ARD_CLASS_RT, 0, hot_deadline[p], 0, 16);
    $display("deadlines %0d %0d %0d %0d %0d %0d %0d %0d", hot_deadline[0], hot_deadline[1], hot_deadline[2],
             hot_deadline[3], hot_deadline[4], hot_deadline[5], hot_deadline[6], hot_deadline[7]);
    hot_bounds();

    // Choose 2 to 8 hot lines in the window
    hot_count = $urandom_range(2, 8);
    while (hot_lines.size() < hot_count) begin
      longint line = HOT_WINDOW + (longint'($urandom_range(int'(HOT_WINDOW_BYTES / 64) - 1)) << 6);
      bit seen = 0;
      foreach (hot_lines[i]) if (hot_lines[i] == line) seen = 1;
      if (!seen) hot_lines.push_back(line);
    end
    foreach (hot_lines[i]) $display("hot line %0d: 0x%0h", i, hot_lines[i]);

    // Run the bursts of every port with the ready phases
    set_all_knobs(0, 0, 0, 100, 100, HOT_OPEN);
    hot_posted = 0;
    hot_reads = 0;
    hot_over = 0;
    hot_worst = 0;
    hot_slack_least = 64'h7fff_ffff_ffff_ffff;
    hot_stop = 0;
    hot_on = 1;
    $display("cycle %0d: %0d bursts from eight real-time ports, up to %0d open per port", cycle, bursts, HOT_OPEN);
    fork
      hot_phases(bursts, HOT_PHASE_CYCLES);
    join_none
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      automatic int count = bursts / NPORT + ((p < bursts % NPORT) ? 1 : 0);
      fork
        hot_port(pp, count);
      join_none
    end

    // Wait for every burst, or end the case at the first read past its bound
    while (!(hot_posted == bursts && hot_idle()) && hot_over == 0) @(posedge clk);
    hot_stop = 1;
    if (hot_over != 0) begin
      $display("cycle %0d: a real-time read passed its bound, %0d reads done", cycle, hot_reads);
      finish_test();
    end
    wait fork;
    wait_idle(1000, "hot-line traffic");
    hot_on = 0;
    $display("cycle %0d: %0d read bursts, worst %0d cycles from AR to RLAST against a bound of %0d, least slack %0d cycles",
             cycle, hot_reads, hot_worst, hot_worst_bound, hot_slack_least);
    check(hot_reads > 0, "read bursts measured");
    figure("rt_reads_over_bound", hot_over, "reads", "<=", 0);
    report_figure("rt_worst_read_wait", hot_worst, "cycles");

    // Flush the check bytes and compare them with the data of every line the traffic can touch
    ecc_flush("hot-line traffic");
    audit_check_bytes(HOT_WINDOW, HOT_WINDOW + HOT_WINDOW_BYTES + 64'h1000, "hot-line window");
  endtask

  // Dispatch
  task automatic run_rt_hot_test(input string name, output bit known);
    known = 1;
    case (name)
      "rt_hot_lines": test_rt_hot();
      default: known = 0;
    endcase
  endtask
