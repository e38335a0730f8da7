// Performance counter tests

  localparam int CNT_REGS = 40;

  // Counter registers in read order
  function automatic logic [11:0] cnt_reg_addr(input int i);
    if (i < 19) return ARD_REG_CNT_TOTAL_LO + 12'(4 * i);
    if (i < 23) return ARD_REG_CNT_ACTS + 12'(4 * (i - 19));
    if (i < 31) return ARD_REG_CNT_RT_LAT_BASE + 12'(4 * (i - 23));
    if (i < 39) return ARD_REG_CNT_RT_LATE_BASE + 12'(4 * (i - 31));
    return ARD_REG_CNT_CTRL;
  endfunction

  typedef struct {
    longint total;
    longint rd_data;
    longint wr_data;
    longint idle[5];
    longint waste_wr[2];
    longint waste_rd[2];
    longint reads;
    longint writes;
    longint acts;
    longint refs;
    longint ecc_ce;
    longint ecc_ue;
    longint rt_lat[NPORT];
    longint rt_late[NPORT];
  } cnt_set_t;

  string cnt_idle_name[5] = '{"refresh", "turnaround", "bank conflict", "command bus", "no request"};

  // Command and data monitor of the PHY interface, on only in these tests
  bit cnt_mon_on;
  int cnt_rd_busy[longint];
  int cnt_wr_busy[longint];
  int cnt_ev_reads[longint];
  int cnt_ev_writes[longint];
  int cnt_ev_acts[longint];
  int cnt_ev_refs[longint];
  int cnt_ref_busy[longint];
  int cnt_turn_open[longint];
  longint cnt_last_col_t = -1000;
  int cnt_last_col_span;
  longint cnt_quiesced_cycles;
  bit cnt_quiesce_seen;
  int cnt_rd_beats[longint];
  int cnt_wr_beats[longint];
  longint cnt_mask_bytes;
  longint cnt_busy_overlaps;

  always @(posedge clk) begin
    if (rst_n && cnt_mon_on) begin
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s]) begin
          automatic logic [3:0] code = phy_cmd_code[s*4+:4];
          automatic int beats = phy_cmd_bl32[s] ? 4 : 2;
          if (code == ARD_CMD_RD) begin
            cnt_ev_reads[cycle]++;
            for (int k = 0; k < beats; k++) begin
              if (cnt_rd_busy.exists(cycle + k) || cnt_wr_busy.exists(cycle + k)) cnt_busy_overlaps++;
              cnt_rd_busy[cycle+k] = 1;
            end
          end
          if (code == ARD_CMD_WR || code == ARD_CMD_MWR) begin
            cnt_ev_writes[cycle]++;
            for (int k = 0; k < beats; k++) begin
              if (cnt_rd_busy.exists(cycle + k) || cnt_wr_busy.exists(cycle + k)) cnt_busy_overlaps++;
              cnt_wr_busy[cycle+k] = 1;
            end
          end
          if (code == ARD_CMD_ACT) cnt_ev_acts[cycle]++;
          if (code == ARD_CMD_REFAB || code == ARD_CMD_REFPB) begin
            automatic int span = tset[0][code == ARD_CMD_REFAB ? ARD_T_RFCAB : ARD_T_RFCPB];
            cnt_ev_refs[cycle]++;
            for (int k = 0; k < span; k++) cnt_ref_busy[cycle+k] = 1;
          end
        end
      end

      // Mark the cycles that may count as turnaround, one cycle past each window to allow either start
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s]) begin
          automatic logic [3:0] code = phy_cmd_code[s*4+:4];
          automatic int beats = phy_cmd_bl32[s] ? 4 : 2;
          if (code == ARD_CMD_RD) begin
            cnt_last_col_t = cycle;
            cnt_last_col_span = tset[0][ARD_T_RTW];
          end
          if (code == ARD_CMD_WR || code == ARD_CMD_MWR) begin
            cnt_last_col_t = cycle;
            cnt_last_col_span = tset[0][ARD_T_WDLAT] + beats + tset[0][ARD_T_WTRL];
          end
        end
      end
      if (cycle - cnt_last_col_t <= cnt_last_col_span) cnt_turn_open[cycle] = 1;

      if (phy_rd_valid) cnt_rd_beats[cycle] = 1;
      if (phy_wr_valid) begin
        cnt_wr_beats[cycle] = 1;
        cnt_mask_bytes += $countones(phy_wr_mask);
      end
    end
  end

  // APB monitor of CNT_CTRL writes (access cycle) and CNT_TOTAL_LO reads (setup cycle)
  longint cnt_ctrl_at;
  longint cnt_lo_setup_at;
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite && paddr == ARD_REG_CNT_CTRL)
      cnt_ctrl_at = cycle;
    if (rst_n && psel && !penable && !pwrite && paddr == ARD_REG_CNT_TOTAL_LO)
      cnt_lo_setup_at = cycle;
  end

  // Read bytes that reach no port, from the AR handshakes of in-range bursts
  longint cnt_rd_waste;
  longint cnt_rd_waste_alt;
  int cnt_burst_bytes;

  function automatic void cnt_read_waste(input longint addr, input int len, input int size,
                                         input int burst, output longint waste,
                                         output longint waste_alt);
    bit covered[longint];
    bit covered_alt[longint];
    bit blocks[longint];
    longint nbytes = longint'(1) << size;
    for (int n = 0; n <= len; n++) begin
      longint a = beat_addr(addr, size, len, burst, n);
      longint aligned = (a / nbytes) * nbytes;
      for (longint b = aligned; b < aligned + nbytes; b++) begin
        covered[b] = 1;
        if (b >= a) covered_alt[b] = 1;
        blocks[b/cnt_burst_bytes] = 1;
      end
    end
    waste = longint'(blocks.num()) * cnt_burst_bytes - covered_alt.num();
    waste_alt = longint'(blocks.num()) * cnt_burst_bytes - covered.num();
  endfunction

  // Read latency monitor, AR handshake to RLAST handshake, per port
  longint cnt_ar_t[NPORT][256][$];
  int cnt_lat_max[NPORT];
  int cnt_lat_late[NPORT];
  int cnt_lat_bursts[NPORT];
  int cnt_bound[NPORT];

  always @(posedge clk) begin
    if (rst_n && cnt_mon_on) begin
      for (int p = 0; p < NPORT; p++) begin
        if (s_arvalid[p] && s_arready[p]) begin
          automatic longint w;
          automatic longint w_alt;
          automatic longint a = s_araddr[p*33+:33];
          cnt_ar_t[p][s_arid[p*8+:8]].push_back(cycle);
          if (s_arburst[p*2+:2] != ARD_AXI_FIXED && a < data_limit && cnt_burst_bytes > 0) begin
            cnt_read_waste(a, s_arlen[p*8+:8], s_arsize[p*3+:3], s_arburst[p*2+:2], w, w_alt);
            cnt_rd_waste += w;
            cnt_rd_waste_alt += w_alt;
          end
        end
        if (s_rvalid[p] && s_rready[p] && s_rlast[p] && cnt_ar_t[p][s_rid[p*8+:8]].size() > 0) begin
          automatic int lat = int'(cycle - cnt_ar_t[p][s_rid[p*8+:8]].pop_front());
          cnt_lat_bursts[p]++;
          if (lat > cnt_lat_max[p]) cnt_lat_max[p] = lat;
          if (lat > cnt_bound[p]) cnt_lat_late[p]++;
        end
      end
    end
  end

  // Counting windows, first and last counted cycle of each
  longint cnt_win_lo[$];
  longint cnt_win_hi[$];
  longint cnt_win_open;

  // Read every counter; the low total word first, so the high word is captured with it
  task automatic cnt_read_all(output cnt_set_t v);
    logic [31:0] word[CNT_REGS];
    for (int i = 0; i < CNT_REGS; i++) apb_read(cnt_reg_addr(i), word[i]);
    v.total = {word[1], word[0]};
    v.rd_data = word[2];
    v.wr_data = word[3];
    for (int k = 0; k < 5; k++) v.idle[k] = word[4+k];
    v.waste_wr[0] = word[9];
    v.waste_rd[0] = word[10];
    v.waste_wr[1] = word[11];
    v.waste_rd[1] = word[12];
    v.reads = word[13];
    v.writes = word[14];
    for (int p = 0; p < NPORT; p++) v.rt_lat[p] = word[23+p];
    v.acts = word[19];
    v.refs = word[20];
    v.ecc_ce = word[21];
    v.ecc_ue = word[22];
    for (int p = 0; p < NPORT; p++) v.rt_late[p] = word[31+p];
  endtask

  function automatic bit cnt_same(input cnt_set_t a, input cnt_set_t b);
    bit same = a.total == b.total && a.rd_data == b.rd_data && a.wr_data == b.wr_data &&
        a.reads == b.reads && a.writes == b.writes && a.acts == b.acts && a.refs == b.refs &&
        a.ecc_ce == b.ecc_ce && a.ecc_ue == b.ecc_ue;
    for (int k = 0; k < 5; k++) same &= a.idle[k] == b.idle[k];
    for (int k = 0; k < 2; k++) same &= a.waste_wr[k] == b.waste_wr[k] && a.waste_rd[k] == b.waste_rd[k];
    for (int p = 0; p < NPORT; p++) same &= a.rt_lat[p] == b.rt_lat[p] && a.rt_late[p] == b.rt_late[p];
    return same;
  endfunction

  function automatic bit cnt_all_zero(input cnt_set_t v);
    cnt_set_t zero;
    zero.total = 0;
    zero.rd_data = 0;
    zero.wr_data = 0;
    zero.reads = 0;
    zero.writes = 0;
    zero.acts = 0;
    zero.refs = 0;
    zero.ecc_ce = 0;
    zero.ecc_ue = 0;
    for (int k = 0; k < 5; k++) zero.idle[k] = 0;
    for (int k = 0; k < 2; k++) begin
      zero.waste_wr[k] = 0;
      zero.waste_rd[k] = 0;
    end
    for (int p = 0; p < NPORT; p++) begin
      zero.rt_lat[p]  = 0;
      zero.rt_late[p] = 0;
    end
    return cnt_same(v, zero);
  endfunction

  // Freeze, clear while frozen, then count from the write that releases the freeze
  task automatic cnt_start();
    cnt_set_t v;
    apb_write(ARD_REG_CNT_CTRL, 32'd1 << ARD_CNT_FREEZE);
    apb_write(ARD_REG_CNT_CTRL, (32'd1 << ARD_CNT_FREEZE) | (32'd1 << ARD_CNT_CLEAR));
    cnt_read_all(v);
    check(cnt_all_zero(v), "every counter reads zero after CLEAR under FREEZE");
    cnt_win_lo.delete();
    cnt_win_hi.delete();
    cnt_mask_bytes = 0;
    cnt_rd_waste = 0;
    cnt_rd_waste_alt = 0;
    for (int p = 0; p < NPORT; p++) begin
      cnt_lat_max[p] = 0;
      cnt_lat_late[p] = 0;
      cnt_lat_bursts[p] = 0;
    end
    cnt_resume();
  endtask

  task automatic cnt_resume();
    apb_write(ARD_REG_CNT_CTRL, 32'd0);
    cnt_win_open = cnt_ctrl_at;
    $display("cycle %0d: counters run from the write at cycle %0d", cycle, cnt_win_open);
  endtask

  task automatic cnt_freeze();
    apb_write(ARD_REG_CNT_CTRL, 32'd1 << ARD_CNT_FREEZE);
    cnt_win_lo.push_back(cnt_win_open - 1);
    cnt_win_hi.push_back(cnt_ctrl_at - 2);
    $display("cycle %0d: counters frozen at cycle %0d, window %0d cycles", cycle, cnt_ctrl_at,
             cnt_ctrl_at - cnt_win_open);
  endtask

  function automatic longint cnt_sum_in(ref int log[longint], input int shift);
    longint n = 0;
    foreach (cnt_win_lo[w])
    for (longint c = cnt_win_lo[w] + shift; c <= cnt_win_hi[w] + shift; c++)
    if (log.exists(c)) n += log[c];
    return n;
  endfunction

  function automatic void cnt_print(input cnt_set_t v);
    $display("counters: total %0d, read data %0d, write data %0d", v.total, v.rd_data, v.wr_data);
    for (int k = 0; k < 5; k++)
    $display("counters: idle %s %0d (%0.1f%%)", cnt_idle_name[k], v.idle[k],
             v.total ? 100.0 * v.idle[k] / v.total : 0.0);
    $display("counters: %0d RD, %0d WR, %0d ACT, %0d REF, waste 32 B wr %0d rd %0d, 64 B wr %0d rd %0d",
             v.reads, v.writes, v.acts, v.refs, v.waste_wr[0], v.waste_rd[0], v.waste_wr[1],
             v.waste_rd[1]);
  endfunction

  // Check a frozen set against the monitors over the windows counted so far
  task automatic cnt_check_windows(input cnt_set_t v);
    longint cycles = 0;
    longint sum;
    longint rd_busy = cnt_sum_in(cnt_rd_busy, 0);
    longint wr_busy = cnt_sum_in(cnt_wr_busy, 0);
    longint rd_beats = cnt_sum_in(cnt_rd_beats, tset[0][ARD_T_RDLAT]);
    longint wr_beats = cnt_sum_in(cnt_wr_beats, tset[0][ARD_T_WDLAT]);
    longint reads = cnt_sum_in(cnt_ev_reads, 0);
    longint writes = cnt_sum_in(cnt_ev_writes, 0);
    longint acts = cnt_sum_in(cnt_ev_acts, 0);
    longint refs = cnt_sum_in(cnt_ev_refs, 0);
    longint turn_open = cnt_sum_in(cnt_turn_open, 0);
    longint ref_open = cnt_sum_in(cnt_ref_busy, 0);
    foreach (cnt_win_lo[w]) cycles += cnt_win_hi[w] - cnt_win_lo[w] + 1;
    sum = v.rd_data + v.wr_data;
    for (int k = 0; k < 5; k++) sum += v.idle[k];
    cnt_print(v);
    $display("monitor: %0d windows, %0d cycles, %0d RD, %0d WR, %0d ACT, %0d REF, busy rd %0d wr %0d, beats rd %0d wr %0d",
             cnt_win_lo.size(), cycles, reads, writes, acts, refs, rd_busy, wr_busy, rd_beats, wr_beats);
    $display("monitor: %0d cycles inside turnaround windows, %0d inside refresh windows", turn_open, ref_open);
    check(v.total == cycles, $sformatf("CNT_TOTAL %0d, window cycles %0d", v.total, cycles));
    check(sum == v.total, $sformatf("seven categories sum to %0d, CNT_TOTAL %0d", sum, v.total));
    check(cnt_busy_overlaps == 0, $sformatf("%0d data-bus cycles claimed by two commands", cnt_busy_overlaps));
    check(v.rd_data == rd_busy, $sformatf("CNT_RD_DATA %0d, monitor %0d busy cycles", v.rd_data, rd_busy));
    check(v.wr_data == wr_busy, $sformatf("CNT_WR_DATA %0d, monitor %0d busy cycles", v.wr_data, wr_busy));
    check(v.rd_data == rd_beats, $sformatf("CNT_RD_DATA %0d, %0d read data beats RDLAT later", v.rd_data,
                                           rd_beats));
    check(v.wr_data == wr_beats, $sformatf("CNT_WR_DATA %0d, %0d write data beats WDLAT later", v.wr_data,
                                           wr_beats));
    check(v.reads == reads, $sformatf("CNT_READS %0d, monitor %0d", v.reads, reads));
    check(v.writes == writes, $sformatf("CNT_WRITES %0d, monitor %0d", v.writes, writes));
    check(v.acts == acts, $sformatf("CNT_ACTS %0d, monitor %0d", v.acts, acts));
    check(v.refs == refs, $sformatf("CNT_REFS %0d, monitor %0d", v.refs, refs));
    check(v.idle[1] <= turn_open, $sformatf("idle turnaround %0d, only %0d cycles inside turnaround windows",
                                            v.idle[1], turn_open));
    if (!cnt_quiesce_seen)
      check(v.idle[0] <= ref_open, $sformatf("idle refresh %0d, only %0d cycles inside refresh windows",
                                             v.idle[0], ref_open));
    check(v.ecc_ce == 0 && v.ecc_ue == 0, $sformatf("ECC counters %0d and %0d with ECC off", v.ecc_ce,
                                                    v.ecc_ue));
  endtask

  // Start random traffic on every port
  task automatic cnt_traffic(input int per_port);
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, per_port, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
  endtask

  // Random traffic with the counters frozen twice in mid-traffic
  task automatic test_cnt_rand();
    cnt_set_t v;
    cnt_set_t again;
    logic [31:0] lo;
    logic [31:0] hi;
    longint lo_at;
    logic [31:0] bound;
    cnt_mon_on = 1;
    cfg_two_ranks = $test$plusargs("two_ranks");
    cfg_ref_pb = $test$plusargs("per_bank");
    bring_up();
    cnt_start();

    // Start traffic, then check the running total against the read setup cycles
    cnt_traffic(400);
    repeat (1500) @(posedge clk);
    apb_read(ARD_REG_CNT_TOTAL_LO, lo);
    lo_at = cnt_lo_setup_at;
    repeat ($urandom_range(50, 500)) @(posedge clk);
    apb_read(ARD_REG_CNT_TOTAL_LO, hi);
    check(hi - lo == cnt_lo_setup_at - lo_at, $sformatf(
          "running CNT_TOTAL_LO grew by %0d between reads %0d cycles apart", hi - lo,
          cnt_lo_setup_at - lo_at));

    // Freeze in mid-traffic and compare with the monitors
    repeat ($urandom_range(4000, 9000)) @(posedge clk);
    cnt_freeze();
    cnt_read_all(v);
    cnt_check_windows(v);
    repeat (200) @(posedge clk);
    cnt_read_all(again);
    check(cnt_same(v, again), "a frozen set reads the same 200 cycles later under traffic");
    apb_read(ARD_REG_CNT_TOTAL_HI, hi);
    check(hi == v.total[63:32], $sformatf("CNT_TOTAL_HI 0x%08h read alone keeps the captured word", hi));

    // Count a second window to the end of the traffic
    cnt_resume();
    wait fork;
    wait_idle(200000, "random traffic");
    repeat (100) @(posedge clk);
    cnt_freeze();
    cnt_read_all(v);
    cnt_check_windows(v);

    // Clear under freeze; the bound registers keep their value
    apb_write(ARD_REG_CNT_RT_BOUND_BASE, 32'd1234);
    apb_write(ARD_REG_CNT_CTRL, (32'd1 << ARD_CNT_FREEZE) | (32'd1 << ARD_CNT_CLEAR));
    cnt_read_all(v);
    check(cnt_all_zero(v), "every counter reads zero after CLEAR");
    apb_read(ARD_REG_CNT_RT_BOUND_BASE, bound);
    check(bound == 32'd1234, $sformatf("CNT_RT_BOUND 0 reads 0x%08h after CLEAR", bound));
    apb_read(ARD_REG_CNT_RT_BOUND_BASE + 4, bound);
    check(bound == 32'h0000_ffff, $sformatf("CNT_RT_BOUND 1 reads 0x%08h, reset 0xffff", bound));
  endtask

  // Keep ports posting reads from a list of addresses until told to stop
  task automatic cnt_read_stream(input int p, input longint base, input longint step, input int count);
    int k = 0;
    while (!traffic_stop) begin
      post_read(p, base + (k % count) * step, 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  task automatic cnt_write_stream(input int p, input longint base, input longint step, input int count);
    int k = 0;
    while (!traffic_stop) begin
      post_write(p, base + (k % count) * step, 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // Hold a quiesce in the middle of a run, with reads waiting at the ports
  task automatic cnt_quiesce(input int run);
    longint seen_at;
    logic [31:0] status;
    int polls = 0;
    repeat (run / 4) @(posedge clk);
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_QUIESCED] && polls < 1000);
    check(status[ARD_STATUS_QUIESCED] && !status[ARD_STATUS_RUNNING], $sformatf(
          "STATUS 0x%08h during the quiesce", status));
    $display("cycle %0d: quiesced", cycle);
    cnt_quiesce_seen = 1;
    seen_at = cycle;
    repeat (run / 2) @(posedge clk);
    apb_write(ARD_REG_CTRL, 32'd0);
    cnt_quiesced_cycles = cycle - seen_at - 2;
    repeat (run / 4) @(posedge clk);
  endtask

  // One directed pattern that should make one idle cause the largest
  task automatic test_cnt_idle();
    string kind;
    int target;
    int run = 8000;
    cnt_set_t v;
    longint row = 64'h8000;
    cnt_mon_on = 1;
    if (!$value$plusargs("cnt_idle=%s", kind)) kind = "noreq";
    if (!$value$plusargs("cnt_cycles=%d", run)) run = 8000;
    cfg_page = ARD_PAGE_OPEN;
    cfg_map  = ARD_MAP_CONT;
    traffic_stop = 0;
    case (kind)
      "ref": begin
        target = 0;
        tset[0][ARD_T_REFI] = 400;
        void'($value$plusargs("cnt_refi=%d", tset[0][ARD_T_REFI]));
      end
      "quiesce": target = 0;
      "turn": target = 1;
      "bank": target = 2;
      "cmd": begin
        target = 3;
        cfg_bl32 = 0;
      end
      default: target = 4;
    endcase
    $display("idle pattern %s, continuous map, BL%0d, REFI %0d", kind, cfg_bl32 ? 32 : 16,
             tset[0][ARD_T_REFI]);
    bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 8);
    cnt_start();

    // Reads stay on one open row of bank 0; the bank pattern moves the row every read
    case (kind)
      "ref", "cmd", "quiesce":
      for (int p = 0; p < 4; p++) begin
        automatic int pp = p;
        fork
          cnt_read_stream(pp, row, 64, 32);
        join_none
      end
      "turn": begin
        apb_write(ARD_REG_SCHED, (32'd16 << ARD_SCHED_RANK_GROUP_LSB) | (32'd1 << ARD_SCHED_WR_HI_LSB));
        set_knobs(1, 0, 0, 0, 100, 100, 1);
        fork
          cnt_read_stream(0, row, 64, 16);
          cnt_write_stream(1, row + 1024, 64, 16);
        join_none
      end
      "bank":
      for (int p = 0; p < 4; p++) begin
        automatic int pp = p;
        fork
          cnt_read_stream(pp, row * (1 + pp * 16), row, 16);
        join_none
      end
      default: ;
    endcase
    if (kind == "quiesce") cnt_quiesce(run);
    else repeat (run) @(posedge clk);
    cnt_freeze();
    traffic_stop = 1;
    cnt_read_all(v);
    cnt_check_windows(v);
    for (int k = 0; k < 5; k++)
    if (k != target)
      check(v.idle[target] > v.idle[k], $sformatf(
            "idle %s %0d is not above idle %s %0d", cnt_idle_name[target], v.idle[target],
            cnt_idle_name[k], v.idle[k]));
    $display("FIGURE %s idle_%s_share %0.1f %% of %0d cycles", test_name, kind,
             100.0 * v.idle[target] / v.total, v.total);

    // Require a real share, not only the lead over causes that stay near zero
    check(4 * v.idle[target] >= v.total, $sformatf("idle %s is %0d of %0d cycles, below a quarter",
                                                   cnt_idle_name[target], v.idle[target], v.total));
    case (kind)
      "ref": begin
        longint windows = cnt_sum_in(cnt_ref_busy, 0);
        $display("monitor: %0d cycles inside refresh windows", windows);
        check(v.idle[0] + 64 >= windows, $sformatf(
              "idle refresh %0d, %0d cycles inside refresh windows with reads queued", v.idle[0], windows));
      end
      "quiesce":
      check(v.idle[0] >= cnt_quiesced_cycles, $sformatf(
            "idle refresh %0d, %0d cycles seen quiesced", v.idle[0], cnt_quiesced_cycles));
      "noreq": check(v.idle[4] == v.total, $sformatf("idle no request %0d of %0d cycles without traffic",
                                                     v.idle[4], v.total));
      default: ;
    endcase
    wait fork;
    wait_idle(50000, "directed pattern");
  endtask

  // Narrow, unaligned, wrapping and masked traffic against the byte counters
  task automatic test_cnt_waste();
    cnt_set_t v;
    int size_index;
    cnt_mon_on = 1;
    cfg_bl32 = !$test$plusargs("bl16");
    size_index = cfg_bl32 ? 1 : 0;
    bring_up();
    cnt_burst_bytes = cfg_bl32 ? 64 : 32;
    cnt_start();
    cnt_traffic(150);
    wait fork;
    wait_idle(100000, "narrow and masked traffic");
    repeat (100) @(posedge clk);
    cnt_freeze();
    cnt_read_all(v);
    cnt_check_windows(v);
    $display("monitor: %0d masked write bytes, %0d read bytes reaching no port (%0d counting whole lanes of the first beat)",
             cnt_mask_bytes, cnt_rd_waste, cnt_rd_waste_alt);
    check(cnt_mask_bytes > 0 && cnt_rd_waste > 0, "traffic with masked and unread bytes");
    check(v.waste_wr[size_index] == cnt_mask_bytes, $sformatf(
          "CNT_WASTE_WR_%0d %0d, monitor %0d", cnt_burst_bytes, v.waste_wr[size_index], cnt_mask_bytes));
    check(v.waste_rd[size_index] == cnt_rd_waste, $sformatf(
          "CNT_WASTE_RD_%0d %0d, monitor %0d", cnt_burst_bytes, v.waste_rd[size_index], cnt_rd_waste));
    check(v.waste_wr[1-size_index] == 0 && v.waste_rd[1-size_index] == 0, $sformatf(
          "byte counters of the other burst size %0d and %0d", v.waste_wr[1-size_index],
          v.waste_rd[1-size_index]));
  endtask

  // Worst read latency and late reads of real-time ports against the bound
  task automatic test_cnt_rt();
    cnt_set_t v;
    logic [31:0] word;
    bit rt[NPORT];
    int late = 0;
    int in_time = 0;
    cnt_mon_on = 1;
    bring_up();
    for (int p = 0; p < NPORT; p++) begin
      rt[p] = (p == 0 || p == 3 || p == 6);
      cnt_bound[p] = 60 + 60 * p;
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, rt[p] ? ARD_CLASS_RT : ARD_CLASS_BE);
      apb_write(ARD_REG_CNT_RT_BOUND_BASE + 4 * p, cnt_bound[p]);
      apb_read(ARD_REG_CNT_RT_BOUND_BASE + 4 * p, word);
      check(word == cnt_bound[p], $sformatf("CNT_RT_BOUND %0d reads 0x%08h", p, word));
    end
    cnt_start();
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      if (rt[p]) begin
        set_knobs(p, 0, 0, 0, 100, 100, 2);
        fork
          for (int k = 0; k < 120; k++) begin
            post_read(pp, 64'h100_0000 + pp * 64'h40_0000 + $urandom_range(32'hffff) * 64, 3, 4,
                      ARD_AXI_INCR, k % 4);
            repeat ($urandom_range(60)) @(posedge clk);
          end
        join_none
      end else begin
        fork
          random_traffic(pp, 120, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
        join_none
      end
    end
    wait fork;
    wait_idle(100000, "traffic with real-time ports");
    repeat (50) @(posedge clk);
    cnt_freeze();
    cnt_read_all(v);
    cnt_check_windows(v);
    for (int p = 0; p < NPORT; p++) begin
      $display("port %0d %s: %0d bursts, worst %0d cycles, %0d past %0d; counters %0d and %0d", p,
               rt[p] ? "real-time" : "best-effort", cnt_lat_bursts[p], cnt_lat_max[p], cnt_lat_late[p],
               cnt_bound[p], v.rt_lat[p], v.rt_late[p]);
      check(v.rt_lat[p] == (rt[p] ? cnt_lat_max[p] : 0), $sformatf(
            "CNT_RT_LAT %0d %0d, monitor %0d", p, v.rt_lat[p], rt[p] ? cnt_lat_max[p] : 0));
      check(v.rt_late[p] == (rt[p] ? cnt_lat_late[p] : 0), $sformatf(
            "CNT_RT_LATE %0d %0d, monitor %0d", p, v.rt_late[p], rt[p] ? cnt_lat_late[p] : 0));
      if (rt[p]) begin
        late += cnt_lat_late[p];
        in_time += cnt_lat_bursts[p] - cnt_lat_late[p];
      end
    end
    check(late > 0 && in_time > 0, $sformatf("%0d real-time bursts late and %0d in time", late, in_time));
  endtask
