// Aging at the insert arbiters

  localparam int AGE_READER = 3;
  localparam int AGE_WRITER = 7;
  localparam int AGE_READ_AGE = 206;

  typedef struct {
    int id;
    longint t_ar;
  } age_flight_t;

  bit age_stop;
  bit age_on;

  // Deadline of each real-time port, 0 for the other classes
  int age_deadline[NPORT];

  // Real-time reads in flight per port, oldest first
  age_flight_t age_rt_flight[NPORT][$];

  // Cycles in which some real-time read has waited its deadline or more since its AR handshake. Only in
  // those cycles can a read be due, so they hold every cycle in which the aging rules are off.
  longint age_late_cycles;

  // Read of the checked port in flight, one at a time
  bit age_read_open;
  longint age_read_ar_t;
  longint age_read_late_at_ar;
  longint age_read_bound;
  longint age_read_worst;
  longint age_read_worst_late;
  int age_reads;
  int age_read_over;

  // AW handshake of the checked write
  longint age_write_aw_t;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) age_rt_flight[p].delete();
      age_read_open = 0;
    end else if (age_on) begin
      automatic bit late = 0;

      // Track the real-time reads and count the cycles in which one may be due
      for (int p = 0; p < NPORT; p++) begin
        if (age_deadline[p] == 0) continue;
        if (s_arvalid[p] && s_arready[p]) begin
          age_flight_t entry;
          entry.id = s_arid[p*8+:8];
          entry.t_ar = cycle;
          age_rt_flight[p].push_back(entry);
        end
        if (s_rvalid[p] && s_rready[p] && s_rlast[p]) begin
          automatic int found = -1;
          for (int i = 0; i < age_rt_flight[p].size() && found < 0; i++)
            if (age_rt_flight[p][i].id == s_rid[p*8+:8]) found = i;
          if (found >= 0) age_rt_flight[p].delete(found);
        end
        if (age_rt_flight[p].size() > 0 && cycle - age_rt_flight[p][0].t_ar >= age_deadline[p]) late = 1;
      end
      if (late) age_late_cycles++;

      // Time the checked port's read from its AR handshake to its last beat, in the cases that bound it
      if (age_read_bound > 0 && s_arvalid[AGE_READER] && s_arready[AGE_READER]) begin
        age_read_open = 1;
        age_read_ar_t = cycle;
        age_read_late_at_ar = age_late_cycles;
      end
      if (s_rvalid[AGE_READER] && s_rready[AGE_READER] && s_rlast[AGE_READER] && age_read_open) begin
        automatic longint latency = cycle - age_read_ar_t;
        automatic longint late_cycles = age_late_cycles - age_read_late_at_ar;
        age_read_open = 0;
        age_reads++;
        if (latency > age_read_worst) begin
          age_read_worst = latency;
          age_read_worst_late = late_cycles;
        end
        if (latency > age_read_bound + late_cycles) begin
          age_read_over++;
          fail($sformatf("port %0d read waited %0d cycles from AR to its last beat, bound %0d + %0d late cycles",
                         AGE_READER, latency, age_read_bound, late_cycles));
        end
      end

      if (s_awvalid[AGE_WRITER] && s_awready[AGE_WRITER]) age_write_aw_t = cycle;
    end
  end

  // Give every port its class, no regulator and no MAX_RD, and note the real-time deadlines
  task automatic age_classes(input int classes[NPORT], input int deadline);
    /*verilator no_inline_task*/
    for (int p = 0; p < NPORT; p++) begin
      set_port_qos(p, classes[p], 0, deadline, 0, 16);
      age_deadline[p] = (classes[p] == ARD_CLASS_RT) ? deadline : 0;
    end
    $display("classes: %0d %0d %0d %0d %0d %0d %0d %0d, real-time deadline %0d", classes[0], classes[1], classes[2],
             classes[3], classes[4], classes[5], classes[6], classes[7], deadline);
  endtask

  // Keep writes of random lines outstanding, all strobes
  task automatic age_writer(input int p);
    /*verilator no_inline_task*/
    int k = 0;
    while (!age_stop) begin
      post_write(p, random_line(), 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // Keep 256 B reads of random addresses outstanding
  task automatic age_burst_reader(input int p);
    /*verilator no_inline_task*/
    int k = 0;
    while (!age_stop) begin
      post_read(p, random_line() & ~longint'(255), 15, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // Load of the read cases: 256 B reads anywhere, or 64 B reads of one bank on one row or on random rows
  localparam int AGE_LOAD_SPREAD = 0;
  localparam int AGE_LOAD_HITS = 1;
  localparam int AGE_LOAD_MISSES = 2;
  localparam int AGE_BANK = 5;
  localparam int AGE_BANK_ROW = 7;

  // Keep 64 B reads of bank AGE_BANK outstanding, on row AGE_BANK_ROW or on random rows
  task automatic age_bank_reader(input int p, input bit hits);
    /*verilator no_inline_task*/
    int k = 0;
    while (!age_stop) begin
      post_read(p, hits ? bg_line(AGE_BANK, AGE_BANK_ROW, $urandom_range(31)) : bank_line(AGE_BANK), 3, 4,
                ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // Pick a line of bank AGE_BANK off row AGE_BANK_ROW, so that it misses the row the hit load keeps open
  function automatic longint age_bank_miss();
    longint line;
    do line = bank_line(AGE_BANK); while ((line >> 15) == AGE_BANK_ROW);
    return line;
  endfunction

  // A best-effort write among low-latency ports that keep the write insert busy
  task automatic test_insert_age_wr();
    /*verilator no_inline_task*/
    int classes[NPORT];
    int writers[4] = '{0, 1, 3, 4};
    longint bound;
    longint line;
    longint t_post;
    bit answered;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = ARD_CLASS_BE;
    foreach (writers[i]) classes[writers[i]] = ARD_CLASS_LL;

    // Allow the checked port another class, as a control
    void'($value$plusargs("age_checked_class=%d", classes[AGE_WRITER]));
    age_classes(classes, 256);
    bound_write_aging(4, bound);

    // Start the low-latency writers, twelve writes in flight each
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, 1);
    foreach (writers[i]) set_knobs(writers[i], 0, 0, 0, 100, 100, 12);
    age_stop = 0;
    age_on = 1;
    $display("cycle %0d: ports 0, 1, 3 and 4 keep 12 writes in flight each", cycle);
    foreach (writers[i]) begin
      automatic int pp = writers[i];
      fork
        age_writer(pp);
      join_none
    end
    repeat (2000) @(posedge clk);

    // One best-effort write, held to its bound from AW to B
    line = random_line();
    age_write_aw_t = -1;
    wr_wait_count[AGE_WRITER] = 0;
    wr_wait_max[AGE_WRITER] = 0;
    wr_wait_bound[AGE_WRITER] = int'(bound);
    t_post = cycle;
    $display("cycle %0d: port %0d writes line 0x%0h, bound %0d cycles from AW to B", cycle, AGE_WRITER, line, bound);
    post_write(AGE_WRITER, line, 3, 4, ARD_AXI_INCR, 1);
    while (wr_wait_count[AGE_WRITER] == 0 &&
           (age_write_aw_t < 0 ? cycle - t_post <= bound : cycle - age_write_aw_t <= bound))
      @(posedge clk);
    answered = (wr_wait_count[AGE_WRITER] != 0);
    if (answered)
      $display("cycle %0d: port %0d's write answered %0d cycles after its AW", cycle, AGE_WRITER,
               wr_wait_max[AGE_WRITER]);
    else if (age_write_aw_t < 0)
      $display("cycle %0d: port %0d's AW still not taken %0d cycles after it was offered", cycle, AGE_WRITER,
               cycle - t_post);
    else
      $display("cycle %0d: port %0d's write still unanswered %0d cycles after its AW at cycle %0d", cycle, AGE_WRITER,
               cycle - age_write_aw_t, age_write_aw_t);
    check(answered, $sformatf("port %0d's write gets its B within %0d cycles of its AW", AGE_WRITER, bound));
    figure("be_write_b_wait",
           answered ? wr_wait_max[AGE_WRITER] : cycle - (age_write_aw_t < 0 ? t_post : age_write_aw_t), "cycles",
           "<=", bound);

    // Stop the load, then read the line back for the reference model
    $display("cycle %0d: load stops", cycle);
    age_stop = 1;
    wait fork;
    wait_idle(50000, "writes of the insert case");
    wr_wait_bound[AGE_WRITER] = 0;
    $display("cycle %0d: port %0d reads line 0x%0h back", cycle, AGE_WRITER, line);
    post_read(AGE_WRITER, line, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(5000, "read back of the best-effort write");
    age_on = 0;
  endtask

  // One port reading one line at a time among ports of a higher class that keep the read insert busy
  task automatic test_insert_age_rd(input int checked_class, input int load_class, input int deadline,
                                    input int load);
    /*verilator no_inline_task*/
    string class_names[3] = '{"best_effort", "low_latency", "real_time"};
    int classes[NPORT];
    int count;
    longint age;
    longint queued;
    longint t_post;
    int refi;
    if (!$value$plusargs("age_reads=%d", count)) count = 12;

    // Allow the checked port another class, as a control
    void'($value$plusargs("age_checked_class=%d", checked_class));
    void'($value$plusargs("age_load_class=%d", load_class));

    // Allow a longer refresh interval, so that no refresh at its postponement limit closes the bank within S
    if ($value$plusargs("age_refi=%d", refi)) tset[0][ARD_T_REFI] = refi;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = (p == AGE_READER) ? checked_class : load_class;
    age_classes(classes, deadline);
    apb_write(ARD_REG_AGE, AGE_READ_AGE);
    bound_aging(age, queued, age_read_bound);

    // Start the load, four 256 B reads or twelve 64 B reads of one bank in flight on each other port
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, (load == AGE_LOAD_SPREAD) ? 4 : 12);
    set_knobs(AGE_READER, 0, 0, 0, 100, 100, 1);
    age_stop = 0;
    age_late_cycles = 0;
    age_reads = 0;
    age_read_worst = 0;
    age_read_worst_late = 0;
    age_read_over = 0;
    age_on = 1;
    if (load == AGE_LOAD_SPREAD) $display("cycle %0d: seven ports keep four 256 B reads in flight each", cycle);
    else $display("cycle %0d: seven ports keep twelve 64 B reads of bank %0d in flight each, %s", cycle, AGE_BANK,
                  (load == AGE_LOAD_HITS) ? $sformatf("all on row %0d", AGE_BANK_ROW) : "on random rows");
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      if (pp == AGE_READER) continue;
      fork
        if (load == AGE_LOAD_SPREAD) age_burst_reader(pp);
        else age_bank_reader(pp, load == AGE_LOAD_HITS);
      join_none
    end
    repeat (1000) @(posedge clk);

    // Read one line at a time, each held to S and the late cycles of its wait
    $display("cycle %0d: port %0d reads %0d lines one at a time, bound %0d cycles from AR to the last beat", cycle,
             AGE_READER, count, age_read_bound);
    for (int k = 0; k < count; k++) begin
      t_post = cycle;
      post_read(AGE_READER, (load == AGE_LOAD_SPREAD) ? random_line() : age_bank_miss(), 3, 4, ARD_AXI_INCR, 0);
      while ((cmdq[AGE_READER].size() != 0 || outstanding[AGE_READER] != 0) &&
             (!age_read_open ? cycle - t_post <= age_read_bound :
              cycle - age_read_ar_t <= age_read_bound + age_late_cycles - age_read_late_at_ar))
        @(posedge clk);
      if (cmdq[AGE_READER].size() != 0 || outstanding[AGE_READER] != 0) begin
        automatic longint since = age_read_open ? cycle - age_read_ar_t : cycle - t_post;
        if (age_read_open)
          $display("cycle %0d: port %0d read %0d still waits %0d cycles after its AR, %0d late cycles in the wait",
                   cycle, AGE_READER, k, since, age_late_cycles - age_read_late_at_ar);
        else $display("cycle %0d: port %0d read %0d has no AR handshake %0d cycles after it was posted", cycle,
                      AGE_READER, k, since);
        fail($sformatf("port %0d read %0d does not complete within %0d cycles and the late cycles of its wait",
                       AGE_READER, k, age_read_bound));
        if (since > age_read_worst) age_read_worst = since;
        break;
      end
    end

    // Stop the load and let every read finish
    $display("cycle %0d: load stops", cycle);
    age_stop = 1;
    wait fork;
    wait_idle(50000, "reads of the insert case");
    age_on = 0;
    $display("port %0d: %0d reads, worst %0d cycles with %0d late cycles, bound %0d; %0d late cycles in the run",
             AGE_READER, age_reads, age_read_worst, age_read_worst_late, age_read_bound, age_late_cycles);
    check(age_reads >= count, $sformatf("%0d of %0d reads of port %0d measured", age_reads, count, AGE_READER));
    figure($sformatf("%s_read_worst_wait", class_names[checked_class]), age_read_worst, "cycles", "<=",
           age_read_bound + age_read_worst_late);
  endtask

  // Real-time burst reads beyond the read entries, a sub-word writer and a best-effort line reader, ECC on
  // Ports 0 to 3 keep four 256 B reads in flight each, 64 accesses against the 48 entries that the fill
  // reserve leaves. Port 5 keeps sub-word writes waiting, so other port reads leave the entry of its RMW
  // fill. Port 7 reads one line at a time. Port 7's reads are held to W_BE from their AR to their first
  // beat and port 5's writes to the same figure from AW to B, without the condition that no real-time port
  // waits at the insert. W_BE is millions of cycles, so the case cannot run to it. It ends after a window
  // of AGE_WINDOW cycles, and port 7's reads and port 5's writes that have not completed by then fail the
  // case as undecided.
  localparam int AGE_SUB_PORT = 5;
  localparam int AGE_LINE_PORT = 7;
  localparam int AGE_WINDOW = 120000;

  // Write four bytes of one word of each line, so that every write is a sub-word write
  task automatic age_subword_writer(input int p, input longint lines[$]);
    /*verilator no_inline_task*/
    foreach (lines[k]) post_write(p, lines[k] + 8 * (k % 8) + 4 * (k % 2), 0, 2, ARD_AXI_INCR, k % 4);
  endtask

  task automatic test_insert_age_rt_subword();
    /*verilator no_inline_task*/
    int classes[NPORT];
    int reads;
    int writes;
    longint window;
    longint lines[$];
    longint t_start;
    int reads_before;
    int writes_before;
    int reads_seen;
    int writes_seen;
    if (!$value$plusargs("age_reads=%d", reads)) reads = 6;
    if (!$value$plusargs("age_writes=%d", writes)) writes = 6;
    if (!$value$plusargs("age_window=%d", window)) window = AGE_WINDOW;
    cfg_page = ARD_PAGE_OPEN;
    ecc_bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = (p < 4) ? ARD_CLASS_RT : ARD_CLASS_BE;
    age_classes(classes, 4095);
    wait_start();
    wr_wait_max[AGE_SUB_PORT] = 0;
    wr_wait_count[AGE_SUB_PORT] = 0;
    wr_wait_bound[AGE_SUB_PORT] = int'(wait_be_bound);
    $display("port %0d reads and port %0d writes held to W_BE of %0d cycles, window %0d cycles", AGE_LINE_PORT,
             AGE_SUB_PORT, wait_be_bound, window);

    // Start the real-time load
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, (p < 4) ? 4 : 1);
    set_knobs(AGE_SUB_PORT, 0, 0, 0, 100, 100, 2);
    age_stop = 0;
    age_late_cycles = 0;
    age_on = 1;
    $display("cycle %0d: ports 0 to 3 keep four 256 B real-time reads in flight each", cycle);
    for (int p = 0; p < 4; p++) begin
      automatic int pp = p;
      fork
        age_burst_reader(pp);
      join_none
    end
    repeat (1000) @(posedge clk);

    // Post the sub-word writes and the line reads, then wait for them or the end of the window
    reads_before = reads_done[AGE_LINE_PORT];
    writes_before = writes_done[AGE_SUB_PORT];
    t_start = cycle;
    $display("cycle %0d: port %0d writes %0d sub-words, port %0d reads %0d lines one at a time", cycle,
             AGE_SUB_PORT, writes, AGE_LINE_PORT, reads);
    for (int k = 0; k < writes; k++) lines.push_back(random_line());
    fork
      age_subword_writer(AGE_SUB_PORT, lines);
      for (int k = 0; k < reads; k++) post_read(AGE_LINE_PORT, random_line(), 3, 4, ARD_AXI_INCR, 0);
    join_none
    while ((reads_done[AGE_LINE_PORT] - reads_before < reads || writes_done[AGE_SUB_PORT] - writes_before < writes)
           && cycle - t_start < window)
      @(posedge clk);
    reads_seen = reads_done[AGE_LINE_PORT] - reads_before;
    writes_seen = writes_done[AGE_SUB_PORT] - writes_before;
    $display("cycle %0d: %0d of %0d reads of port %0d and %0d of %0d writes of port %0d done after %0d cycles, %0d late cycles",
             cycle, reads_seen, reads, AGE_LINE_PORT, writes_seen, writes, AGE_SUB_PORT, cycle - t_start,
             age_late_cycles);
    if (wait_flight[AGE_LINE_PORT][0].size() > 0)
      $display("cycle %0d: port %0d's open read has waited %0d cycles since its AR", cycle, AGE_LINE_PORT,
               cycle - wait_flight[AGE_LINE_PORT][0][0].t_ar);
    check(reads_seen == reads && writes_seen == writes,
          $sformatf("port %0d's reads and port %0d's writes complete within the window of %0d cycles (W_BE %0d is beyond the run, so the bound is undecided)",
                    AGE_LINE_PORT, AGE_SUB_PORT, window, wait_be_bound));

    // Stop the load, let every access finish and read the written lines back
    $display("cycle %0d: load stops", cycle);
    age_stop = 1;
    wait fork;
    wait_idle(100000, "real-time load with a sub-word writer");
    age_on = 0;
    wr_wait_bound[AGE_SUB_PORT] = 0;
    wait_finish();
    if (writes_seen > 0)
      figure("subword_write_b_wait", wr_wait_max[AGE_SUB_PORT], "cycles", "<=", wait_be_bound);
    report_figure("late_cycles", age_late_cycles, "cycles");
    foreach (lines[i]) post_read(AGE_SUB_PORT, lines[i], 3, 4, ARD_AXI_INCR, 1);
    wait_idle(20000, "read back of the sub-word writes");
    ecc_flush("real-time load with a sub-word writer");
    foreach (lines[i]) audit_check_bytes(lines[i], lines[i] + 64, "sub-word line");
  endtask

  // Two real-time ports with aligned ARs among aged low-latency ports that keep the read insert busy
  // Ports 0 and 1 post one 64 B read each in the same cycle, so that both ARs reach the insert together.
  // AGE is 0, so every low-latency port waiting at the insert is aged. Each real-time read is held to
  // the bound with one further real-time read ahead, whose front-end term counts both real-time ports.
  localparam int AGE_RT_PAIRS = 150;

  // Cycle of the last AR handshake on each real-time port, and the pairs taken in one cycle
  longint age_pair_ar_t[2];
  int age_pairs_aligned;

  always @(posedge clk)
    if (rst_n && age_on)
      for (int p = 0; p < 2; p++)
        if (s_arvalid[p] && s_arready[p]) begin
          age_pair_ar_t[p] = cycle;
          if (age_pair_ar_t[0] == age_pair_ar_t[1] && p == 1) age_pairs_aligned++;
        end

  task automatic test_insert_age_rt2();
    /*verilator no_inline_task*/
    int classes[NPORT];
    int pairs;
    int bound;
    if (!$value$plusargs("age_pairs=%d", pairs)) pairs = AGE_RT_PAIRS;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = (p < 2) ? ARD_CLASS_RT : ARD_CLASS_LL;
    bound_classes(classes);
    apb_write(ARD_REG_AGE, 32'd0);
    bound = rt_bound_of(0, 256, cfg_ref_pb, cfg_two_ranks, 2, 0, 1);
    bound_limit[0] = bound;
    bound_limit[1] = bound;
    $display("real-time ports 0 and 1, %0d real-time ports programmed, bound %0d cycles to the last beat",
             rt_port_count(), bound);

    // Start the low-latency load, four 256 B reads in flight on each port
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, (p < 2) ? 1 : 4);
    age_stop = 0;
    age_pair_ar_t[0] = -1;
    age_pair_ar_t[1] = -2;
    age_pairs_aligned = 0;
    bound_start();
    age_on = 1;
    $display("cycle %0d: ports 2 to 7 keep four 256 B low-latency reads in flight each", cycle);
    for (int p = 2; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        age_burst_reader(pp);
      join_none
    end
    repeat (1000) @(posedge clk);

    // Post the pairs, each once both ports are idle
    $display("cycle %0d: ports 0 and 1 post %0d pairs of reads", cycle, pairs);
    for (int k = 0; k < pairs; k++) begin
      while (cmdq[0].size() != 0 || outstanding[0] != 0 || cmdq[1].size() != 0 || outstanding[1] != 0)
        @(posedge clk);
      repeat ($urandom_range(20)) @(posedge clk);
      post_read(0, random_line(), 3, 4, ARD_AXI_INCR, k % 4);
      post_read(1, random_line(), 3, 4, ARD_AXI_INCR, k % 4);
    end

    // Stop the load and let every read finish
    $display("cycle %0d: load stops", cycle);
    age_stop = 1;
    wait fork;
    wait_idle(50000, "aligned real-time reads");
    age_on = 0;
    $display("%0d of %0d pairs had both AR handshakes in one cycle", age_pairs_aligned, pairs);
    check(age_pairs_aligned >= pairs / 2, $sformatf("%0d of %0d pairs aligned at the AR handshake",
                                                   age_pairs_aligned, pairs));
    bound_finish("aligned real-time reads");
    check(bound_reads[0] + bound_reads[1] == 2 * pairs,
          $sformatf("%0d of %0d real-time reads measured", bound_reads[0] + bound_reads[1], 2 * pairs));
  endtask

  // A best-effort write held behind an unissued sub-word write of its line, ECC on
  // Ports 1 to 4 (low-latency) keep the write insert busy with full-line writes of 16 lines each, two ECC
  // lines per port, so that no lookup is refused. Port 7 writes a sub-word of line L, which never merges.
  // Half an AGE later port 0 (low-latency) writes another sub-word of L, which enters the queue ahead of
  // port 7's write, so that write is held at its insert until port 0's write has issued. No read of L is
  // queued. Port 7's B is held to the bound of a held write.
  task automatic test_insert_age_held_wr();
    /*verilator no_inline_task*/
    int classes[NPORT];
    logic [31:0] value;
    longint bound;
    longint line;
    longint t_post;
    bit answered;
    cfg_page = ARD_PAGE_OPEN;
    ecc_bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = (p < 5) ? ARD_CLASS_LL : ARD_CLASS_BE;
    age_classes(classes, 256);
    bound_held_write(1, bound);

    // Start the low-latency writers, twelve writes in flight each
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, 1);
    for (int p = 1; p < 5; p++) set_knobs(p, 0, 0, 0, 100, 100, 12);
    bound_stop = 0;
    age_on = 1;
    $display("cycle %0d: ports 1 to 4 keep 12 writes of 16 lines in flight each", cycle);
    for (int p = 1; p < 5; p++) begin
      automatic int pp = p;
      fork
        bound_writer(pp, 1000000, BOUND_WRITES + pp * 64'h40_0000, 16);
      join_none
    end
    repeat (2000) @(posedge clk);

    // Port 7's sub-word write, then port 0's before port 7 ages at the insert
    line = BOUND_LINES + 64'h4_0c40;
    age_write_aw_t = -1;
    wr_wait_count[AGE_WRITER] = 0;
    wr_wait_max[AGE_WRITER] = 0;
    wr_wait_bound[AGE_WRITER] = int'(bound);
    t_post = cycle;
    $display("cycle %0d: port %0d writes a sub-word of line 0x%0h, bound %0d cycles from AW to B", cycle, AGE_WRITER,
             line, bound);
    post_write(AGE_WRITER, line + 8, 0, 2, ARD_AXI_INCR, 1);
    apb_read(ARD_REG_AGE, value);
    repeat (value[11:0] / 2) @(posedge clk);
    $display("cycle %0d: port 0 writes a sub-word of line 0x%0h", cycle, line);
    post_write(0, line + 20, 0, 2, ARD_AXI_INCR, 1);
    while (wr_wait_count[AGE_WRITER] == 0 &&
           (age_write_aw_t < 0 ? cycle - t_post <= bound : cycle - age_write_aw_t <= bound))
      @(posedge clk);
    answered = (wr_wait_count[AGE_WRITER] != 0);
    if (answered)
      $display("cycle %0d: port %0d's write answered %0d cycles after its AW, port 0's after %0d", cycle,
               AGE_WRITER, wr_wait_max[AGE_WRITER], wr_wait_max[0]);
    else
      $display("cycle %0d: port %0d's write still unanswered %0d cycles after it was posted, port 0's %s", cycle,
               AGE_WRITER, cycle - t_post, (outstanding[0] == 0) ? "answered" : "unanswered");
    check(answered, $sformatf("port %0d's held write gets its B within %0d cycles of its AW", AGE_WRITER, bound));
    figure("held_write_b_wait",
           answered ? wr_wait_max[AGE_WRITER] : cycle - (age_write_aw_t < 0 ? t_post : age_write_aw_t), "cycles",
           "<=", bound);

    // Stop the load, then read the line back for the reference model
    $display("cycle %0d: load stops", cycle);
    bound_stop = 1;
    wait fork;
    wait_idle(50000, "writes of the held write case");
    wr_wait_bound[AGE_WRITER] = 0;
    age_on = 0;
    post_read(AGE_WRITER, line, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(5000, "read back of the held line");
    ecc_flush("held write case");
    audit_check_bytes(line & ~longint'(511), (line & ~longint'(511)) + 512, "held line");
  endtask

  // Dispatch
  task automatic run_insert_age_test(input string name, output bit known);
    known = 1;
    case (name)
      "insert_age_wr": test_insert_age_wr();
      "insert_age_rd": test_insert_age_rd(ARD_CLASS_BE, ARD_CLASS_LL, 256, AGE_LOAD_SPREAD);
      "insert_age_ll_rt": test_insert_age_rd(ARD_CLASS_LL, ARD_CLASS_RT, 4095, AGE_LOAD_SPREAD);
      "insert_age_bank_hits": test_insert_age_rd(ARD_CLASS_BE, ARD_CLASS_LL, 256, AGE_LOAD_HITS);
      "insert_age_bank_misses": test_insert_age_rd(ARD_CLASS_BE, ARD_CLASS_LL, 256, AGE_LOAD_MISSES);
      "insert_age_rt_subword": test_insert_age_rt_subword();
      "insert_age_rt2": test_insert_age_rt2();
      "insert_age_held_wr": test_insert_age_held_wr();
      default: known = 0;
    endcase
  endtask
