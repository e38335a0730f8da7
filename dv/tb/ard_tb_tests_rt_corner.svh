// Real-time bound corner cases

  // Row events in the real-time bank
  bit race_open[2];
  int race_act_closed;
  int race_pre_rt;
  int race_ref_rt;

  // Count rows of the real-time bank closed before a read used them, and closes while port 0 waits
  always @(posedge clk) begin
    if (rst_n && rt_on && rt_bank >= 0) begin
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s]) begin
          automatic int code = phy_cmd_code[s*4+:4];
          automatic int ba = phy_cmd_ba[s*4+:4];
          automatic int bg = phy_cmd_bg[s*2+:2];
          automatic int r = phy_cmd_rank[s];
          automatic int bank = (cfg_org == ARD_ORG_BG) ? ((ba & 3) << 2) | (bg & 3) :
              (cfg_org == ARD_ORG_16B) ? (ba & 15) : (ba & 7);
          automatic bit hit = (r == 0) && (bank == rt_bank);
          automatic bit closes = (code == ARD_CMD_PREA && r == 0) || (code == ARD_CMD_PRE && hit);
          if (code == ARD_CMD_ACT && hit) race_open[0] = 1;
          if ((code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR) && hit) race_open[0] = 0;
          if (closes && race_open[0]) begin
            race_act_closed++;
            race_open[0] = 0;
          end
          if (closes && outstanding[0] != 0) race_pre_rt++;
          if ((code == ARD_CMD_REFAB || code == ARD_CMD_REFPB) && r == 0 && outstanding[0] != 0)
            race_ref_rt++;
        end
      end
    end
  end

  // Print the row events of the real-time bank and require each race to have been reached
  function automatic void rt_race_report();
    $display("bank %0d: %0d rows opened and closed again unread, %0d precharges and %0d refreshes while port 0 waited",
             rt_bank, race_act_closed, race_pre_rt, race_ref_rt);
    report_figure("rows_closed_unread", race_act_closed, "count");
    check(race_act_closed > 0, "a row of the real-time bank was closed after its activate and before a read");
    check(race_pre_rt > 0, "a precharge reached the real-time bank while a real-time read waited");
    check(race_ref_rt > 0, "a refresh was issued while a real-time read waited");
  endfunction

  // Bring up one operating point with ECC on or off and start the real-time read checks
  task automatic corner_bring_up(input int set, input bit two_ranks, input bit ecc, input bit per_bank);
    /*verilator no_inline_task*/
    int limit;
    if (!$value$plusargs("rt_ref_limit=%d", limit)) limit = 8;
    cfg_two_ranks = two_ranks;
    cfg_ref_pb = per_bank;
    cfg_page = ARD_PAGE_OPEN;

    // Run the chosen operating point from set 0, since initialization loads set 0
    for (int f = 0; f < ARD_TIM_N; f++) tset[0][f] = tset[set][f];
    $display("set %0d values, %0d rank(s), %s refresh, limit %0d, ECC %s", set, two_ranks ? 2 : 1,
             per_bank ? "per-bank" : "all-bank", limit, ecc ? "on" : "off");
    if (ecc) ecc_bring_up();
    else bring_up();
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | limit);

    // Make port 0 real-time and every other port best-effort
    for (int p = 0; p < NPORT; p++)
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG,
                (p == 0) ? ARD_CLASS_RT : ARD_CLASS_BE);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(0, 0, 0, 0, 100, 100, 1);
    watch_on = 1;
  endtask

  // Program port 0's deadline and set the bound of its reads for a given number outstanding
  task automatic corner_deadline(input int deadline, input int reads, input bit sub_word);
    /*verilator no_inline_task*/
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_DEADLINE, deadline);
    rt_bound_now = rt_bound_of_mode(0, deadline, cfg_ref_pb, cfg_two_ranks, reads, sub_word, cfg_ecc);
    $display("cycle %0d: deadline %0d, %0d outstanding, bound %0d cycles", cycle, deadline, reads,
             rt_bound_now);
  endtask

  // Start the saturating traffic of the top_rt cases on a range of ports
  task automatic corner_saturate(input int first, input int last);
    /*verilator no_inline_task*/
    traffic_stop = 0;
    for (int p = first; p <= last; p++) begin
      automatic int pp = p;
      fork
        saturating_traffic(pp);
      join_none
    end
  endtask

  // Stop the saturating ports and wait for every response
  task automatic corner_stop();
    /*verilator no_inline_task*/
    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "saturating traffic");
  endtask

  // Post one sub-word write (ECC on) or one narrow write (ECC off) inside a line
  task automatic narrow_write(input int p, input longint line, input int id);
    /*verilator no_inline_task*/
    int size = $urandom_range(2);
    int offset = $urandom_range(7 >> size) << size;
    post_write(p, line + 8 * $urandom_range(7) + offset, 0, size, ARD_AXI_INCR, id);
  endtask

  // Sum of the B responses of a range of ports
  function automatic int writes_of(input int first, input int last);
    int sum = 0;
    for (int p = first; p <= last; p++) sum += writes_done[p];
    return sum;
  endfunction

  //------------------------------------------------------------------
  // Write chains ahead of a real-time read
  //------------------------------------------------------------------

  // Ports 1 and 2 write one line three or four times at once, with reads that are forwarded from the
  // queued writes in between, so that a write finds the older one locked by a forward and does not merge.
  // Port 0 then reads the line. The chain is the number of WRs of the line between the read's AR and the
  // line's last RD.
  task automatic test_rt_chain(input bit ecc);
    /*verilator no_inline_task*/
    int deadlines[2] = '{0, 128};
    int phase_cycles;
    int k = 0;
    longint lines[$];
    if (!$value$plusargs("rt_cycles=%d", phase_cycles)) phase_cycles = 30000;
    corner_bring_up(0, 0, ecc, 0);
    corner_saturate(3, NPORT - 1);
    repeat (500) @(posedge clk);

    foreach (deadlines[d]) begin
      longint phase_end = cycle + phase_cycles;
      int chained_before = rt_chained;
      corner_deadline(deadlines[d], 1, 1'b1);
      rt_worst_all = 0;
      while (cycle < phase_end) begin
        longint line = subword_line(k);
        int count = 3 + $urandom_range(1);
        int written = writes_of(1, 2);
        watch_line(line);
        lines.push_back(line);

        // Post the chain: full-line writes with forwarded reads between them, then narrow writes
        for (int j = 0; j < count; j++) begin
          if (j < 2) begin
            post_write(1, line, 3, 4, ARD_AXI_INCR, k % 4);
            post_read(2, line, 3, 4, ARD_AXI_INCR, k % 4);
          end else begin
            narrow_write(1 + j % 2, line, k % 4);
          end
        end

        // Read the line once every write of the chain is visible
        while (writes_of(1, 2) < written + count) @(posedge clk);
        repeat ($urandom_range(3)) @(posedge clk);
        post_read(0, line, 3, 4, ARD_AXI_INCR, k % 4);
        rt2_port0_idle();
        repeat ($urandom_range(20)) @(posedge clk);
        k++;
      end
      $display("cycle %0d: deadline %0d done, %0d reads so far, %0d of this phase waited for two or more writes",
               cycle, deadlines[d], rt_count, rt_chained - chained_before);
      figure($sformatf("rt_worst_latency_d%0d", deadlines[d]), rt_worst_all, "cycles", "<=", rt_bound_now);
    end

    corner_stop();
    $display("real-time reads %0d, %0d behind a write, %0d behind a chain, longest chain %0d writes, %0d over the bound",
             rt_count, rt_waited, rt_chained, rt_chain_max, rt_late);

    // With ECC on a read waits for at most one write, so the chain must not form
    if (ecc) begin
      check(rt_waited >= 10, $sformatf("%0d real-time reads waited for a write", rt_waited));
      figure("rt_longest_chain", rt_chain_max, "writes", "<=", 1);
    end else begin
      report_figure("rt_longest_chain", rt_chain_max, "writes");
      check(rt_chained >= 10, $sformatf("%0d real-time reads waited for a chain of two or more writes", rt_chained));
    end
    if (ecc) rt2_wrap_up(lines);
    else watch_on = 0;
  endtask

  //------------------------------------------------------------------
  // Shared ECC line evicted between an RMW fill and its merged write
  //------------------------------------------------------------------

  // ECC lines that the pressure reads of port 7 touch, one 512-byte region each
  longint pressure_base;
  int pressure_count;

  // Read 16 lines of distinct ECC lines on port 7 once the RMW fill of a line has issued its RD
  task automatic pressure_after_fill(input int data_key, input int reads_before);
    /*verilator no_inline_task*/
    int waited = 0;
    while (watch_read_n[data_key] == reads_before && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    for (int i = 0; i < 16; i++) begin
      post_read(7, pressure_base + longint'(pressure_count % 4096) * 64'h1_0200, 3, 4, ARD_AXI_INCR, i % 4);
      pressure_count++;
    end
  endtask

  task automatic test_rt_ecc_evict_rmw(input int set, input bit two_ranks);
    /*verilator no_inline_task*/
    int deadlines[2] = '{0, 128};
    int phase_cycles;
    int k = 0;
    int refilled = 0;
    longint lines[$];
    if (!$value$plusargs("rt_cycles=%d", phase_cycles)) phase_cycles = 30000;
    corner_bring_up(set, two_ranks, 1, 0);
    pressure_base = data_limit / 2;
    corner_saturate(2, NPORT - 2);
    repeat (500) @(posedge clk);

    foreach (deadlines[d]) begin
      longint phase_end = cycle + phase_cycles;
      corner_deadline(deadlines[d], 1, 1'b1);
      rt_worst_all = 0;
      while (cycle < phase_end) begin
        longint line = subword_line(k);
        int key = unit_key(line);
        int ecc_key = unit_key(ecc_line_of(line));
        int written = writes_done[1];
        watch_line(line);
        lines.push_back(line);

        // Sub-word write, pressure on the cache once its fill has read the line, then the real-time read
        narrow_write(1, line, k % 4);
        fork
          pressure_after_fill(key, 0);
        join_none
        while (writes_done[1] == written) @(posedge clk);
        repeat ($urandom_range(3)) @(posedge clk);
        post_read(0, line, 3, 4, ARD_AXI_INCR, k % 4);
        rt2_port0_idle();
        if (watch_read_n[ecc_key] > 1) refilled++;
        repeat ($urandom_range(20)) @(posedge clk);
        k++;
      end
      $display("cycle %0d: deadline %0d done, %0d reads so far, %0d whose ECC line was filled twice", cycle,
               deadlines[d], rt_count, refilled);
      figure($sformatf("rt_worst_latency_d%0d", deadlines[d]), rt_worst_all, "cycles", "<=", rt_bound_now);
    end

    corner_stop();
    $display("real-time reads %0d, %0d behind a sub-word write, %0d with a second fill of their ECC line, %0d over the bound",
             rt_count, rt_waited, refilled, rt_late);
    report_figure("rt_ecc_line_refilled", refilled, "reads");
    check(rt_waited >= 20, $sformatf("%0d real-time reads waited for a sub-word write", rt_waited));
    rt2_wrap_up(lines);
  endtask

  //------------------------------------------------------------------
  // Lines taken past 12 by writes that inherit late reads' priority
  //------------------------------------------------------------------

  // Keep the ECC cache at its limit with sub-word writes and reads of random lines
  task automatic dirty_traffic(input int p);
    /*verilator no_inline_task*/
    int k = 0;
    while (!traffic_stop) begin
      if ($urandom_range(2) != 0) narrow_write(p, random_line(), k % 4);
      else post_read(p, random_line(), 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  task automatic test_rt_ecc_inherit_lines();
    /*verilator no_inline_task*/
    int rounds;
    int late_bound;
    int miss_bound;
    int deadline;
    longint lines[$];
    if (!$value$plusargs("rt_rounds=%d", rounds)) rounds = 60;
    if (!$value$plusargs("rt_deadline=%d", deadline)) deadline = 0;
    corner_bring_up(0, 0, 1, 0);
    set_knobs(0, 0, 0, 0, 100, 100, 4);

    // Reads behind a sub-word write carry its terms, and a plain miss may wait for the write-back of a line
    // that an inheriting write took past the limit
    corner_deadline(deadline, 4, 1'b0);
    rt_bound_now += rt_past_limit_term(0, 1'b0);
    miss_bound = rt_bound_now;
    late_bound = rt_bound_of_mode(0, deadline, 1'b0, 1'b0, 4, 1'b1, 1'b1);
    $display("bound of a read behind a sub-word write %0d, of a plain miss %0d", late_bound, miss_bound);

    traffic_stop = 0;
    for (int p = 5; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        dirty_traffic(pp);
      join_none
    end
    repeat (1000) @(posedge clk);

    for (int r = 0; r < rounds; r++) begin
      int written = writes_of(1, 4);

      // One sub-word write to each of four new lines, in four new ECC lines
      for (int j = 0; j < 4; j++) begin
        longint line = subword_line(r * 8 + j);
        watch_line(line);
        lines.push_back(line);
        rt_line_bound[line] = late_bound;
        narrow_write(1 + j, line, r % 4);
      end
      while (writes_of(1, 4) < written + 4) @(posedge clk);

      // Four late reads behind the writes, then four misses to further new ECC lines
      for (int j = 0; j < 4; j++) post_read(0, subword_line(r * 8 + j), 3, 4, ARD_AXI_INCR, j);
      for (int j = 4; j < 8; j++) begin
        longint line = subword_line(r * 8 + j);
        watch_line(line);
        post_read(0, line, 3, 4, ARD_AXI_INCR, j % 4);
      end
      rt2_port0_idle();
      repeat ($urandom_range(50)) @(posedge clk);
      if (r % 10 == 9)
        $display("cycle %0d: round %0d, %0d real-time reads, %0d behind a write, worst %0d cycles", cycle,
                 r + 1, rt_count, rt_waited, rt_worst_all);
    end

    corner_stop();
    $display("real-time reads %0d, %0d behind a sub-word write, %0d over the bound", rt_count, rt_waited,
             rt_late);
    check(rt_count == 8 * rounds, $sformatf("%0d of %0d real-time reads measured", rt_count, 8 * rounds));
    check(rt_waited >= rounds, $sformatf("%0d real-time reads waited for a sub-word write", rt_waited));
    report_figure("rt_worst_latency", rt_worst_all, "cycles");
    figure("rt_worst_behind_write", rt_worst_waited, "cycles", "<=", late_bound);
    rt2_wrap_up(lines);
  endtask

  //------------------------------------------------------------------
  // Poisoned word with one more bit flipped
  //------------------------------------------------------------------

  // Poison a word as an RMW fill over a double-bit error does, flush it to the device, then flip each
  // data bit and each check bit of the stored word in turn and read it: every read must fail
  task automatic test_ecc_poison_flip();
    /*verilator no_inline_task*/
    longint line = 64'he00_0000;
    longint word = line + 8 * 3;
    logic [63:0] stored;
    logic [7:0] check_byte;
    logic [7:0] poison;
    int okay_reads = 0;
    int reads = 0;
    int bits;
    ecc_bring_up();
    if (!$value$plusargs("flip_bits=%d", bits)) bits = 72;

    // Preload the line, break the word with two data bits and write two of its bytes
    fill_lines(line, 1, "line preload");
    wait_quiet(20);
    flip_word(word, 64'h0000_0400_0000_0020, 8'd0);
    ard_tb_ref_model::ecc_set(word, ard_tb_ref_model::ECC_BAD);
    post_write(2, word + 2, 0, 1, ARD_AXI_INCR, 1);
    wait_idle(8000, "sub-word write over a double-bit error");
    ecc_flush("poisoned word");
    peek_word(word, stored, check_byte);
    poison = check_byte ^ ecc_code(stored);
    $display("cycle %0d: stored word 0x%016h check 0x%02h, syndrome 0x%02h", cycle, stored, check_byte,
             poison);
    for (int p = 0; p < NPORT; p++) allow_slverr[p] = 0;

    // Flip one bit, read the word from the device, restore the bit
    for (int b = 0; b < bits; b++) begin
      logic [63:0] data_mask = (b < 64) ? 64'd1 << b : 64'd0;
      logic [7:0] check_mask = (b < 64) ? 8'd0 : 8'd1 << (b - 64);
      int port = 1 + b % 7;
      int slverr_before = ecc_slverr_beats[port];
      if (b == 0) $display("cycle %0d: pass over the 64 data bits", cycle);
      if (b == 64) $display("cycle %0d: pass over the 8 check bits", cycle);
      flip_word(word, data_mask, check_mask);
      post_read(port, word, 0, 3, ARD_AXI_INCR, b % 4);
      wait_idle(5000, "read of a poisoned word with one more bit flipped");
      reads++;
      if (ecc_slverr_beats[port] == slverr_before) begin
        okay_reads++;
        fail($sformatf("poisoned word 0x%0h with %s bit %0d flipped (syndrome 0x%02h) read without SLVERR",
                       word, (b < 64) ? "data" : "check", (b < 64) ? b : b - 64,
                       flip_syndrome(data_mask, check_mask) ^ poison));
      end
      flip_word(word, data_mask, check_mask);

      // Drop the cached check bytes, so the next read fills them from the device
      ecc_flush("flipped bit");
    end
    $display("cycle %0d: %0d reads of the poisoned word with one bit flipped, %0d without SLVERR", cycle, reads,
             okay_reads);
    figure("poison_flip_okay_reads", okay_reads, "reads", "<=", 0);
  endtask

  //------------------------------------------------------------------
  // Two due reads of one bank, the first behind a write that waits for older reads
  //------------------------------------------------------------------

  // Rows of bank 0 on the continuous map (bank 0 is bank group 0, bank 0, so a row is A[30:15])
  localparam longint TWO_ROW_HELD = 64'h200;
  localparam longint TWO_ROW_LINE = 64'h201;
  localparam longint TWO_ROW_OTHER = 64'h202;
  localparam int TWO_COL_LINE = 5;
  localparam int TWO_COL_OTHER = 3;
  localparam int TWO_READERS = 6;
  localparam int TWO_READS_EACH = 4;

  // Bank 0 commands seen while the case runs
  typedef struct {
    longint t;
    int code;
    int row;
    int col;
  } two_cmd_t;
  two_cmd_t two_log[$];
  bit two_on;
  bit two_stop;
  bit two_trace = $test$plusargs("two_trace");
  int two_line_ars;
  int two_stream_ars;
  int two_stream_posted;
  int two_held_reads;
  longint two_ar_t[2];
  longint two_end_t[2];

  // Log bank 0 row and column commands of rank 0, count the ARs of line L from the best-effort ports and
  // time the two real-time reads (IDs 0 and 1 of port 0)
  always @(posedge clk) begin
    if (rst_n && two_on) begin
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s] && phy_cmd_rank[s] == 0) begin
          automatic int code = phy_cmd_code[s*4+:4];
          automatic int ba = phy_cmd_ba[s*4+:4];
          automatic int bg = phy_cmd_bg[s*2+:2];
          automatic int bank = ((ba & 3) << 2) | (bg & 3);
          automatic two_cmd_t c;
          c.t = cycle;
          c.code = code;
          c.row = phy_cmd_row[s*18+:18];
          c.col = phy_cmd_col[s*6+:6];
          if (code == ARD_CMD_PREA || code == ARD_CMD_REFAB ||
              (bank == 0 && (code == ARD_CMD_ACT || code == ARD_CMD_PRE || code == ARD_CMD_RD ||
                             code == ARD_CMD_WR || code == ARD_CMD_MWR)))
          begin
            if (bank == 0 && code == ARD_CMD_RD && c.row == TWO_ROW_HELD) two_held_reads++;
            two_log.push_back(c);
            if (two_trace)
              $display("cycle %0d: bank 0 command %0d row 0x%0h col %0d", cycle, code, c.row, c.col);
          end
        end
      end
      for (int p = 1; p <= TWO_READERS; p++)
        if (s_arvalid[p] && s_arready[p] &&
            (longint'(s_araddr[p*33+:33]) >> 6) == (two_line(TWO_ROW_LINE, TWO_COL_LINE) >> 6))
          two_line_ars++;
      if (s_arvalid[7] && s_arready[7]) two_stream_ars++;
      if (s_arvalid[0] && s_arready[0] && s_arid[7:0] < 2) two_ar_t[s_arid[7:0]] = cycle;
      if (s_rvalid[0] && s_rready[0] && s_rlast[0] && s_rid[7:0] < 2) two_end_t[s_rid[7:0]] = cycle;
    end
  end

  // Address of a 64 B line of bank 0 on the continuous map with bank groups
  function automatic longint two_line(input longint row, input int col);
    return (row << 15) | (longint'(col) << 6);
  endfunction

  // Keep row hits queued in bank 0 with whole-row 2 KB reads, posting each once the port has taken the
  // one before, so that the hits end soon after the stream is stopped
  task automatic two_hit_stream(input int p);
    /*verilator no_inline_task*/
    while (!two_stop) begin
      post_read(p, two_line(TWO_ROW_HELD, 0), 127, 4, ARD_AXI_INCR, two_stream_posted % 4);
      two_stream_posted++;
      while (cmdq[p].size() != 0) @(posedge clk);
    end
  endtask

  // Port 7 keeps bank 0 open at row R0 with hits while ports 1 to 6 each read line L (row R1) four times,
  // the most that their four burst slots allow. Narrow writes to L follow (+two_due_writes, 1 by default),
  // so that a read of L cannot be answered from a write, and the testbench waits for their B responses.
  // Port 0 (real-time) then reads L (D1) and a line of row R2 (D2), back to back. D1 falls due first
  // and opens R1, and the ban of a bank with a due hit keeps R1 open through the older reads of L, the
  // writes and D1's RD, after which D2 needs its own precharge and activate.
  task automatic test_rt_two_due_chain();
    /*verilator no_inline_task*/
    int deadline;
    int writes;
    int limit;
    int refreshes_before;
    int bound_first;
    int bound_second;
    int latency_first;
    int latency_second;
    int n;
    int line_reads_early = 0;
    int line_reads_held = 0;
    int line_writes = 0;
    longint line = two_line(TWO_ROW_LINE, TWO_COL_LINE);
    longint other = two_line(TWO_ROW_OTHER, TWO_COL_OTHER);
    longint t_act_line = -1;
    longint t_last_write = -1;
    longint t_first_read = -1;
    longint t_act_other = -1;
    longint t_read_other = -1;
    bit live = $test$plusargs("two_due_hits_live");
    int margin;
    if (!$value$plusargs("rt_deadline=%d", deadline)) deadline = 0;
    if (!$value$plusargs("two_due_margin=%d", margin)) margin = 2 + deadline / 4;
    if (!$value$plusargs("two_due_writes=%d", writes)) writes = 1;
    if (!$value$plusargs("rt_ref_limit=%d", limit)) limit = 8;

    // One rank, ECC off, 575 MHz, continuous map, so that a 2 KB burst stays in one row of bank 0
    cfg_map = ARD_MAP_CONT;
    corner_bring_up(0, 0, 0, 0);
    apb_write(ARD_REG_AGE, 32'd4095);
    set_knobs(0, 0, 0, 0, 100, 100, 2);
    for (int p = 1; p <= TWO_READERS; p++) set_knobs(p, 0, 0, 0, 100, 100, 8);
    set_knobs(7, 0, 0, 0, 100, 100, 2);

    // Bound both reads for two outstanding. D1 carries the ECC-off blocking-write terms, and D2 none. A
    // further read ahead adds one precharge-activate and its own additions: D2 ahead of D1 adds none, and
    // D1 ahead of D2 adds its blocking-write terms.
    corner_deadline(deadline, 1, 1'b1);
    bound_first = rt_bound_now + rt_pa_term(0);
    bound_second = rt_bound_of_mode(0, deadline, 1'b0, 1'b0, 1, 1'b0, 1'b0) + rt_pa_term(0) +
        (rt_bound_now - rt_bound_of_mode(0, deadline, 1'b0, 1'b0, 1, 1'b0, 1'b0));
    rt_bound_now = bound_first;
    rt_line_bound[line] = bound_first;
    rt_line_bound[other] = bound_second;
    $display("bound of D1 (line 0x%0h, behind a write) %0d cycles, of D2 (line 0x%0h) %0d cycles", line,
             bound_first, other, bound_second);

    // Let pulled-in refreshes settle, then turn refresh off for the window
    repeat (300) @(posedge clk);
    apb_write(ARD_REG_REF, limit);
    refreshes_before = u_dram.n_cmd[ARD_CMD_REFAB];
    two_log.delete();
    two_line_ars = 0;
    two_stream_ars = 0;
    two_stream_posted = 0;
    two_held_reads = 0;
    two_ar_t = '{-1, -1};
    two_end_t = '{-1, -1};
    two_on = 1;

    // Start the row hits on R0 and let the queue fill with them
    two_stop = 0;
    fork
      two_hit_stream(7);
    join_none
    repeat (300) @(posedge clk);

    // Queue the reads of L behind the hits
    $display("cycle %0d: ports 1 to %0d read line 0x%0h %0d times each", cycle, TWO_READERS, line,
             TWO_READS_EACH);
    for (int p = 1; p <= TWO_READERS; p++)
      for (int i = 0; i < TWO_READS_EACH; i++) post_read(p, line, 3, 4, ARD_AXI_INCR, i);
    n = 0;
    while (two_line_ars < TWO_READERS * TWO_READS_EACH && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(two_line_ars == TWO_READERS * TWO_READS_EACH,
          $sformatf("%0d of %0d reads of line 0x%0h accepted", two_line_ars, TWO_READERS * TWO_READS_EACH,
                    line));

    // Leave the port splits and the insert arbiter time to queue every read of L ahead of the writes
    repeat (100) @(posedge clk);

    // Write parts of L from the same ports, all at once, and wait for every B
    begin
      int written = writes_of(1, TWO_READERS);
      $display("cycle %0d: %0d narrow writes of line 0x%0h", cycle, writes, line);
      for (int j = 0; j < writes; j++)
        post_write(1 + j % TWO_READERS, line + 4 * (j % 16), 0, 2, ARD_AXI_INCR, 4 + j / TWO_READERS);
      n = 0;
      while (writes_of(1, TWO_READERS) < written + writes && n < 2000) begin
        @(posedge clk);
        n++;
      end
      check(writes_of(1, TWO_READERS) == written + writes,
            $sformatf("the %0d writes of line 0x%0h are answered", writes, line));
    end
    repeat (4) @(posedge clk);

    // Stop the hits and post the two real-time reads back to back on port 0 when the last hits are
    // issued, so that D1 falls due as R0 is given up. With +two_due_hits_live the hits go on until D2
    // has waited 100 cycles past its bound.
    if (live) begin
      $display("cycle %0d: port 0 reads line 0x%0h (D1) and line 0x%0h (D2) while the hits go on", cycle, line,
               other);
      post_read(0, line, 3, 4, ARD_AXI_INCR, 0);
      post_read(0, other, 3, 4, ARD_AXI_INCR, 1);
      while (two_ar_t[1] < 0 || (cycle < two_ar_t[1] + bound_second + 100 && two_end_t[1] < 0)) @(posedge clk);
      two_stop = 1;
      $display("cycle %0d: hits stopped, D2 %s", cycle, (two_end_t[1] < 0) ? "still waits" : "done");
    end else begin
      two_stop = 1;
      while (cmdq[7].size() != 0 || two_stream_ars < two_stream_posted) @(posedge clk);
      $display("cycle %0d: hits stopped after %0d bursts, %0d of %0d hits issued", cycle, two_stream_posted,
               two_held_reads, 32 * two_stream_posted);
      n = 0;
      while (two_held_reads < 32 * two_stream_posted - margin && n < 5000) begin
        @(posedge clk);
        n++;
      end
      check(two_held_reads >= 32 * two_stream_posted - margin,
            $sformatf("%0d of %0d hits of R0 issued", two_held_reads, 32 * two_stream_posted));
      $display("cycle %0d: port 0 reads line 0x%0h (D1) and line 0x%0h (D2), %0d hits of R0 left", cycle, line,
               other, 32 * two_stream_posted - two_held_reads);
      post_read(0, line, 3, 4, ARD_AXI_INCR, 0);
      post_read(0, other, 3, 4, ARD_AXI_INCR, 1);
    end
    rt2_port0_idle();
    wait fork;
    wait_idle(100000, "two due reads");
    two_on = 0;
    check(u_dram.n_cmd[ARD_CMD_REFAB] == refreshes_before, "no refresh in the window");
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | limit);

    // Find the sequence at the device: the ACT of R1, the reads of L, the writes of L, D1's RD, the ACT
    // of R2 and D2's RD
    foreach (two_log[i]) begin
      two_cmd_t c = two_log[i];
      bit of_line = (c.row == TWO_ROW_LINE) && (c.col == 2 * TWO_COL_LINE);
      if (c.code == ARD_CMD_ACT && c.row == TWO_ROW_LINE && t_act_line < 0) t_act_line = c.t;
      if (c.code == ARD_CMD_RD && of_line && c.t < two_ar_t[0]) line_reads_early++;
      if (c.code == ARD_CMD_RD && of_line && c.t > two_ar_t[0] && t_last_write < 0) begin
        line_reads_held++;
        if (t_first_read < 0) t_first_read = c.t;
      end
      if ((c.code == ARD_CMD_WR || c.code == ARD_CMD_MWR) && of_line) begin
        line_writes++;
        t_last_write = c.t;
      end
      if (c.code == ARD_CMD_ACT && c.row == TWO_ROW_OTHER && t_act_other < 0) t_act_other = c.t;
      if (c.code == ARD_CMD_RD && c.row == TWO_ROW_OTHER && c.col == 2 * TWO_COL_OTHER && t_read_other < 0)
        t_read_other = c.t;
    end
    foreach (two_log[i])
      if (two_log[i].t >= two_ar_t[0] && two_log[i].t <= two_end_t[1] &&
          !(two_log[i].code == ARD_CMD_RD && two_log[i].row == TWO_ROW_LINE))
        $display("bank 0 command %0d row 0x%0h col %0d at D1's AR + %0d", two_log[i].code, two_log[i].row,
                 two_log[i].col, two_log[i].t - two_ar_t[0]);
    latency_first = int'(two_end_t[0] - two_ar_t[0]);
    latency_second = int'(two_end_t[1] - two_ar_t[1]);
    $display("D1 AR at cycle %0d, D2 AR at cycle %0d, deadline %0d", two_ar_t[0], two_ar_t[1], deadline);
    $display("R1 ACT at D1's AR + %0d, %0d reads of L from D1's AR + %0d, %0d writes of L, the last at D1's AR + %0d",
             t_act_line - two_ar_t[0], line_reads_held, t_first_read - two_ar_t[0], line_writes,
             t_last_write - two_ar_t[0]);
    $display("R2 ACT at D1's AR + %0d, D2's RD at D1's AR + %0d", t_act_other - two_ar_t[0],
             t_read_other - two_ar_t[0]);
    $display("D1 took %0d cycles (bound %0d), D2 took %0d cycles (bound %0d = D + %0d)", latency_first,
             bound_first, latency_second, bound_second, bound_second - deadline);

    // Require the sequence of the case, then the bound of each read
    check(line_reads_early == 0, $sformatf("%0d reads of line 0x%0h issued before D1 was posted", line_reads_early,
                                           line));
    check(line_reads_held == TWO_READERS * TWO_READS_EACH,
          $sformatf("%0d reads of line 0x%0h issued before its first write, expected the %0d older reads",
                    line_reads_held, line, TWO_READERS * TWO_READS_EACH));
    check(two_end_t[0] > two_ar_t[0] && two_end_t[1] > two_ar_t[1], "D1 and D2 timed");
    check(t_act_line > two_ar_t[0] + deadline, "R1 opened after D1's AR plus its deadline");
    check(line_writes >= 1, $sformatf("%0d writes of line 0x%0h issued", line_writes, line));
    check(t_act_other > t_last_write, "R2 opened after the last write of line L");
    report_figure("rt_two_due_line_writes", line_writes, "writes");
    figure("rt_two_due_d1_latency", latency_first, "cycles", "<=", bound_first);
    figure("rt_two_due_d2_latency", latency_second, "cycles", "<=", bound_second);
    watch_on = 0;
  endtask

  // Dispatch
  task automatic run_rt_corner_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "rt_chain": test_rt_chain(0);
      "rt_ecc_chain": test_rt_chain(1);
      "rt_ecc_evict_rmw": test_rt_ecc_evict_rmw(0, 0);
      "rt_ecc_evict_rmw_2r": test_rt_ecc_evict_rmw(1, 1);
      "rt_ecc_inherit_lines": test_rt_ecc_inherit_lines();
      "ecc_poison_flip": test_ecc_poison_flip();
      "rt_two_due_chain": test_rt_two_due_chain();
      default: known = 0;
    endcase
  endtask
