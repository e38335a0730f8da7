// Repeated initialization after a quiesce

  localparam int REINIT_REF_LIMIT = 2;
  localparam logic [7:0] REINIT_MA = 8'h0a;

  // Watch the slot interface for commands inside RFCAB of their rank's REFAB
  bit reinit_watch;
  longint reinit_refab_t[2] = '{-100000, -100000};
  longint reinit_refab_end[2] = '{-100000, -100000};
  int reinit_refabs;
  int reinit_rfc_hits;
  longint reinit_table_gap = -1;

  always @(posedge clk) begin
    if (rst_n && reinit_watch) begin
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s]) begin
          automatic int code = phy_cmd_code[s*4+:4];
          automatic int r = phy_cmd_rank[s];
          if (cycle < reinit_refab_end[r]) begin
            reinit_rfc_hits++;
            fail($sformatf("command %0d to rank %0d %0d cycles after its REFAB, inside RFCAB", code, r,
                           cycle - reinit_refab_t[r]));
          end
          if ((code == ARD_CMD_MRW || code == ARD_CMD_MRR) && r == 0 &&
              (reinit_table_gap < 0 || cycle - reinit_refab_t[0] < reinit_table_gap))
            reinit_table_gap = cycle - reinit_refab_t[0];
          if (code == ARD_CMD_REFAB) begin
            reinit_refabs++;
            reinit_refab_t[r] = cycle;
            reinit_refab_end[r] = cycle + u_dram.tim[u_dram.active_set][ARD_T_RFCAB];
          end
        end
      end
    end
  end

  // Start initialization and check the table reached rank 0, leaving the controller running
  task automatic reinit_run(input logic [7:0] op, input bit quiesced, input longint at_cycle);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] mrr;
    bit write_list[8];
    logic [11:0] addr_list[8];
    logic [31:0] data_list[8];
    int gap[8];
    logic [31:0] rdata_list[8];
    longint access_cycle[8];
    int polls = 0;

    // Write CTRL so its access phase falls in at_cycle, or at once
    write_list[0] = 1;
    addr_list[0] = ARD_REG_CTRL;
    data_list[0] = (32'd1 << ARD_CTRL_INIT_START) | (32'(quiesced) << ARD_CTRL_QUIESCE);
    gap[0] = (at_cycle > cycle + 2) ? int'(at_cycle - cycle - 2) : 0;
    u_apb.run_list(1, write_list, addr_list, data_list, gap, rdata_list, access_cycle);
    if (at_cycle > 0)
      check(access_cycle[0] == at_cycle, $sformatf("INIT_START written in cycle %0d, planned %0d",
                                                   access_cycle[0], at_cycle));
    $display("cycle %0d: INIT_START written, %0d cycles after the last REFAB", access_cycle[0],
             access_cycle[0] - reinit_refab_t[0]);

    // Wait for the table, then leave the quiesce
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while ((status[ARD_STATUS_INIT_BUSY] || (!quiesced && !status[ARD_STATUS_RUNNING])) && polls < 2000);
    check(!status[ARD_STATUS_INIT_BUSY], $sformatf("initialization ended, STATUS 0x%08h", status));
    if (quiesced) begin
      apb_write(ARD_REG_CTRL, 32'd0);
      polls = 0;
      do begin
        apb_read(ARD_REG_STATUS, status);
        polls++;
      end while (!status[ARD_STATUS_RUNNING] && polls < 2000);
    end
    check(status[ARD_STATUS_RUNNING], $sformatf("STATUS.RUNNING after initialization, STATUS 0x%08h", status));
    u_dram.running_seen();

    // Check the MRW and the MRR of the table
    check(u_dram.mr[0][REINIT_MA] == op, $sformatf("rank 0 MR 0x%02h holds 0x%02h, expected 0x%02h",
                                                   REINIT_MA, u_dram.mr[0][REINIT_MA], op));
    apb_read(ARD_REG_MRR_DATA, mrr);
    check(mrr[ARD_MRR_VALID] && mrr[7:0] == op, $sformatf("MRR_DATA 0x%0h, expected 0x%0h valid", mrr, op));
    $display("cycle %0d: controller running, MR 0x%02h = 0x%02h", cycle, REINIT_MA, op);
  endtask

  // Quiesce, wait for a REFAB of rank 0, and initialize again a given number of cycles after it
  task automatic reinit_after_refab(input int delay, input logic [7:0] op);
    /*verilator no_inline_task*/
    logic [31:0] status;
    int polls = 0;
    int refabs;
    longint start;

    // Run a little traffic, then quiesce
    for (int i = 0; i < 16; i++) post_write(i % 4, 64'h30_0000 + i * 64'h840, 3, 4, ARD_AXI_INCR, i % 2);
    for (int i = 0; i < 16; i++) post_read(4 + i % 4, 64'h30_0000 + i * 64'h840, 3, 4, ARD_AXI_INCR, i % 2);
    wait_idle(20000, "traffic before the quiesce");
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE);
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_QUIESCED] && polls < 2000);
    check(status[ARD_STATUS_QUIESCED], $sformatf("STATUS.QUIESCED, STATUS 0x%08h", status));

    // Load the next table value while quiesced
    apb_write(ARD_REG_MRW_BASE + 0, {8'd0, op, REINIT_MA, 6'd0, 2'b01});

    // Wait for the next REFAB of rank 0
    refabs = reinit_refabs;
    start = cycle;
    while (reinit_refabs == refabs && cycle - start < 3 * tset[0][ARD_T_REFI]) @(posedge clk);
    check(reinit_refabs > refabs, "a REFAB while quiesced");
    @(negedge clk);
    $display("cycle %0d: REFAB to rank 0 in cycle %0d, INIT_START planned %0d cycles later (RFCAB %0d)",
             cycle, reinit_refab_t[0], delay, tset[0][ARD_T_RFCAB]);
    reinit_run(op, 1, reinit_refab_t[0] + delay);
  endtask

  task automatic test_reinit_refresh();
    /*verilator no_inline_task*/
    int delays[5] = '{4, 10, 40, 100, 150};
    int violations;
    bit done;

    cfg_page = ARD_PAGE_OPEN;
    apply_reset(20);
    repeat (5) @(posedge clk);
    program_controller();

    // Table of two entries: MRW of MR 0x0A, then its MRR, both on rank 0
    apb_write(ARD_REG_MRW_BASE + 0, {8'd0, 8'h11, REINIT_MA, 6'd0, 2'b01});
    apb_write(ARD_REG_MRW_BASE + 4, {8'd0, 8'h00, REINIT_MA, 5'd0, 1'b1, 2'b01});
    apb_write(ARD_REG_SEQ, 32'd2);
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | REINIT_REF_LIMIT);

    // Let the PHY hold phy_init_done, so that a repeated initialization is answered at once
    u_dram.init_done_hold = 1;
    reinit_watch = 1;
    reinit_run(8'h11, 0, 0);

    foreach (delays[i]) reinit_after_refab(delays[i], 8'h20 + 8'(i));

    // Repeat after a switch away from set 0 and back
    freq_switch_to(1, 20000, done);
    freq_switch_to(0, 20000, done);
    reinit_after_refab(6, 8'h3c);

    // Check traffic after the last initialization
    for (int i = 0; i < 32; i++) post_write(i % 8, 64'h50_0000 + i * 64'h1040, 3, 4, ARD_AXI_INCR, 1);
    for (int i = 0; i < 32; i++) post_read((i + 3) % 8, 64'h50_0000 + i * 64'h1040, 3, 4, ARD_AXI_INCR, 2);
    wait_idle(20000, "traffic after the repeated initializations");

    $display("cycle %0d: %0d repeated initializations at the device, %0d REFAB seen, nearest table command %0d cycles after a REFAB, refresh owed at most %0d, ahead at most %0d",
             cycle, u_dram.reinits, reinit_refabs, reinit_table_gap, u_dram.ref_owed_peak,
             u_dram.ref_ahead_peak);
    check(u_dram.reinits == $size(delays) + 1, $sformatf("%0d repeated initializations at the device",
                                                         u_dram.reinits));
    check(reinit_rfc_hits == 0, $sformatf("%0d commands inside RFCAB of a REFAB", reinit_rfc_hits));
    check(u_dram.ref_owed_peak <= REINIT_REF_LIMIT && u_dram.ref_ahead_peak <= REINIT_REF_LIMIT, $sformatf(
          "refresh owed at most %0d and ahead at most %0d, REF.LIMIT %0d", u_dram.ref_owed_peak,
          u_dram.ref_ahead_peak, REINIT_REF_LIMIT));
  endtask

  // Run a case of this file by name
  task automatic run_reinit_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "reinit_refresh": test_reinit_refresh();
      default: known = 0;
    endcase
  endtask
