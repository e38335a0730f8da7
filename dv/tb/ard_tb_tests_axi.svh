// AXI read port tests

  // Burst monitor on port 0: the split start is probed in the port, completion is seen on R
  bit slot_on;
  int slot_pending;
  int slot_wait;
  int slot_wait_max;
  int slot_passed;
  int slot_splits;
  logic [7:0] slot_id_q[$];
  bit slot_done_q[$];

  // Take port 0's split signals from the RTL; the netlist has none, so the test refuses to run on it
`ifndef ARD_GATE_NETLIST
  wire slot_push = u_dut.u_axi.g_port[0].u_rsplit.rs_info_push;
  wire slot_split_busy = u_dut.u_axi.g_port[0].u_rsplit.sp_active_q;
  wire slot_line_full = u_dut.u_axi.g_port[0].u_rsplit.rs_line_full;
  wire [7:0] slot_push_id = u_dut.u_axi.g_port[0].u_rsplit.rs_info_data[45:38];
`else
  wire slot_push = 1'b0;
  wire slot_split_busy = 1'b0;
  wire slot_line_full = 1'b0;
  wire [7:0] slot_push_id = 8'd0;
`endif

  function automatic int slot_unfinished();
    int n = 0;
    foreach (slot_done_q[i]) if (!slot_done_q[i]) n++;
    return n;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_pending = 0;
      slot_wait = 0;
      slot_id_q.delete();
      slot_done_q.delete();
    end else if (slot_on) begin
      // Count a cycle in which an AR waits for its split with fewer than four bursts unfinished
      if (slot_pending > 0 && slot_unfinished() < 4 && !slot_push &&
          (!slot_split_busy || slot_line_full))
        slot_wait++;
      else slot_wait = 0;
      if (slot_wait > slot_wait_max) slot_wait_max = slot_wait;

      // Record the split start, noting a finished burst behind an unfinished older one
      if (slot_push) begin
        bit behind;
        behind = 0;
        foreach (slot_done_q[i]) if (slot_done_q[i]) behind = 1;
        if (behind) slot_passed++;
        slot_splits++;
        slot_id_q.push_back(slot_push_id);
        slot_done_q.push_back(0);
        slot_pending--;
      end
      if (s_arvalid[0] && s_arready[0]) slot_pending++;

      // Finish the oldest unfinished burst of the ID, then drop the finished head
      if (s_rvalid[0] && s_rready[0] && s_rlast[0]) begin
        bit found;
        found = 0;
        foreach (slot_id_q[i]) begin
          if (!found && !slot_done_q[i] && slot_id_q[i] == s_rid[7:0]) begin
            slot_done_q[i] = 1;
            found = 1;
          end
        end
        if (!found) fail($sformatf("port 0 R burst of ID %0d without a split burst", s_rid[7:0]));
      end
      while (slot_done_q.size() > 0 && slot_done_q[0]) begin
        void'(slot_id_q.pop_front());
        void'(slot_done_q.pop_front());
      end
    end
  end

  // Younger reads of other IDs finish while an older read waits in a busy bank, and the next AR
  // must still reach the split as long as fewer than four bursts are unfinished
  task automatic test_slot_free();
    /*verilator no_inline_task*/
    int run_cycles;
`ifdef ARD_GATE_NETLIST
    fail("slot_free needs the RTL's internal signals");
    return;
`endif
    if (!$value$plusargs("slot_cycles=%d", run_cycles)) run_cycles = 15000;
    cfg_page = ARD_PAGE_OPEN;
    bring_up();
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | 8);
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_CFG, ARD_CLASS_RT);
    apb_write(ARD_REG_QOS_BASE + ARD_QOS_DEADLINE, 128);
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(0, 0, 0, 0, 100, 100, 6);

    // Saturate from the other ports, then read back to back with eight IDs on port 0
    traffic_stop = 0;
    for (int p = 1; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        saturating_traffic(pp);
      join_none
    end
    repeat (500) @(posedge clk);
    slot_on = 1;
    fork
      begin
        int k = 0;
        while (!traffic_stop) begin
          post_read(0, random_line(), 3, 4, ARD_AXI_INCR, k % 8);
          k++;
          if (k % 100 == 0) $display("cycle %0d: %0d reads posted on port 0", cycle, k);
          @(posedge clk);
        end
      end
    join_none
    repeat (run_cycles) @(posedge clk);
    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "saturating traffic");
    slot_on = 0;

    $display("port 0: %0d bursts split, %0d behind a finished younger burst, longest AR wait %0d cycles",
             slot_splits, slot_passed, slot_wait_max);
    check(slot_splits >= 100, $sformatf("%0d bursts split on port 0", slot_splits));
    figure("split_behind_finished", slot_passed, "bursts", ">=", 20);
    figure("ar_wait_max", slot_wait_max, "cycles", "<=", 3);
  endtask

  // Long INCR bursts, every WRAP length and the whole ID range on two ranks
  localparam longint LONG_REGION_BYTES = 64'h2000;

  bit long_on;
  bit long_r_busy[NPORT];
  logic [7:0] long_r_id[NPORT];
  logic [7:0] long_aw_id_q[NPORT][$];
  int long_ar_open[NPORT];
  int long_ar_peak[NPORT];
  int long_bursts_whole;
  int long_b_in_order;

  // Bursts seen at the AR and AW handshakes, by direction (0 read, 1 write)
  int long_seen_long[2];
  int long_seen_long_narrow[2];
  int long_seen_long_unaligned[2];
  int long_seen_full_page[2];
  int long_seen_wrap[2][4];
  int long_seen_wrap_bad[2];
  int long_seen_cross[2];
  int long_error_beats;
  int long_seen_id_band[2][3];
  int long_stream_rank_changes;

  function automatic void long_note(input int wr, input longint addr, input int len, input int size,
                                    input int burst, input int id);
    longint nbytes = longint'(1) << size;
    bit crosses_page = ((addr / nbytes * nbytes + nbytes * (len + 1) - 1) >> 12) != (addr >> 12);
    if (burst == ARD_AXI_INCR && crosses_page) long_seen_cross[wr]++;
    else if (burst == ARD_AXI_INCR && len >= 64) begin
      long_seen_long[wr]++;
      if (size < 4) long_seen_long_narrow[wr]++;
      if (addr % (longint'(1) << size) != 0) long_seen_long_unaligned[wr]++;
      if (len == 255 && size == 4) long_seen_full_page[wr]++;
    end
    if (burst == ARD_AXI_WRAP && addr % nbytes != 0) long_seen_wrap_bad[wr]++;
    else if (burst == ARD_AXI_WRAP)
      case (len)
        1: long_seen_wrap[wr][0]++;
        3: long_seen_wrap[wr][1]++;
        7: long_seen_wrap[wr][2]++;
        15: long_seen_wrap[wr][3]++;
        default: long_seen_wrap_bad[wr]++;
      endcase
    long_seen_id_band[wr][(id < 16) ? 0 : (id < 128) ? 1 : 2]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        long_r_busy[p] = 0;
        long_aw_id_q[p].delete();
        long_ar_open[p] = 0;
      end
    end else if (long_on) begin
      for (int p = 0; p < NPORT; p++) begin
        // Note the requests
        if (s_arvalid[p] && s_arready[p]) begin
          long_note(0, s_araddr[p*33+:33], s_arlen[p*8+:8], s_arsize[p*3+:3], s_arburst[p*2+:2],
                    s_arid[p*8+:8]);
          long_ar_open[p]++;
          if (long_ar_open[p] > long_ar_peak[p]) long_ar_peak[p] = long_ar_open[p];
        end
        if (s_awvalid[p] && s_awready[p]) begin
          long_note(1, s_awaddr[p*33+:33], s_awlen[p*8+:8], s_awsize[p*3+:3], s_awburst[p*2+:2],
                    s_awid[p*8+:8]);
          long_aw_id_q[p].push_back(s_awid[p*8+:8]);
        end

        // Keep every R burst whole
        if (s_rvalid[p] && s_rready[p]) begin
          if (long_r_busy[p] && s_rid[p*8+:8] != long_r_id[p])
            fail($sformatf("port %0d R burst of ID %0d interleaved with ID %0d", p, long_r_id[p],
                           s_rid[p*8+:8]));
          if (s_rresp[p*2+:2] == ARD_RESP_SLVERR) begin
            long_error_beats++;
            if (s_rdata[p*128+:128] != '0)
              fail($sformatf("port %0d SLVERR beat of ID %0d carries data 0x%032h", p, s_rid[p*8+:8],
                             s_rdata[p*128+:128]));
          end
          long_r_busy[p] = !s_rlast[p];
          long_r_id[p] = s_rid[p*8+:8];
          if (s_rlast[p]) begin
            long_ar_open[p]--;
            long_bursts_whole++;
          end
        end

        // Check B order against AW order, whatever the IDs
        if (s_bvalid[p] && s_bready[p]) begin
          if (long_aw_id_q[p].size() == 0)
            fail($sformatf("port %0d B with ID %0d before any open AW", p, s_bid[p*8+:8]));
          else if (s_bid[p*8+:8] != long_aw_id_q[p][0])
            fail($sformatf("port %0d B with ID %0d, but the oldest open AW has ID %0d", p,
                           s_bid[p*8+:8], long_aw_id_q[p][0]));
          else long_b_in_order++;
          if (long_aw_id_q[p].size() > 0) void'(long_aw_id_q[p].pop_front());
        end
      end
    end
  end

  // Ranks of data RDs at the slot interface, BG organization. Rows from long_ecc_row up in rank 1 hold check
  // bytes and are left out, and rank 0 rows from 0x2000 up, the load of the other ports, are logged as 2.
  bit long_rank_on;
  int long_rank_log[$];
  int long_open_row[2][16];
  int long_ecc_row;

  always @(posedge clk) begin
    if (rst_n)
      for (int slot = 0; slot < 2; slot++) begin
        automatic int r = phy_cmd_rank[slot];
        automatic int b = {phy_cmd_ba[slot*4+:2], phy_cmd_bg[slot*2+:2]};
        if (phy_cmd_valid[slot] && phy_cmd_code[slot*4+:4] == ARD_CMD_ACT)
          long_open_row[r][b] = phy_cmd_row[slot*18+:18];
        else if (long_rank_on && phy_cmd_valid[slot] && phy_cmd_code[slot*4+:4] == ARD_CMD_RD &&
                 !(r == 1 && long_open_row[r][b] >= long_ecc_row))
          long_rank_log.push_back((r == 0 && long_open_row[r][b] >= 16'h2000) ? 2 : r);
      end
  end

  // Base of a port's private region (port 0 to 7) or of the shared region (port -1) in one rank
  function automatic longint long_region(input int p, input int rank);
    longint rank_base = rank ? capacity / 2 : 0;
    return rank_base + ((p < 0) ? 64'h40_0000 : 64'h100_0000 + p * 64'h40_0000);
  endfunction

  // Start of an INCR burst inside one 4 KB page of a region, so it never crosses a 4 KB boundary
  function automatic longint long_incr_start(input longint region, input int len, input int size,
                                             input bit unaligned);
    longint span = longint'(len + 1) << size;
    longint page = region + (longint'($urandom_range(int'(LONG_REGION_BYTES / 4096) - 1)) << 12);
    longint a = page + (longint'($urandom_range(int'((4096 - span) >> size))) << size);
    if (unaligned && size > 0) a += $urandom_range((1 << size) - 1);
    return a;
  endfunction

  // One random burst: kind 0 a long INCR (65 to 256 beats), 1 a WRAP, 2 a short INCR
  function automatic cmd_t long_cmd(input bit wr, input int kind, input longint region, input int id);
    cmd_t c;
    c.wr = wr;
    c.resp = 0;
    c.id = id;
    c.strb_pct = (wr && $urandom_range(1) == 0) ? $urandom_range(20, 95) : 100;
    c.size = ($urandom_range(1) == 0) ? 4 : $urandom_range(3);
    if (kind == 1) begin
      c.burst = ARD_AXI_WRAP;
      c.len = (2 << $urandom_range(3)) - 1;
      c.addr = region + ($urandom_range(int'(LONG_REGION_BYTES) - 1) & ~((1 << c.size) - 1));
    end else begin
      c.burst = ARD_AXI_INCR;
      c.len = (kind == 0) ? $urandom_range(64, 255) : $urandom_range(15);
      c.addr = long_incr_start(region, c.len, c.size, $urandom_range(1));
    end
    return c;
  endfunction

  // Random long, WRAP and short bursts on one port, with a same-ID read stream that alternates ranks
  task automatic long_traffic(input int p, input int count);
    /*verilator no_inline_task*/
    int stream_id = $urandom_range(16, 255);
    int stream_rank = 0;

    // Read a whole page of each rank with the stream's ID, rank 0 first
    for (int rank = 0; rank < 2; rank++)
      post_read(p, long_region(p, rank) + 4096 * $urandom_range(1), 255, 4, ARD_AXI_INCR, stream_id);

    for (int i = 0; i < count; i++) begin
      cmd_t c;
      int pick = $urandom_range(99);
      int rank = $urandom_range(1);
      longint region = long_region(($urandom_range(3) == 0) ? -1 : p, rank);
      if (i % 4 == 3) begin
        c = long_cmd(0, $urandom_range(1) ? 0 : 2, long_region(p, stream_rank), stream_id);
        stream_rank = !stream_rank;
        long_stream_rank_changes++;
      end else begin
        c = long_cmd($urandom_range(1), (pick < 40) ? 0 : (pick < 65) ? 1 : 2, region,
                     $urandom_range(255));
      end
      post(p, c);
    end
  endtask

  // Bursts that break AXI rules between good reads of one ID: a long INCR across a 4 KB boundary, a WRAP
  // of an illegal length and a WRAP whose start is not aligned to its size, each read and written
  task automatic long_rule_breakers(input int p);
    /*verilator no_inline_task*/
    int stream_id = $urandom_range(16, 255);
    int bad_len[4] = '{2, 4, 31, 255};
    for (int wr = 0; wr < 2; wr++) begin
      cmd_t c;
      int len = $urandom_range(64, 255);
      longint page = long_region(p, wr) + 4096;
      longint span = longint'(len + 1) << 4;
      if (!wr) post(p, long_cmd(0, 0, long_region(p, 0), stream_id));
      c = make_cmd(wr, page - $urandom_range(16, int'(span) - 16), len, 4, ARD_AXI_INCR, stream_id,
                   ARD_RESP_SLVERR, 100);
      post(p, c);
      c = make_cmd(wr, long_region(p, 1) + 256 * $urandom_range(31), bad_len[$urandom_range(3)],
                   $urandom_range(4), ARD_AXI_WRAP, stream_id, ARD_RESP_SLVERR, 100);
      post(p, c);
      c = make_cmd(wr, long_region(p, 0) + 64 * $urandom_range(127) + 1, (2 << $urandom_range(3)) - 1,
                   $urandom_range(1, 4), ARD_AXI_WRAP, stream_id, ARD_RESP_SLVERR, 100);
      post(p, c);
      post(p, long_cmd(wr, 2, long_region(p, 1), stream_id));
    end
  endtask

  // Whole-page reads of rank 0, each followed by a short read of rank 1 with the same ID on port 2. The
  // device can serve the short read first, and the port must still return it second. With ECC off, ports 3
  // to 7 keep rank 0 busy with row-missing reads, so that it happens on every seed. With ECC on the load
  // would need a fill of rank 1 for every read and keep rank 1 busy as well, so it is left out and the count
  // is only printed.
  task automatic long_rank_order(input bit load);
    /*verilator no_inline_task*/
    int stream_id = $urandom_range(16, 255);
    int seen0 = 0;
    int seen1 = 0;
    int inversions = 0;
    set_knobs(2, 0, 0, 0, 100, 100, 16);
    long_rank_log.delete();
    long_rank_on = 1;
    for (int p = 3; p < NPORT && load; p++) begin
      automatic int pp = p;
      fork
        for (int k = 0; k < 32; k++)
          post_read(pp, 64'h1000_0000 + (longint'($urandom_range(32'h3f_ffff)) << 6), 3, 4, ARD_AXI_INCR,
                    $urandom_range(255));
      join_none
    end
    for (int k = 0; k < 8; k++) begin
      post_read(2, long_region(2, 0) + (k % 2) * 4096, 255, 4, ARD_AXI_INCR, stream_id);
      post_read(2, long_region(2, 1) + 64 * $urandom_range(127), 3, 4, ARD_AXI_INCR, stream_id);
    end
    wait fork;
    wait_idle(50000, "same-ID reads across ranks");
    long_rank_on = 0;

    // Count rank 1 RDs issued before the 64 RDs of the older page read
    foreach (long_rank_log[i]) begin
      if (long_rank_log[i] == 2) continue;
      if (long_rank_log[i] == 0) seen0++;
      else begin
        seen1++;
        if (seen1 > seen0 / 64) inversions++;
      end
    end
    $display("cycle %0d: port 2 same-ID reads: %0d rank 0 and %0d rank 1 RDs, %0d rank 1 reads served early",
             cycle, seen0, seen1, inversions);
    check(seen0 == 8 * 64 && seen1 == 8, $sformatf("%0d rank 0 and %0d rank 1 RDs for 8 page and 8 line reads",
                                                   seen0, seen1));
    if (load) figure("same_id_rank1_served_early", inversions, "reads", ">=", 1);
    else report_figure("same_id_rank1_served_early", inversions, "reads");
  endtask

  task automatic test_axi_long();
    /*verilator no_inline_task*/
    int count;
    int total_peak = 0;
    bit ecc = $test$plusargs("ecc");
    if (!$value$plusargs("long_count=%d", count)) count = 40;
    cfg_two_ranks = 1;
    if (ecc) ecc_bring_up();
    else bring_up();
    long_ecc_row = ecc ? int'((data_limit - capacity / 2) >> 15) : 1 << 18;
    for (int p = 0; p < NPORT; p++)
      set_knobs(p, $urandom_range(3), $urandom_range(3), $urandom_range(3), $urandom_range(50, 100),
                $urandom_range(50, 100), $urandom_range(6, 16));
    long_on = 1;

    // Fill every region with whole 4 KB pages, so every read byte has a known value
    $display("cycle %0d: 256-beat page writes to the regions of both ranks", cycle);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        begin
          for (int k = 0; k < 4; k++)
            post_write(pp, long_region(pp, k / 2) + (k % 2) * 4096, 255, 4, ARD_AXI_INCR,
                       $urandom_range(255));
          if (pp < 4)
            post_write(pp, long_region(-1, pp / 2) + (pp % 2) * 4096, 255, 4, ARD_AXI_INCR,
                       $urandom_range(255));
        end
      join_none
    end
    wait fork;
    wait_idle(100000, "page writes");

    // Mix long, WRAP and short bursts from all ports
    $display("cycle %0d: %0d long, WRAP and short bursts per port", cycle, count);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        long_traffic(pp, count);
      join_none
    end
    wait fork;
    wait_idle(300000, "long bursts");

    // Let the device serve a younger same-ID read on the other rank first
    $display("cycle %0d: same-ID page and line reads across ranks on port 2", cycle);
    long_rank_order(!ecc);

    // Send bursts that must be refused with SLVERR, between good reads of the same ID
    $display("cycle %0d: bursts that break AXI rules", cycle);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        long_rule_breakers(pp);
      join_none
    end
    wait fork;
    wait_idle(100000, "bursts that break AXI rules");
    long_on = 0;

    // Check that the bursts the case is about were sent
    for (int wr = 0; wr < 2; wr++) begin
      string dir = wr ? "write" : "read";
      $display("%s: %0d long INCR (%0d narrow, %0d unaligned, %0d full pages), WRAP 2/4/8/16: %0d %0d %0d %0d, IDs 0-15/16-127/128-255: %0d %0d %0d",
               dir, long_seen_long[wr], long_seen_long_narrow[wr], long_seen_long_unaligned[wr],
               long_seen_full_page[wr], long_seen_wrap[wr][0], long_seen_wrap[wr][1],
               long_seen_wrap[wr][2], long_seen_wrap[wr][3], long_seen_id_band[wr][0],
               long_seen_id_band[wr][1], long_seen_id_band[wr][2]);
      check(long_seen_long[wr] >= 20 && long_seen_long_narrow[wr] > 0 && long_seen_long_unaligned[wr] > 0,
            $sformatf("long INCR %ss sent: %0d, %0d narrow, %0d unaligned", dir, long_seen_long[wr],
                      long_seen_long_narrow[wr], long_seen_long_unaligned[wr]));
      for (int k = 0; k < 4; k++)
        check(long_seen_wrap[wr][k] > 0, $sformatf("WRAP %ss of %0d beats sent", dir, 2 << k));
      check(long_seen_id_band[wr][1] > 0 && long_seen_id_band[wr][2] > 0,
            $sformatf("%s IDs above 15 sent", dir));
    end
    $display("refused: %0d INCR across 4 KB and %0d bad WRAP reads, %0d and %0d writes, %0d SLVERR beats",
             long_seen_cross[0], long_seen_wrap_bad[0], long_seen_cross[1], long_seen_wrap_bad[1],
             long_error_beats);
    for (int wr = 0; wr < 2; wr++)
      check(long_seen_cross[wr] == NPORT && long_seen_wrap_bad[wr] == 2 * NPORT, $sformatf(
            "%0d INCR bursts across 4 KB and %0d bad WRAP bursts sent as %ss, expected %0d and %0d",
            long_seen_cross[wr], long_seen_wrap_bad[wr], wr ? "write" : "read", NPORT, 2 * NPORT));
    check(long_seen_full_page[0] >= 16 && long_seen_full_page[1] >= 36, $sformatf(
          "256-beat page reads and writes sent: %0d and %0d", long_seen_full_page[0],
          long_seen_full_page[1]));
    for (int p = 0; p < NPORT; p++) if (long_ar_peak[p] > total_peak) total_peak = long_ar_peak[p];
    $display("%0d R bursts whole, %0d B responses in AW order, %0d same-ID reads alternating ranks, at most %0d reads open at one port",
             long_bursts_whole, long_b_in_order, long_stream_rank_changes, total_peak);
    report_figure("reads_open_at_port_max", total_peak, "bursts");
    check(long_bursts_whole == long_seen_id_band[0][0] + long_seen_id_band[0][1] + long_seen_id_band[0][2],
          $sformatf("%0d R bursts ended with RLAST for %0d AR handshakes", long_bursts_whole,
                    long_seen_id_band[0][0] + long_seen_id_band[0][1] + long_seen_id_band[0][2]));
    check(long_b_in_order == long_seen_id_band[1][0] + long_seen_id_band[1][1] + long_seen_id_band[1][2],
          $sformatf("%0d B responses in AW order for %0d AW handshakes", long_b_in_order,
                    long_seen_id_band[1][0] + long_seen_id_band[1][1] + long_seen_id_band[1][2]));

    // With ECC on, nothing may be logged and the check bytes must match the data
    if (ecc) begin
      expect_no_errors("long bursts");
      ecc_flush("long bursts");
      for (int rank = 0; rank < 2; rank++) begin
        audit_check_bytes(long_region(-1, rank), long_region(-1, rank) + LONG_REGION_BYTES,
                          $sformatf("shared region of rank %0d", rank));
        for (int p = 0; p < NPORT; p++)
          audit_check_bytes(long_region(p, rank), long_region(p, rank) + LONG_REGION_BYTES,
                            $sformatf("port %0d region of rank %0d", p, rank));
      end
    end
  endtask
