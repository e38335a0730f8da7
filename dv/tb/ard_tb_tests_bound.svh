// Read waits under write load, held writes and ECC_EN changes

  localparam longint BOUND_WRITES = 64'h400_0000;
  localparam longint BOUND_READS = 64'h800_0000;
  localparam longint BOUND_LINES = 64'h900_0000;

  bit bound_stop;
  bit bound_on;

  // Reads in flight per port and ID, with the cycle of their AR handshake
  longint bound_flight[NPORT][256][$];

  // Bound per port to the last R beat (0 leaves the port unchecked), and the results per port
  longint bound_limit[NPORT];
  longint bound_worst[NPORT];
  int bound_reads[NPORT];
  int bound_over;
  longint bound_wr_t[$];

  // Time every read of the checked ports from its AR handshake to its last R beat
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) for (int i = 0; i < 256; i++) bound_flight[p][i].delete();
    end else if (bound_on) begin
      for (int p = 0; p < NPORT; p++) begin
        if (s_arvalid[p] && s_arready[p]) bound_flight[p][s_arid[p*8+:8]].push_back(cycle);
        if (s_rvalid[p] && s_rready[p] && s_rlast[p] && bound_flight[p][s_rid[p*8+:8]].size() > 0)
          bound_last_beat(p, cycle - bound_flight[p][s_rid[p*8+:8]].pop_front());
      end
    end
  end

  function automatic void bound_last_beat(input int p, input longint latency);
    if (bound_limit[p] == 0) return;
    bound_reads[p]++;
    if (latency > bound_worst[p]) bound_worst[p] = latency;
    if (latency > bound_limit[p]) begin
      bound_over++;
      fail($sformatf("port %0d read waited %0d cycles from AR to its last R beat, bound %0d", p, latency,
                     bound_limit[p]));
    end
  endfunction

  task automatic bound_start();
    for (int p = 0; p < NPORT; p++) begin
      bound_worst[p] = 0;
      bound_reads[p] = 0;
      for (int i = 0; i < 256; i++) bound_flight[p][i].delete();
    end
    bound_over = 0;
    bound_wr_t.delete();
    bound_on = 1;
  endtask

  // Print the worst wait of each class beside its bound
  task automatic bound_finish(input string what);
    string names[3] = '{"best_effort", "low_latency", "real_time"};
    bound_on = 0;
    for (int k = 0; k < 3; k++) begin
      longint worst = 0;
      longint limit = 0;
      int reads = 0;
      for (int p = 0; p < NPORT; p++)
      if (bound_limit[p] != 0 && wait_class[p] == k) begin
        reads += bound_reads[p];
        if (bound_worst[p] > worst) worst = bound_worst[p];
        limit = bound_limit[p];
      end
      if (limit == 0) continue;
      $display("%s: %s reads %0d, worst wait %0d cycles to the last beat, bound %0d", what, names[k], reads,
               worst, limit);
      check(reads > 0, $sformatf("%s: %s reads measured", what, names[k]));
      figure($sformatf("%s_worst_read_wait", names[k]), worst, "cycles", "<=", limit);
    end
  endtask

  // Give each port its class and no rate limit, and note the classes for the reports
  task automatic bound_classes(input int classes[NPORT]);
    for (int p = 0; p < NPORT; p++) begin
      set_port_qos(p, classes[p], 0, 256, 0, 16);
      wait_class[p] = classes[p];
      bound_limit[p] = 0;
    end
  endtask

  // Cycles of one aged turn: 64 cycles, the column commands already chosen and both turnarounds
  function automatic longint bound_turn();
    int b = 4;
    return 64 + 2 * max_int(b, tset[0][ARD_T_CCDL]) + tset[0][ARD_T_WDLAT] + b + tset[0][ARD_T_WTRL] +
        tset[0][ARD_T_RTW];
  endfunction

  // Cost E of one entry ahead of an aged entry: a row cycle or a turn, the commands already chosen, both
  // turnarounds and the pick, and with two ranks a group of the other rank
  function automatic longint bound_entry(input longint rank_group);
    int b = 4;
    longint entry = max_int(tset[0][ARD_T_RC], 64) + bound_turn() - 64 + 4;
    if (cfg_two_ranks) entry += rank_group * max_int(b, tset[0][ARD_T_CCDL]) + b + tset[0][ARD_T_RKRD];
    return entry;
  endfunction

  // Add the refreshes that can fall in a wait to its base: with the owed count kept within -L and
  // max(L, 1), a wait of T holds at most ranks x (L + max(L, 1) + ceil(T / I)) of them, and the base
  // already holds one. Take the least wait that covers its own refreshes.
  function automatic longint bound_with_refresh(input longint base, input int limit);
    longint interval = cfg_ref_pb ? tset[0][ARD_T_REFIPB] : tset[0][ARD_T_REFI];
    longint refresh = cfg_ref_pb ? tset[0][ARD_T_RFCPB] : tset[0][ARD_T_RFCAB];
    longint ranks = cfg_two_ranks ? 2 : 1;
    longint total = base;
    longint count = 0;
    for (int step = 0; step < 100; step++) begin
      longint next;
      count = ranks * (limit + max_int(limit, 1) + (total + interval - 1) / interval);
      next = base + (count - 1) * refresh;
      if (next == total) return total;
      total = next;
    end
    fail($sformatf("the refresh count of a wait of base %0d cycles does not settle", base));
    return 0;
  endfunction

  // Refresh limit L as the controller takes it
  task automatic bound_ref_limit(output int limit);
    logic [31:0] value;
    apb_read(ARD_REG_REF, value);
    limit = (value[3:0] > 8) ? 8 : int'(value[3:0]);
  endtask

  // Aging bounds with ECC off, from the programmed AGE, SCHED and REF. A queued read ends within
  // Q = AGE + 64 x E + B0 and the refreshes of that wait, where B0 is the real-time bound at deadline 0.
  // A port read ages at the insert after AGE and is taken within Q and 16 takes, so it completes within
  // S = AGE + 2 x Q + 16 of its AR handshake.
  task automatic bound_aging(output longint age, output longint queued, output longint scheduled);
    logic [31:0] value;
    longint entry;
    int deadline0;
    int limit;
    apb_read(ARD_REG_AGE, value);
    age = value[11:0];
    apb_read(ARD_REG_SCHED, value);
    $display("scheduler settings: WR_HI %0d, WR_LO %0d, RANK_GROUP %0d", value[5:0], value[13:8], value[23:16]);
    entry = bound_entry(longint'(value[23:16]));
    bound_ref_limit(limit);
    deadline0 = rt_bound_of(0, 0, cfg_ref_pb, cfg_two_ranks, 1, 0, 0);
    queued = bound_with_refresh(age + 64 * entry + deadline0, limit);
    scheduled = age + 2 * queued + 16;
    $display("aging bound terms: AGE %0d, AT %0d, E %0d, B0 %0d, L %0d, Q %0d, S %0d", age, bound_turn(),
             entry, deadline0, limit, queued, scheduled);

    // Check the conditions of the bound: every read allocated in the 128 cycles before an aged read is
    // already queued when it ages, and the wait count does not saturate within Q
    check(age >= 127 && queued <= 16383,
          $sformatf("the aging bound holds at AGE %0d and Q %0d (AGE >= 127, Q <= 16383)", age, queued));
  endtask

  // Queue wait Q_w of an aged write entry: AGE + 32 x E + B0 and the refreshes of that wait, each of at
  // most 31 older writes and the write itself costing E
  task automatic bound_write_queue(output longint queued);
    logic [31:0] value;
    longint age;
    longint entry;
    int deadline0;
    int limit;
    apb_read(ARD_REG_AGE, value);
    age = value[11:0];
    apb_read(ARD_REG_SCHED, value);
    entry = bound_entry(longint'(value[23:16]));
    bound_ref_limit(limit);
    deadline0 = rt_bound_of(0, 0, cfg_ref_pb, cfg_two_ranks, 1, 0, 0);
    queued = bound_with_refresh(age + 32 * entry + deadline0, limit);
    $display("write queue wait terms: AGE %0d, E %0d, B0 %0d, L %0d, Q_w %0d", age, entry, deadline0, limit, queued);
  endtask

  // Write bound with ECC off for a write that is never held: a port write ages at the insert after AGE
  // and is taken within Q_w and 16 takes, then gets its B after the front end of a write (its W beats, split, arbiter
  // with one aged turn, insert, response)
  task automatic bound_write_aging(input int beats, output longint bound);
    logic [31:0] value;
    longint age;
    longint queued;
    longint front;
    apb_read(ARD_REG_AGE, value);
    age = value[11:0];
    bound_write_queue(queued);
    front = beats + 4 + 2;
    bound = age + queued + 16 + front;
    $display("write aging bound terms: AGE %0d, Q_w %0d, front end %0d, AW to B %0d", age, queued, front, bound);
  endtask

  // ECC fill of a line and the write-back that it may wait for, from the worst-wait table, for a fill
  // scheduled within the queue wait Q. The write-back counts the refreshes of its own wait.
  task automatic bound_fill(input longint queued, output longint fill, output longint write_back);
    logic [31:0] value;
    int b = 4;
    longint drain;
    longint precharge_activate;
    int limit;
    apb_read(ARD_REG_ECC_CTRL, value);
    drain = value[11:8];
    if (drain == 0) drain = 1;
    precharge_activate = max_int(tset[0][ARD_T_RAS], tset[0][ARD_T_WDLAT] + b + tset[0][ARD_T_WR]) +
        tset[0][ARD_T_RPPB] + tset[0][ARD_T_FAW] + tset[0][ARD_T_RCD];
    write_back = 11 + 6 * drain + 10 * (max_int(precharge_activate, 64) + bound_turn() - 64 + 4) +
        (cfg_ref_pb ? tset[0][ARD_T_RFCPB] : tset[0][ARD_T_RFCAB]) + tset[0][ARD_T_RTW] +
        2 * max_int(b, tset[0][ARD_T_CCDL]);
    bound_ref_limit(limit);
    write_back = bound_with_refresh(write_back, limit);
    fill = 12 + queued + write_back;
    $display("fill bound terms: DRAIN_AFTER %0d, PA %0d, T_wb %0d, F %0d", drain, precharge_activate, write_back,
             fill);
  endtask

  // Wait H of a waiting lookup until it is granted, from the worst-wait table
  function automatic longint bound_lookup(input longint queued, input longint fill, input longint write_back);
    return 6 * 4 + fill + queued + 2 * write_back;
  endfunction

  // B bound of a port write with ECC on that is held behind an unissued sub-word write of its line, where
  // no lookup is refused and no read of the line is queued. The write bound (AGE + Q_w and the front end)
  // takes the held write to the insert. The awaited write then counts as aged: it holds its ECC line
  // within H, its RMW fill, a read that finds its check bytes cached, ends within Q, and the write issues
  // within Q_w. The retry goes ahead of every new port write, at most nine held writes are retried, and
  // at least 32 - 2 - 9 = 21 write entries are freed within Q_w, so the retry is inserted within Q_w.
  task automatic bound_held_write(input int beats, output longint bound);
    longint age;
    longint queued;
    longint scheduled;
    longint fill;
    longint write_back;
    longint write_queued;
    longint write_bound;
    longint hold;
    bound_write_aging(beats, write_bound);
    bound_write_queue(write_queued);
    bound_aging(age, queued, scheduled);
    bound_fill(queued, fill, write_back);
    hold = bound_lookup(queued, fill, write_back) + queued + write_queued;
    bound = write_bound + hold + write_queued;
    $display("held write bound terms: write bound %0d, hold wait %0d, retry %0d, AW to B %0d", write_bound, hold,
             write_queued, bound);
  endtask

  // Stream full-line writes over the first lines of a region in order, or over random lines with 0
  task automatic bound_writer(input int p, input int count, input longint base, input int lines);
    for (int k = 0; k < count && !bound_stop; k++) begin
      longint line = (lines > 0) ? longint'(k % lines) : longint'($urandom_range(32'hffff));
      post_write(p, base + (line << 6), 3, 4, ARD_AXI_INCR, k % 4);
    end
  endtask

  // Stream 64 B reads of a port's own lines, one ID, so its bursts return in AR order
  task automatic bound_reader(input int p, input longint base, input int lines);
    while (!bound_stop) post_read(p, base + (longint'($urandom_range(lines - 1)) << 6), 3, 4, ARD_AXI_INCR, 0);
  endtask

  // Reads of best-effort and low-latency ports while other ports keep the write queue above WR_LO
  task automatic test_age_wr_load(input bit ecc);
    int classes[NPORT];
    int first_writer = ecc ? 5 : 4;
    int writes = ecc ? 1200 : 700;
    longint age;
    longint queued;
    longint scheduled;
    longint fill = 0;
    longint write_back;
    if (ecc) ecc_bring_up();
    else bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = (p < 2) ? ARD_CLASS_LL : ARD_CLASS_BE;
    bound_classes(classes);
    apb_write(ARD_REG_AGE, 32'd200);
    bound_aging(age, queued, scheduled);

    // With ECC on the case touches at most 11 ECC lines (two per writer, one per reader), so no lookup
    // is refused and no lookup waits. A read then waits for its own fill and its scheduling (F and S).
    if (ecc) bound_fill(queued, fill, write_back);
    for (int p = 0; p < first_writer; p++) bound_limit[p] = scheduled + fill;
    $display("read bound to the last beat: %0d cycles", scheduled + fill);

    // Readers keep one read in flight, writers up to eight writes
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, (p < first_writer) ? 1 : 8);
    bound_stop = 0;
    bound_start();
    $display("cycle %0d: ports %0d to 7 write %0d lines each, ports 0 to %0d read", cycle, first_writer, writes,
             first_writer - 1);
    fork
      begin
        for (int p = first_writer; p < NPORT; p++) begin
          automatic int pp = p;
          fork
            bound_writer(pp, writes, BOUND_WRITES + pp * 64'h40_0000, ecc ? 16 : 0);
          join_none
        end
        wait fork;
        for (int p = first_writer; p < NPORT; p++) wait (cmdq[p].size() == 0 && outstanding[p] == 0);
        $display("cycle %0d: writers done", cycle);
        bound_stop = 1;
      end
      begin
        for (int p = 0; p < first_writer; p++) begin
          automatic int pp = p;
          fork
            bound_reader(pp, BOUND_READS + pp * 64'h10_0000, 8);
          join_none
        end
        wait (bound_stop);
      end
    join
    wait_idle(100000, "reads under write load");
    bound_finish("reads under write load");
    if (ecc) ecc_flush("reads under write load");
  endtask

  // Count the WR and MWR commands that the device has seen
  function automatic int bound_writes_issued();
    return u_dram.n_cmd[ARD_CMD_WR] + u_dram.n_cmd[ARD_CMD_MWR];
  endfunction

  // Note the cycle of every WR and MWR while the bound checks run
  always @(posedge clk)
    if (rst_n && bound_on)
      for (int s = 0; s < 2; s++)
        if (phy_cmd_valid[s] && (phy_cmd_code[s*4+:4] == ARD_CMD_WR || phy_cmd_code[s*4+:4] == ARD_CMD_MWR))
          bound_wr_t.push_back(cycle);

  // A sub-word write and a read of its line behind eight full-line writes that hold the cap of eight
  // With ECC on, eight granted writes below WR_HI wait for write mode while six ports keep the read
  // queue full of row hits. A sub-word write of a line in another ECC line then needs a ninth grant
  // before its RMW fill, and the read of that line waits for the write. The sub-word line lies in a bank
  // of its own. The case touches eight ECC lines, so no lookup is refused, and the B of the sub-word
  // write and the read of its line are each held to S + F, the aging bound and one ECC fill. The read
  // streams stop once the checked read has completed, or once its wait has passed that bound.
  localparam int CAP_PORT = 4;
  localparam int SUB_PORT = 5;
  localparam int SUB_READ_ID = 2;

  // Cycle of the last AW handshake of the sub-word port
  longint sub_aw_t;
  always @(posedge clk) if (rst_n && s_awvalid[SUB_PORT] && s_awready[SUB_PORT]) sub_aw_t = cycle;

  // Stream 256 B reads of the two halves of a port's 512 B, one ID
  task automatic cap_reader(input int p, input longint base);
    while (!bound_stop) post_read(p, base + (longint'($urandom_range(1)) << 8), 15, 4, ARD_AXI_INCR, 0);
  endtask

  task automatic test_ecc_cap_subword();
    int classes[NPORT];
    longint cap_lines = BOUND_READS + 64'h10_0000;
    longint line = BOUND_READS + 64'h20_0240;
    int issued_before;
    int issued;
    longint scheduled;
    longint fill;
    longint sub_bound;
    longint t_read;
    longint t_ar;
    int n;
    longint age;
    longint queued;
    longint write_back;
    ecc_bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = ARD_CLASS_BE;
    bound_classes(classes);
    wait_start();

    // Bound the B of the sub-word write from its AW and the read behind it from its AR to its last beat
    // by S + F, because the specification states no term of its own for either. The insert waits for a
    // read entry, which a queued read frees within its S + F. The writes that hold the cap are older
    // aged entries, which S counts, and the RMW fill of the write needs one ECC fill.
    bound_aging(age, queued, scheduled);
    bound_fill(queued, fill, write_back);
    sub_bound = scheduled + fill;
    bound_limit[SUB_PORT] = sub_bound;
    $display("sub-word write B and read bound: S + F = %0d cycles", sub_bound);
    set_all_knobs(0, 0, 0, 100, 100, 8);
    set_knobs(SUB_PORT, 0, 0, 0, 100, 100, 1);
    bound_stop = 0;
    bound_start();

    // Start the read streams, one ECC line per port, all in one row of banks 0 to 7. Their 256 B
    // bursts keep ready row hits in the read queue, so that only the aged turn gives the writes write mode.
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      if (pp == CAP_PORT || pp == SUB_PORT) continue;
      fork
        cap_reader(pp, BOUND_READS + pp * 1024);
      join_none
    end
    repeat (1000) @(posedge clk);

    // Eight full-line writes of one ECC line in another row of the same banks, inserted once their B
    // responses arrive
    issued_before = bound_writes_issued();
    $display("cycle %0d: port %0d writes eight full lines from 0x%0h", cycle, CAP_PORT, cap_lines);
    for (int i = 0; i < 8; i++) post_write(CAP_PORT, cap_lines + i * 64, 3, 4, ARD_AXI_INCR, i % 4);
    n = 0;
    while ((cmdq[CAP_PORT].size() != 0 || outstanding[CAP_PORT] != 0) && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check(n < 2000, "the eight full-line writes are inserted");
    repeat (16) @(posedge clk);
    issued = bound_writes_issued() - issued_before;
    $display("cycle %0d: %0d of the eight writes issued so far", cycle, issued);
    check(issued == 0, $sformatf("the eight full-line writes still wait when the sub-word write comes (%0d issued)",
                                 issued));

    // Sub-word write of another line, held to its bound from AW to B
    $display("cycle %0d: port %0d writes 4 bytes of line 0x%0h, then reads the line", cycle, SUB_PORT, line);
    wr_wait_max[SUB_PORT] = 0;
    wr_wait_count[SUB_PORT] = 0;
    wr_wait_bound[SUB_PORT] = int'(sub_bound);
    sub_aw_t = -1;
    post_write(SUB_PORT, line + 4, 0, 2, ARD_AXI_INCR, 1);
    while (wr_wait_count[SUB_PORT] == 0 && (sub_aw_t < 0 || cycle - sub_aw_t <= sub_bound)) @(posedge clk);
    wr_wait_bound[SUB_PORT] = 0;
    check(wr_wait_count[SUB_PORT] == 1,
          $sformatf("the sub-word write gets its B within %0d cycles of its AW", sub_bound));
    while (cmdq[SUB_PORT].size() != 0 || outstanding[SUB_PORT] != 0) @(posedge clk);
    $display("cycle %0d: sub-word write answered %0d cycles after its AW", cycle, wr_wait_max[SUB_PORT]);
    figure("subword_write_b_wait", wr_wait_max[SUB_PORT], "cycles", "<=", sub_bound);

    // Read of the line after the B, failed as soon as its wait passes the bound
    t_read = cycle;
    post_read(SUB_PORT, line, 3, 4, ARD_AXI_INCR, SUB_READ_ID);
    while (bound_flight[SUB_PORT][SUB_READ_ID].size() == 0 && cycle - t_read < sub_bound) @(posedge clk);
    t_ar = t_read;
    if (bound_flight[SUB_PORT][SUB_READ_ID].size() > 0) t_ar = bound_flight[SUB_PORT][SUB_READ_ID][0];
    while ((cmdq[SUB_PORT].size() != 0 || outstanding[SUB_PORT] != 0) && cycle - t_ar <= sub_bound)
      @(posedge clk);
    check(cmdq[SUB_PORT].size() == 0 && outstanding[SUB_PORT] == 0,
          $sformatf("read of line 0x%0h completes within %0d cycles of its AR (still waits at cycle %0d)", line,
                    sub_bound, cycle));
    $display("cycle %0d: read of line 0x%0h %s %0d cycles after its AR", cycle, line,
             (outstanding[SUB_PORT] == 0) ? "completed" : "still waits", cycle - t_ar);
    bound_stop = 1;
    wait fork;
    wait_idle(100000, "cap traffic");
    check(bound_writes_issued() - issued_before >= 9, "the eight writes and the sub-word write issued");
    foreach (bound_wr_t[i]) if (i < 12) $display("write command %0d at cycle %0d", i, bound_wr_t[i]);
    bound_finish("sub-word write behind the cap");
    wait_finish();
    ecc_flush("sub-word write behind the cap");
    audit_check_bytes(cap_lines, cap_lines + 512, "cap lines");
    audit_check_bytes(line & ~longint'(511), (line & ~longint'(511)) + 512, "sub-word line");
  endtask

  // B responses of the writes of one line, per port, in the order they arrive
  longint hold_line;
  bit hold_on;
  longint hold_b_t[NPORT][$];
  longint hold_aw_t[NPORT][$];

  always @(posedge clk) begin
    if (rst_n && hold_on)
      for (int p = 0; p < NPORT; p++) begin
        if (s_awvalid[p] && s_awready[p] && (longint'(s_awaddr[p*33+:33]) >> 6) == (hold_line >> 6))
          hold_aw_t[p].push_back(cycle);
        if (s_bvalid[p] && s_bready[p]) hold_b_t[p].push_back(cycle);
      end
  end

  // A held write of one line while a low-latency port keeps writing that line
  // Port 1 (low-latency) writes a sub-word of line L, and port 2 (best-effort) then writes L, so that
  // port 2's write is held behind port 1's unissued write. Once it has waited HOLD_SETTLE cycles without a
  // B, port 1 streams writes of L. Every one of them reaches the insert after port 2's write was held,
  // so none may be inserted (B) ahead of it. Ports 3 to 7 read other lines meanwhile.
  localparam int HOLD_ROUNDS = 4;
  localparam int HOLD_SETTLE = 100;
  localparam int HOLD_STREAM = 48;
  localparam int HOLD_PORT = 2;
  localparam int OVER_PORT = 1;

  task automatic test_hold_overtake(input bit ecc);
    int classes[NPORT];
    int overtakes = 0;
    int worst = 0;
    int held_rounds = 0;
    if (ecc) ecc_bring_up();
    else bring_up();
    for (int p = 0; p < NPORT; p++) classes[p] = (p == OVER_PORT) ? ARD_CLASS_LL : ARD_CLASS_BE;
    bound_classes(classes);
    for (int p = 3; p < NPORT; p++) bound_limit[p] = 0;
    set_all_knobs(0, 0, 0, 100, 100, 2);
    set_knobs(HOLD_PORT, 0, 0, 0, 100, 100, 1);
    set_knobs(OVER_PORT, 0, 0, 0, 100, 100, 2);
    bound_stop = 0;
    for (int p = 3; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        bound_reader(pp, BOUND_READS + pp * 1024, 8);
      join_none
    end
    repeat (500) @(posedge clk);

    for (int round = 0; round < HOLD_ROUNDS; round++) begin
      longint t_held;
      longint t_b;
      int n;
      int ahead = 0;
      int behind = 0;
      hold_line = BOUND_LINES + round * 64'h8_0040;
      for (int p = 0; p < NPORT; p++) begin
        hold_b_t[p].delete();
        hold_aw_t[p].delete();
      end
      hold_on = 1;

      // Write a sub-word of L from port 1, then L from port 2 once port 1's write is answered
      $display("cycle %0d: round %0d, line 0x%0h", cycle, round, hold_line);
      post_write(OVER_PORT, hold_line + 8, 0, 2, ARD_AXI_INCR, 0);
      while (cmdq[OVER_PORT].size() != 0 || outstanding[OVER_PORT] != 0) @(posedge clk);
      if (round % 2 == 0) post_write(HOLD_PORT, hold_line, 3, 4, ARD_AXI_INCR, 0);
      else post_write(HOLD_PORT, hold_line + 16, 0, 3, ARD_AXI_INCR, 0);
      repeat (HOLD_SETTLE) @(posedge clk);
      t_held = cycle;
      if (outstanding[HOLD_PORT] == 0) begin
        $display("cycle %0d: port %0d's write was not held, round %0d measures no hold", cycle, HOLD_PORT, round);
        hold_on = 0;
        continue;
      end

      held_rounds++;

      // Stream full-line and sub-word writes of L from port 1 while port 2's write is held
      $display("cycle %0d: port %0d's write of line 0x%0h is held, port %0d streams %0d writes of the line",
               cycle, HOLD_PORT, hold_line, OVER_PORT, HOLD_STREAM);
      for (int k = 0; k < HOLD_STREAM; k++) begin
        if (k % 3 == 2) post_write(OVER_PORT, hold_line + 4 * (k % 16), 0, 2, ARD_AXI_INCR, k % 2);
        else post_write(OVER_PORT, hold_line, 3, 4, ARD_AXI_INCR, k % 2);
      end
      n = 0;
      while ((cmdq[OVER_PORT].size() != 0 || outstanding[OVER_PORT] != 0 || outstanding[HOLD_PORT] != 0) &&
             n < 100000) begin
        @(posedge clk);
        n++;
      end
      check(n < 100000, $sformatf("round %0d: the writes of line 0x%0h complete", round, hold_line));
      hold_on = 0;

      // Count port 1's later writes of L answered ahead of port 2's write
      t_b = (hold_b_t[HOLD_PORT].size() > 0) ? hold_b_t[HOLD_PORT][0] : cycle;
      for (int i = 1; i < hold_b_t[OVER_PORT].size(); i++) begin
        if (hold_b_t[OVER_PORT][i] < t_b) begin
          ahead++;
          $display("round %0d: port %0d write %0d of the line answered at cycle %0d, ahead of port %0d's", round,
                   OVER_PORT, i, hold_b_t[OVER_PORT][i], HOLD_PORT);
        end else behind++;
      end
      overtakes += ahead;
      if (t_b - (hold_aw_t[HOLD_PORT].size() > 0 ? hold_aw_t[HOLD_PORT][0] : t_held) > worst)
        worst = int'(t_b - (hold_aw_t[HOLD_PORT].size() > 0 ? hold_aw_t[HOLD_PORT][0] : t_held));
      $display("cycle %0d: round %0d, port %0d's write answered at cycle %0d, %0d cycles after it was seen held; %0d later writes of port %0d answered ahead of it, %0d behind",
               cycle, round, HOLD_PORT, t_b, t_b - t_held, ahead, OVER_PORT, behind);
      check(ahead == 0, $sformatf("round %0d: %0d writes of line 0x%0h that reached the insert after port %0d's held write were inserted ahead of it",
                                  round, ahead, hold_line, HOLD_PORT));
      repeat (200) @(posedge clk);
    end

    bound_stop = 1;
    wait fork;
    wait_idle(100000, "held write traffic");
    $display("held write: worst wait %0d cycles from AW to B, %0d later same-line writes inserted ahead", worst,
             overtakes);
    check(held_rounds > 0, $sformatf("port %0d's write was held in %0d of %0d rounds", HOLD_PORT, held_rounds,
                                     HOLD_ROUNDS));
    report_figure("held_write_worst_wait", worst, "cycles");
    figure("held_write_overtakes", overtakes, "writes", "<=", 0);
    if (ecc) ecc_flush("held write traffic");
  endtask

  // A change of CFG.ECC_EN written during a quiesce drain, with accesses queued
  // Every port queues writes (some of them sub-word) and reads of rows of two banks, so that the drain
  // takes thousands of cycles. The write that changes ECC_EN is refused with PSLVERR and changes
  // nothing, and every queued access completes with its data. Once initialization has run, setting
  // ECC_EN is refused in every state, and clearing it is taken only in a quiesce with nothing queued and
  // no dirty ECC line, after which the case reads its lines back with ECC off.
  localparam int DRAIN_PER_PORT = 8;

  task automatic drain_status(output logic [31:0] status);
    apb_read(ARD_REG_STATUS, status);
    $display("cycle %0d: STATUS 0x%08h (running %0d, quiesced %0d, read queue empty %0d, write queue empty %0d)",
             cycle, status, status[ARD_STATUS_RUNNING], status[ARD_STATUS_QUIESCED],
             status[ARD_STATUS_RQ_EMPTY], status[ARD_STATUS_WQ_EMPTY]);
  endtask

  task automatic drain_quiesce(input string what);
    logic [31:0] status;
    int polls = 0;
    do begin
      repeat (10) @(posedge clk);
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!(status[ARD_STATUS_QUIESCED] && status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY]) &&
               polls < 2000);
    check(status[ARD_STATUS_QUIESCED] && status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY],
          $sformatf("%s: quiesced with both queues empty, STATUS 0x%08h", what, status));
    $display("cycle %0d: %s: quiesced, STATUS 0x%08h", cycle, what, status);
  endtask

  // Write CFG in a quiesce with nothing queued, retrying on PSLVERR, which a refresh command in the
  // idle history can give
  task automatic drain_cfg_retry(input logic [31:0] value, output bit taken);
    logic [31:0] unused;
    bit err = 1;
    for (int attempt = 0; attempt < 4 && err; attempt++) begin
      u_apb.transfer(1, ARD_REG_CFG, value, unused, err);
      $display("cycle %0d: CFG written as 0x%08h in an idle quiesce, attempt %0d, PSLVERR %0d", cycle, value,
               attempt, err);
      if (err) repeat (40) @(posedge clk);
    end
    taken = !err;
  endtask

  task automatic test_ecc_en_drain(input bit from_ecc);
    logic [31:0] status;
    logic [31:0] config_before;
    logic [31:0] config_after;
    logic [31:0] config_new;
    longint base = BOUND_LINES;
    bit taken;
    if (from_ecc) ecc_bring_up();
    else bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 2 * DRAIN_PER_PORT);
    apb_read(ARD_REG_CFG, config_before);
    config_new = config_before ^ (32'd1 << ARD_CFG_ECC_EN);

    // Queue row-missing writes and reads of two banks from every port
    $display("cycle %0d: every port queues %0d writes and %0d reads of rows in two banks", cycle, DRAIN_PER_PORT,
             DRAIN_PER_PORT);
    for (int p = 0; p < NPORT; p++)
      for (int k = 0; k < DRAIN_PER_PORT; k++) begin
        longint line = base + (longint'(p * DRAIN_PER_PORT + k) << 15) + ((k % 2) << 6);
        if (k % 3 == 1) post_write(p, line + 8 * (k % 8), 0, 2, ARD_AXI_INCR, k % 4);
        else post_write(p, line, 3, 4, ARD_AXI_INCR, k % 4);
        post_read(p, line + 64'h40_0000, 3, 4, ARD_AXI_INCR, k % 4);
      end
    repeat (40) @(posedge clk);

    // Quiesce, then write ECC_EN while the queues drain
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    drain_status(status);
    check(!status[ARD_STATUS_RUNNING] && !status[ARD_STATUS_QUIESCED], "the quiesce drain has begun");
    check(!status[ARD_STATUS_RQ_EMPTY] || !status[ARD_STATUS_WQ_EMPTY], "accesses are queued in the drain");
    $display("cycle %0d: CFG 0x%08h written as 0x%08h during the drain", cycle, config_before, config_new);
    apb_write(ARD_REG_CFG, config_new, 1);
    apb_read(ARD_REG_CFG, config_after);
    check(config_after == config_before, $sformatf("CFG 0x%08h after the refused write, expected 0x%08h",
                                                   config_after, config_before));
    drain_status(status);
    check(!status[ARD_STATUS_RQ_EMPTY] || !status[ARD_STATUS_WQ_EMPTY], "the write came while accesses were queued");

    // Stop here if the write was taken, because the queued accesses then run under a setting that the
    // specification gives no outcome for
    if (config_after != config_before) begin
      $display("cycle %0d: the write was taken, so the case ends before the drain", cycle);
      return;
    end

    // A write of the present value changes nothing and is taken in the drain
    apb_write(ARD_REG_CFG, config_before, 0);

    // Let the drain end, then release the quiesce and check every access
    drain_quiesce("drain after the refused write");
    apb_read(ARD_REG_CFG, config_after);
    check(config_after == config_before, $sformatf("CFG 0x%08h after the drain, expected 0x%08h", config_after,
                                                   config_before));
    apb_write(ARD_REG_CTRL, 32'd0);
    wait_idle(30000, "accesses queued across the refused write");
    if (from_ecc) ecc_flush("accesses queued across the refused write");

    // Quiesce with nothing queued and wait past the idle history
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    drain_quiesce("idle quiesce");
    repeat (20) @(posedge clk);
    if (!from_ecc) begin
      // Setting ECC_EN after initialization is refused even when idle
      $display("cycle %0d: CFG written as 0x%08h in an idle quiesce", cycle, config_new);
      apb_write(ARD_REG_CFG, config_new, 1);
      apb_read(ARD_REG_CFG, config_after);
      check(config_after == config_before, $sformatf("CFG 0x%08h after setting ECC_EN in an idle quiesce, expected 0x%08h",
                                                     config_after, config_before));
    end else begin
      // Clearing ECC_EN with the cache flushed and nothing queued is taken, and setting it again is refused
      drain_cfg_retry(config_new, taken);
      check(taken, "clearing ECC_EN in an idle quiesce with the cache flushed is taken");
      apb_read(ARD_REG_CFG, config_after);
      check(config_after == config_new, $sformatf("CFG 0x%08h after clearing ECC_EN, expected 0x%08h", config_after,
                                                  config_new));
      if (config_after == config_new) begin
        cfg_ecc = 0;
        ard_tb_ref_model::ecc_on = 0;
      end
      repeat (20) @(posedge clk);
      apb_write(ARD_REG_CFG, config_before, 1);
      apb_read(ARD_REG_CFG, config_after);
      check(config_after == config_new, $sformatf("CFG 0x%08h after setting ECC_EN again, expected 0x%08h", config_after,
                                                  config_new));
    end

    // Release the quiesce and read the lines back
    apb_write(ARD_REG_CTRL, 32'd0);
    repeat (10) @(posedge clk);
    apb_read(ARD_REG_STATUS, status);
    check(status[ARD_STATUS_RUNNING], $sformatf("running after the quiesce, STATUS 0x%08h", status));
    for (int p = 0; p < NPORT; p++)
      for (int k = 0; k < DRAIN_PER_PORT; k++)
        post_read(p, base + (longint'(p * DRAIN_PER_PORT + k) << 15) + ((k % 2) << 6), 3, 4, ARD_AXI_INCR, k % 4);
    wait_idle(30000, "reads after the quiesce");
  endtask

  // Dispatch
  task automatic run_bound_test(input string name, output bit known);
    known = 1;
    case (name)
      "age_wr_load": test_age_wr_load(0);
      "age_wr_load_ecc": test_age_wr_load(1);
      "ecc_cap_subword": test_ecc_cap_subword();
      "ecc_hold_overtake": test_hold_overtake(1);
      "ecc_en_drain_on": test_ecc_en_drain(0);
      "ecc_en_drain_off": test_ecc_en_drain(1);
      default: known = 0;
    endcase
  endtask
