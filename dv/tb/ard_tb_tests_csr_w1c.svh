// Error log clear, ECC word counters and the interrupt output

  // Transfer lists for u_apb.run_list
  bit csr_write_list[8];
  logic [11:0] csr_addr_list[8];
  logic [31:0] csr_data_list[8];
  int csr_gap[8];
  logic [31:0] csr_rdata[8];
  longint csr_access[8];

  function automatic void csr_item(input int i, input bit write, input logic [11:0] addr,
                                   input logic [31:0] data, input int gap);
    csr_write_list[i] = write;
    csr_addr_list[i] = addr;
    csr_data_list[i] = data;
    csr_gap[i] = gap;
  endfunction

  //------------------------------------------------------------------
  // ERR_INFO write-1-to-clear
  //------------------------------------------------------------------

  // Clear VALID and read ERR_INFO in the two transfers that follow at once
  task automatic err_info_clear_check(input string what);
    /*verilator no_inline_task*/
    csr_item(0, 1, ARD_REG_ERR_INFO, 32'd1 << ERR_INFO_VALID, 0);
    csr_item(1, 0, ARD_REG_ERR_INFO, 0, 0);
    csr_item(2, 0, ARD_REG_ERR_INFO, 0, 0);
    u_apb.run_list(3, csr_write_list, csr_addr_list, csr_data_list, csr_gap, csr_rdata, csr_access);
    $display("cycle %0d: %s: ERR_INFO written 1 to VALID in cycle %0d, reads 0x%08h in cycle %0d and 0x%08h in cycle %0d",
             cycle, what, csr_access[0], csr_rdata[1], csr_access[1], csr_rdata[2], csr_access[2]);
    check(csr_access[1] == csr_access[0] + 2, "read in the transfer right after the write");
    for (int i = 1; i <= 2; i++)
      check(!csr_rdata[i][ERR_INFO_VALID] && !csr_rdata[i][ERR_INFO_OVERFLOW], $sformatf(
            "%s: ERR_INFO 0x%08h in the transfer %0d after the clear, expected VALID and OVERFLOW 0", what,
            csr_rdata[i], i));
  endtask

  task automatic test_err_info_w1c();
    /*verilator no_inline_task*/
    longint line_a = 64'h80_0000;
    longint line_b = 64'h80_4040;
    logic [63:0] mask_a = 64'd1 << 35;
    logic [63:0] mask_b = 64'd1 << 12;
    logic [31:0] info;
    ecc_bring_up();
    ecc_log_clear();

    // Log one corrected error
    flip_word(line_a + 8, mask_a, 8'd0);
    post_read(1, line_a, 3, 4, ARD_AXI_INCR, 0);
    wait_idle(5000, "read of a single-bit error");
    wait_quiet(20);
    ecc_log_expect("one corrected error", 1, 0, (line_a + 8) >> 3, flip_syndrome(mask_a, 8'd0), 0,
                   ERR_SOURCE_PORT, 1);
    err_info_clear_check("one corrected error");

    // Log two, so OVERFLOW is set as well
    flip_word(line_b + 16, mask_b, 8'd0);
    post_read(2, line_a, 3, 4, ARD_AXI_INCR, 0);
    wait_idle(5000, "second read of the first error");
    post_read(3, line_b, 3, 4, ARD_AXI_INCR, 0);
    wait_idle(5000, "read of the second error");
    wait_quiet(20);
    apb_read(ARD_REG_ERR_INFO, info);
    $display("cycle %0d: ERR_INFO 0x%08h after two errors", cycle, info);
    check(info[ERR_INFO_VALID] && info[ERR_INFO_OVERFLOW] && info[ERR_INFO_PORT_LSB+:ERR_INFO_PORT_W] == 2,
          $sformatf("ERR_INFO 0x%08h after two errors, expected VALID, OVERFLOW and port 2", info));
    err_info_clear_check("two corrected errors");

    // Check the next error is logged again
    post_read(4, line_b, 3, 4, ARD_AXI_INCR, 0);
    wait_idle(5000, "third read");
    wait_quiet(20);
    apb_read(ARD_REG_ERR_INFO, info);
    check(info[ERR_INFO_VALID] && !info[ERR_INFO_OVERFLOW] && info[ERR_INFO_PORT_LSB+:ERR_INFO_PORT_W] == 4 &&
          info[ERR_INFO_SYNDROME_LSB+:ERR_INFO_SYNDROME_W] == flip_syndrome(mask_b, 8'd0), $sformatf(
          "ERR_INFO 0x%08h after the clear and one error, expected VALID, port 4 and syndrome 0x%02h", info,
          flip_syndrome(mask_b, 8'd0)));

    // Clear INT_STATUS.ECC_CE the same way
    csr_item(0, 1, ARD_REG_INT_STATUS, 32'd1 << ARD_INT_ECC_CE, 0);
    csr_item(1, 0, ARD_REG_INT_STATUS, 0, 0);
    u_apb.run_list(2, csr_write_list, csr_addr_list, csr_data_list, csr_gap, csr_rdata, csr_access);
    check(!csr_rdata[1][ARD_INT_ECC_CE], $sformatf("INT_STATUS 0x%0h in the transfer after its clear",
                                                  csr_rdata[1]));
    err_info_clear_check("third error");
  endtask

  //------------------------------------------------------------------
  // ECC word counters
  //------------------------------------------------------------------

  typedef struct {
    logic [31:0] cnt_ce;
    logic [31:0] cnt_ue;
    logic [31:0] err_ce;
    logic [31:0] err_ue;
  } ecc_counts_t;

  task automatic ecc_counts_read(output ecc_counts_t counts);
    /*verilator no_inline_task*/
    apb_read(ARD_REG_CNT_ECC_CE, counts.cnt_ce);
    apb_read(ARD_REG_CNT_ECC_UE, counts.cnt_ue);
    apb_read(ARD_REG_ERR_CE_COUNT, counts.err_ce);
    apb_read(ARD_REG_ERR_UE_COUNT, counts.err_ue);
  endtask

  // Flip bits of the given words of one line, read the line once and check every count grows by the words
  task automatic ecc_words_case(input longint line, input logic [7:0] words, input bit double,
                                input string what);
    /*verilator no_inline_task*/
    ecc_counts_t counts_start;
    ecc_counts_t counts_end;
    int failing = $countones(words);
    wait_quiet(20);
    ecc_counts_read(counts_start);
    for (int w = 0; w < 8; w++) begin
      if (words[w]) begin
        logic [63:0] mask = double ? (64'h0000_0400_0000_0001 << w) : (64'd1 << (w * 7 + 3));
        flip_word(line + 8 * w, mask, 8'd0);
        if (double) ard_tb_ref_model::ecc_set(line + 8 * w, ard_tb_ref_model::ECC_BAD);
      end
    end
    post_read(w_port(line), line, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(5000, what);
    wait_quiet(20);
    ecc_counts_read(counts_end);
    $display("cycle %0d: %s: CNT_ECC_CE +%0d CNT_ECC_UE +%0d ERR_CE_COUNT +%0d ERR_UE_COUNT +%0d, %0d failing words",
             cycle, what, counts_end.cnt_ce - counts_start.cnt_ce, counts_end.cnt_ue - counts_start.cnt_ue,
             counts_end.err_ce - counts_start.err_ce, counts_end.err_ue - counts_start.err_ue, failing);
    check(counts_end.cnt_ce - counts_start.cnt_ce == (double ? 0 : failing) &&
          counts_end.cnt_ue - counts_start.cnt_ue == (double ? failing : 0), $sformatf(
          "%s: CNT_ECC_CE +%0d and CNT_ECC_UE +%0d, expected +%0d and +%0d", what,
          counts_end.cnt_ce - counts_start.cnt_ce, counts_end.cnt_ue - counts_start.cnt_ue, double ? 0 : failing,
          double ? failing : 0));
    check(counts_end.err_ce - counts_start.err_ce == (double ? 0 : failing) &&
          counts_end.err_ue - counts_start.err_ue == (double ? failing : 0), $sformatf(
          "%s: ERR_CE_COUNT +%0d and ERR_UE_COUNT +%0d, expected +%0d and +%0d", what,
          counts_end.err_ce - counts_start.err_ce, counts_end.err_ue - counts_start.err_ue, double ? 0 : failing,
          double ? failing : 0));
  endtask

  function automatic int w_port(input longint line);
    return int'((line >> 12) % NPORT);
  endfunction

  task automatic test_cnt_ecc_words();
    /*verilator no_inline_task*/
    longint region = 64'h90_0000;
    int n = 0;
    ecc_bring_up();
    ecc_log_clear();

    // One failing word at each position of the line, odd words first
    for (int w = 1; w < 8; w += 2) begin
      ecc_words_case(region + n * 64'h1_1040, 8'd1 << w, 0, $sformatf("single-bit error in word %0d", w));
      n++;
    end
    ecc_words_case(region + n * 64'h1_1040, 8'h01, 0, "single-bit error in word 0");
    n++;
    ecc_words_case(region + n * 64'h1_1040, 8'h02, 1, "double-bit error in word 1");
    n++;
    ecc_words_case(region + n * 64'h1_1040, 8'h80, 1, "double-bit error in word 7");
    n++;
    ecc_words_case(region + n * 64'h1_1040, 8'h04, 1, "double-bit error in word 2");
    n++;

    // Both words of one 16-byte beat
    ecc_words_case(region + n * 64'h1_1040, 8'h0c, 0, "single-bit errors in words 2 and 3");
    n++;
    ecc_words_case(region + n * 64'h1_1040, 8'h30, 1, "double-bit errors in words 4 and 5");
    n++;
    ecc_words_case(region + n * 64'h1_1040, 8'ha5, 0, "single-bit errors in words 0, 2, 5 and 7");
  endtask

  //------------------------------------------------------------------
  // irq from the registers of the cycle before
  //------------------------------------------------------------------

  // Shadow INT_STATUS and INT_ENABLE cycle by cycle while irq_track is set. The only source event is
  // INT_STATUS.FREQ_ERR from a refused FREQ_START, irq_lag cycles after its write.
  bit irq_track;
  int irq_lag = -1;
  logic [5:0] irq_status;
  logic [5:0] irq_enable;
  logic [5:0] irq_status_log[longint];
  longint irq_set_at[$];
  bit irq_expect;
  bit irq_primed;
  logic [5:0] irq_enable_prev;
  int irq_cycles;
  int irq_high_cycles;
  int irq_mismatches;
  int irq_glitches;
  longint irq_edge_time;
  longint irq_change_time = -1;

  always @(posedge clk) begin
    irq_edge_time = $time;
    if (irq_track && rst_n) begin
      // Check irq against the registers of the cycle before
      if (irq_primed) begin
        irq_cycles++;
        if (irq === 1'b1) irq_high_cycles++;
        if (irq !== irq_expect) begin
          irq_mismatches++;
          fail($sformatf("irq %b, expected %b from INT_STATUS 0x%0h and INT_ENABLE 0x%0h of the cycle before",
                         irq, irq_expect, irq_status_log[cycle-1], irq_enable_prev));
        end
      end
      irq_expect = |(irq_status & irq_enable);
      irq_enable_prev = irq_enable;
      irq_status_log[cycle] = irq_status;
      irq_primed = 1;

      // Apply writes at the end of their access phase
      if (psel && penable && pready && pwrite && !pslverr && pstrb[0]) begin
        if (paddr == ARD_REG_INT_ENABLE) irq_enable = pwdata[5:0];
        if (paddr == ARD_REG_INT_STATUS) irq_status &= ~pwdata[5:0];
        if (paddr == ARD_REG_CTRL && pwdata[ARD_CTRL_FREQ_START] &&
            pwdata[ARD_CTRL_FREQ_TARGET_LSB+:2] == 2'd3)
          irq_set_at.push_back(cycle + irq_lag);
      end

      // Let a source event win over a clear in the same cycle
      while (irq_set_at.size() > 0 && irq_set_at[0] <= cycle + 1) begin
        irq_status[ARD_INT_FREQ_ERR] = 1'b1;
        void'(irq_set_at.pop_front());
      end
    end else begin
      irq_primed = 0;
    end
  end

  // Check that irq changes at most once in a time step and only at a rising clock edge
  always @(irq) begin
    if (irq_track && rst_n) begin
      if ($time == irq_change_time) begin
        irq_glitches++;
        fail("irq changed twice in one time step");
      end else if ($time != irq_edge_time) begin
        irq_glitches++;
        fail("irq changed away from a rising clock edge");
      end
      irq_change_time = $time;
    end
  end

  // Find the cycle in which a refused FREQ_START sets INT_STATUS.FREQ_ERR, reading INT_STATUS at every
  // offset from its write in two passes of back-to-back reads
  task automatic irq_measure_lag();
    /*verilator no_inline_task*/
    int seen[int];
    for (int pass = 0; pass < 6 && irq_lag < 0; pass++) begin
      int first = -1;
      bit ordered = 1;
      apb_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_FREQ_ERR);
      csr_item(0, 1, ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (32'd3 << ARD_CTRL_FREQ_TARGET_LSB), 0);
      for (int i = 1; i < 8; i++) csr_item(i, 0, ARD_REG_INT_STATUS, 0, (i == 1) ? (pass / 2) * 14 + pass % 2 : 0);
      u_apb.run_list(8, csr_write_list, csr_addr_list, csr_data_list, csr_gap, csr_rdata, csr_access);
      for (int i = 1; i < 8; i++) seen[int'(csr_access[i] - 1 - csr_access[0])] = csr_rdata[i][ARD_INT_FREQ_ERR];
      if (pass % 2 == 0) continue;

      // Take the lag once the first set cycle has a clear cycle right before it
      foreach (seen[k]) if (seen[k] && first < 0) first = k;
      if (first >= 0) foreach (seen[k]) if (seen[k] != (k >= first)) ordered = 0;
      check(ordered, "INT_STATUS.FREQ_ERR stays set once set");
      if (first > 0 && seen.exists(first - 1)) irq_lag = first;
    end
    check(irq_lag > 0, "cycle of INT_STATUS.FREQ_ERR after a refused FREQ_START found");
    $display("cycle %0d: a refused FREQ_START sets INT_STATUS.FREQ_ERR %0d cycles after its access phase", cycle,
             irq_lag);
    apb_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_FREQ_ERR);
  endtask

  // Read INT_STATUS and compare it with the shadow of its setup cycle
  task automatic irq_status_expect(input string what);
    /*verilator no_inline_task*/
    csr_item(0, 0, ARD_REG_INT_STATUS, 0, 0);
    u_apb.run_list(1, csr_write_list, csr_addr_list, csr_data_list, csr_gap, csr_rdata, csr_access);
    check(csr_rdata[0][5:0] == irq_status_log[csr_access[0]-1], $sformatf(
          "%s: INT_STATUS 0x%0h, expected 0x%0h", what, csr_rdata[0][5:0], irq_status_log[csr_access[0]-1]));
  endtask

  // Refuse a FREQ_START and write a register so that its write takes effect offset cycles after the event
  // sets INT_STATUS.FREQ_ERR (0 at the same edge); returns 0 when the bus cannot place it
  task automatic irq_event_with_write(input logic [11:0] addr, input logic [31:0] data, input int offset,
                                      output bit placed);
    /*verilator no_inline_task*/
    int gap = irq_lag - 3 + offset;
    placed = gap >= 0;
    if (!placed) return;
    csr_item(0, 1, ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (32'd3 << ARD_CTRL_FREQ_TARGET_LSB), 0);
    csr_item(1, 1, addr, data, gap);
    u_apb.run_list(2, csr_write_list, csr_addr_list, csr_data_list, csr_gap, csr_rdata, csr_access);
    $display("cycle %0d: FREQ_START refused in cycle %0d, INT_STATUS.FREQ_ERR set from cycle %0d, 0x%03h = 0x%0h written in cycle %0d",
             cycle, csr_access[0], csr_access[0] + irq_lag, addr, data, csr_access[1]);
    check(csr_access[1] + 1 == csr_access[0] + irq_lag + offset, "write placed around the event");
  endtask

  task automatic test_irq_registered();
    /*verilator no_inline_task*/
    localparam logic [31:0] FREQ_ERR_BIT = 32'd1 << ARD_INT_FREQ_ERR;
    logic [31:0] value;
    int coincident = 0;
    int first_offset;
    bit placed;
    bring_up();

    // Start from both registers clear
    apb_write(ARD_REG_INT_ENABLE, 32'd0);
    apb_write(ARD_REG_INT_STATUS, 32'h3f);
    apb_read(ARD_REG_INT_STATUS, value);
    check(value[5:0] == 0, $sformatf("INT_STATUS 0x%0h after clearing every bit", value));
    irq_measure_lag();
    apb_read(ARD_REG_INT_STATUS, value);
    check(value[5:0] == 0, $sformatf("INT_STATUS 0x%0h before tracking", value));
    @(negedge clk);
    irq_status = 0;
    irq_enable = 0;
    irq_track  = 1;
    $display("cycle %0d: irq tracked against INT_STATUS and INT_ENABLE", cycle);

    // Raise the event while enabled, then clear it
    apb_write(ARD_REG_INT_ENABLE, FREQ_ERR_BIT);
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (32'd3 << ARD_CTRL_FREQ_TARGET_LSB));
    repeat (irq_lag + 4) @(posedge clk);
    irq_status_expect("event while enabled");
    apb_write(ARD_REG_INT_STATUS, FREQ_ERR_BIT);
    repeat (4) @(posedge clk);

    // Enable a set bit, then disable it
    apb_write(ARD_REG_INT_ENABLE, 32'd0);
    apb_write(ARD_REG_CTRL, (32'd1 << ARD_CTRL_FREQ_START) | (32'd3 << ARD_CTRL_FREQ_TARGET_LSB));
    repeat (irq_lag + 4) @(posedge clk);
    apb_write(ARD_REG_INT_ENABLE, FREQ_ERR_BIT);
    repeat (3) @(posedge clk);
    apb_write(ARD_REG_INT_ENABLE, 32'd0);
    apb_write(ARD_REG_INT_ENABLE, FREQ_ERR_BIT);
    apb_write(ARD_REG_INT_STATUS, FREQ_ERR_BIT);
    repeat (4) @(posedge clk);

    // Clear INT_ENABLE around the edge at which the event sets INT_STATUS, from the earliest offset that
    // the bus can place after the FREQ_START write
    first_offset = (3 - irq_lag > -2) ? 3 - irq_lag : -2;
    $display("cycle %0d: writes placed from %0d to 2 cycles after the event's edge", cycle, first_offset);
    for (int offset = first_offset; offset <= 2; offset++) begin
      apb_write(ARD_REG_INT_ENABLE, FREQ_ERR_BIT);
      irq_event_with_write(ARD_REG_INT_ENABLE, 32'd0, offset, placed);
      if (placed && offset == 0) coincident++;
      repeat (4) @(posedge clk);
      irq_status_expect($sformatf("INT_ENABLE cleared %0d cycles from the event", offset));
      apb_write(ARD_REG_INT_STATUS, FREQ_ERR_BIT);
      repeat (4) @(posedge clk);
    end

    // Clear INT_STATUS around the same edge; the event wins in its own cycle
    apb_write(ARD_REG_INT_ENABLE, FREQ_ERR_BIT);
    for (int offset = first_offset; offset <= 2; offset++) begin
      irq_event_with_write(ARD_REG_INT_STATUS, FREQ_ERR_BIT, offset, placed);
      if (placed && offset == 0) coincident++;
      repeat (4) @(posedge clk);
      irq_status_expect($sformatf("INT_STATUS cleared %0d cycles from the event", offset));
      apb_write(ARD_REG_INT_STATUS, FREQ_ERR_BIT);
      repeat (4) @(posedge clk);
    end

    @(negedge clk);
    irq_track = 0;
    $display("cycle %0d: irq checked in %0d cycles, high in %0d, %0d mismatches, %0d glitches", cycle, irq_cycles,
             irq_high_cycles, irq_mismatches, irq_glitches);
    check(coincident == 2, "INT_ENABLE and INT_STATUS writes placed at the event's own edge");
    check(irq_cycles >= 100 && irq_high_cycles >= 10, $sformatf(
          "irq checked in %0d cycles with %0d high", irq_cycles, irq_high_cycles));
  endtask

  // Run a case of this file by name
  task automatic run_csr_w1c_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "err_info_w1c": test_err_info_w1c();
      "cnt_ecc_words": test_cnt_ecc_words();
      "irq_registered": test_irq_registered();
      default: known = 0;
    endcase
  endtask
