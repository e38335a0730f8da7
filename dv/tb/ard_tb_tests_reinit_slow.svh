// Repeated initialization after a switch to a slower set

  // Note the refreshes of rank 0, the rise of phy_init_start and the commands to rank 0 after it
  bit slow_watch;
  bit slow_start_q;
  int slow_refs;
  longint slow_ref_t;
  longint slow_start_t;
  longint slow_ref_before;
  longint slow_cmd_t;
  int slow_cmd_code;
  longint slow_next_ref_t;
  int slow_violations_at_start;
  int slow_hits;

  always @(posedge clk) begin
    if (rst_n && slow_watch) begin
      if (phy_init_start && !slow_start_q) begin
        slow_start_t = cycle;
        slow_ref_before = slow_ref_t;
        slow_violations_at_start = u_dram.violations;
      end
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s] && phy_cmd_rank[s] == 0) begin
          automatic int code = phy_cmd_code[s*ARD_CMD_W+:ARD_CMD_W];
          automatic bit refresh = (code == ARD_CMD_REFAB || code == ARD_CMD_REFPB);

          // Hold every command from the rise on to set 0 against the last refresh before it
          if (slow_start_t >= 0 && slow_ref_before >= 0) begin
            if (slow_cmd_t < 0) begin
              slow_cmd_t = cycle;
              slow_cmd_code = code;
            end
            if (refresh && slow_next_ref_t < 0) slow_next_ref_t = cycle;
            if (!cfg_ref_pb && cycle - slow_ref_before < tset[0][ARD_T_RFCAB]) begin
              slow_hits++;
              fail($sformatf("command %0d to rank 0 %0d cycles after its REFAB, inside RFCAB %0d of set 0",
                             code, cycle - slow_ref_before, tset[0][ARD_T_RFCAB]));
            end
            if (cfg_ref_pb && code == ARD_CMD_REFPB && cycle - slow_ref_before < tset[0][ARD_T_PBR2PBR]) begin
              slow_hits++;
              fail($sformatf("REFPB to rank 0 %0d cycles after the last one, inside PBR2PBR %0d of set 0",
                             cycle - slow_ref_before, tset[0][ARD_T_PBR2PBR]));
            end
          end
          if (refresh) begin
            slow_ref_t = cycle;
            slow_refs++;
          end
        end
      end
    end
    slow_start_q = phy_init_start;
  end

  // Switch to the slow set, postpone refreshes under traffic, quiesce, and initialize again a given
  // number of cycles after a refresh of rank 0
  task automatic slow_round(input int target, input int delay, input logic [7:0] op);
    /*verilator no_inline_task*/
    int gap_field = cfg_ref_pb ? ARD_T_PBR2PBR : ARD_T_RFCAB;
    string kind = cfg_ref_pb ? "REFPB" : "REFAB";
    string gap_name = "RFCAB";
    logic [31:0] status;
    logic [31:0] mrr;
    bit done;
    int refs;
    int polls;
    longint start;
    longint at_cycle;
    bit write_list[8];
    logic [11:0] addr_list[8];
    logic [31:0] data_list[8];
    int gap[8];
    logic [31:0] rdata_list[8];
    longint access_cycle[8];
    int violations = u_dram.violations;

    if (cfg_ref_pb) gap_name = "PBR2PBR";
    freq_switch_to(target, 20000, done);

    // Run random traffic on every port, so that refreshes are postponed
    $display("cycle %0d: traffic on set %0d", cycle, target);
    set_all_knobs(0, 0, 0, 100, 100, 8);
    traffic_stop = 0;
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        while (!traffic_stop) random_traffic(pp, 4, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    repeat (10000) @(posedge clk);
    traffic_stop = 1;
    wait fork;

    // Quiesce with the last accesses still queued
    $display("cycle %0d: quiesce, rank 0 owes %0d refreshes at the latest count start", cycle,
             u_dram.owed_refreshes(0));
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    polls = 0;
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_QUIESCED] && polls < 4000);
    check(status[ARD_STATUS_QUIESCED], $sformatf("STATUS.QUIESCED, STATUS 0x%08h", status));
    check(status[ARD_STATUS_ACTIVE_SET_LSB+:2] == target, $sformatf("STATUS.ACTIVE_SET %0d before the initialization",
                                                                   status[ARD_STATUS_ACTIVE_SET_LSB+:2]));
    $display("cycle %0d: quiesced, rank 0 owes %0d refreshes", cycle, u_dram.owed_refreshes(0));

    // Give the table's first MRW a new value, so the device shows that the table ran
    apb_write(ARD_REG_MRW_BASE + 0, {8'd12, op, 8'd1, 6'd0, 2'b01});

    // Wait for the next refresh of rank 0
    refs = slow_refs;
    start = cycle;
    while (slow_refs == refs && cycle - start < 3 * tset[target][cfg_ref_pb ? ARD_T_REFIPB : ARD_T_REFI])
      @(posedge clk);
    check(slow_refs > refs, $sformatf("a %s to rank 0 while quiesced", kind));
    @(negedge clk);

    // Write CTRL with QUIESCE and INIT_START so that its access phase comes delay cycles after it
    slow_start_t = -1;
    slow_ref_before = -1;
    slow_cmd_t = -1;
    slow_next_ref_t = -1;
    at_cycle = slow_ref_t + delay;
    write_list[0] = 1;
    addr_list[0] = ARD_REG_CTRL;
    data_list[0] = (32'd1 << ARD_CTRL_INIT_START) | (32'd1 << ARD_CTRL_QUIESCE);
    gap[0] = (at_cycle > cycle + 2) ? int'(at_cycle - cycle - 2) : 0;
    u_apb.run_list(1, write_list, addr_list, data_list, gap, rdata_list, access_cycle);
    check(access_cycle[0] == at_cycle, $sformatf("INIT_START written in cycle %0d, planned %0d", access_cycle[0],
                                                 at_cycle));
    $display("cycle %0d: %s to rank 0 in cycle %0d, INIT_START written %0d cycles after it (%s of set %0d %0d, of set 0 %0d)",
             cycle, kind, slow_ref_t, access_cycle[0] - slow_ref_t, gap_name, target,
             tset[target][gap_field], tset[0][gap_field]);

    // Wait for the table, then leave the quiesce
    polls = 0;
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (status[ARD_STATUS_INIT_BUSY] && polls < 2000);
    check(!status[ARD_STATUS_INIT_BUSY], $sformatf("initialization ended, STATUS 0x%08h", status));
    apb_write(ARD_REG_CTRL, 32'd0);
    polls = 0;
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_RUNNING] && polls < 2000);
    check(status[ARD_STATUS_RUNNING], $sformatf("STATUS.RUNNING after initialization, STATUS 0x%08h", status));
    u_dram.running_seen();

    // Check the rule was live across phy_init_start, and report the commands that followed it
    check(slow_start_t >= 0 && slow_ref_before >= 0 && slow_start_t - slow_ref_before < tset[0][gap_field],
          $sformatf("phy_init_start rose in cycle %0d, within %s %0d of set 0 after the %s in cycle %0d",
                    slow_start_t, gap_name, tset[0][gap_field], kind, slow_ref_before));
    $display("cycle %0d: phy_init_start rose %0d cycles after the %s; first command to rank 0 after it (code %0d) %0d cycles after the %s, first refresh %0d cycles after it",
             cycle, slow_start_t - slow_ref_before, kind, slow_cmd_code, slow_cmd_t - slow_ref_before, kind,
             (slow_next_ref_t < 0) ? -1 : slow_next_ref_t - slow_ref_before);

    // Check set 0 is active at the controller and the device, and the table reached rank 0
    check(status[ARD_STATUS_ACTIVE_SET_LSB+:2] == 0 && u_dram.active_set == 0, $sformatf(
          "STATUS.ACTIVE_SET %0d and device set %0d after the initialization, expected 0",
          status[ARD_STATUS_ACTIVE_SET_LSB+:2], u_dram.active_set));
    check(u_dram.mr[0][1] == op, $sformatf("rank 0 MR 1 holds 0x%02h, expected 0x%02h", u_dram.mr[0][1], op));
    apb_read(ARD_REG_MRR_DATA, mrr);
    check(mrr[ARD_MRR_VALID], $sformatf("MRR_DATA 0x%0h valid after the initialization", mrr));

    // Count the device's complaints before and from phy_init_start on
    check(slow_violations_at_start == violations, $sformatf(
          "%0d device-model violations on set %0d before phy_init_start", slow_violations_at_start - violations,
          target));
    check(u_dram.violations == slow_violations_at_start, $sformatf(
          "%0d device-model violations from phy_init_start on, the last %s", u_dram.violations -
          slow_violations_at_start, u_dram.last_rule));
    wait_idle(50000, "accesses queued across the initialization");
  endtask

  task automatic test_reinit_slow_set();
    /*verilator no_inline_task*/
    int target = 1;
    int gap_field;
    int delays[2];
    void'($value$plusargs("reinit_set=%d", target));
    cfg_ref_pb = $test$plusargs("per_bank");
    gap_field = cfg_ref_pb ? ARD_T_PBR2PBR : ARD_T_RFCAB;

    // Start initialization 4 cycles after the refresh, then shortly before the next one of the slow set
    delays[0] = 4;
    delays[1] = (tset[target][gap_field] > 12) ? tset[target][gap_field] - 8 : 4;
    $display("test reinit_slow_set: set %0d, %s refresh, REF.LIMIT %0d", target, cfg_ref_pb ? "per-bank" : "all-bank",
             cfg_ref_limit);

    // Let the PHY hold phy_init_done, so that a repeated initialization is answered at once
    u_dram.init_done_hold = 1;
    bring_up();
    slow_ref_t = -1;
    slow_start_t = -1;
    slow_ref_before = -1;
    slow_watch = 1;
    foreach (delays[i]) slow_round(target, delays[i], 8'h60 + 8'(i));

    // Run checked traffic on set 0 for two refresh intervals
    $display("cycle %0d: traffic on set 0 after the last initialization", cycle);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 40, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(50000, "traffic after the last initialization");
    repeat (2 * tset[0][cfg_ref_pb ? ARD_T_REFIPB : ARD_T_REFI]) @(posedge clk);
    $display("cycle %0d: %0d repeated initializations at the device, %0d commands inside set 0's gap, refresh owed at most %0d, ahead at most %0d",
             cycle, u_dram.reinits, slow_hits, u_dram.ref_owed_peak, u_dram.ref_ahead_peak);
    check(u_dram.reinits == $size(delays), $sformatf("%0d repeated initializations at the device", u_dram.reinits));
  endtask

  // Run a case of this file by name
  task automatic run_reinit_slow_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "reinit_slow_set": test_reinit_slow_set();
      default: known = 0;
    endcase
  endtask
