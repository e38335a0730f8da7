// Repeated initialization against an interval end and a fresh access

  localparam int RACE_PD_IDLE = 48;

  // Watch every repeated initialization: the guard after the rise of phy_init_start, the column commands
  // up to the last command of the mode-register table, and rank 0's refresh count from the start point of
  // the last frequency switch
  bit race_watch;
  bit race_start_q;
  int race_guard;
  int race_table_len;
  longint race_rise_t = -1;
  int race_table_cmds;
  longint race_table_end = -1;
  int race_guard_hits;
  int race_column_hits;
  longint race_first_rd_t = -1;
  longint race_first_wr_t = -1;
  longint race_mark_t = -1;

  bit race_counting;
  bit race_idle;
  int race_limit;
  int race_len;
  longint race_next_end;
  longint race_last_end = -100000;
  int race_owed;
  int race_owed_peak;
  int race_owed_low;
  int race_ends;
  int race_refs;
  bit race_over;
  int race_bound_hits;
  int race_rise_owed;
  longint race_rise_end_gap;
  longint race_rise_next_gap;
  bit race_rise_counted;
  longint race_first_after_rise = -1;

  // Last AR and AW handshake cycle of every port
  longint race_ar_t[NPORT];
  longint race_aw_t[NPORT];

  function automatic int larger(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Longest distance of the rules table for one set, with B = 4
  function automatic int spec_guard(input int set);
    int longest = 0;
    int write_close = tset[set][ARD_T_WDLAT] + 4 + tset[set][ARD_T_WR];
    int read_close = 4 + tset[set][ARD_T_RTP];
    int bank_rules[10] = '{ARD_T_RCD, ARD_T_RPPB, ARD_T_RPAB, ARD_T_RAS, ARD_T_RC, ARD_T_RRDL, ARD_T_RRDS,
                           ARD_T_FAW, ARD_T_CCDMW, ARD_T_RTW};
    int rank_rules[8] = '{ARD_T_RFCAB, ARD_T_RFCPB, ARD_T_PBR2PBR, ARD_T_MRW, ARD_T_MRD, ARD_T_SR, ARD_T_XSR,
                          ARD_T_XP};

    // Take the single-field rules
    foreach (bank_rules[i]) longest = larger(longest, tset[set][bank_rules[i]]);
    foreach (rank_rules[i]) longest = larger(longest, tset[set][rank_rules[i]]);

    // Take the rules with the burst and the latencies
    longest = larger(longest, larger(4, tset[set][ARD_T_CCDL]));
    longest = larger(longest, larger(4, tset[set][ARD_T_CCDS]));
    longest = larger(longest, tset[set][ARD_T_WDLAT] + 4 + tset[set][ARD_T_WTRL]);
    longest = larger(longest, tset[set][ARD_T_WDLAT] + 4 + tset[set][ARD_T_WTRS]);
    longest = larger(longest, 4 + tset[set][ARD_T_RKRD]);
    longest = larger(longest, 4 + tset[set][ARD_T_RKWR]);
    longest = larger(longest, larger(write_close, read_close));

    // Close a bank by auto-precharge, then precharge it
    longest = larger(longest, larger(tset[set][ARD_T_RAS], larger(write_close, read_close)) + tset[set][ARD_T_RPPB]);
    return longest;
  endfunction

  // Interval of the refresh count in one set
  function automatic int race_interval(input int set);
    return tset[set][cfg_ref_pb ? ARD_T_REFIPB : ARD_T_REFI];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      race_counting = 0;
    end else begin
      automatic bit rise = phy_init_start && !race_start_q;

      for (int p = 0; p < NPORT; p++) begin
        if (s_arvalid[p] && s_arready[p]) race_ar_t[p] = cycle;
        if (s_awvalid[p] && s_awready[p]) race_aw_t[p] = cycle;
      end

      // End an interval of rank 0
      if (race_watch && race_counting && cycle == race_next_end) begin
        race_owed++;
        race_ends++;
        race_last_end = cycle;
        race_next_end += race_len;
      end

      // Open the guard and the table window; the interval in progress keeps its length
      if (race_watch && rise) begin
        race_rise_t = cycle;
        race_table_cmds = 0;
        race_table_end = -1;
        race_rise_counted = race_counting;
        race_rise_owed = race_owed;
        race_rise_end_gap = cycle - race_last_end;
        race_rise_next_gap = race_next_end - cycle;
        race_first_after_rise = -1;
        race_mark_t = -1;
        if (race_counting) race_len = race_interval(0);
      end

      for (int s = 0; s < 2; s++) begin
        if (race_watch && phy_cmd_valid[s]) begin
          automatic int code = phy_cmd_code[s*ARD_CMD_W+:ARD_CMD_W];
          automatic int r = phy_cmd_rank[s];
          automatic bit column = (code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR);

          if (race_rise_t >= 0 && race_first_after_rise < 0) race_first_after_rise = cycle - race_rise_t;
          if (race_rise_t >= 0 && cycle - race_rise_t < race_guard) begin
            race_guard_hits++;
            fail($sformatf("command %0d to rank %0d %0d cycles after the rise of phy_init_start, inside the guard of %0d",
                           code, r, cycle - race_rise_t, race_guard));
          end
          if (race_rise_t >= 0 && race_table_end < 0) begin
            if (column) begin
              race_column_hits++;
              fail($sformatf("column command %0d to rank %0d %0d cycles after the rise of phy_init_start, before the end of the table",
                             code, r, cycle - race_rise_t));
            end
            if (code == ARD_CMD_MRW || code == ARD_CMD_MRR) begin
              race_table_cmds++;
              if (race_table_cmds == race_table_len) race_table_end = cycle;
            end
          end
          if (race_mark_t >= 0 && cycle > race_mark_t) begin
            if (code == ARD_CMD_RD && race_first_rd_t < 0) race_first_rd_t = cycle;
            if ((code == ARD_CMD_WR || code == ARD_CMD_MWR) && race_first_wr_t < 0) race_first_wr_t = cycle;
          end

          // Count rank 0's refreshes, suspend at SRE and restart the count the cycle before a switch's SRX
          if (r == 0) begin
            if (code == (cfg_ref_pb ? ARD_CMD_REFPB : ARD_CMD_REFAB)) begin
              race_owed--;
              race_refs++;
            end
            if (code == ARD_CMD_SRE) race_counting = 0;
            if (code == ARD_CMD_SRX) begin
              race_counting = 1;
              race_len = race_interval(u_dram.active_set);
              race_next_end = cycle - 1 + race_len;
              race_owed = 0;
            end
          end
        end
      end

      // Hold the owed count within max(L, 1) and -L, and at 0 or above while the rank is idle with power-down
      // enabled, because it then pulls in no refresh
      if (race_watch && race_counting) begin
        automatic int high = (race_limit > 1) ? race_limit : 1;
        automatic int low = race_idle ? 0 : -race_limit;
        if (race_owed > race_owed_peak) race_owed_peak = race_owed;
        if (race_owed < race_owed_low) race_owed_low = race_owed;
        if (race_owed > high || race_owed < low) begin
          if (!race_over) begin
            race_bound_hits++;
            fail($sformatf("rank 0 owes %0d refreshes, outside %0d to %0d (last interval end %0d, phy_init_start rose %0d)",
                           race_owed, low, high, race_last_end, race_rise_t));
          end
          race_over = 1;
        end else begin
          race_over = 0;
        end
      end
    end
    race_start_q = phy_init_start;
  end

  // Wait for the rise of phy_init_start, then for the end of the initialization
  task automatic race_wait_init(input bit quiesced, input longint rise_after, output logic [31:0] status);
    /*verilator no_inline_task*/
    int polls = 0;
    longint start = cycle;
    while (race_rise_t <= rise_after && cycle - start < 2000) @(posedge clk);
    check(race_rise_t > rise_after, "phy_init_start rose after INIT_START");
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while ((status[ARD_STATUS_INIT_BUSY] || (!quiesced && !status[ARD_STATUS_RUNNING])) && polls < 2000);
    check(!status[ARD_STATUS_INIT_BUSY], $sformatf("initialization ended, STATUS 0x%08h", status));
    if (quiesced) begin
      race_idle = 0;
      apb_write(ARD_REG_CTRL, 32'd0);
      polls = 0;
      do begin
        apb_read(ARD_REG_STATUS, status);
        polls++;
      end while (!status[ARD_STATUS_RUNNING] && polls < 2000);
    end
    check(status[ARD_STATUS_RUNNING], $sformatf("STATUS.RUNNING after initialization, STATUS 0x%08h", status));
    u_dram.running_seen();
  endtask

  // Check that the table reached rank 0 and set 0 is active
  task automatic race_check_table(input logic [7:0] op, input logic [31:0] status);
    /*verilator no_inline_task*/
    logic [31:0] mrr;
    check(race_table_end >= 0, $sformatf("%0d of %0d table commands after the rise of phy_init_start",
                                         race_table_cmds, race_table_len));
    check(u_dram.mr[0][1] == op, $sformatf("rank 0 MR 1 holds 0x%02h, expected 0x%02h", u_dram.mr[0][1], op));
    apb_read(ARD_REG_MRR_DATA, mrr);
    check(mrr[ARD_MRR_VALID] && mrr[7:0] == (8'd5 ^ 8'ha5), $sformatf("MRR_DATA 0x%0h after the table", mrr));
    check(status[ARD_STATUS_ACTIVE_SET_LSB+:2] == 0 && u_dram.active_set == 0, $sformatf(
          "STATUS.ACTIVE_SET %0d and device set %0d after the initialization, expected 0",
          status[ARD_STATUS_ACTIVE_SET_LSB+:2], u_dram.active_set));
  endtask

  // Let the PHY answer at once, or a number of cycles after the rise
  function automatic string race_phy(input int delay);
    u_dram.init_done_hold = (delay == 0);
    u_dram.init_delay = delay;
    return (delay == 0) ? "at once" : $sformatf("after %0d cycles", delay);
  endfunction

  // Switch to set 2, quiesce, and write CTRL with QUIESCE and INIT_START so that its access phase comes
  // offset cycles after an end of rank 0's refresh interval
  task automatic interval_end_round(input int offset, input int phy_delay, input logic [7:0] op);
    /*verilator no_inline_task*/
    logic [31:0] status;
    bit done;
    int polls = 0;
    int violations;
    longint target_end;
    bit write_list[8];
    logic [11:0] addr_list[8];
    logic [31:0] data_list[8];
    int gap[8];
    logic [31:0] rdata_list[8];
    longint access_cycle[8];
    string phy = race_phy(phy_delay);

    freq_switch_to(2, 20000, done);
    check(race_counting, "rank 0's refresh count restarted by the switch");

    // Leave a few accesses queued or waiting at the ports
    for (int p = 0; p < 4; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 3, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    repeat (40) @(posedge clk);
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_QUIESCED] && polls < 4000);
    check(status[ARD_STATUS_QUIESCED] && status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY], $sformatf(
          "STATUS.QUIESCED with both queues empty, STATUS 0x%08h", status));
    apb_write(ARD_REG_MRW_BASE + 0, {8'd12, op, 8'd1, 6'd0, 2'b01});

    // Let the idle count of rank 0 pass PD_IDLE before the pull-in check starts
    repeat (RACE_PD_IDLE) @(posedge clk);
    race_idle = 1;

    // Place the access phase against the next interval end far enough ahead
    @(negedge clk);
    target_end = race_next_end;
    while (target_end + offset < cycle + 4) target_end += race_len;
    write_list[0] = 1;
    addr_list[0] = ARD_REG_CTRL;
    data_list[0] = (32'd1 << ARD_CTRL_INIT_START) | (32'd1 << ARD_CTRL_QUIESCE);
    gap[0] = int'(target_end + offset - cycle - 2);
    violations = u_dram.violations;
    u_apb.run_list(1, write_list, addr_list, data_list, gap, rdata_list, access_cycle);
    check(access_cycle[0] == target_end + offset, $sformatf("INIT_START written in cycle %0d, planned %0d",
                                                            access_cycle[0], target_end + offset));

    race_wait_init(1, access_cycle[0] - 1, status);
    $display("cycle %0d: INIT_START %0d cycles from the interval end at %0d, phy_init_start %0d cycles from it, %0d after the last end and %0d before the next, owed %0d at the rise, PHY %s, first command %0d after the rise",
             cycle, access_cycle[0] - target_end, target_end, race_rise_t - target_end, race_rise_end_gap,
             race_rise_next_gap, race_rise_owed, phy, race_first_after_rise);
    check(race_rise_counted, "rank 0's refresh count known at the rise of phy_init_start");
    check(race_rise_end_gap > 3, $sformatf("an interval ended %0d cycles before the rise of phy_init_start",
                                           race_rise_end_gap));
    check(race_rise_owed <= 0, $sformatf("rank 0 owes %0d refreshes at the rise of phy_init_start",
                                         race_rise_owed));
    race_check_table(op, status);
    check(u_dram.violations == violations, $sformatf(
          "%0d device-model violations from the initialization on, the last %s", u_dram.violations - violations,
          u_dram.last_rule));
    wait fork;
    wait_idle(50000, "accesses held across the initialization");
  endtask

  task automatic test_reinit_interval_end();
    /*verilator no_inline_task*/
    int rounds = 660;
    int offset_lo = -28;
    int offset_hi = 4;
    int phy_delays[3] = '{0, 20, 400};
    int span;
    int near = 0;

    cfg_ref_pb = 1;
    cfg_ref_limit = 1;
    void'($value$plusargs("ref_limit=%d", cfg_ref_limit));
    void'($value$plusargs("rounds=%d", rounds));
    span = offset_hi - offset_lo + 1;
    race_limit = cfg_ref_limit;
    race_guard = spec_guard(0);
    race_table_len = 3;
    $display("test reinit_interval_end: per-bank refresh, REF.LIMIT %0d, set 2 REFIPB %0d, guard %0d, %0d rounds",
             cfg_ref_limit, tset[2][ARD_T_REFIPB], race_guard, rounds);

    set_all_knobs(0, 0, 0, 100, 100, 8);
    bring_up();
    apb_write(ARD_REG_PWR, RACE_PD_IDLE << ARD_PWR_PD_IDLE_LSB);
    race_owed_peak = 0;
    race_owed_low = 0;
    race_watch = 1;

    // Sweep the offsets, with the PHY answering at once, after 20 cycles and after 400 cycles in turn
    for (int i = 0; i < rounds; i++) begin
      automatic int offset = offset_lo + i % span;
      automatic int phy_delay = phy_delays[(i / span) % 3];
      $display("cycle %0d: round %0d, INIT_START %0d cycles from an interval end", cycle, i, offset);
      interval_end_round(offset, phy_delay, 8'h40 + 8'(i));
      if (race_rise_end_gap <= 8 || race_rise_next_gap <= 8) near++;
    end

    // Run checked traffic on set 0 after the last round
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 30, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(50000, "traffic after the last initialization");
    repeat (2 * race_interval(0)) @(posedge clk);
    $display("cycle %0d: %0d rounds, %0d with phy_init_start within 8 cycles of an interval end, %0d ends and %0d refreshes counted, owed %0d to %0d",
             cycle, rounds, near, race_ends, race_refs, race_owed_low, race_owed_peak);
    check(u_dram.reinits == rounds, $sformatf("%0d repeated initializations at the device", u_dram.reinits));
    check(race_bound_hits == 0 && race_guard_hits == 0 && race_column_hits == 0, $sformatf(
          "%0d owed-count, %0d guard and %0d column-command failures", race_bound_hits, race_guard_hits,
          race_column_hits));
  endtask

  // Present an AR and an AW in one cycle and write CTRL.INIT_START without a quiesce offset cycles after
  // their handshake
  task automatic insert_round(input int offset, input int phy_delay, input int index);
    /*verilator no_inline_task*/
    localparam int LEAD = 3;
    logic [31:0] status;
    logic [7:0] op = 8'h80 + 8'(index);
    longint handshake;
    bit write_list[8];
    logic [11:0] addr_list[8];
    logic [31:0] data_list[8];
    int gap[8];
    logic [31:0] rdata_list[8];
    longint access_cycle[8];
    int violations = u_dram.violations;
    string phy = race_phy(phy_delay);

    apb_write(ARD_REG_MRW_BASE + 0, {8'd12, op, 8'd1, 6'd0, 2'b01});
    repeat (30) @(posedge clk);

    // Post both LEAD cycles ahead, so each handshake falls in the cycle after the next LEAD edges
    @(negedge clk);
    handshake = cycle + LEAD + 1;
    race_mark_t = cycle;
    race_first_rd_t = -1;
    race_first_wr_t = -1;
    fork
      begin
        repeat (LEAD) @(negedge clk);
        post_read(2, insert_read_addr(index), 3, 4, ARD_AXI_INCR, 3);
        post_write(5, insert_write_addr(index), 3, 4, ARD_AXI_INCR, 4);
      end
    join_none
    write_list[0] = 1;
    addr_list[0] = ARD_REG_CTRL;
    data_list[0] = 32'd1 << ARD_CTRL_INIT_START;
    gap[0] = int'(handshake + offset - cycle - 2);
    u_apb.run_list(1, write_list, addr_list, data_list, gap, rdata_list, access_cycle);
    check(access_cycle[0] == handshake + offset, $sformatf("INIT_START written in cycle %0d, planned %0d",
                                                           access_cycle[0], handshake + offset));

    race_wait_init(0, access_cycle[0] - 1, status);
    wait fork;
    check(race_ar_t[2] == handshake && race_aw_t[5] == handshake, $sformatf(
          "AR handshake in cycle %0d and AW handshake in cycle %0d, planned %0d", race_ar_t[2], race_aw_t[5],
          handshake));
    wait_idle(20000, "the read and the write across the initialization");
    $display("cycle %0d: INIT_START %0d cycles after the AR and AW handshake, PHY %s: phy_init_start %0d cycles after the handshake, table ends %0d after it, %s",
             cycle, offset, phy, race_rise_t - handshake, race_table_end - handshake,
             $sformatf("RD %s, WR %s", (race_first_rd_t < 0) ? "after the table" : $sformatf(
                       "%0d after the handshake", race_first_rd_t - handshake), (race_first_wr_t < 0) ?
                       "after the table" : $sformatf("%0d after the handshake", race_first_wr_t - handshake)));
    race_check_table(op, status);
    check(u_dram.violations == violations, $sformatf(
          "%0d device-model violations from the initialization on, the last %s", u_dram.violations - violations,
          u_dram.last_rule));
  endtask

  function automatic longint insert_read_addr(input int index);
    return 64'h80_0000 + index * 64'h2_0840;
  endfunction

  function automatic longint insert_write_addr(input int index);
    return 64'h180_0000 + index * 64'h2_0840;
  endfunction

  // Stop admitting accesses until the queues have drained, then run again
  task automatic insert_drain();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int polls = 0;
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!(status[ARD_STATUS_QUIESCED] && status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY]) &&
               polls < 4000);
    check(status[ARD_STATUS_QUIESCED] && status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY], $sformatf(
          "queues drained in a quiesce, STATUS 0x%08h", status));
    apb_write(ARD_REG_CTRL, 32'd0);
    polls = 0;
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_RUNNING] && polls < 2000);
    check(status[ARD_STATUS_RUNNING], $sformatf("STATUS.RUNNING after the quiesce, STATUS 0x%08h", status));
  endtask

  task automatic test_reinit_insert();
    /*verilator no_inline_task*/
    int offset_lo = -2;
    int offset_hi = 12;
    int phy_delays[3] = '{0, 40, 400};
    int rounds = $size(phy_delays) * (offset_hi - offset_lo + 1);
    int index = 0;
    int read_before = 0;
    int write_before = 0;

    race_guard = spec_guard(0);
    race_table_len = 3;
    set_all_knobs(0, 0, 0, 100, 100, 8);
    bring_up();

    // Give every read known data, and drain the queues
    for (int i = 0; i < rounds; i++) post_write(i % 2, insert_read_addr(i), 3, 4, ARD_AXI_INCR, 1);
    wait_idle(20000, "the lines of the reads");
    insert_drain();

    race_watch = 1;
    $display("test reinit_insert: guard %0d, INIT_START %0d to %0d cycles after the handshake", race_guard,
             offset_lo, offset_hi);
    foreach (phy_delays[d])
      for (int offset = offset_lo; offset <= offset_hi; offset++) begin
        insert_round(offset, phy_delays[d], index);
        if (race_first_rd_t >= 0) read_before++;
        if (race_first_wr_t >= 0) write_before++;
        index++;
      end

    // Drain the writes, then read every written line back from the device
    insert_drain();
    for (int i = 0; i < rounds; i++) post_read(6, insert_write_addr(i), 3, 4, ARD_AXI_INCR, 5);
    wait_idle(20000, "the written lines read back");
    $display("cycle %0d: %0d rounds, the read issued before phy_init_start in %0d and the write in %0d, the others after the table",
             cycle, index, read_before, write_before);
    check(u_dram.reinits == index, $sformatf("%0d repeated initializations at the device", u_dram.reinits));
    check(race_guard_hits == 0 && race_column_hits == 0, $sformatf(
          "%0d guard and %0d column-command failures", race_guard_hits, race_column_hits));
  endtask

  // Run a case of this file by name
  task automatic run_reinit_race_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "reinit_interval_end": test_reinit_interval_end();
      "reinit_insert": test_reinit_insert();
      default: known = 0;
    endcase
  endtask
