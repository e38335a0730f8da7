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

  // Active timing set, which the power-state monitor below follows
  int cnt_set;
  bit cnt_freq_ack_q;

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
            automatic int span = tset[cnt_set][code == ARD_CMD_REFAB ? ARD_T_RFCAB : ARD_T_RFCPB];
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
            cnt_last_col_span = tset[cnt_set][ARD_T_RTW];
          end
          if (code == ARD_CMD_WR || code == ARD_CMD_MWR) begin
            cnt_last_col_t = cycle;
            cnt_last_col_span = tset[cnt_set][ARD_T_WDLAT] + beats + tset[cnt_set][ARD_T_WTRL];
          end
        end
      end
      if (cycle - cnt_last_col_t <= cnt_last_col_span) cnt_turn_open[cycle] = 1;

      // Log each data beat at the cycle of its command, with the latency of the active set
      if (phy_rd_valid) cnt_rd_beats[cycle-tset[cnt_set][ARD_T_RDLAT]] = 1;
      if (phy_wr_valid) begin
        cnt_wr_beats[cycle-tset[cnt_set][ARD_T_WDLAT]] = 1;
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

  // Power states and frequency switches seen at the PHY and on the APB
  localparam int CNT_EDGE = 4;
  localparam int CNT_WAKE = 12;
  localparam longint CNT_OPEN_END = 64'h7fff_ffff_ffff_ffff;
  bit cnt_in_pd[2];
  bit cnt_in_sr[2];
  longint cnt_sre_at[2];
  longint cnt_col_last[2];
  bit cnt_down[longint];
  longint cnt_power_at[2][4][$];
  longint cnt_ack_at[$];
  longint cnt_sw_lo[$];
  longint cnt_sw_hi[$];
  bit cnt_sw_open;
  bit cnt_sw_acked;
  bit cnt_sw_srx[2];
  longint cnt_act_at[int];
  bit cnt_wanted[longint];

  function automatic int cnt_ranks();
    return cfg_two_ranks ? 2 : 1;
  endfunction

  function automatic bit cnt_all_down();
    bit down = 1;
    for (int r = 0; r < cnt_ranks(); r++) down &= cnt_in_pd[r] || cnt_in_sr[r];
    return down;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        cnt_in_pd[r] = 0;
        cnt_in_sr[r] = 0;
      end
      cnt_sw_open = 0;
      cnt_set = 0;
      cnt_freq_ack_q = 0;
    end else begin
      automatic bit was_down = cnt_all_down();
      automatic bit ack_rise = phy_freq_req && phy_freq_ack && !cnt_freq_ack_q;

      // Take the target set in the cycle the acknowledge rises
      if (ack_rise) cnt_set = phy_freq_set;
      cnt_freq_ack_q = phy_freq_ack;

      if (cnt_mon_on) begin
        // Open a switch window at a FREQ_START write
        if (psel && penable && pready && pwrite && paddr == ARD_REG_CTRL && pwdata[ARD_CTRL_FREQ_START] &&
            !cnt_sw_open) begin
          cnt_sw_open = 1;
          cnt_sw_acked = 0;
          cnt_sw_srx = '{0, 0};
          cnt_sw_lo.push_back(cycle + 1);
        end
        if (ack_rise) begin
          cnt_ack_at.push_back(cycle);
          if (cnt_sw_open) cnt_sw_acked = 1;
        end

        // Follow each rank through PDE, PDX, SRE and SRX
        for (int s = 0; s < 2; s++) begin
          if (phy_cmd_valid[s]) begin
            automatic logic [3:0] code = phy_cmd_code[s*4+:4];
            automatic int r = phy_cmd_rank[s];
            case (code)
              ARD_CMD_RD, ARD_CMD_WR, ARD_CMD_MWR: cnt_col_last[r] = cycle;
              ARD_CMD_PDE: begin
                cnt_in_pd[r] = 1;
                cnt_power_at[r][0].push_back(cycle);
              end
              ARD_CMD_PDX: begin
                cnt_in_pd[r] = 0;
                cnt_power_at[r][1].push_back(cycle);
              end
              ARD_CMD_SRE: begin
                cnt_in_sr[r] = 1;
                cnt_sre_at[r] = cycle;
                cnt_power_at[r][2].push_back(cycle);
              end
              ARD_CMD_SRX: begin
                cnt_in_sr[r] = 0;
                cnt_power_at[r][3].push_back(cycle);
                for (longint c = cnt_sre_at[r]; c < cycle + tset[cnt_set][ARD_T_XSR]; c++)
                cnt_ref_busy[c] = 1;
                if (cnt_sw_open && cnt_sw_acked) cnt_sw_srx[r] = 1;
              end
              default: ;
            endcase
          end
        end
        for (int r = 0; r < cnt_ranks(); r++) if (cnt_in_sr[r]) cnt_ref_busy[cycle] = 1;

        // Mark cycles from an ACT to the next command that closes or uses its bank. An ACT is only
        // issued for a queued access, which stays queued at least that long.
        for (int s = 0; s < 2; s++) begin
          if (phy_cmd_valid[s]) begin
            automatic logic [3:0] code = phy_cmd_code[s*4+:4];
            automatic int key = phy_cmd_rank[s] * 64 + phy_cmd_bg[s*2+:2] * 16 + phy_cmd_ba[s*4+:4];
            automatic bit whole_rank = code == ARD_CMD_PREA || code == ARD_CMD_REFAB || code == ARD_CMD_SRE;
            if (code == ARD_CMD_ACT) cnt_act_at[key] = cycle;
            else if (code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR || code == ARD_CMD_PRE ||
                     whole_rank) begin
              automatic int closed[$];
              foreach (cnt_act_at[k])
              if (k == key || (whole_rank && k / 64 == phy_cmd_rank[s])) begin
                for (longint c = cnt_act_at[k]; c < cycle; c++) cnt_wanted[c] = 1;
                closed.push_back(k);
              end
              foreach (closed[i]) cnt_act_at.delete(closed[i]);
            end
          end
        end

        // Close the switch window XSR after the last SRX, where STATUS.RUNNING rises
        if (cnt_sw_open && cnt_sw_srx[0] && (cnt_sw_srx[1] || !cfg_two_ranks)) begin
          cnt_sw_hi.push_back(cycle + tset[cnt_set][ARD_T_XSR] - 1);
          cnt_sw_open = 0;
        end

        // Mark cycles with every rank down. An access can be queued up to CNT_WAKE + XP cycles before the
        // exit, because the idle page-hit read bound from power-down is 12 + XP cycles.
        if (cnt_all_down()) cnt_down[cycle] = 1;
        else if (was_down)
          for (int k = 1; k <= CNT_WAKE + tset[cnt_set][ARD_T_XP]; k++) cnt_down.delete(cycle - k);
      end
    end
  end

  // Cycles inside a switch window, shrunk by a margin (or widened by a negative one)
  function automatic bit cnt_in_switch(input longint c, input int margin);
    foreach (cnt_sw_lo[i]) begin
      longint hi = (i < cnt_sw_hi.size()) ? cnt_sw_hi[i] : CNT_OPEN_END;
      if (c >= cnt_sw_lo[i] + margin && c <= hi - margin) return 1;
    end
    return 0;
  endfunction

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
  longint cnt_ar_last[NPORT];
  longint cnt_rlast_last[NPORT];

  always @(posedge clk) begin
    if (rst_n && cnt_mon_on) begin
      for (int p = 0; p < NPORT; p++) begin
        if (s_arvalid[p] && s_arready[p]) begin
          automatic longint w;
          automatic longint w_alt;
          automatic longint a = s_araddr[p*33+:33];
          cnt_ar_t[p][s_arid[p*8+:8]].push_back(cycle);
          cnt_ar_last[p] = cycle;
          if (s_arburst[p*2+:2] != ARD_AXI_FIXED && a < data_limit && cnt_burst_bytes > 0) begin
            cnt_read_waste(a, s_arlen[p*8+:8], s_arsize[p*3+:3], s_arburst[p*2+:2], w, w_alt);
            cnt_rd_waste += w;
            cnt_rd_waste_alt += w_alt;
          end
        end
        if (s_rvalid[p] && s_rready[p] && s_rlast[p] && cnt_ar_t[p][s_rid[p*8+:8]].size() > 0) begin
          automatic int lat = int'(cycle - cnt_ar_t[p][s_rid[p*8+:8]].pop_front());
          cnt_lat_bursts[p]++;
          cnt_rlast_last[p] = cycle;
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

  function automatic int cnt_events_in(input longint log[$]);
    int n = 0;
    foreach (log[i])
    foreach (cnt_win_lo[w]) if (log[i] >= cnt_win_lo[w] && log[i] <= cnt_win_hi[w]) n++;
    return n;
  endfunction

  // Read every counter; the low total word first, so the high word is captured with it
  task automatic cnt_read_all(output cnt_set_t v);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    apb_write(ARD_REG_CNT_CTRL, 32'd0);
    cnt_win_open = cnt_ctrl_at;
    $display("cycle %0d: counters run from the write at cycle %0d", cycle, cnt_win_open);
  endtask

  task automatic cnt_freeze();
    /*verilator no_inline_task*/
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

  // Check where the cycles of refreshes, power states and switches went
  task automatic cnt_check_states(input cnt_set_t v);
    /*verilator no_inline_task*/
    longint switch_idle = 0;
    longint may_refresh = 0;
    longint refresh_or_none = 0;
    longint down_idle = 0;
    longint wanted_idle = 0;
    longint wanted_waiting = 0;
    foreach (cnt_win_lo[w])
    for (longint c = cnt_win_lo[w]; c <= cnt_win_hi[w]; c++) begin
      bit in_ref = cnt_ref_busy.exists(c);
      if (cnt_rd_busy.exists(c) || cnt_wr_busy.exists(c)) continue;
      if (cnt_in_switch(c, CNT_EDGE)) switch_idle++;
      if (in_ref || cnt_in_switch(c, -CNT_EDGE)) may_refresh++;
      if (in_ref || cnt_in_switch(c, CNT_EDGE)) refresh_or_none++;
      if (cnt_down.exists(c) && !in_ref && !cnt_in_switch(c, -CNT_EDGE)) down_idle++;
      if (cnt_wanted.exists(c)) begin
        wanted_idle++;
        if (!in_ref && !cnt_in_switch(c, -CNT_EDGE)) wanted_waiting++;
      end
    end
    $display("monitor: idle cycles %0d in switches, %0d in refresh or switch windows, %0d with all ranks down",
             switch_idle, may_refresh, down_idle);
    check(v.idle[0] >= switch_idle, $sformatf("idle refresh %0d, %0d idle cycles inside frequency switches",
                                              v.idle[0], switch_idle));
    check(v.idle[0] <= may_refresh, $sformatf(
          "idle refresh %0d, only %0d idle cycles in refresh or switch windows", v.idle[0], may_refresh));
    check(v.idle[0] + v.idle[4] >= refresh_or_none, $sformatf(
          "idle refresh %0d and no request %0d, %0d idle cycles in refresh, self-refresh or switch windows",
          v.idle[0], v.idle[4], refresh_or_none));
    check(v.idle[4] >= down_idle, $sformatf(
          "idle no request %0d, %0d idle cycles with every rank powered down", v.idle[4], down_idle));

    // Idle cycles with an activated access waiting are never counted as no request
    $display("monitor: %0d idle cycles with an access waiting after its ACT, %0d outside refresh and switches",
             wanted_idle, wanted_waiting);
    check(v.total - v.rd_data - v.wr_data - v.idle[4] >= wanted_idle, $sformatf(
          "idle no request %0d leaves fewer than the %0d idle cycles with an access waiting", v.idle[4],
          wanted_idle));
    check(v.idle[1] + v.idle[2] + v.idle[3] >= wanted_waiting, $sformatf(
          "turnaround, bank conflict and command bus %0d, %0d idle cycles with an access waiting",
          v.idle[1] + v.idle[2] + v.idle[3], wanted_waiting));
  endtask

  // Check a frozen set against the monitors over the windows counted so far
  task automatic cnt_check_windows(input cnt_set_t v);
    /*verilator no_inline_task*/
    longint cycles = 0;
    longint sum;
    longint rd_busy = cnt_sum_in(cnt_rd_busy, 0);
    longint wr_busy = cnt_sum_in(cnt_wr_busy, 0);
    longint rd_beats = cnt_sum_in(cnt_rd_beats, 0);
    longint wr_beats = cnt_sum_in(cnt_wr_beats, 0);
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
    if (!cnt_quiesce_seen) cnt_check_states(v);
    check(v.ecc_ce == 0 && v.ecc_ue == 0, $sformatf("ECC counters %0d and %0d with no error placed",
                                                    v.ecc_ce, v.ecc_ue));
  endtask

  // Start random traffic on every port
  task automatic cnt_traffic(input int per_port);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    cnt_set_t v;
    cnt_set_t again;
    logic [31:0] lo;
    logic [31:0] hi;
    longint lo_at;
    logic [31:0] bound;
    if ($test$plusargs("cnt_power")) begin
      test_cnt_power();
      return;
    end
    cnt_mon_on = 1;
    cfg_two_ranks = $test$plusargs("two_ranks");
    cfg_ref_pb = $test$plusargs("per_bank");
    if ($test$plusargs("cnt_ecc")) begin
      ecc_bring_up();
      wait_set_class(ARD_CLASS_LL);
      wait_start();
    end else begin
      bring_up();
    end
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
    if (cfg_ecc) wait_finish();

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

  // Start random traffic on a few ports, odd ports on rank 1 when there are two ranks
  task automatic cnt_burst_traffic(input int ports, input int per_port);
    for (int i = 0; i < ports; i++) begin
      automatic int pp = (ports == NPORT) ? i : $urandom_range(NPORT - 1);
      automatic longint base = ((pp % 2 && cfg_two_ranks) ? capacity / 2 : 0) + 64'h100_0000 +
          pp * 64'h40_0000;
      fork
        random_traffic(pp, per_port, 64'h40_0000, base);
      join_none
    end
  endtask

  // Bursts separated by gaps that alternate between power-down and self-refresh lengths
  task automatic cnt_power_bursts(input int bursts, input int pd_idle, input int sr_idle);
    /*verilator no_inline_task*/
    for (int b = 0; b < bursts; b++) begin
      int gap = (b % 2) ? $urandom_range(sr_idle + 200, 2 * sr_idle + 200) :
          $urandom_range(pd_idle + 20, 6 * pd_idle);
      cnt_burst_traffic($urandom_range(1, 3), $urandom_range(4, 30));
      wait fork;
      wait_idle(50000, "burst");
      repeat (gap) @(posedge clk);
    end
    $display("cycle %0d: %0d bursts done at set %0d", cycle, bursts, cnt_set);
  endtask

  // Switch under traffic on every port, with the counters frozen and checked while the queues drain
  task automatic cnt_switch_frozen(input int target);
    /*verilator no_inline_task*/
    cnt_set_t v;
    cnt_set_t again;
    logic [31:0] status;
    logic [31:0] ints;
    longint start;
    int polls = 0;
    cnt_burst_traffic(NPORT, 60);
    repeat ($urandom_range(400, 1200)) @(posedge clk);
    apb_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_FREQ_DONE);
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (target << ARD_CTRL_FREQ_TARGET_LSB));
    start = cycle;
    $display("cycle %0d: switch to set %0d started under traffic", cycle, target);

    // Freeze inside the switch
    repeat ($urandom_range(10, 60)) @(posedge clk);
    cnt_freeze();
    check(cnt_in_switch(cnt_ctrl_at, 0), $sformatf("the freeze at cycle %0d falls inside the switch",
                                                   cnt_ctrl_at));
    cnt_read_all(v);
    cnt_check_windows(v);
    repeat (200) @(posedge clk);
    cnt_read_all(again);
    check(cnt_same(v, again), "a frozen set reads the same 200 cycles later during a switch");
    cnt_resume();

    // Wait for the switch to finish
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while ((status[ARD_STATUS_FREQ_BUSY] || status[5:4] != target) && polls < 10000);
    apb_read(ARD_REG_INT_STATUS, ints);
    $display("cycle %0d: switch to set %0d ended after %0d cycles, STATUS 0x%08h", cycle, target,
             cycle - start, status);
    check(!status[ARD_STATUS_FREQ_BUSY] && status[5:4] == target && status[ARD_STATUS_RUNNING], $sformatf(
          "STATUS after the switch to set %0d: 0x%08h", target, status));
    check(ints[ARD_INT_FREQ_DONE], $sformatf("INT_STATUS.FREQ_DONE after the switch to set %0d", target));
    check(cnt_set == target, $sformatf("handshake monitor on set %0d after the switch to set %0d", cnt_set,
                                       target));
    wait fork;
    wait_idle(100000, "traffic across the switch");
  endtask

  // Differences of the seven categories between two frozen sets
  function automatic void cnt_delta(input cnt_set_t opening, input cnt_set_t closing, output longint d[7]);
    d[0] = closing.rd_data - opening.rd_data;
    d[1] = closing.wr_data - opening.wr_data;
    for (int k = 0; k < 5; k++) d[2+k] = closing.idle[k] - opening.idle[k];
  endfunction

  // Switch without traffic in a window of its own, then idle long enough for self-refresh. The switch
  // cycles must count as refresh and every other cycle as no request, power states included.
  task automatic cnt_switch_idle(input int target, input int sr_idle);
    /*verilator no_inline_task*/
    cnt_set_t opening;
    cnt_set_t closing;
    longint d[7];
    longint lo;
    longint hi;
    longint in_switch = 0;
    longint least = 0;
    longint most = 0;
    bit done;
    cnt_read_all(opening);
    cnt_resume();
    repeat (50) @(posedge clk);
    freq_switch_to(target, 40000, done);

    // Allow for the eight refreshes that are pulled in ahead of each SRE
    repeat (sr_idle + 9 * tset[target][ARD_T_RFCAB] + 200) @(posedge clk);
    cnt_freeze();
    cnt_read_all(closing);
    cnt_delta(opening, closing, d);
    lo = cnt_win_lo[$];
    hi = cnt_win_hi[$];
    for (longint c = lo; c <= hi; c++) begin
      in_switch += cnt_in_switch(c, 0);
      least += cnt_in_switch(c, CNT_EDGE);
      most += cnt_in_switch(c, -CNT_EDGE);
    end
    $display("idle switch window: %0d cycles, %0d inside the switch; refresh %0d, no request %0d, others %0d",
             hi - lo + 1, in_switch, d[2], d[6], d[0] + d[1] + d[3] + d[4] + d[5]);
    check(d[0] + d[1] + d[3] + d[4] + d[5] == 0, "an idle switch window counts only refresh and no request");
    check(d[2] >= least && d[2] <= most, $sformatf("idle switch refresh %0d, switch cycles %0d (%0d to %0d)",
                                                   d[2], in_switch, least, most));
    check(d[2] + d[6] == hi - lo + 1, $sformatf("idle switch window %0d cycles, refresh and no request %0d",
                                               hi - lo + 1, d[2] + d[6]));
    for (int r = 0; r < cnt_ranks(); r++)
    check(cnt_power_at[r][2].size() > 0 && cnt_power_at[r][2][$] > cnt_sw_hi[$], $sformatf(
          "rank %0d entered self-refresh after the idle switch", r));
  endtask

  // One read to rank 0 in self-refresh, in a window of its own. The XSR cycles after its SRX must
  // count as refresh, and no more than the cycles from its AR to its RLAST.
  task automatic cnt_wake_read();
    /*verilator no_inline_task*/
    cnt_set_t opening;
    cnt_set_t closing;
    longint d[7];
    longint ar_at;
    longint rlast_at;
    longint srx_at;
    int xsr = tset[cnt_set][ARD_T_XSR];
    int srx_count = cnt_power_at[0][3].size();
    check(cnt_in_sr[0], "rank 0 in self-refresh before the wake-up read");
    cnt_read_all(opening);
    cnt_resume();
    repeat (20) @(posedge clk);
    post_read(0, 64'h100_0000, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(5000, "wake-up read");
    repeat (50) @(posedge clk);
    cnt_freeze();
    cnt_read_all(closing);
    cnt_delta(opening, closing, d);
    ar_at = cnt_ar_last[0];
    rlast_at = cnt_rlast_last[0];
    check(cnt_power_at[0][3].size() == srx_count + 1, "one SRX for the wake-up read");
    srx_at = cnt_power_at[0][3][$];
    $display("wake-up read: AR at %0d, SRX at %0d, XSR %0d, RLAST at %0d", ar_at, srx_at, xsr, rlast_at);
    $display("wake-up read: refresh %0d, no request %0d, others %0d", d[2], d[6], d[3] + d[4] + d[5]);
    check(ar_at < srx_at && srx_at < rlast_at, "the wake-up read arrived in self-refresh");
    check(d[0] == (cfg_bl32 ? 4 : 2) && d[1] == 0, $sformatf("wake-up read data %0d, write data %0d", d[0],
                                                            d[1]));
    check(d[2] >= xsr && d[2] <= rlast_at - ar_at + 1, $sformatf(
          "wake-up read refresh %0d, XSR %0d, AR to RLAST %0d cycles", d[2], xsr, rlast_at - ar_at + 1));

    // With one rank the refresh ends with XSR, while a second rank still in self-refresh extends it
    if (cfg_two_ranks && cnt_in_sr[1])
      check(d[3] + d[4] + d[5] == 0, $sformatf("wake-up read with rank 1 in self-refresh, others %0d",
                                               d[3] + d[4] + d[5]));
    if (!cfg_two_ranks)
      check(d[2] <= srx_at + xsr - ar_at, $sformatf(
            "wake-up read refresh %0d, AR to the end of XSR %0d cycles", d[2], srx_at + xsr - ar_at));
  endtask

  // One read to rank 0 in power-down, in a window of its own. Its wait counts as command bus or bank
  // conflict, or as refresh while rank 1 stays in self-refresh, because that cause covers either rank.
  task automatic cnt_pd_read(input int pd_idle, input int sr_idle);
    /*verilator no_inline_task*/
    cnt_set_t opening;
    cnt_set_t closing;
    longint d[7];
    longint lo;
    longint hi;
    longint ref_cycles = 0;
    longint acts = 0;
    int xp = tset[cnt_set][ARD_T_XP];
    int pdx_count = cnt_power_at[0][1].size();
    int srx_other = cfg_two_ranks ? cnt_power_at[1][3].size() : 0;
    bit other_sr = cfg_two_ranks && cnt_in_sr[1];
    longint idle_from = cnt_rlast_last[0];
    longint limit = idle_from + pd_idle + tset[cnt_set][ARD_T_RC] + 20;
    longint pde_at = -1;

    // The idle count starts when the last access leaves the queue at its column command, so the PDE can
    // come before that access's RLAST, once the data bus is idle
    longint queued_until = cnt_col_last[0];

    // Wait for power-down, due PD_IDLE cycles after the last access once its bank timers have run out
    while (!cnt_in_pd[0] && !cnt_in_sr[0] && cycle < limit + sr_idle + 9 * tset[cnt_set][ARD_T_RFCAB])
      @(posedge clk);
    for (int i = 0; i < cnt_power_at[0][0].size(); i++)
    if (pde_at < 0 && cnt_power_at[0][0][i] > queued_until) pde_at = cnt_power_at[0][0][i];
    $display("cycle %0d: rank 0 idle from cycle %0d (last column command at %0d), PDE at %0d, due by %0d, %s",
             cycle, idle_from, queued_until, pde_at, limit,
             cnt_in_pd[0] ? "in power-down" : cnt_in_sr[0] ? "in self-refresh" : "awake");
    check(pde_at > 0 && pde_at <= limit, $sformatf(
          "rank 0 idle from cycle %0d (PD_IDLE %0d, RC %0d) enters power-down by cycle %0d, PDE seen at %0d",
          idle_from, pd_idle, tset[cnt_set][ARD_T_RC], limit, pde_at));

    // Turn self-refresh off and wake rank 0 again, so that it can still reach power-down for the read below
    if (!cnt_in_pd[0]) begin
      int waited = 0;
      apb_write(ARD_REG_PWR, pd_idle);
      post_read(0, 64'h100_0000, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read with self-refresh off");
      while (!cnt_in_pd[0] && waited < 9 * tset[cnt_set][ARD_T_RFCAB] + 1000) begin
        @(posedge clk);
        waited++;
      end
      $display("cycle %0d: rank 0 %s %0d cycles after a read with self-refresh off", cycle,
               cnt_in_pd[0] ? "in power-down" : "still awake", waited);
      check(cnt_in_pd[0], "rank 0 reaches power-down with self-refresh off");
      if (!cnt_in_pd[0]) return;
    end
    pdx_count = cnt_power_at[0][1].size();
    srx_other = cfg_two_ranks ? cnt_power_at[1][3].size() : 0;
    other_sr = cfg_two_ranks && cnt_in_sr[1];

    // Count one read from power-down in a window of its own
    cnt_read_all(opening);
    cnt_resume();
    repeat (20) @(posedge clk);
    post_read(0, 64'h100_0000, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(5000, "read from power-down");
    repeat (10) @(posedge clk);
    cnt_freeze();
    cnt_read_all(closing);
    cnt_delta(opening, closing, d);
    lo = cnt_win_lo[$];
    hi = cnt_win_hi[$];
    for (longint c = lo; c <= hi; c++) begin
      ref_cycles += cnt_ref_busy.exists(c);
      if (cnt_ev_acts.exists(c)) acts += cnt_ev_acts[c];
    end
    $display("power-down read: %0d ACT, %0d cycles in refresh windows; refresh %0d, bank %0d, command %0d",
             acts, ref_cycles, d[2], d[4], d[5]);
    check(cnt_power_at[0][1].size() == pdx_count + 1, "one PDX for the read");
    check(d[0] == (cfg_bl32 ? 4 : 2) && d[1] == 0, $sformatf("power-down read data %0d, write data %0d", d[0],
                                                            d[1]));
    if (other_sr && cnt_power_at[1][3].size() == srx_other) begin
      check(d[2] >= xp && d[3] + d[4] + d[5] == 0, $sformatf(
            "power-down read with rank 1 in self-refresh: refresh %0d (XP %0d), others %0d", d[2], xp,
            d[3] + d[4] + d[5]));
    end else begin
      check(ref_cycles > 0 || d[2] == 0, $sformatf("power-down read refresh %0d outside refresh windows", d[2]));
      check(d[4] + d[5] >= xp && (acts > 0 || d[4] == 0), $sformatf(
            "power-down read with %0d ACT: bank conflict %0d, command bus %0d, XP %0d", acts, d[4], d[5], xp));
    end
  endtask

  // Idle gaps for power-down and self-refresh, and two switches, all inside the counted windows
  task automatic test_cnt_power();
    /*verilator no_inline_task*/
    cnt_set_t v;
    int pd_idle = 24;
    int sr_idle = 400;
    int ranks;
    int acks;
    bit done;
    string kinds[4] = '{"PDE", "PDX", "SRE", "SRX"};
    cnt_mon_on = 1;
    cfg_two_ranks = $test$plusargs("two_ranks");
    cfg_ref_pb = $test$plusargs("per_bank");
    ranks = cfg_two_ranks ? 2 : 1;
    bring_up();
    apb_write(ARD_REG_PWR, (sr_idle << ARD_PWR_SR_IDLE_LSB) | pd_idle);
    random_knobs();
    cnt_start();

    // Run at set 0, switch to set 2, run, switch to set 1, run
    cnt_power_bursts(6, pd_idle, sr_idle);
    cnt_switch_frozen(2);
    cnt_power_bursts(6, pd_idle, sr_idle);
    $display("cycle %0d: switch to set 1 under traffic", cycle);
    cnt_burst_traffic(NPORT, 40);
    repeat ($urandom_range(300, 900)) @(posedge clk);
    freq_switch_to(1, 40000, done);
    wait fork;
    wait_idle(100000, "traffic across the second switch");
    cnt_power_bursts(4, pd_idle, sr_idle);

    // Close the last window and check it
    repeat (100) @(posedge clk);
    cnt_freeze();
    cnt_read_all(v);
    cnt_check_windows(v);

    // Check the stimulus reached every state inside the windows
    for (int r = 0; r < ranks; r++)
    for (int k = 0; k < 4; k++) begin
      int n = cnt_events_in(cnt_power_at[r][k]);
      $display("monitor: rank %0d, %0d %s in the windows", r, n, kinds[k]);
      check(n > 0, $sformatf("rank %0d issued no %s inside the counted windows", r, kinds[k]));
    end
    // The first switch may complete while the counters are frozen, the second runs inside the last window
    acks = cnt_events_in(cnt_ack_at);
    $display("monitor: %0d frequency acknowledges, %0d inside the counted windows", cnt_ack_at.size(), acks);
    check(cnt_ack_at.size() == 2 && acks >= 1, $sformatf(
          "%0d frequency acknowledges, %0d inside the counted windows, for 2 switches", cnt_ack_at.size(),
          acks));
    check(v.rd_data > 0 && v.wr_data > 0, "read and write data counted");
    for (int k = 0; k < 5; k++)
    check(v.idle[k] > 0, $sformatf("no cycle counted as idle %s", cnt_idle_name[k]));

    // Add windows for an idle switch back to set 0 and for reads that wake rank 0
    cnt_switch_idle(0, sr_idle);
    cnt_wake_read();
    cnt_pd_read(pd_idle, sr_idle);
    cnt_read_all(v);
    cnt_check_windows(v);
  endtask

  // Keep ports posting reads from a list of addresses until told to stop
  task automatic cnt_read_stream(input int p, input longint base, input longint step, input int count);
    /*verilator no_inline_task*/
    int k = 0;
    while (!traffic_stop) begin
      post_read(p, base + (k % count) * step, 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  task automatic cnt_write_stream(input int p, input longint base, input longint step, input int count);
    /*verilator no_inline_task*/
    int k = 0;
    while (!traffic_stop) begin
      post_write(p, base + (k % count) * step, 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // Hold a quiesce in the middle of a run, with reads waiting at the ports
  task automatic cnt_quiesce(input int run);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
