// Frequency acknowledge around the time-out

  localparam int FREQ_ACK_TIMEOUT = 204;

  // Start a switch and wait for FREQ_BUSY to fall
  task automatic freq_ack_switch(input int target, output logic [31:0] status,
                                 output logic [31:0] ints);
    /*verilator no_inline_task*/
    longint start = cycle;
    apb_write(ARD_REG_INT_STATUS, (32'd1 << ARD_INT_FREQ_DONE) | (32'd1 << ARD_INT_FREQ_ERR));
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (target << ARD_CTRL_FREQ_TARGET_LSB));
    do apb_read(ARD_REG_STATUS, status);
    while (status[ARD_STATUS_FREQ_BUSY] && cycle - start < 40000);
    apb_read(ARD_REG_INT_STATUS, ints);
    check(!status[ARD_STATUS_FREQ_BUSY], $sformatf("FREQ_BUSY fell after the switch to set %0d", target));
  endtask

  // Bring controller and device to set 2 with an acknowledge well inside the time-out
  task automatic freq_ack_to_slow_set();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] ints;
    u_dram.freq_ack_at = -1;
    u_dram.freq_ack_after_fall = -1;
    freq_ack_switch(2, status, ints);
    $display("cycle %0d: switch to set 2, acknowledge %0d cycles after the request, request fell %0d cycles after it",
             cycle, u_dram.freq_ack_t - u_dram.freq_req_t, u_dram.freq_fall_t - u_dram.freq_ack_t);
    check(ints[ARD_INT_FREQ_DONE] && !ints[ARD_INT_FREQ_ERR] && status[5:4] == 2 && u_dram.active_set == 2,
          $sformatf("switch to set 2: INT_STATUS 0x%0h STATUS 0x%08h, device at set %0d", ints, status,
                    u_dram.active_set));

    // Check the fall three cycles after the acknowledge
    check(u_dram.freq_fall_t - u_dram.freq_ack_t == 3, $sformatf(
          "phy_freq_req fell %0d cycles after the acknowledge, expected 3",
          u_dram.freq_fall_t - u_dram.freq_ack_t));
  endtask

  // Switch from set 2 to set 0 with the acknowledge placed by the device model, and check the outcome that
  // the request level in the acknowledge's first cycle calls for
  task automatic freq_ack_case(input int ack_at, input int after_fall);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] ints;
    int violations;
    int late;
    int ack_offset;
    int fall_offset;
    bit taken;
    string what;

    apb_read(ARD_REG_STATUS, status);
    if (status[5:4] != 2 || u_dram.active_set != 2) freq_ack_to_slow_set();
    what = (ack_at >= 0) ? $sformatf("acknowledge at request + %0d", ack_at) :
        $sformatf("acknowledge at fall + %0d", after_fall);
    $display("cycle %0d: switch to set 0, %s, FREQ.TIMEOUT %0d", cycle, what, FREQ_ACK_TIMEOUT);
    violations = u_dram.violations;
    late = u_dram.freq_late_acks;
    u_dram.freq_ack_at = ack_at;
    u_dram.freq_ack_after_fall = after_fall;
    freq_ack_switch(0, status, ints);

    // Let the late acknowledge of a time-out pass before the device model returns to its own timing
    repeat (u_dram.freq_late_hold + 2) @(posedge clk);
    u_dram.freq_ack_at = -1;
    u_dram.freq_ack_after_fall = -1;

    check(u_dram.freq_ack_t >= 0, $sformatf("%s: the device model raised the acknowledge", what));
    taken = u_dram.freq_ack_with_req;
    ack_offset = int'(u_dram.freq_ack_t - u_dram.freq_req_t);
    fall_offset = int'(u_dram.freq_fall_t - u_dram.freq_req_t);
    $display("cycle %0d: %s: acknowledge rose %0d cycles after the request %s, request fell after %0d cycles, INT_STATUS 0x%0h STATUS 0x%08h",
             cycle, what, ack_offset, taken ? "while it stood" : "after its fall", fall_offset, ints,
             status);

    if (taken) begin
      check(ints[ARD_INT_FREQ_DONE] && !ints[ARD_INT_FREQ_ERR], $sformatf(
            "%s: acknowledged while the request stood, INT_STATUS 0x%0h, expected FREQ_DONE only", what, ints));
      check(status[5:4] == 0 && u_dram.active_set == 0, $sformatf(
            "%s: STATUS.ACTIVE_SET %0d, device at set %0d, expected 0", what, status[5:4],
            u_dram.active_set));

      // Hold the fall to three cycles where that still ends inside the time-out
      if (ack_offset + 3 <= FREQ_ACK_TIMEOUT)
        check(fall_offset - ack_offset == 3, $sformatf(
              "%s: request fell %0d cycles after the acknowledge, expected 3", what, fall_offset - ack_offset));
    end else begin
      check(ints[ARD_INT_FREQ_ERR] && !ints[ARD_INT_FREQ_DONE] &&
            status[ARD_STATUS_FREQ_CAUSE_LSB+:2] == ARD_FREQ_CAUSE_TIMEOUT, $sformatf(
            "%s: acknowledge after the fall, INT_STATUS 0x%0h STATUS 0x%08h, expected a time-out", what, ints,
            status));
      check(status[5:4] == 2 && u_dram.active_set == 2, $sformatf(
            "%s: STATUS.ACTIVE_SET %0d, device at set %0d, expected the old set 2", what, status[5:4],
            u_dram.active_set));
      check(u_dram.freq_late_acks == late + 1, $sformatf("%s: one late acknowledge at the device", what));
      check(fall_offset >= FREQ_ACK_TIMEOUT, $sformatf(
            "%s: request fell %0d cycles after it rose, inside FREQ.TIMEOUT %0d", what, fall_offset,
            FREQ_ACK_TIMEOUT));
    end
    check(status[ARD_STATUS_RUNNING], $sformatf("%s: STATUS.RUNNING after the switch", what));

    // Run traffic on the new set, then count the device's complaints
    repeat (1500) @(posedge clk);
    check(u_dram.violations == violations, $sformatf("%s: %0d device-model violations after the switch", what,
                                                     u_dram.violations - violations));
  endtask

  task automatic test_freq_ack_edge();
    /*verilator no_inline_task*/
    int taken = 0;
    bring_up();
    apb_write(ARD_REG_FREQ, FREQ_ACK_TIMEOUT << ARD_FREQ_TIMEOUT_LSB);
    set_all_knobs(1, 1, 1, 90, 90, 4);

    // Keep light traffic on four ports through every switch
    traffic_stop = 0;
    for (int p = 2; p < 6; p++) begin
      automatic int pp = p;
      fork
        while (!traffic_stop) random_traffic(pp, 4, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end

    // Place the acknowledge at each cycle from TIMEOUT - 3 to TIMEOUT + 2, then after the fall
    for (int d = FREQ_ACK_TIMEOUT - 3; d <= FREQ_ACK_TIMEOUT + 2; d++) begin
      freq_ack_case(d, -1);
      if (u_dram.freq_ack_with_req) taken++;
    end
    freq_ack_case(-1, 2);
    check(taken >= 1, "at least one placed acknowledge rose while the request stood");

    traffic_stop = 1;
    wait fork;
    wait_idle(50000, "traffic across the switches");
  endtask

  // Run a case of this file by name
  task automatic run_freq_ack_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "freq_ack_edge": test_freq_ack_edge();
      default: known = 0;
    endcase
  endtask
