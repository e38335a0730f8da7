// Inline ECC tests

  `include "ard_ecc_defs.vh"

  // ECC register fields as the register map gives them
  localparam int ECC_CTRL_SCRUB_EN = 0;
  localparam int ECC_CTRL_INIT_START = 1;
  localparam int ECC_CTRL_COUNT_CLEAR = 2;
  localparam int ECC_CTRL_INIT_BUSY = 16;
  localparam int ECC_CTRL_INIT_DONE = 17;
  localparam int ECC_CTRL_FLUSH_BUSY = 18;
  localparam int ERR_ADDR_WORD_LSB = 0;
  localparam int ERR_ADDR_WORD_W = 30;
  localparam int ERR_INFO_SYNDROME_LSB = 0;
  localparam int ERR_INFO_SYNDROME_W = 8;
  localparam int ERR_INFO_UE = 8;
  localparam int ERR_INFO_SOURCE_LSB = 12;
  localparam int ERR_INFO_SOURCE_W = 2;
  localparam int ERR_INFO_PORT_LSB = 16;
  localparam int ERR_INFO_PORT_W = 3;
  localparam int ERR_INFO_OVERFLOW = 30;
  localparam int ERR_INFO_VALID = 31;
  localparam int ERR_SOURCE_PORT = 0;
  localparam int ERR_SOURCE_RMW = 1;
  localparam int ERR_SOURCE_SCRUB = 2;

  // Check byte of a 64-bit word: XOR of the matrix columns of its set bits
  function automatic logic [7:0] ecc_code(input logic [63:0] word);
    logic [7:0] acc = '0;
    for (int i = 0; i < 64; i++) if (word[i]) acc ^= ARD_ECC_HCOL[i*8+:8];
    return acc;
  endfunction

  // Place a system address in the device model: unit key, and byte within the 32-byte unit
  function automatic int dev_key(input longint a, output int byte_in_unit);
    int bank_bits = (cfg_org == ARD_ORG_8B) ? 3 : 4;
    int row_lsb = (cfg_org == ARD_ORG_8B) ? 14 : 15;
    longint bank_mask = (longint'(1) << bank_bits) - 1;
    longint row = (a >> row_lsb) & ((longint'(1) << cfg_row_bits) - 1);
    longint rank = cfg_two_ranks ? ((a >> (row_lsb + cfg_row_bits)) & 1) : 0;
    longint bank;
    longint col;
    if (cfg_map == ARD_MAP_CONT) begin
      bank = (a >> 11) & bank_mask;
      col  = (a >> 5) & 63;
    end else if (cfg_bl32) begin
      bank = (a >> 6) & bank_mask;
      col  = (((a >> (6 + bank_bits)) & 31) << 1) | ((a >> 5) & 1);
    end else begin
      bank = (a >> 5) & bank_mask;
      col  = (a >> (5 + bank_bits)) & 63;
    end
    if (cfg_map == ARD_MAP_XOR) begin
      bank ^= row & bank_mask;
      if (cfg_two_ranks) rank ^= (row >> bank_bits) & 1;
    end
    byte_in_unit = int'(a & 31);
    return u_dram.data_key(int'(rank), int'(bank), int'(row), int'(col));
  endfunction

  // Address of the check byte of the word at data address a
  function automatic longint ecc_byte_addr(input longint a);
    return data_limit + (a >> 3);
  endfunction

  // Read a stored 64-bit word and its stored check byte
  function automatic void peek_word(input longint a, output logic [63:0] word,
                                    output logic [7:0] check_byte);
    int offset;
    int k = dev_key(a & ~longint'(7), offset);
    logic [255:0] unit = u_dram.peek_unit(k);
    word = unit[offset*8+:64];
    k = dev_key(ecc_byte_addr(a), offset);
    unit = u_dram.peek_unit(k);
    check_byte = unit[offset*8+:8];
  endfunction

  // Flip bits of the stored word at a (mask over its 64 bits) and of its stored check byte
  function automatic void flip_word(input longint a, input logic [63:0] data_mask,
                                    input logic [7:0] check_mask);
    int offset;
    int k;
    logic [255:0] mask;
    if (data_mask != 0) begin
      k = dev_key(a & ~longint'(7), offset);
      mask = '0;
      mask[offset*8+:64] = data_mask;
      u_dram.flip_stored(k, mask);
    end
    if (check_mask != 0) begin
      k = dev_key(ecc_byte_addr(a), offset);
      mask = '0;
      mask[offset*8+:8] = check_mask;
      u_dram.flip_stored(k, mask);
    end
    $display("cycle %0d: word 0x%0h: data bits 0x%016h and check bits 0x%02h flipped", cycle, a,
             data_mask, check_mask);
  endfunction

  // Syndrome that a flip pattern gives
  function automatic logic [7:0] flip_syndrome(input logic [63:0] data_mask,
                                               input logic [7:0] check_mask);
    return ecc_code(data_mask) ^ check_mask;
  endfunction

  // Switch the testbench to ECC on: a zero background, whose check bytes are zero, and ECC-aware checks
  task automatic ecc_setup(input bit zero_background = 1);
    /*verilator no_inline_task*/
    int value;
    cfg_ecc = 1;
    if ($test$plusargs("ecc_bl16")) cfg_bl32 = 0;
    if ($value$plusargs("ecc_map=%d", value)) cfg_map = value;
    if ($value$plusargs("ecc_org=%d", value)) cfg_org = value;
    ard_tb_ref_model::ecc_sub_word_poison = 0;
    u_dram.zero_background = zero_background;
    ard_tb_ref_model::ecc_on = 1;
    ard_tb_ref_model::absent_zero = zero_background;
    ard_tb_ref_model::ecc_access_bytes = cfg_bl32 ? 64 : 32;
    u_dram.ecc_row_min = cfg_two_ranks ? 0 : 7 << (cfg_row_bits - 3);
  endtask

  task automatic ecc_bring_up(input bit zero_background = 1);
    /*verilator no_inline_task*/
    u_dram.store.delete();
    ecc_setup(zero_background);
    bring_up();
    $display("cycle %0d: ECC on, data limit 0x%0h, ECC region from row 0x%0h", cycle, data_limit,
             u_dram.ecc_row_min);
  endtask

  // Compare stored check bytes with the stored data of every word in [lo, hi), which must agree once every
  // dirty check byte has been written back
  task automatic audit_check_bytes(input longint lo, input longint hi, input string what);
    /*verilator no_inline_task*/
    int bad = 0;
    int words = 0;
    for (longint a = lo; a < hi; a += 8) begin
      logic [63:0] word;
      logic [ 7:0] check_byte;
      logic [ 7:0] expected;
      int state = ard_tb_ref_model::ecc_get(a);
      if (state != ard_tb_ref_model::ECC_CLEAN) continue;
      peek_word(a, word, check_byte);
      expected = ecc_code(word);
      words++;
      if (check_byte != expected) begin
        bad++;
        if (bad <= 4)
          $display("cycle %0d: word 0x%0h data 0x%016h stored check 0x%02h, expected 0x%02h", cycle,
                   a, word, check_byte, expected);
      end
    end
    $display("cycle %0d: %s: %0d stored check bytes compared with their data", cycle, what, words);
    check(bad == 0, $sformatf("%s: %0d of %0d stored check bytes disagree with their data", what, bad,
                              words));
  endtask

  // Check that nothing was logged where no error was injected
  task automatic expect_no_errors(input string what);
    /*verilator no_inline_task*/
    wait_quiet(20);
    ecc_log_expect(what, 0, 0, 0, 0, 0, 0, 0);
  endtask

  // Report a figure without holding it to a target
  function automatic void report_figure(input string name, input real value, input string unit);
    $display("FIGURE %s %s %0.1f %s reported", test_name, name, value, unit);
  endfunction

  // Full-line writes of a region, waiting for the B responses
  task automatic fill_lines(input longint lo, input int lines, input string what);
    /*verilator no_inline_task*/
    for (int i = 0; i < lines; i++) post_write(i % NPORT, lo + i * 64, 3, 4, ARD_AXI_INCR, i % 4);
    wait_idle(20000 + lines * 40, what);
  endtask

  // Error log and counters as read over APB
  typedef struct {
    logic [31:0] addr;
    logic [31:0] info;
    logic [31:0] ce;
    logic [31:0] ue;
    logic [31:0] int_status;
  } ecc_log_t;

  task automatic ecc_log_read(output ecc_log_t log);
    /*verilator no_inline_task*/
    apb_read(ARD_REG_ERR_ADDR, log.addr);
    apb_read(ARD_REG_ERR_INFO, log.info);
    apb_read(ARD_REG_ERR_CE_COUNT, log.ce);
    apb_read(ARD_REG_ERR_UE_COUNT, log.ue);
    apb_read(ARD_REG_INT_STATUS, log.int_status);
  endtask

  // Clear the counters, the log and the ECC interrupt bits
  task automatic ecc_log_clear();
    /*verilator no_inline_task*/
    apb_write(ARD_REG_ECC_CTRL, 32'd1 << ECC_CTRL_COUNT_CLEAR);
    apb_write(ARD_REG_ERR_INFO, 32'd1 << ERR_INFO_VALID);
    apb_write(ARD_REG_INT_STATUS, (32'd1 << ARD_INT_ECC_CE) | (32'd1 << ARD_INT_ECC_UE));
    repeat (2) @(posedge clk);
  endtask

  // Check the log against one expected first error and the counts since the last clear
  task automatic ecc_log_expect(input string what, input int ce, input int ue, input longint word_addr,
                                input logic [7:0] syndrome, input bit uncorrectable,
                                input int source, input int port);
    /*verilator no_inline_task*/
    ecc_log_t log;
    ecc_log_read(log);
    $display("cycle %0d: %s: ERR_ADDR 0x%08h ERR_INFO 0x%08h CE %0d UE %0d INT_STATUS 0x%0h", cycle,
             what, log.addr, log.info, log.ce, log.ue, log.int_status);
    check(log.ce == ce && log.ue == ue, $sformatf("%s: CE count %0d UE count %0d, expected %0d and %0d",
                                                  what, log.ce, log.ue, ce, ue));
    check(log.int_status[ARD_INT_ECC_CE] == (ce > 0) && log.int_status[ARD_INT_ECC_UE] == (ue > 0),
          $sformatf("%s: INT_STATUS 0x%0h for CE %0d UE %0d", what, log.int_status, ce, ue));
    if (ce + ue == 0) begin
      check(!log.info[ERR_INFO_VALID], $sformatf("%s: log empty, ERR_INFO 0x%08h", what, log.info));
      return;
    end
    check(log.info[ERR_INFO_VALID], $sformatf("%s: ERR_INFO.VALID", what));
    check(log.addr[ERR_ADDR_WORD_LSB+:ERR_ADDR_WORD_W] == word_addr[ERR_ADDR_WORD_W-1:0],
          $sformatf("%s: ERR_ADDR word 0x%0h, expected 0x%0h", what,
                    log.addr[ERR_ADDR_WORD_LSB+:ERR_ADDR_WORD_W], word_addr));
    check(log.info[ERR_INFO_SYNDROME_LSB+:ERR_INFO_SYNDROME_W] == syndrome, $sformatf(
          "%s: syndrome 0x%02h, expected 0x%02h", what,
          log.info[ERR_INFO_SYNDROME_LSB+:ERR_INFO_SYNDROME_W], syndrome));
    check(log.info[ERR_INFO_UE] == uncorrectable, $sformatf("%s: ERR_INFO.UE %0d", what,
                                                                log.info[ERR_INFO_UE]));
    check(log.info[ERR_INFO_SOURCE_LSB+:ERR_INFO_SOURCE_W] == source, $sformatf(
          "%s: source %0d, expected %0d", what, log.info[ERR_INFO_SOURCE_LSB+:ERR_INFO_SOURCE_W],
          source));
    if (source == ERR_SOURCE_PORT)
      check(log.info[ERR_INFO_PORT_LSB+:ERR_INFO_PORT_W] == port, $sformatf(
            "%s: port %0d, expected %0d", what, log.info[ERR_INFO_PORT_LSB+:ERR_INFO_PORT_W],
            port));
    check(log.info[ERR_INFO_OVERFLOW] == (ce + ue > 1), $sformatf(
          "%s: ERR_INFO.OVERFLOW %0d after %0d errors", what, log.info[ERR_INFO_OVERFLOW], ce + ue));
  endtask

  // Write back every dirty check byte, wait for FLUSH_BUSY to fall and the queues to empty
  task automatic ecc_flush(input string what);
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] control;
    int polls = 0;
    wait_quiet(20);
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_ECC_FLUSH);
    do begin
      repeat (10) @(posedge clk);
      apb_read(ARD_REG_ECC_CTRL, control);
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while ((control[ECC_CTRL_FLUSH_BUSY] || !(status[ARD_STATUS_RQ_EMPTY] &&
                status[ARD_STATUS_WQ_EMPTY])) && polls < 1000);
    check(!control[ECC_CTRL_FLUSH_BUSY] && status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY],
          $sformatf("%s: flush done, ECC_CTRL 0x%08h STATUS 0x%08h", what, control, status));
    repeat (100) @(posedge clk);
  endtask

  // Wait until both queues are empty, then a given number of cycles more
  task automatic wait_quiet(input int cycles);
    /*verilator no_inline_task*/
    logic [31:0] status;
    int polls = 0;
    do begin
      repeat (10) @(posedge clk);
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!(status[ARD_STATUS_RQ_EMPTY] && status[ARD_STATUS_WQ_EMPTY]) && polls < 1000);
    repeat (cycles) @(posedge clk);
  endtask

  // Evict ECC lines by writing one word in each of 24 other 512-byte regions
  task automatic ecc_evict_pressure(input longint region, input int first_id);
    /*verilator no_inline_task*/
    for (int i = 0; i < 24; i++)
    post_write((first_id + i) % NPORT, region + i * 512 + (i % 8) * 64, 0, 3, ARD_AXI_INCR, 5);
  endtask

  //------------------------------------------------------------------
  // Traffic tests
  //------------------------------------------------------------------

  task automatic test_ecc_rand();
    /*verilator no_inline_task*/
    ecc_bring_up();
    wait_set_class(ARD_CLASS_BE);
    wait_start();
    test_rand_all(300, 0);
    wait_finish();
    $display("cycle %0d: device saw %0d reads and %0d writes of the ECC region", cycle,
             u_dram.n_ecc_rd, u_dram.n_ecc_wr);
    check(u_dram.n_ecc_rd > 0 && u_dram.n_ecc_wr > 0, "ECC fills and write-backs reached the device");
    ecc_flush("random traffic");
    audit_check_bytes(64'h40_0000, 64'h40_4000, "shared region");
    audit_check_bytes(64'h140_0000, 64'h142_0000, "port 1 region");
  endtask

  // Random traffic whose writes cover whole 64-bit words, so that no write needs read-modify-write
  task automatic test_ecc_rand_words(input int per_port);
    /*verilator no_inline_task*/
    ecc_bring_up();
    wait_set_class(ARD_CLASS_BE);
    wait_start();
    random_knobs();
    $display("cycle %0d: %0d random whole-word transactions per port", cycle, per_port);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        for (int i = 0; i < per_port; i++) begin
          bit in_shared = ($urandom_range(3) == 0);
          cmd_t c = rand_cmd($urandom_range(1), in_shared ? 64'h40_0000 : 64'h100_0000 + pp * 64'h40_0000,
                             in_shared ? 64'h4000 : 64'h2_0000, 4);
          c.size = 3 + $urandom_range(1);
          c.strb_pct = 100;
          c.addr = c.addr & ~longint'((1 << c.size) - 1);
          if (c.burst == ARD_AXI_INCR && ((c.addr + (longint'(c.len + 1) << c.size) - 1) >> 12) != (c.addr >> 12))
            c.addr = ((c.addr >> 12) << 12) + 4096 - (longint'(c.len + 1) << c.size);
          post(pp, c);
        end
      join_none
    end
    wait fork;
    wait_idle(200000, "random whole-word traffic");
    wait_finish();
    ecc_flush("random whole-word traffic");
    audit_check_bytes(64'h40_0000, 64'h40_4000, "shared region");
  endtask

  // Full-line writes from all eight ports without pause, then the same lines read back
  task automatic test_ecc_write_sat();
    /*verilator no_inline_task*/
    longint base = 64'h200_0000;
    int per_port = 600;
    ecc_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 16);
    $display("cycle %0d: %0d full-line writes per port", cycle, per_port);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        for (int i = 0; i < per_port; i++) begin
          longint a = base + pp * 64'h10_0000 + longint'($urandom_range(16383)) * 64;
          post_write(pp, a, 3, 4, ARD_AXI_INCR, i % 8);
        end
      join_none
    end
    wait fork;
    wait_idle(400000, "write saturation");
    $display("cycle %0d: ECC region reads %0d, writes %0d", cycle, u_dram.n_ecc_rd, u_dram.n_ecc_wr);

    // Read a sample of every port's region back
    for (int p = 0; p < NPORT; p++)
    for (int i = 0; i < 64; i++)
    post_read((p + 1) % NPORT, base + p * 64'h10_0000 + i * 64'h1000, 3, 4, ARD_AXI_INCR, i % 4);
    wait_idle(100000, "read back");
    ecc_flush("write saturation");
    audit_check_bytes(base, base + 64'h10_0000, "port 0 region");
  endtask

  // Partial writes and reads of one line from several ports, each write arriving while reads wait
  task automatic test_ecc_partial_read_wait();
    /*verilator no_inline_task*/
    ecc_bring_up();
    for (int i = 0; i < 16; i++) begin
      longint a = 64'h60_0000 + i * 64'h2040;
      if (i >= 8) fill_lines(a, 1, "line preload");
      $display("cycle %0d: partial writes and waiting reads of line 0x%0h", cycle, a);
      post_write(0, a + 3, 0, 0, ARD_AXI_INCR, 1);
      post_read(1, a, 3, 4, ARD_AXI_INCR, 1);
      post_write(2, a + 8 * (i % 8) + 1, 1, 1, ARD_AXI_INCR, 1);
      post_read(3, a, 3, 4, ARD_AXI_INCR, 2);
      post_write(4, a + 32, 1, 4, ARD_AXI_INCR, 1, 0, 50);
      post_read(5, a + 16, 0, 4, ARD_AXI_INCR, 3);
      wait_idle(8000, "partial writes with waiting reads");
    end
    expect_no_errors("partial writes with waiting reads");
  endtask

  //------------------------------------------------------------------
  // Error tests
  //------------------------------------------------------------------

  // Single-bit errors in data bits and in check bits of never-written lines, each read once
  task automatic test_ecc_sbe(input bit in_check);
    /*verilator no_inline_task*/
    int data_bits[4] = '{0, 63, 17, 40};
    ecc_bring_up();
    apb_write(ARD_REG_INT_ENABLE, (32'd1 << ARD_INT_ECC_CE) | (32'd1 << ARD_INT_ECC_UE));
    for (int i = 0; i < 8; i++) begin
      longint line = 64'h80_0000 + i * 64'h1_0000 + (i % 8) * 64;
      longint word = line + 8 * ((i * 3) % 8);
      logic [63:0] data_mask = in_check ? 64'd0 : 64'd1 << data_bits[i%4];
      logic [7:0] check_mask = in_check ? 8'd1 << i : 8'd0;
      int port = 1 + i % 7;
      ecc_log_clear();
      flip_word(word, data_mask, check_mask);
      post_read(port, line, 3, 4, ARD_AXI_INCR, i % 4);
      wait_idle(5000, "read of a word with a single-bit error");
      wait_quiet(20);
      ecc_log_expect($sformatf("single-bit error %0d", i), 1, 0, word >> 3,
                     flip_syndrome(data_mask, check_mask), 0, ERR_SOURCE_PORT, port);
      check(irq === 1'b1, "irq raised by a corrected error");

      // Read once more: still corrected, counted again
      post_read(0, word, 0, 3, ARD_AXI_INCR, 7);
      wait_idle(5000, "second read");
      wait_quiet(20);
      ecc_log_expect($sformatf("single-bit error %0d read again", i), 2, 0, word >> 3,
                     flip_syndrome(data_mask, check_mask), 0, ERR_SOURCE_PORT, port);
    end
    ecc_log_clear();
    check(irq === 1'b0, "irq cleared with the ECC interrupt bits");
  endtask

  // A double-bit error in one check byte of an ECC line that nine reads share through one fill
  task automatic test_ecc_dbe_fill_shared();
    /*verilator no_inline_task*/
    longint region = 64'ha0_0000;
    longint bad_word = region + 2 * 64 + 3 * 8;
    int ecc_reads;
    ecc_bring_up();
    ecc_log_clear();
    flip_word(bad_word, 64'd0, 8'h0a);
    ard_tb_ref_model::ecc_set(bad_word, ard_tb_ref_model::ECC_BAD);
    for (int p = 0; p < NPORT; p++) allow_slverr[p] = 0;
    ecc_reads = u_dram.n_ecc_rd;

    // Read the eight data lines of one ECC line at once, line 2 twice
    for (int p = 0; p < NPORT; p++) post_read(p, region + p * 64, 3, 4, ARD_AXI_INCR, 1);
    post_read(5, region + 2 * 64 + 16, 0, 4, ARD_AXI_INCR, 2);
    wait_idle(5000, "reads sharing one ECC fill");
    wait_quiet(20);
    $display("cycle %0d: ECC-region reads for the shared fill: %0d", cycle, u_dram.n_ecc_rd - ecc_reads);
    check(u_dram.n_ecc_rd - ecc_reads == 1, $sformatf("one ECC fill served nine reads, %0d seen",
                                                     u_dram.n_ecc_rd - ecc_reads));
    check(ecc_slverr_beats[2] == 1 && ecc_slverr_beats[5] == 1, $sformatf(
          "SLVERR beats: port 2 %0d, port 5 %0d, expected one each", ecc_slverr_beats[2],
          ecc_slverr_beats[5]));
    ecc_log_expect("double-bit error in a shared fill", 0, 2, bad_word >> 3, 8'h0a, 1, ERR_SOURCE_PORT,
                   2);
  endtask

  // A double-bit data error, then a partial write of the word (poison), reads, and a full-word write
  task automatic test_ecc_dbe_poison(input bit forward);
    /*verilator no_inline_task*/
    ecc_bring_up();
    for (int i = 0; i < 4; i++) begin
      longint line = 64'hc0_0000 + i * 64'h8040;
      longint word = line + 8 * (i * 2 + 1);
      ecc_log_clear();
      flip_word(word, 64'h0000_0100_0000_0001 << i, 8'd0);
      ard_tb_ref_model::ecc_set(word, ard_tb_ref_model::ECC_BAD);

      // Read the word once before the write: uncorrectable
      post_read(1, line, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read of a double-bit error");

      // Write two bytes of the word; its fill is uncorrectable, so the word is written poisoned
      post_write(2, word + 2, 0, 1, ARD_AXI_INCR, 1);
      if (forward) begin
        for (int d = 0; d < 12; d++) begin
          post_read(3 + d % 4, line, 3, 4, ARD_AXI_INCR, d % 4);
          repeat (d * 3) @(posedge clk);
        end
      end
      wait_idle(8000, "partial write of a double-bit error");
      wait_quiet(100);
      post_read(4, word, 0, 3, ARD_AXI_INCR, 2);
      wait_idle(5000, "read of the poisoned word");

      // Evict the line so the poisoned word is read from the device again
      ecc_evict_pressure(64'h1000_0000 + i * 64'h4_0000, i);
      wait_idle(20000, "eviction writes");
      wait_quiet(100);
      post_read(5, line, 3, 4, ARD_AXI_INCR, 3);
      wait_idle(5000, "read of the poisoned word from the device");

      // Write the whole word: poison cleared
      post_write(6, word, 0, 3, ARD_AXI_INCR, 1);
      wait_idle(5000, "full-word write");
      post_read(7, line, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read after the full-word write");
      check(ard_tb_ref_model::ecc_get(word) == ard_tb_ref_model::ECC_CLEAN, "model clears the poison");
    end
  endtask

  //------------------------------------------------------------------
  // ECC cache cases
  //------------------------------------------------------------------

  // A write to an ECC line while the line is evicted: twenty lines written in turn, more than the cache holds
  task automatic test_ecc_evict_write();
    /*verilator no_inline_task*/
    longint region = 64'h300_0000;
    ecc_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 12);
    for (int round = 0; round < 24; round++) begin
      for (int i = 0; i < 20; i++) begin
        int p = (round + i) % NPORT;
        if ((round + i) % 3 == 0) post_write(p, region + i * 512 + (round % 8) * 64, 3, 4, ARD_AXI_INCR, i % 4);
        else post_write(p, region + i * 512 + (round % 8) * 64 + (i % 8) * 8, 0, 3, ARD_AXI_INCR, i % 4);
      end
      if (round % 6 == 5) $display("cycle %0d: round %0d of eviction writes", cycle, round);
    end
    wait_idle(100000, "writes under eviction");
    for (int i = 0; i < 20 * 8; i++) post_read(i % NPORT, region + i * 64, 3, 4, ARD_AXI_INCR, i % 4);
    wait_idle(50000, "read back");
    ecc_flush("eviction writes");
    audit_check_bytes(region, region + 20 * 512, "lines written during eviction");
  endtask

  // W1 writes its check byte, the line is evicted and W2 writes another check byte of it before the
  // write-back's WR; W2's byte must survive
  task automatic test_ecc_writeback_redirty();
    /*verilator no_inline_task*/
    ecc_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 16);
    for (int i = 0; i < 12; i++) begin
      longint region = 64'h400_0000 + i * 64'h1_0000;
      post_write(0, region, 0, 3, ARD_AXI_INCR, 1);
      wait_idle(5000, "first write");
      ecc_evict_pressure(64'h500_0000 + i * 64'h1_0000, 1);
      repeat (i * 4) @(posedge clk);
      post_write(1, region + 5 * 64 + 8, 0, 3, ARD_AXI_INCR, 1);
      wait_idle(20000, "second write and eviction writes");
      ecc_evict_pressure(64'h600_0000 + i * 64'h1_0000, 2);
      wait_idle(20000, "further eviction");
      post_read(2, region, 3, 4, ARD_AXI_INCR, 1);
      post_read(3, region + 5 * 64, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read back");
    end
    ecc_flush("write-back re-dirty");
    audit_check_bytes(64'h400_0000, 64'h400_0000 + 12 * 64'h1_0000, "re-dirtied lines");
  endtask

  // Two byte writes to one line whose ECC line is not cached, back to back
  task automatic test_ecc_reserve_rmw();
    /*verilator no_inline_task*/
    ecc_bring_up();
    for (int i = 0; i < 8; i++) begin
      longint line = 64'h700_0000 + i * 64'h1_0200;
      $display("cycle %0d: two byte writes to line 0x%0h", cycle, line);
      post_write(i % NPORT, line + i, 0, 0, ARD_AXI_INCR, 1);
      post_write((i + 1) % NPORT, line + 40 + i, 0, 0, ARD_AXI_INCR, 1);
      if (i >= 4) post_write((i + 2) % NPORT, line + 20, 0, 1, ARD_AXI_INCR, 2);
      wait_idle(5000, "byte writes with an uncached ECC line");
      post_read((i + 3) % NPORT, line, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read back");
    end
    expect_no_errors("byte writes with uncached ECC lines");
  endtask

  // Errors in RMW fills. A single-bit error is corrected into the merged word. A double-bit error leaves
  // the word poisoned in the DRAM (computed check byte XOR 0x7F), with B OKAY for the sub-word write,
  // SLVERR on every later read, forwarded or not, until a full-word write clears it.
  task automatic test_ecc_rmw_dbe();
    /*verilator no_inline_task*/
    localparam logic [7:0] POISON_PATTERN = 8'h7F;
    longint access;
    ecc_bring_up();
    access = cfg_bl32 ? 64 : 32;
    for (int i = 0; i < 4; i++) begin
      longint line = 64'hd00_0000 + i * 64'h1_0240;
      longint word = line + 8 * ((i * 3 + 2) % 8);
      longint other = line + 8 * ((i * 3 + 5) % 8);
      logic [63:0] data_mask = 64'h0000_2000_0000_0040 << i;
      logic [63:0] stored;
      logic [7:0] check_byte;
      ecc_log_clear();

      // Preload the line so the fill carries known data, then break one word in the DRAM
      if (i % 2 == 1) fill_lines(line, 1, "line preload");
      wait_quiet(20);
      flip_word(word, data_mask, 8'd0);
      ard_tb_ref_model::ecc_set(word, ard_tb_ref_model::ECC_BAD);

      // Sub-word writes to the broken word and to a clean word: B OKAY, and every fill whose access
      // holds the broken word logs it
      $display("cycle %0d: sub-word writes over a double-bit error at 0x%0h", cycle, word);
      post_write(2, word + 1 + i, 0, 1, ARD_AXI_INCR, 1, 0);
      post_write(3, other + 4, 0, 0, ARD_AXI_INCR, 1, 0);
      wait_idle(8000, "sub-word writes over a double-bit error");
      wait_quiet(50);
      ecc_log_expect("double-bit error in RMW fills", 0, (word / access == other / access) ? 2 : 1,
                     word >> 3, flip_syndrome(data_mask, 8'd0), 1, ERR_SOURCE_RMW, 0);

      // Reads of the line: SLVERR on the poisoned word's beat, merged data elsewhere
      ecc_log_clear();
      for (int p = 0; p < NPORT; p++) allow_slverr[p] = 0;
      ecc_slverr_beats[4] = 0;
      post_read(4, line, 3, 4, ARD_AXI_INCR, 2);
      wait_idle(5000, "read of the poisoned word");
      wait_quiet(20);
      check(ecc_slverr_beats[4] == 1, $sformatf("read of a poisoned word: %0d SLVERR beats, expected 1",
                                                 ecc_slverr_beats[4]));
      ecc_log_expect("read of a poisoned word", 0, 1, word >> 3, POISON_PATTERN, 1, ERR_SOURCE_PORT, 4);

      // Read the line right behind another sub-word write to the poisoned word
      post_write(5, word + 6, 0, 0, ARD_AXI_INCR, 2, 0);
      for (int d = 0; d < 4; d++) post_read(6 + d % 2, line, 3, 4, ARD_AXI_INCR, d % 4);
      wait_idle(8000, "reads behind a sub-word write to a poisoned word");

      // Stored word carries the poison check byte once the cache is flushed, and reads from the
      // device still fail after the ECC line has been written back
      ecc_flush("poisoned word");
      peek_word(word, stored, check_byte);
      $display("cycle %0d: stored word 0x%016h check 0x%02h", cycle, stored, check_byte);
      check(check_byte == (ecc_code(stored) ^ POISON_PATTERN), $sformatf(
            "poisoned word 0x%0h: stored check 0x%02h, expected 0x%02h", word, check_byte,
            ecc_code(stored) ^ POISON_PATTERN));
      audit_check_bytes(line, line + 64, "merged words next to a poisoned word");
      ecc_slverr_beats[1] = 0;
      post_read(1, word, 0, 3, ARD_AXI_INCR, 3);
      wait_idle(5000, "read of the poisoned word from the device");
      check(ecc_slverr_beats[1] == 1, "read of a poisoned word from the device: SLVERR");

      // A full-word write clears the poison
      post_write(0, word, 0, 3, ARD_AXI_INCR, 1, 0);
      wait_idle(5000, "full-word write");
      check(ard_tb_ref_model::ecc_get(word) == ard_tb_ref_model::ECC_CLEAN, "model clears the poison");
      ecc_slverr_beats[7] = 0;
      post_read(7, line, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read after the full-word write");
      check(ecc_slverr_beats[7] == 0, "read after the full-word write: no SLVERR");
      ecc_flush("full-word write");
      audit_check_bytes(line, line + 64, "line after the full-word write");
    end

    // A single-bit error in an RMW fill is corrected into the merged word
    for (int i = 0; i < 2; i++) begin
      longint line = 64'hd80_0000 + i * 64'h1_0240;
      longint word = line + 8 * (i + 3);
      logic [63:0] data_mask = 64'd1 << (17 + i * 30);
      ecc_log_clear();
      fill_lines(line, 1, "line preload");
      wait_quiet(20);
      flip_word(word, data_mask, 8'd0);
      post_write(2, word + 5, 0, 0, ARD_AXI_INCR, 1, 0);
      wait_idle(8000, "sub-word write over a single-bit error");
      wait_quiet(50);
      ecc_log_expect("single-bit error in an RMW fill", 1, 0, word >> 3, flip_syndrome(data_mask, 8'd0),
                     0, ERR_SOURCE_RMW, 0);
      post_read(3, line, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read after the corrected merge");
      ecc_flush("corrected merge");
      audit_check_bytes(line, line + 64, "line after a corrected merge");
      ecc_log_expect("read after the corrected merge", 1, 0, word >> 3, flip_syndrome(data_mask, 8'd0),
                     0, ERR_SOURCE_RMW, 0);
    end
  endtask

  // A word write to an uncached ECC line, a read of another word of the data line, eviction, re-read
  task automatic test_ecc_word_valid();
    /*verilator no_inline_task*/
    ecc_bring_up();
    for (int i = 0; i < 8; i++) begin
      longint line = 64'h800_0000 + i * 64'h1_0000 + i * 64;
      post_write(1, line + 8 * i, 0, 3, ARD_AXI_INCR, 1);
      wait_idle(5000, "word write");
      post_read(2, line + 8 * ((i + 5) % 8), 0, 3, ARD_AXI_INCR, 1);
      post_read(3, line, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "read of other words");
      ecc_evict_pressure(64'h900_0000 + i * 64'h1_0000, i);
      wait_idle(20000, "eviction");
      wait_quiet(50);
      post_read(4, line, 3, 4, ARD_AXI_INCR, 2);
      wait_idle(5000, "re-read after eviction");
    end
    ecc_flush("word writes");
    for (int i = 0; i < 8; i++) begin
      longint line = 64'h800_0000 + i * 64'h1_0000 + i * 64;
      audit_check_bytes(line & ~longint'(511), (line & ~longint'(511)) + 512, "word-written lines");
    end
  endtask

  // A real-time read covered by an ECC line whose dirty eviction was just forced
  task automatic test_ecc_evict_rt();
    /*verilator no_inline_task*/
    ecc_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 16);
    for (int i = 0; i < 8; i++) begin
      longint region = 64'ha00_0000 + i * 64'h1_0000;
      post_write(1, region + 64, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(5000, "dirtying write");
      ecc_evict_pressure(64'hb00_0000 + i * 64'h1_0000, 2);
      repeat (4 + i * 6) @(posedge clk);
      post_read(0, region + 64 * (i % 8), 3, 4, ARD_AXI_INCR, 1);
      wait_idle(20000, "real-time read during eviction");
      $display("cycle %0d: real-time read latency %0d cycles", cycle, lat_last[0]);
    end
    report_figure("rt_read_latency_max", lat_max[0], "cycles");
  endtask

  // Real-time reads on port 0 while the other seven ports saturate with random reads and writes
  task automatic test_ecc_rt_reserve();
    /*verilator no_inline_task*/
    traffic_stop = 0;
    ecc_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 16);
    set_knobs(0, 20, 0, 20, 100, 100, 2);
    for (int p = 1; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        begin
          longint k = 0;
          while (!traffic_stop) begin
            longint a = 64'h400_0000 + ($urandom_range(32'h3f_ffff) << 6);
            if ($urandom_range(2) == 0) post_write(pp, a, 3, 4, ARD_AXI_INCR, k % 16, 0,
                                                   ($urandom_range(3) == 0) ? 60 : 100);
            else post_read(pp, a, 3, 4, ARD_AXI_INCR, k % 16);
            k++;
          end
        end
      join_none
    end
    repeat (2000) @(posedge clk);
    clear_latency();
    for (int i = 0; i < 200; i++)
    post_read(0, 64'h2000_0000 + ($urandom_range(32'hf_ffff) << 6), 3, 4, ARD_AXI_INCR, i % 4);
    while (reads_done[0] < 200 && cycle < max_cycles - 100000) @(posedge clk);
    traffic_stop = 1;
    wait fork;
    wait_idle(100000, "saturating traffic");
    check(reads_done[0] == 200, $sformatf("%0d of 200 real-time reads done", reads_done[0]));
    report_figure("rt_read_latency_mean", lat_count[0] ? lat_sum[0] / lat_count[0] : 0, "cycles");
    figure("rt_read_last_beat_max", lat_max[0] + 3, "cycles", "<=", rt_bound_ecc(400, 2));
  endtask

  // Real-time read bound of the design document with ECC on, to the last beat of a 64 B read, for
  // deadline d and n outstanding real-time reads: the ECC-off total plus one fill and one write-back,
  // and for each further read ahead one precharge-activate and its own fill and write-back
  function automatic int rt_bound_ecc(input int d, input int n);
    int burst = 4;
    int pre_act = tset[0][ARD_T_WDLAT] + burst + tset[0][ARD_T_WR] + tset[0][ARD_T_RPPB] +
        tset[0][ARD_T_FAW] + tset[0][ARD_T_RCD];
    int turn = tset[0][ARD_T_WDLAT] + burst + tset[0][ARD_T_WTRL];
    int ecc_off = rt_front_term() + d + 4 + 2 * ((burst > tset[0][ARD_T_CCDL]) ? burst : tset[0][ARD_T_CCDL]) +
        tset[0][ARD_T_RFCAB] + pre_act + turn + burst + tset[0][ARD_T_RKRD] +
        tset[0][ARD_T_RDLAT] + burst - 1 + 5;
    int fill = 12 + 4 + pre_act + tset[0][ARD_T_RDLAT] + burst;
    int write_back = pre_act + turn;
    return ecc_off + fill + write_back + (n - 1) * (pre_act + fill + write_back);
  endfunction

  // A read and, right behind it, a write of the same line, at each operating point's timing set
  task automatic test_ecc_rd_then_wr();
    /*verilator no_inline_task*/
    int saved[ARD_NSET][ARD_TIM_N] = tset;
    for (int s = 0; s < ARD_NSET; s++) begin
      for (int f = 0; f < ARD_TIM_N; f++) tset[0][f] = saved[s][f];
      ecc_bring_up();
      $display("cycle %0d: timing set %0d in the active copy", cycle, s);
      fill_lines(64'hc00_0000, 32, "preload");
      wait_quiet(50);
      for (int i = 0; i < 64; i++) begin
        longint line = 64'hc00_0000 + (i % 32) * 64;
        post_read(i % 4, line, 3, 4, ARD_AXI_INCR, 1);
        repeat (i % 5) @(posedge clk);
        post_write(4 + i % 4, line + 8 * (i % 8), 0, 3, ARD_AXI_INCR, 1);
        if (i % 8 == 7) wait_idle(8000, "reads with writes behind them");
      end
      wait_idle(8000, "reads with writes behind them");
      post_read(0, 64'hc00_0000, 31, 4, ARD_AXI_INCR, 3);
      post_read(1, 64'hc00_0200, 31, 4, ARD_AXI_INCR, 3);
      wait_idle(8000, "final read back");
      if (s < ARD_NSET - 1) begin
        check(u_dram.violations == 0, $sformatf("%0d device-model violations", u_dram.violations));
        u_dram.violations = 0;
      end
    end
    tset = saved;
  endtask

  //------------------------------------------------------------------
  // Scrubber
  //------------------------------------------------------------------

  task automatic scrub_program(input longint lo, input longint hi, input int interval);
    /*verilator no_inline_task*/
    apb_write(ARD_REG_SCRUB_START, 32'(lo >> 6));
    apb_write(ARD_REG_SCRUB_END, 32'(hi >> 6));
    apb_write(ARD_REG_SCRUB_RATE, 32'(interval));
  endtask

  // The scrubber corrects a single-bit error that no port reads and leaves a double-bit error stored
  task automatic test_ecc_scrub();
    /*verilator no_inline_task*/
    longint lo = 64'h1_0000;
    longint hi = 64'h1_1000;
    longint sbe_word = lo + 64'h238;
    longint dbe_word = lo + 64'hc10;
    logic [63:0] word;
    logic [7:0] check_byte;
    ecc_log_t log;
    ecc_bring_up();
    ecc_log_clear();
    flip_word(sbe_word, 64'd1 << 9, 8'd0);
    flip_word(dbe_word, 64'd0, 8'h81);
    ard_tb_ref_model::ecc_set(dbe_word, ard_tb_ref_model::ECC_BAD);
    scrub_program(lo, hi, 8);
    apb_write(ARD_REG_ECC_CTRL, 32'd1 << ECC_CTRL_SCRUB_EN);
    $display("cycle %0d: scrubbing 0x%0h to 0x%0h", cycle, lo, hi);

    // Give the scrubber two passes with full-line port traffic elsewhere, which poisons nothing
    for (int p = 1; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        for (int i = 0; i < 40; i++) begin
          longint a = 64'h100_0000 + pp * 64'h40_0000 + longint'($urandom_range(4095)) * 64;
          if ($urandom_range(1)) post_write(pp, a, 3, 4, ARD_AXI_INCR, i % 4);
          else post_read(pp, a, 3, 4, ARD_AXI_INCR, i % 4);
        end
      join_none
    end
    wait fork;
    wait_idle(50000, "traffic during scrub");
    repeat (int'((hi - lo) / 64) * 400) @(posedge clk);
    apb_write(ARD_REG_ECC_CTRL, 32'd0);
    wait_quiet(200);

    peek_word(sbe_word, word, check_byte);
    check(word == 64'd0 && check_byte == 8'd0, $sformatf(
          "scrubbed word 0x%0h stored as 0x%016h check 0x%02h", sbe_word, word, check_byte));
    peek_word(dbe_word, word, check_byte);
    check(word == 64'd0 && check_byte == 8'h81, $sformatf(
          "double-bit word 0x%0h left as 0x%016h check 0x%02h", dbe_word, word, check_byte));
    ecc_log_read(log);
    $display("cycle %0d: after scrubbing: ERR_ADDR 0x%08h ERR_INFO 0x%08h CE %0d UE %0d", cycle,
             log.addr, log.info, log.ce, log.ue);
    check(log.ce >= 1 && log.ue >= 1, "scrubber counted the corrected and the uncorrectable word");
    check(log.info[ERR_INFO_SOURCE_LSB+:ERR_INFO_SOURCE_W] == ERR_SOURCE_SCRUB,
          "first logged error comes from the scrubber");
    check(log.addr[ERR_ADDR_WORD_W-1:0] == (sbe_word >> 3), $sformatf(
          "first logged error at word 0x%0h, expected 0x%0h", log.addr, sbe_word >> 3));
    post_read(1, sbe_word & ~longint'(63), 3, 4, ARD_AXI_INCR, 1);
    wait_idle(5000, "read of the scrubbed line");
  endtask

  // Init mode over a range of a device whose background has no valid check bytes
  task automatic test_ecc_init();
    /*verilator no_inline_task*/
    longint lo = 64'h2_0000;
    longint hi = 64'h3_0000;
    logic [31:0] value;
    int polls = 0;
    ecc_bring_up(0);
    scrub_program(lo, hi, 1);
    apb_write(ARD_REG_ECC_CTRL, 32'd1 << ECC_CTRL_INIT_START);
    do begin
      repeat (50) @(posedge clk);
      apb_read(ARD_REG_ECC_CTRL, value);
      polls++;
    end while (!value[ECC_CTRL_INIT_DONE] && polls < 2000);
    check(value[ECC_CTRL_INIT_DONE] && !value[ECC_CTRL_INIT_BUSY], $sformatf(
          "init done after %0d polls, ECC_CTRL 0x%08h", polls, value));
    wait_quiet(100);
    ard_tb_ref_model::absent_zero = 1;
    ecc_log_clear();
    for (int i = 0; i < 64; i++) post_read(i % NPORT, lo + i * 1024 + (i % 16) * 64, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(20000, "reads of initialized lines");
    wait_quiet(20);
    ecc_log_expect("reads after init", 0, 0, 0, 0, 0, 0, 0);
    ecc_flush("initialized range");
    audit_check_bytes(lo, hi, "initialized range");
  endtask

  //------------------------------------------------------------------
  // Measurements with ECC on
  //------------------------------------------------------------------

  task automatic test_ecc_lat_idle();
    /*verilator no_inline_task*/
    int worst = -1;
    ecc_bring_up();
    for (int i = 0; i < 8; i++) begin
      longint a = 64'h10_0000 + i * 64'h2_0040;
      int acts;
      int ecc_reads;
      // Open the row and cache the ECC line, then read the line again: a line of the same bank lies in
      // another 512-byte region, so only the same line hits both the row and the ECC line
      post_read(0, a, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(2000, "row-opening read");
      repeat (40) @(posedge clk);
      acts = u_dram.n_cmd[ARD_CMD_ACT];
      ecc_reads = u_dram.n_ecc_rd;
      post_read(0, a, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(2000, "page-hit read");
      if (u_dram.n_cmd[ARD_CMD_ACT] == acts && u_dram.n_ecc_rd == ecc_reads) begin
        if (lat_last[0] - tset[0][ARD_T_RDLAT] > worst) worst = lat_last[0] - tset[0][ARD_T_RDLAT];
        $display("cycle %0d: page-hit read with an ECC hit, latency %0d cycles", cycle, lat_last[0]);
      end else begin
        $display("cycle %0d: sample %0d not a page hit with an ECC hit, discarded", cycle, i);
      end
      repeat (40) @(posedge clk);
    end
    check(worst >= 0, "at least one page-hit sample with an ECC hit");
    report_figure("read_latency_beyond_rdlat", worst, "cycles");
  endtask

  task automatic test_ecc_util(input bit sequential);
    /*verilator no_inline_task*/
    int ecc_rd;
    int ecc_wr;
    traffic_stop = 0;
    cfg_ref_pb   = 1;
    ecc_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 16);
    for (int p = 0; p < (sequential ? 4 : NPORT); p++) begin
      automatic int pp = p;
      fork
        begin
          longint k = 0;
          while (!traffic_stop) begin
            if (sequential)
              post_read(pp, 64'h20_0000 + (k * 4 + pp) * 64, 3, 4, ARD_AXI_INCR, k % 16);
            else if ($urandom_range(2) == 0)
              post_write(pp, 64'h400_0000 + ($urandom_range(32'h3f_ffff) << 6), 3, 4, ARD_AXI_INCR,
                         k % 16);
            else
              post_read(pp, 64'h400_0000 + ($urandom_range(32'h3f_ffff) << 6), 3, 4, ARD_AXI_INCR,
                        k % 16);
            k++;
          end
        end
      join_none
    end
    repeat (3000) @(posedge clk);
    util_busy = 0;
    util_cycles = 0;
    ecc_rd = u_dram.n_ecc_rd;
    ecc_wr = u_dram.n_ecc_wr;
    util_on = 1;
    $display("cycle %0d: utilization window opens", cycle);
    repeat (25000) @(posedge clk);
    util_on = 0;
    ecc_rd = u_dram.n_ecc_rd - ecc_rd;
    ecc_wr = u_dram.n_ecc_wr - ecc_wr;
    traffic_stop = 1;
    wait fork;
    wait_idle(50000, "utilization traffic");
    $display("cycle %0d: window of %0d cycles, %0d with data, %0d ECC-region reads and %0d writes", cycle,
             util_cycles, util_busy, ecc_rd, ecc_wr);
    check(ecc_rd > 0, "ECC fills in the window");
    report_figure("bus_utilization", 100.0 * util_busy / util_cycles, "%");
    report_figure("ecc_region_accesses", ecc_rd + ecc_wr, "accesses");
  endtask

  //------------------------------------------------------------------
  // Dispatch
  //------------------------------------------------------------------

  task automatic run_ecc_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "ecc_smoke": begin
        cfg_page = ARD_PAGE_OPEN;
        ecc_setup();
        test_smoke();
      end
      "ecc_err_resp": begin
        ecc_setup();
        test_err_resp();
      end
      "ecc_rand": test_ecc_rand();
      "ecc_rand_words": test_ecc_rand_words(300);
      "ecc_write_sat": test_ecc_write_sat();
      "ecc_partial_read_wait": test_ecc_partial_read_wait();
      "ecc_sbe_data": test_ecc_sbe(0);
      "ecc_sbe_check": test_ecc_sbe(1);
      "ecc_dbe_fill_shared": test_ecc_dbe_fill_shared();
      "ecc_dbe_poison": test_ecc_dbe_poison(0);
      "ecc_poison_forward": test_ecc_dbe_poison(1);
      "ecc_evict_write": test_ecc_evict_write();
      "ecc_writeback_redirty": test_ecc_writeback_redirty();
      "ecc_reserve_rmw": test_ecc_reserve_rmw();
      "ecc_rmw_dbe": test_ecc_rmw_dbe();
      "ecc_word_valid": test_ecc_word_valid();
      "ecc_evict_rt": test_ecc_evict_rt();
      "ecc_rt_reserve": test_ecc_rt_reserve();
      "ecc_rd_then_wr": test_ecc_rd_then_wr();
      "ecc_scrub": test_ecc_scrub();
      "ecc_init": test_ecc_init();
      "ecc_lat_idle": begin
        cfg_page = ARD_PAGE_OPEN;
        test_ecc_lat_idle();
      end
      "ecc_util_seq": begin
        cfg_page = ARD_PAGE_OPEN;
        test_ecc_util(1);
      end
      "ecc_util_rand": begin
        cfg_page = ARD_PAGE_OPEN;
        test_ecc_util(0);
      end
      default: known = 0;
    endcase
  endtask
