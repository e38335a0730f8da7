// Directed cases for cover points

  // Read STATUS and INT_STATUS after a refused or failed switch and check the reported cause
  task automatic freq_err_expect(input int cause, input int active, input string what);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] ints;
    apb_read(ARD_REG_STATUS, status);
    apb_read(ARD_REG_INT_STATUS, ints);
    $display("cycle %0d: %s, STATUS 0x%08h INT_STATUS 0x%08h", cycle, what, status, ints);
    check(status[ARD_STATUS_FREQ_ERR], $sformatf("%s: STATUS.FREQ_ERR set", what));
    check(status[ARD_STATUS_FREQ_CAUSE_LSB+:2] == cause, $sformatf("%s: STATUS.FREQ_CAUSE %0d, expected %0d",
          what, status[ARD_STATUS_FREQ_CAUSE_LSB+:2], cause));
    check(ints[ARD_INT_FREQ_ERR], $sformatf("%s: INT_STATUS.FREQ_ERR set", what));
    check(status[5:4] == active, $sformatf("%s: active set %0d, expected %0d", what, status[5:4], active));
    check(u_dram.active_set == active, $sformatf("%s: device runs set %0d, expected %0d", what,
          u_dram.active_set, active));
    apb_write(ARD_REG_INT_STATUS, (32'd1 << ARD_INT_FREQ_ERR) | (32'd1 << ARD_INT_FREQ_DONE));
  endtask

  // Wait for FREQ_BUSY to fall
  task automatic freq_wait_idle(input int budget, output logic [31:0] status);
    /*verilator no_inline_task*/
    longint start = cycle;
    do apb_read(ARD_REG_STATUS, status);
    while (status[ARD_STATUS_FREQ_BUSY] && cycle - start < budget);
    check(!status[ARD_STATUS_FREQ_BUSY], $sformatf("FREQ_BUSY fell within %0d cycles", budget));
  endtask

  // Refuse a switch to the undefined set, one started during a switch, and one the PHY never acknowledges
  task automatic test_cov_freq_err();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] ints;
    int aborts;
    bring_up();
    random_knobs();
    for (int p = 0; p < NPORT; p += 2) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 300, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    repeat (500) @(posedge clk);

    // Refuse set 3
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (3 << ARD_CTRL_FREQ_TARGET_LSB));
    repeat (4) @(posedge clk);
    freq_err_expect(ARD_FREQ_CAUSE_SET, 0, "switch to set 3");

    // Refuse a second start while a switch runs, and let the first one finish
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (1 << ARD_CTRL_FREQ_TARGET_LSB));
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (2 << ARD_CTRL_FREQ_TARGET_LSB));
    freq_wait_idle(40000, status);
    apb_read(ARD_REG_INT_STATUS, ints);
    check(ints[ARD_INT_FREQ_DONE], "INT_STATUS.FREQ_DONE after the switch that was running");
    freq_err_expect(ARD_FREQ_CAUSE_BUSY, 1, "switch started during a switch");

    // Withhold the acknowledge until the time-out ends the switch on the old set
    aborts = u_dram.freq_aborts;
    u_dram.freq_no_ack = 1;
    apb_write(ARD_REG_FREQ, 32'd400 << ARD_FREQ_TIMEOUT_LSB);
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (2 << ARD_CTRL_FREQ_TARGET_LSB));
    freq_wait_idle(40000, status);
    u_dram.freq_no_ack = 0;
    apb_read(ARD_REG_INT_STATUS, ints);
    check(!ints[ARD_INT_FREQ_DONE], "no INT_STATUS.FREQ_DONE after the time-out");
    check(u_dram.freq_aborts == aborts + 1, "the device saw the request fall without an acknowledge");
    freq_err_expect(ARD_FREQ_CAUSE_TIMEOUT, 1, "switch without an acknowledge");
    check(status[ARD_STATUS_RUNNING], "STATUS.RUNNING after the time-out");

    // Check that traffic goes on at the old set
    wait fork;
    wait_idle(200000, "traffic across the refused and failed switches");
  endtask

  // Count fills that ended with a faulty beat
  int cov_fill_retries = 0;

  // Take the cache's fill signals from the RTL; the netlist has none, so the test refuses to run on it
`ifndef ARD_GATE_NETLIST
  wire cov_fill_faulty = u_dut.u_ecc.u_cache.fill_last && u_dut.u_ecc.u_cache.fill_any_err;
  wire cov_fill_offered = u_dut.u_ecc.u_cache.fill_req_valid && u_dut.u_ecc.u_cache.fill_req_ready;
`else
  wire cov_fill_faulty = 1'b0;
  wire cov_fill_offered = 1'b0;
`endif

  always @(posedge clk) begin
    if (cov_fill_faulty) cov_fill_retries++;
  end

  // Drop a read burst while an ECC fill is in flight, so that the fill is requested again
  task automatic test_cov_ecc_fill_fault();
    /*verilator no_inline_task*/
    logic [31:0] value;
`ifdef ARD_GATE_NETLIST
    fail("cov_ecc_fill_fault needs the RTL's internal signals");
    return;
`endif
    ecc_bring_up();
    for (int p = 0; p < NPORT; p++) allow_slverr[p] = 1;

    // Read cold lines one at a time and drop the next burst once the cache has offered the fill
    for (int n = 0; n < 8 && cov_fill_retries == 0; n++) begin
      post_read(n % 4, 64'h20_0000 + n * 64'h1_0040, 3, 4, ARD_AXI_INCR, 1);
      wait (cov_fill_offered);
      u_dram.inject_drop();
      wait_idle(20000, $sformatf("cold read %0d with a dropped burst", n));
    end
    $display("cycle %0d: %0d fills ended with a faulty beat", cycle, cov_fill_retries);
    check(cov_fill_retries >= 1, "a fill met the dropped burst");
    for (int p = 0; p < NPORT; p++) allow_slverr[p] = 0;

    // Check the fault is reported
    apb_read(ARD_REG_STATUS, value);
    check(value[ARD_STATUS_PHY_FAULT], "STATUS.PHY_FAULT set");
    apb_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_PHY_FAULT);

    // Read the same lines again and run checked traffic after the fault
    for (int n = 0; n < 8; n++) post_read(n % 4, 64'h20_0000 + n * 64'h1_0040, 3, 4, ARD_AXI_INCR, 2);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 60, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(100000, "traffic after the fault");
  endtask

  // Start an ECC flush while every port keeps sending requests
  task automatic test_cov_ecc_flush_busy();
    /*verilator no_inline_task*/
    logic [31:0] control;
    int polls = 0;
    ecc_bring_up();
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 250, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    repeat (2000) @(posedge clk);
    $display("cycle %0d: flush started under traffic", cycle);
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_ECC_FLUSH);

    // Wait for the traffic, then for the flush to end
    wait fork;
    wait_idle(200000, "traffic during the flush");
    do begin
      repeat (10) @(posedge clk);
      apb_read(ARD_REG_ECC_CTRL, control);
      polls++;
    end while (control[ECC_CTRL_FLUSH_BUSY] && polls < 1000);
    check(!control[ECC_CTRL_FLUSH_BUSY], $sformatf("flush under traffic ended, ECC_CTRL 0x%08h", control));

    // Write back what the traffic left dirty and compare the stored check bytes with the data
    ecc_flush("after the flush under traffic");
    audit_check_bytes(64'h40_0000, 64'h40_4000, "shared region");
    audit_check_bytes(64'h100_0000, 64'h102_0000, "port 0 region");
  endtask

  // Run a case of this file by name
  task automatic run_cov_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "cov_freq_err": test_cov_freq_err();
      "cov_ecc_fill_fault": test_cov_ecc_fill_fault();
      "cov_ecc_flush_busy": test_cov_ecc_flush_busy();
      default: known = 0;
    endcase
  endtask
