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
