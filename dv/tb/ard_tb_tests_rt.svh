// Real-time read bound tests

  // Real-time read monitor on port 0
  bit rt_on;
  int rt_bound;
  int rt_worst;
  longint rt_worst_t;
  int rt_reads;
  int rt_over;
  int rt_owed_peak;
  longint rt_ar_t[256][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) rt_ar_t[i].delete();
    end else begin
      if (s_arvalid[0] && s_arready[0] && rt_on) rt_ar_t[s_arid[7:0]].push_back(cycle);
      if (rt_on && u_dram.owed_refreshes(0) > rt_owed_peak) rt_owed_peak = u_dram.owed_refreshes(0);
      if (s_rvalid[0] && s_rready[0] && s_rlast[0] && rt_ar_t[s_rid[7:0]].size() > 0) begin
        automatic int lat = int'(cycle - rt_ar_t[s_rid[7:0]].pop_front());
        rt_reads++;
        if (lat > rt_worst) begin
          rt_worst   = lat;
          rt_worst_t = cycle;
        end
        if (rt_bound > 0 && lat > rt_bound) begin
          rt_over++;
          fail($sformatf("real-time read ID %0d took %0d cycles from AR to its last R beat, bound %0d",
                         s_rid[7:0], lat, rt_bound));
        end
      end
    end
  end

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Ports programmed real-time; every case that checks the bound has one
  int rt_port_count = 1;

  // Front end of a real-time read: split, the other real-time ports and the aged turns ahead of it, its
  // own take and the insert
  function automatic int rt_front_term();
    return 2 + 2 * rt_port_count;
  endfunction

  // Compute the real-time read bound of the design document from one timing set.
  // The terms follow the document's table in order; every read in these tests is 64 B (B = 4).
  // The blocking-write term is this read's own addition; each of the reads - 1 further reads ahead adds
  // one precharge-activate and the same addition.
  function automatic int rt_bound_of(input int set, input int deadline, input bit per_bank,
                                     input bit two_ranks, input int reads, input bit blocking_write,
                                     input bit verbose);
    int b = 4;
    int front = rt_front_term();
    int pick = 4;
    int columns = 2 * max_int(b, tset[set][ARD_T_CCDL]);
    int refresh = per_bank ? tset[set][ARD_T_RFCPB] : tset[set][ARD_T_RFCAB];
    int precharge_activate = max_int(tset[set][ARD_T_RAS], tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WR]) +
        tset[set][ARD_T_RPPB] + tset[set][ARD_T_FAW] + tset[set][ARD_T_RCD];
    int turnaround = tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WTRL];
    int rank_switch = two_ranks ? b + tset[set][ARD_T_RKRD] : 0;
    int read_latency = tset[set][ARD_T_RDLAT] + b - 1;
    int return_path = 5;
    int blocking = blocking_write ? tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WTRL] : 0;
    // Each further read ahead adds one precharge-activate and its own additions. The case cannot tell
    // which of its reads are ahead, so each is taken to carry the additions of this read; the callers
    // multiply their further additions by the number of reads in the same way.
    int further = (reads - 1) * (precharge_activate + blocking);
    int total = front + deadline + pick + columns + refresh + precharge_activate + turnaround +
        rank_switch + read_latency + return_path + further + blocking;
    if (verbose) begin
      $display("bound terms: front %0d, deadline %0d, pick %0d, columns %0d, refresh %0d, precharge-activate %0d",
               front, deadline, pick, columns, refresh, precharge_activate);
      $display("bound terms: turnaround %0d, rank switch %0d, read latency %0d, return %0d, further reads %0d, blocking write %0d, total %0d",
               turnaround, rank_switch, read_latency, return_path, further, blocking, total);
    end
    return total;
  endfunction

  // One precharge-activate of a timing set: write recovery or RAS, RPPB, FAW and RCD
  function automatic int rt_pa_term(input int set);
    return max_int(tset[set][ARD_T_RAS], tset[set][ARD_T_WDLAT] + 4 + tset[set][ARD_T_WR]) +
        tset[set][ARD_T_RPPB] + tset[set][ARD_T_FAW] + tset[set][ARD_T_RCD];
  endfunction

  // Add the ECC-off terms of a blocking write: the 63 older reads of its line and a chain of 31 writes
  function automatic int rt_off_chain_term(input int set);
    int b = 4;
    int older_reads = 1 + 62 * max_int(b, tset[set][ARD_T_CCDL]) + tset[set][ARD_T_RTW];
    int write_chain = 31 * (1 + max_int(b, tset[set][ARD_T_CCDMW]));
    $display("bound terms: ECC off, older reads %0d, write chain %0d", older_reads, write_chain);
    return older_reads + write_chain;
  endfunction

  // Pick a random 64 B line below the data limit
  function automatic longint random_line();
    longint lines = data_limit / 64;
    longint pick = {$urandom(), $urandom()};
    if (pick < 0) pick = -pick;
    return (pick % lines) * 64;
  endfunction

  // Bank that port 0 and half of the other ports' lines fall in, or -1 for lines anywhere
  int rt_bank = -1;

  // Pick a random 64 B line in one bank, on the interleaved map with 64 B bursts
  function automatic longint bank_line(input int bank);
    longint rows = data_limit >> 15;
    longint row = {$urandom(), $urandom()};
    if (row < 0) row = -row;
    return ((row % rows) << 15) | (longint'($urandom_range(31)) << 10) | (longint'(bank) << 6);
  endfunction

  // Pick a line for the saturating ports, half of them in the real-time bank when one is set
  function automatic longint traffic_line();
    if (rt_bank >= 0 && $urandom_range(1) == 0) return bank_line(rt_bank);
    return random_line();
  endfunction

  // Lines that several ports write and read in chains, spread over banks and rows
  function automatic longint chain_line(input int i);
    return 64'h80_0000 + longint'(i) * 64'h1_0840;
  endfunction

  // Saturate one port with row-missing reads and writes, partial writes and same-line chains
  task automatic saturating_traffic(input int p);
    /*verilator no_inline_task*/
    int k = 0;
    while (!traffic_stop) begin
      int kind = $urandom_range(99);
      int id = k % 4;
      if ($test$plusargs("rt_background_reads")) kind = 50 + kind / 2;
      if (kind < 15) begin
        longint line = chain_line($urandom_range(63));
        post_write(p, line, 3, 4, ARD_AXI_INCR, id, 0, $urandom_range(30, 90));
        post_read(p, line, 3, 4, ARD_AXI_INCR, id);
        post_write(p, line + 16 * $urandom_range(3), 0, $urandom_range(4), ARD_AXI_INCR, id);
      end else if (kind < 30) begin
        post_write(p, traffic_line(), 3, 4, ARD_AXI_INCR, id, 0, $urandom_range(20, 95));
      end else if (kind < 50) begin
        post_write(p, traffic_line(), 3, 4, ARD_AXI_INCR, id);
      end else begin
        post_read(p, traffic_line(), 3, 4, ARD_AXI_INCR, id);
      end
      k++;
    end
  endtask

  // Issue real-time 64 B reads on port 0, row-missing, some to the chain lines
  task automatic real_time_reads(input bit shared);
    int k = 0;
    while (!traffic_stop) begin
      longint line = (shared && $urandom_range(3) == 0) ? chain_line($urandom_range(63)) : random_line();
      if (rt_bank >= 0) line = bank_line(rt_bank);
      post_read(0, line, 3, 4, ARD_AXI_INCR, k % 4);
      k++;
      repeat ($urandom_range(30)) @(posedge clk);
    end
  endtask

  // Real-time read bound under seven saturating ports
  task automatic test_rt_bound();
    /*verilator no_inline_task*/
    int deadline;
    int reads;
    int set;
    int limit;
    int run_cycles;
    int port_class;
    bit shared;
    bit ecc;
    bit modes;
    if (!$value$plusargs("rt_deadline=%d", deadline)) deadline = 0;
    if (!$value$plusargs("rt_reads=%d", reads)) reads = 1;
    if (!$value$plusargs("rt_set=%d", set)) set = 0;
    if (!$value$plusargs("rt_ref_limit=%d", limit)) limit = 8;
    if (!$value$plusargs("rt_cycles=%d", run_cycles)) run_cycles = 30000;
    cfg_two_ranks = $test$plusargs("rt_two_ranks");
    cfg_ref_pb = $test$plusargs("rt_per_bank");
    shared = $test$plusargs("rt_shared");
    cfg_page = ARD_PAGE_OPEN;
    ecc = $test$plusargs("rt_ecc");
    modes = $test$plusargs("rt_modes");
    if (!$value$plusargs("rt_bank=%d", rt_bank)) rt_bank = -1;

    // Let the seed choose the modes of the mixed case, whose traffic never touches the chain lines
    if (modes) begin
      rt_choose_modes(seed, set);
      shared = 0;
    end

    // Run the chosen operating point from set 0, since initialization loads set 0
    for (int f = 0; f < ARD_TIM_N; f++) tset[0][f] = tset[set][f];
    $display("real-time bound: set %0d values, deadline %0d, %0d outstanding, %0d rank(s), %s refresh, limit %0d%s",
             set, deadline, reads, cfg_two_ranks ? 2 : 1, cfg_ref_pb ? "per-bank" : "all-bank", limit,
             shared ? ", reads of chain lines" : "");
    if (ecc || modes) rt_bound = rt_bound_of_mode(0, deadline, cfg_ref_pb, cfg_two_ranks, reads, shared, ecc);
    else rt_bound = rt_bound_of(0, deadline, cfg_ref_pb, cfg_two_ranks, reads, shared, 1) +
        (shared ? reads * rt_off_chain_term(0) : 0);

    if (ecc) ecc_bring_up();
    else bring_up();
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | limit);
    if (ecc) rt_ecc_scrub_start();

    // Allow port 0 to run as another class, as a control for the real-time cases
    if (!$value$plusargs("rt_port_class=%d", port_class)) port_class = ARD_CLASS_RT;
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_CFG,
              (($test$plusargs("rt_max_rd") ? reads : 0) << ARD_QOS_MAX_RD_LSB) | port_class);
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_DEADLINE, deadline);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(0, 0, 0, 0, 100, 100, reads);

    // Start the seven saturating ports, then the real-time reads after the queues fill
    traffic_stop = 0;
    for (int p = 1; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        if (modes) rt_mixed_traffic(pp);
        else saturating_traffic(pp);
      join_none
    end
    repeat (500) @(posedge clk);
    rt_on = 1;
    fork
      real_time_reads(shared);
    join_none
    repeat (run_cycles) @(posedge clk);
    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "saturating traffic");
    rt_on = 0;

    $display("real-time reads %0d, worst %0d cycles at cycle %0d, bound %0d, over the bound %0d",
             rt_reads, rt_worst, rt_worst_t, rt_bound, rt_over);
    $display("rank 0 owed at most %0d refreshes during the run, limit %0d", rt_owed_peak, limit);
    if (rt_bank >= 0) rt_race_report();
    check(rt_reads >= 50, $sformatf("%0d real-time reads measured", rt_reads));
    check(u_dram.n_cmd[cfg_ref_pb ? ARD_CMD_REFPB : ARD_CMD_REFAB] > 0, "refreshes issued during the run");
    if (rt_bound > 0) figure("rt_worst_latency", rt_worst, "cycles", "<=", rt_bound);
    else report_figure("rt_worst_latency", rt_worst, "cycles");
    if (ecc) rt_ecc_wrap_up(modes);
  endtask
