// ECC-on real-time reads behind sub-word writes and dirty lines

  // Watched lines, by device key of their first 32-byte unit
  bit watch_on;
  longint watch_write_t[int];
  longint watch_read_t[int];
  int watch_read_wb[int];
  int watch_write_n[int];
  int watch_read_n[int];
  int watch_write_at_read[int];
  int ecc_write_count;

  // Real-time reads of port 0 in flight, per ID
  typedef struct {
    longint t_ar;
    longint line;
    int bound;
    int data_key;
    int ecc_key;
    int wb_at_ar;
    int writes_at_ar;
  } rt_read_t;
  rt_read_t rt_flight[256][$];
  int rt_bound_now;

  // Bound of reads to particular lines, which takes the place of rt_bound_now at their AR handshake
  int rt_line_bound[longint];

  // Results per real-time read
  int rt_count;
  int rt_late;
  int rt_worst_all;
  int rt_waited;
  int rt_worst_waited;
  int rt_filled;
  int rt_wb_ahead_max;
  int rt_fill_wait_max;
  int rt_chain_max;
  int rt_chained;

  // Device key of the 32-byte unit of a system address
  function automatic int unit_key(input longint a);
    int offset;
    return dev_key(a, offset);
  endfunction

  // Address of the ECC line that holds the check bytes of data address a
  function automatic longint ecc_line_of(input longint a);
    return data_limit + ((a >> 9) << 6);
  endfunction

  // Start watching the data line and its ECC line
  function automatic void watch_line(input longint line);
    int keys[2];
    keys[0] = unit_key(line);
    keys[1] = unit_key(ecc_line_of(line));
    foreach (keys[i]) begin
      watch_write_t[keys[i]] = -1;
      watch_read_t[keys[i]]  = -1;
      watch_read_wb[keys[i]] = 0;
      watch_write_n[keys[i]] = 0;
      watch_read_n[keys[i]]  = 0;
      watch_write_at_read[keys[i]] = 0;
    end
  endfunction

  // Record column commands to watched units and count writes to the ECC region
  always @(posedge clk) begin
    if (watch_on) begin
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s]) begin
          automatic int code = phy_cmd_code[s*4+:4];
          automatic int ba = phy_cmd_ba[s*4+:4];
          automatic int bg = phy_cmd_bg[s*2+:2];
          automatic int row = phy_cmd_row[s*18+:18];
          automatic int bank;
          automatic int key;
          if (code != ARD_CMD_RD && code != ARD_CMD_WR && code != ARD_CMD_MWR) continue;

          // Form the bank number as the device model does
          bank = (cfg_org == ARD_ORG_BG) ? ((ba & 3) << 2) | (bg & 3) :
              (cfg_org == ARD_ORG_16B) ? (ba & 15) : (ba & 7);
          key = u_dram.data_key(phy_cmd_rank[s], bank, row, phy_cmd_col[s*6+:6]);
          if (code != ARD_CMD_RD && u_dram.ecc_row_min > 0 && row >= u_dram.ecc_row_min)
            ecc_write_count++;
          if (!watch_write_t.exists(key)) continue;
          if (code == ARD_CMD_RD) begin
            watch_read_t[key]  = cycle;
            watch_read_wb[key] = ecc_write_count;
            watch_read_n[key]++;
            watch_write_at_read[key] = watch_write_n[key];
          end else begin
            watch_write_t[key] = cycle;
            watch_write_n[key]++;
          end
        end
      end
    end
  end

  // Check every real-time read of port 0 against the bound in force at its AR handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) rt_flight[i].delete();
    end else if (watch_on) begin
      if (s_arvalid[0] && s_arready[0]) begin
        rt_read_t entry;
        entry.t_ar = cycle;
        entry.line = longint'(s_araddr[32:0]) & ~longint'(63);
        entry.bound = rt_line_bound.exists(entry.line) ? rt_line_bound[entry.line] : rt_bound_now;
        entry.data_key = unit_key(entry.line);
        entry.ecc_key = unit_key(ecc_line_of(entry.line));
        entry.wb_at_ar = ecc_write_count;
        entry.writes_at_ar = watch_write_n.exists(entry.data_key) ? watch_write_n[entry.data_key] : 0;
        rt_flight[s_arid[7:0]].push_back(entry);
      end
      if (s_rvalid[0] && s_rready[0] && s_rlast[0] && rt_flight[s_rid[7:0]].size() > 0)
        rt_read_done(rt_flight[s_rid[7:0]].pop_front());
    end
  end

  // Score one finished real-time read
  function automatic void rt_read_done(input rt_read_t entry);
    int latency = int'(cycle - entry.t_ar);
    bit waited = watch_write_t.exists(entry.data_key) && watch_write_t[entry.data_key] > entry.t_ar;
    bit filled = watch_read_t.exists(entry.ecc_key) && watch_read_t[entry.ecc_key] > entry.t_ar;
    rt_count++;
    if (latency > rt_worst_all) rt_worst_all = latency;
    if (waited) begin
      int chain = watch_write_at_read[entry.data_key] - entry.writes_at_ar;
      rt_waited++;
      if (latency > rt_worst_waited) rt_worst_waited = latency;
      if (chain > rt_chain_max) rt_chain_max = chain;
      if (chain > 1) rt_chained++;
    end

    // Count the ECC write-backs issued between the AR handshake and the read's own fill
    if (filled) begin
      int ahead = watch_read_wb[entry.ecc_key] - entry.wb_at_ar;
      int fill_wait = int'(watch_read_t[entry.ecc_key] - entry.t_ar);
      rt_filled++;
      if (ahead > rt_wb_ahead_max) rt_wb_ahead_max = ahead;
      if (fill_wait > rt_fill_wait_max) rt_fill_wait_max = fill_wait;
    end
    if (latency > entry.bound) begin
      rt_late++;
      fail($sformatf(
           "real-time read 0x%0h took %0d cycles from AR to its last R beat, bound %0d%s%s",
           entry.line,
           latency,
           entry.bound,
           waited ? ", behind a write to its line" : "",
           filled ? ", with an ECC fill" : ""
           ));
    end
  endfunction

  // Program the common state of these cases: operating point, refresh, classes and knobs
  task automatic rt2_bring_up(input int set, input bit two_ranks);
    /*verilator no_inline_task*/
    int limit;
    if (!$value$plusargs("rt_ref_limit=%d", limit)) limit = 8;
    cfg_two_ranks = two_ranks;
    cfg_ref_pb = 0;
    cfg_page = ARD_PAGE_OPEN;

    // Run the chosen operating point from set 0, since initialization loads set 0
    for (int f = 0; f < ARD_TIM_N; f++) tset[0][f] = tset[set][f];
    $display("set %0d values, %0d rank(s), all-bank refresh, limit %0d", set, two_ranks ? 2 : 1,
             limit);
    ecc_bring_up();
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | limit);

    // Make port 0 real-time and every other port best-effort
    for (int p = 0; p < NPORT; p++)
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG,
                (p == 0) ? ARD_CLASS_RT : ARD_CLASS_BE);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(0, 0, 0, 0, 100, 100, 1);
    watch_on = 1;
  endtask

  // Set port 0's deadline and the bound of the reads that follow
  // The bound is the design document's ECC-on bound for one outstanding read, with the sub-word
  // blocking-write term when the case puts a sub-word write ahead of each read. The chosen set was
  // copied into set 0 at bring-up.
  task automatic rt2_deadline(input int deadline, input bit sub_word);
    /*verilator no_inline_task*/
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_DEADLINE, deadline);
    rt_bound_now = rt_bound_of_mode(0, deadline, 1'b0, cfg_two_ranks, 1, sub_word, 1'b1);
    $display("cycle %0d: deadline %0d, ECC-on bound %0d cycles", cycle, deadline, rt_bound_now);
  endtask

  // Wait for port 0 to finish its reads
  task automatic rt2_port0_idle();
    /*verilator no_inline_task*/
    while (cmdq[0].size() != 0 || outstanding[0] != 0) @(posedge clk);
  endtask

  // Stop the checks, flush the cache and audit the check bytes of the lines written
  task automatic rt2_wrap_up(input longint lines[$]);
    /*verilator no_inline_task*/
    logic [31:0] value;
    int words = 0;
    int bad = 0;
    watch_on = 0;
    apb_read(ARD_REG_ERR_CE_COUNT, value);
    check(value == 0, $sformatf("%0d corrected errors with no bit flipped", value));
    $display("cycle %0d: device saw %0d ECC-region reads and %0d writes%s", cycle, u_dram.n_ecc_rd,
             u_dram.n_ecc_wr, cfg_two_ranks ? " (not counted with two ranks)" : "");
    ecc_flush("real-time run");
    foreach (lines[i]) bad += rt_line_check_errors(lines[i], words);
    $display("cycle %0d: %0d stored check bytes of the written lines compared with their data",
             cycle, words);
    check(words > 0, "check bytes of the written lines audited");
    check(bad == 0, $sformatf(
          "%0d of %0d stored check bytes of the written lines disagree with their data", bad, words
          ));
  endtask

  // Line k of the sub-word case: a new row, bank and ECC line each time, in rank 0
  function automatic longint subword_line(input int k);
    return 64'h1800_0000 + longint'(k) * 64'h2_0a40;
  endfunction

  // Real-time reads of lines that a best-effort port has just written with sub-word writes
  task automatic test_rt_ecc_subword(input int set, input bit two_ranks);
    /*verilator no_inline_task*/
    int deadlines[2] = '{0, 128};
    int phase_cycles;
    int waited_before;
    int k = 0;
    longint lines[$];
    if (!$value$plusargs("rt_cycles=%d", phase_cycles)) phase_cycles = 30000;
    rt2_bring_up(set, two_ranks);

    // Saturate ports 2 to 7 with row-missing reads, writes and same-line chains
    traffic_stop = 0;
    for (int p = 2; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        saturating_traffic(pp);
      join_none
    end
    repeat (500) @(posedge clk);

    foreach (deadlines[d]) begin
      longint phase_end;
      rt2_deadline(deadlines[d], 1'b1);
      waited_before = rt_waited;
      rt_worst_all = 0;
      rt_worst_waited = 0;
      phase_end = cycle + phase_cycles;
      while (cycle < phase_end) begin
        longint line = subword_line(k);
        int written = writes_done[1];
        watch_line(line);
        lines.push_back(line);

        // Write part of the line, a narrow beat or a burst with random strobes
        if ($urandom_range(1) == 0) begin
          int size = $urandom_range(2);
          int offset = $urandom_range(7 >> size) << size;
          post_write(1, line + 8 * $urandom_range(7) + offset, 0, size, ARD_AXI_INCR, k % 4);
        end else begin
          post_write(1, line, 3, 4, ARD_AXI_INCR, k % 4, 0, $urandom_range(30, 90));
        end

        // Read the line as soon as the write is visible
        while (writes_done[1] == written) @(posedge clk);
        repeat ($urandom_range(3)) @(posedge clk);
        post_read(0, line, 3, 4, ARD_AXI_INCR, k % 4);
        rt2_port0_idle();
        repeat ($urandom_range(20)) @(posedge clk);
        k++;
      end
      $display(
          "cycle %0d: deadline %0d done, %0d reads so far, %0d of this phase waited for the write",
          cycle, deadlines[d], rt_count, rt_waited - waited_before);
      check(rt_waited - waited_before >= 10, $sformatf(
            "%0d real-time reads waited for a sub-word write at deadline %0d",
            rt_waited - waited_before,
            deadlines[d]
            ));
      figure($sformatf("rt_worst_latency_d%0d", deadlines[d]), rt_worst_all, "cycles", "<=",
             rt_bound_now);
      report_figure($sformatf("rt_worst_behind_write_d%0d", deadlines[d]), rt_worst_waited,
                    "cycles");
    end

    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "saturating traffic");
    $display("real-time reads %0d, %0d behind a sub-word write, %0d over the bound", rt_count,
             rt_waited, rt_late);
    rt2_wrap_up(lines);
  endtask

  // Data blocks of the 16 ECC lines that the dirtying writes hold
  longint dirty_block[16];

  // Keep one port busy with reads that hit the dirty ECC lines but miss their rows
  task automatic background_reads(input int p);
    /*verilator no_inline_task*/
    int k = 0;
    while (!traffic_stop) begin
      post_read(p, dirty_block[$urandom_range(15)] + 64 * $urandom_range(7), 3, 4, ARD_AXI_INCR,
                k % 4);
      k++;
    end
  endtask

  // Real-time reads that miss the ECC cache while every line is dirty
  task automatic test_rt_ecc_dirty_fill();
    /*verilator no_inline_task*/
    int rounds;
    longint lines[$];
    if (!$value$plusargs("rt_rounds=%d", rounds)) rounds = 40;
    rt2_bring_up(0, 0);
    rt2_deadline(0, 1'b0);

    for (int r = 0; r < rounds; r++) begin
      // Dirty 16 ECC lines with full-line writes, fewer than the write watermark
      for (int i = 0; i < 16; i++) begin
        longint line = data_limit / 2 + longint'(r * 16 + i) * 64'h2_0240;
        post_write(1 + i % 4, line, 3, 4, ARD_AXI_INCR, i % 4);
        lines.push_back(line);
        dirty_block[i] = line & ~longint'(511);
      end
      wait_idle(20000, "dirtying writes");
      wait_quiet(10);

      // Keep the scheduler reading with best-effort reads that need no fill
      traffic_stop = 0;
      for (int p = 4; p < NPORT; p++) begin
        automatic int pp = p;
        fork
          background_reads(pp);
        join_none
      end
      repeat ($urandom_range(100)) @(posedge clk);

      // Read lines whose ECC lines were never cached
      for (int j = 0; j < 3; j++) begin
        longint line = data_limit / 2 + 64'h1000_0000 + longint'(r * 3 + j) * 64'h2_0a40;
        watch_line(line);
        post_read(0, line, 3, 4, ARD_AXI_INCR, j);
        rt2_port0_idle();
        repeat ($urandom_range(30)) @(posedge clk);
      end
      traffic_stop = 1;
      wait fork;
      wait_idle(100000, "background reads");
      if (r % 10 == 9)
        $display(
            "cycle %0d: round %0d, %0d real-time reads, %0d with a fill, worst %0d cycles",
            cycle,
            r + 1,
            rt_count,
            rt_filled,
            rt_worst_all
        );
    end

    $display("real-time reads %0d, %0d with an ECC fill, %0d over the bound", rt_count, rt_filled,
             rt_late);
    $display("ECC write-backs issued between a real-time read's AR and its fill: at most %0d",
             rt_wb_ahead_max);
    check(rt_count == 3 * rounds, $sformatf(
          "%0d of %0d real-time reads measured", rt_count, 3 * rounds));
    check(rt_filled == rt_count, $sformatf(
          "%0d of %0d real-time reads missed the ECC cache and were filled", rt_filled, rt_count));
    check(u_dram.n_ecc_wr > 0, "ECC write-backs reached the device");
    figure("rt_worst_latency_d0", rt_worst_all, "cycles", "<=", rt_bound_now);
    report_figure("rt_fill_wait_max", rt_fill_wait_max, "cycles");
    report_figure("rt_writebacks_before_fill_max", rt_wb_ahead_max, "write-backs");
    rt2_wrap_up(lines);
  endtask

  // Dispatch
  task automatic run_ecc_rt2_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "rt_ecc_subword": test_rt_ecc_subword(0, 0);
      "rt_ecc_subword_2r": test_rt_ecc_subword(1, 1);
      "rt_ecc_dirty_fill": test_rt_ecc_dirty_fill();
      default: known = 0;
    endcase
  endtask
