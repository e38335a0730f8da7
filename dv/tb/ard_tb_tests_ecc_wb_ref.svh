// Real-time ECC write-backs behind refresh under mixed-class random traffic

  localparam int WBR_OPEN = 6;
  localparam int WBR_HOT_LINES = 4;
  localparam int WBR_HOT_PCT = 5;
  localparam longint WBR_SPAN = 64'h4000_0000;

  bit wbr_on;
  bit wbr_stop;
  longint wbr_hot[WBR_HOT_LINES];
  longint wbr_span;
  bit wbr_written[longint];
  int wbr_posted;

  // Command silence with a queued write that could issue, seen at the slot interface. A write is known
  // to be queued from its first BVALID cycle, because the B response follows its insert, until the first
  // WR or MWR to its unit after its AW handshake, which may belong to that write or an older one.
  typedef struct {
    longint t_aw;
    longint addr;
    int len;
    int size;
    int burst;
  } wbr_aw_t;

  wbr_aw_t wbr_aw_q[NPORT][$];
  bit wbr_b_seen[NPORT];
  longint wbr_last_wr[int];
  longint wbr_pending[int];
  longint wbr_t_refab[2];
  longint wbr_t_refpb[2][16];
  int wbr_ecc_key;
  int wbr_ecc_fills;
  int wbr_ecc_write_backs;
  longint wbr_run;
  longint wbr_run_start;
  longint wbr_silence_worst;
  longint wbr_silence_worst_at;
  longint wbr_silence_limit;
  int wbr_silence_over;

  // Unit key of each access of a burst, as the device model keys its data
  function automatic void wbr_burst_keys(input wbr_aw_t w, ref int keys[$]);
    longint access = cfg_bl32 ? 64 : 32;
    keys.delete();
    for (int n = 0; n <= w.len; n++) begin
      longint a = beat_addr(w.addr, w.size, w.len, w.burst, n) & ~(access - 1);
      int offset;
      int k = dev_key(a, offset);
      bit seen = 0;
      foreach (keys[i]) if (keys[i] == k) seen = 1;
      if (!seen) keys.push_back(k);
    end
  endfunction

  // A rank or bank pair is refreshing for RFCAB after its REFAB and RFCPB after its REFPB
  function automatic bit wbr_refreshing(input int k);
    int r = (k >> 28) & 1;
    int b = (k >> 24) & 15;
    if (cycle < wbr_t_refab[r] + tset[0][ARD_T_RFCAB]) return 1;
    if (cycle < wbr_t_refpb[r][b] + tset[0][ARD_T_RFCPB]) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !wbr_on) begin
      for (int p = 0; p < NPORT; p++) begin
        wbr_aw_q[p].delete();
        wbr_b_seen[p] = 0;
      end
      wbr_pending.delete();
      wbr_run = 0;
      for (int r = 0; r < 2; r++) begin
        wbr_t_refab[r] = -1000000;
        for (int b = 0; b < 16; b++) wbr_t_refpb[r][b] = -1000000;
      end
    end else begin
      bit command;
      bit could_issue;
      command = 0;
      could_issue = 0;

      // Decode the commands of both slots
      for (int s = 0; s < 2; s++)
        if (phy_cmd_valid[s]) begin
          automatic int code = phy_cmd_code[s*4+:4];
          automatic int r = phy_cmd_rank[s];
          automatic int ba = phy_cmd_ba[s*4+:4];
          automatic int bg = phy_cmd_bg[s*2+:2];
          automatic int b = (cfg_org == ARD_ORG_BG) ? ((ba & 3) << 2) | (bg & 3) :
              (cfg_org == ARD_ORG_16B) ? (ba & 15) : (ba & 7);
          automatic int k = u_dram.data_key(r, b, int'(phy_cmd_row[s*18+:18]), int'(phy_cmd_col[s*6+:6]));
          command = 1;

          // Count column commands from the row of the ECC region's start on, which only the ECC region uses
          if ((k >> 28) == (wbr_ecc_key >> 28) &&
              ((k >> 6) & 18'h3ffff) >= ((wbr_ecc_key >> 6) & 18'h3ffff)) begin
            if (code == ARD_CMD_RD) wbr_ecc_fills++;
            if (code == ARD_CMD_WR || code == ARD_CMD_MWR) wbr_ecc_write_backs++;
          end
          if (code == ARD_CMD_WR || code == ARD_CMD_MWR) begin
            wbr_last_wr[k] = cycle;
            if (wbr_pending.exists(k)) wbr_pending.delete(k);
          end
          if (code == ARD_CMD_REFAB) wbr_t_refab[r] = cycle;
          if (code == ARD_CMD_REFPB) begin
            wbr_t_refpb[r][b] = cycle;
            if (cfg_org != ARD_ORG_8B) wbr_t_refpb[r][(b + 8) % 16] = cycle;
          end
        end

      // Follow the writes of every port from AW to B, which come in AW order
      for (int p = 0; p < NPORT; p++) begin
        if (s_awvalid[p] && s_awready[p]) begin
          wbr_aw_t w;
          w.t_aw = cycle;
          w.addr = longint'(s_awaddr[p*33+:33]);
          w.len = int'(s_awlen[p*8+:8]);
          w.size = int'(s_awsize[p*3+:3]);
          w.burst = int'(s_awburst[p*2+:2]);
          wbr_aw_q[p].push_back(w);
        end
        if (s_bvalid[p] && !wbr_b_seen[p] && wbr_aw_q[p].size() > 0) begin
          int keys[$];
          wbr_b_seen[p] = 1;
          wbr_burst_keys(wbr_aw_q[p][0], keys);
          foreach (keys[i])
            if (!wbr_last_wr.exists(keys[i]) || wbr_last_wr[keys[i]] < wbr_aw_q[p][0].t_aw)
              if (!wbr_pending.exists(keys[i]) || wbr_pending[keys[i]] < wbr_aw_q[p][0].t_aw)
                wbr_pending[keys[i]] = wbr_aw_q[p][0].t_aw;
        end
        if (s_bvalid[p] && s_bready[p]) begin
          wbr_b_seen[p] = 0;
          if (wbr_aw_q[p].size() > 0) void'(wbr_aw_q[p].pop_front());
        end
      end

      // Measure the stretch with no command while a queued write's rank or bank is not refreshing
      foreach (wbr_pending[k]) if (!wbr_refreshing(k)) could_issue = 1;
      if (!command && could_issue) begin
        if (wbr_run == 0) wbr_run_start = cycle;
        wbr_run++;
        if (wbr_run > wbr_silence_worst) begin
          wbr_silence_worst = wbr_run;
          wbr_silence_worst_at = wbr_run_start;
        end
        if (wbr_run == wbr_silence_limit + 1) begin
          wbr_silence_over++;
          fail($sformatf("no command on either rank for %0d cycles from cycle %0d with %0d queued writes, some on a rank or bank that is not refreshing",
                         wbr_run, wbr_run_start, wbr_pending.size()));
        end
      end else begin
        wbr_run = 0;
      end
    end
  end

  // Longest silence the specification allows with such a write queued: a refresh of another rank or bank
  // that the write, an older read of its line or the write-back that frees its ECC line waits for, then
  // the longest distance of the timing rules outside refresh and power states, a rotation of the lookups
  // over every read and write entry, and the pick
  function automatic longint wbr_limit();
    int b = cfg_bl32 ? 4 : 2;
    longint refresh = cfg_ref_pb ? tset[0][ARD_T_RFCPB] : tset[0][ARD_T_RFCAB];
    longint distance = max_int(tset[0][ARD_T_RAS], max_int(tset[0][ARD_T_WDLAT] + b + tset[0][ARD_T_WR],
                                                           b + tset[0][ARD_T_RTP])) + tset[0][ARD_T_RPPB];
    distance = max_int(distance, tset[0][ARD_T_RC]);
    distance = max_int(distance, tset[0][ARD_T_WDLAT] + b + tset[0][ARD_T_WTRL]);
    distance = max_int(distance, b + max_int(tset[0][ARD_T_RKRD], tset[0][ARD_T_RKWR]));
    distance = max_int(distance, tset[0][ARD_T_RPAB] + tset[0][ARD_T_RCD]);
    return refresh + distance + 2 * (64 + 32) + 4;
  endfunction

  // Build a burst of 1 to 16 beats, narrow, unaligned or WRAP, a few of them on the hot lines
  function automatic cmd_t wbr_cmd(input bit wr);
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
      c.len = (2 << $urandom_range(3)) - 1;
    end else begin
      c.burst = ARD_AXI_INCR;
      c.len = $urandom_range(15);
    end

    // Pick the strobes of a write: a third random, then whole words, single bytes or all lanes
    if (wr && strobes < 35) begin
      c.strb_pct = $urandom_range(20, 95);
    end else if (wr && strobes < 50) begin
      c.strb_pct = STRB_WORDS;
      if (c.size < 3) c.size = 3 + $urandom_range(1);
    end else if (wr && strobes < 60) begin
      c.strb_pct = STRB_BYTE;
    end

    if ($urandom_range(99) < WBR_HOT_PCT) line = wbr_hot[$urandom_range(WBR_HOT_LINES - 1)];
    else line = longint'({$urandom(), $urandom()} % (wbr_span / 64)) << 6;
    c.addr = line + $urandom_range(63);
    if (c.burst == ARD_AXI_WRAP || c.strb_pct == STRB_WORDS) c.addr = c.addr & ~((longint'(1) << c.size) - 1);

    // Keep INCR bursts inside their 4 KB page
    if (c.burst == ARD_AXI_INCR) begin
      longint last = (c.addr & ~((longint'(1) << c.size) - 1)) + (longint'(c.len + 1) << c.size) - 1;
      if ((last >> 12) != (c.addr >> 12)) c.addr = ((c.addr >> 12) << 12) + 4096 - (longint'(c.len + 1) << c.size);
    end

    // Note the lines a write touches for the audit
    if (wr)
      for (int n = 0; n <= c.len; n++) wbr_written[beat_addr(c.addr, c.size, c.len, c.burst, n) & ~longint'(63)] = 1;
    return c;
  endfunction

  // Keep up to six bursts waiting or outstanding on one port, reads and writes alike
  task automatic wbr_port(input int p);
    /*verilator no_inline_task*/
    while (!wbr_stop) begin
      if (cmdq[p].size() + outstanding[p] < WBR_OPEN) begin
        post(p, wbr_cmd($urandom_range(1)));
        wbr_posted++;
      end else @(posedge clk);
    end
  endtask

  // Change RREADY and BREADY of every port in phases: ready, slow or held
  task automatic wbr_phases();
    /*verilator no_inline_task*/
    while (!wbr_stop) begin
      for (int p = 0; p < NPORT; p++) begin
        r_ready_pct[p] = hot_ready_pct();
        b_ready_pct[p] = hot_ready_pct();
      end
      for (int n = $urandom_range(50, 400); n > 0 && !wbr_stop; n--) @(posedge clk);
    end
    for (int p = 0; p < NPORT; p++) begin
      r_ready_pct[p] = 100;
      b_ready_pct[p] = 100;
    end
  endtask

  task automatic test_ecc_rt_wb_refresh();
    /*verilator no_inline_task*/
    longint run_cycles;
    int rfcab;
    logic [31:0] value;
    int words = 0;
    int bad = 0;
    if (!$value$plusargs("wbr_cycles=%d", run_cycles)) run_cycles = 40000;

    // Eight banks, continuous map, BL16, REF.LIMIT 0, two ranks with all-bank refresh or one with per-bank
    cfg_org = ARD_ORG_8B;
    cfg_map = ARD_MAP_CONT;
    cfg_bl32 = 0;
    cfg_ref_pb = $test$plusargs("wbr_per_bank");
    cfg_two_ranks = !cfg_ref_pb;
    cfg_ref_limit = 0;
    cfg_page = ARD_PAGE_OPEN;
    if ($value$plusargs("wbr_rfcab=%d", rfcab)) tset[0][ARD_T_RFCAB] = rfcab;
    ecc_bring_up();
    apb_write(ARD_REG_AGE, 32'd765);
    apb_write(ARD_REG_ECC_CTRL, 32'd6 << ARD_ECC_CTRL_DRAIN_AFTER_LSB);
    for (int p = 0; p < NPORT; p++)
      set_port_qos(p, (p == 6) ? ARD_CLASS_RT : (p == 1 || p == 3 || p == 4) ? ARD_CLASS_LL : ARD_CLASS_BE, 0,
                   1274, 0, 0);
    begin
      int offset;
      wbr_ecc_key = dev_key(data_limit, offset);
    end
    wbr_ecc_fills = 0;
    wbr_ecc_write_backs = 0;
    wbr_span = (data_limit < WBR_SPAN) ? data_limit : WBR_SPAN;
    for (int i = 0; i < WBR_HOT_LINES; i++) begin
      wbr_hot[i] = longint'({$urandom(), $urandom()} % (wbr_span / 64)) << 6;
      $display("hot line %0d: 0x%0h", i, wbr_hot[i]);
    end
    wbr_silence_limit = wbr_limit();
    $display("cycle %0d: %s, RFCAB %0d, RFCPB %0d, AGE 765, DRAIN_AFTER 6, port 6 real-time at 1274, ports 1, 3 and 4 low-latency; silence limit %0d cycles",
             cycle, cfg_ref_pb ? "one rank, per-bank refresh" : "two ranks, all-bank refresh", tset[0][ARD_T_RFCAB],
             tset[0][ARD_T_RFCPB], wbr_silence_limit);

    // Run the bursts of every port with the ready phases
    set_all_knobs(0, 0, 0, 100, 100, WBR_OPEN);
    wbr_posted = 0;
    wbr_silence_worst = 0;
    wbr_silence_over = 0;
    wbr_stop = 0;
    wbr_on = 1;
    fork
      wbr_phases();
    join_none
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        wbr_port(pp);
      join_none
    end
    repeat (run_cycles) @(posedge clk);
    wbr_stop = 1;
    wait fork;
    wait_idle(200000, "mixed-class traffic");
    wbr_on = 0;
    $display("cycle %0d: %0d bursts, %0d REFAB and %0d REFPB, %0d ECC fills and %0d ECC write-backs at the device",
             cycle, wbr_posted, u_dram.n_cmd[ARD_CMD_REFAB], u_dram.n_cmd[ARD_CMD_REFPB], wbr_ecc_fills,
             wbr_ecc_write_backs);
    check(wbr_ecc_fills > 0 && wbr_ecc_write_backs > 0, "ECC fills and write-backs reached the device");
    $display("longest silence with a queued write that could issue: %0d cycles from cycle %0d, limit %0d",
             wbr_silence_worst, wbr_silence_worst_at, wbr_silence_limit);
    figure("command_silence_with_queued_write", wbr_silence_worst, "cycles", "<=", wbr_silence_limit);

    // Check the error counts, flush and compare the check bytes of every line the traffic wrote
    apb_read(ARD_REG_ERR_CE_COUNT, value);
    check(value == 0, $sformatf("%0d corrected errors with no bit flipped", value));
    apb_read(ARD_REG_ERR_UE_COUNT, value);
    check(value == 0, $sformatf("%0d uncorrectable errors with no bit flipped", value));
    ecc_flush("mixed-class traffic");
    foreach (wbr_written[line]) bad += rt_line_check_errors(line, words);
    $display("cycle %0d: %0d stored check bytes of %0d written lines compared with their data", cycle, words,
             wbr_written.size());
    check(words > 0 && bad == 0, $sformatf("%0d of %0d stored check bytes disagree with their data", bad, words));
  endtask

  // Dispatch
  task automatic run_ecc_wb_ref_test(input string name, output bit known);
    known = 1;
    case (name)
      "ecc_rt_wb_refresh": test_ecc_rt_wb_refresh();
      default: known = 0;
    endcase
  endtask
