// ECC codec unit test

module tb_ecc;

  `include "ard_ecc_defs.vh"
  `include "ard_defs.vh"

  localparam CODE_W = 72;
  localparam RANDOM_WORDS = 2000;
  localparam SINGLE_WORDS = 8;
  localparam DOUBLE_WORDS = 2;
  localparam POISON_WORDS = 1000;
  localparam POISON_FLIP_WORDS = 16;

  // Poison pattern of the interface specification
  localparam [7:0] POISON_SPEC = 8'h7F;

  reg     [63:0] enc_data;
  wire    [ 7:0] enc_check;
  reg     [63:0] dec_data;
  reg     [ 7:0] dec_check;
  wire    [63:0] dec_data_fixed;
  wire    [ 7:0] dec_syndrome;
  wire           dec_corrected;
  wire           dec_uncorrectable;

  integer        pass_count;
  integer        fail_count;
  integer        seed;

  ard_ecc_enc u_enc (
      .enc_data (enc_data),
      .enc_check(enc_check)
  );

  ard_ecc_dec u_dec (
      .dec_data         (dec_data),
      .dec_check        (dec_check),
      .dec_data_fixed   (dec_data_fixed),
      .dec_syndrome     (dec_syndrome),
      .dec_corrected    (dec_corrected),
      .dec_uncorrectable(dec_uncorrectable)
  );

  // Build the reference check matrix from its definition: the 56 weight-3 bytes in increasing
  // order of their bit positions, then the eight rotations of 8'h1f
  reg [7:0] ref_col[0:63];
  task automatic build_reference;
    integer idx;
    integer bit_a;
    integer bit_b;
    integer bit_c;
    idx = 0;
    for (bit_a = 0; bit_a < 8; bit_a = bit_a + 1) begin
      for (bit_b = bit_a + 1; bit_b < 8; bit_b = bit_b + 1) begin
        for (bit_c = bit_b + 1; bit_c < 8; bit_c = bit_c + 1) begin
          ref_col[idx] = (8'd1 << bit_a) | (8'd1 << bit_b) | (8'd1 << bit_c);
          idx = idx + 1;
        end
      end
    end
    for (bit_a = 0; bit_a < 8; bit_a = bit_a + 1) begin
      ref_col[idx] = (8'h1f << bit_a) | (8'h1f >> (8 - bit_a));
      idx = idx + 1;
    end
  endtask

  // Column of code bit i: data columns first, then the unit check columns
  function automatic [7:0] code_column(input integer pos);
    if (pos < 64) code_column = ref_col[pos];
    else code_column = 8'd1 << (pos - 64);
  endfunction

  // Reference decode of a syndrome: the flipped code bit, or -1 for none or uncorrectable
  function automatic integer ref_position(input [7:0] syndrome);
    integer pos;
    ref_position = -1;
    for (pos = 0; pos < CODE_W; pos = pos + 1) begin
      if (syndrome == code_column(pos)) ref_position = pos;
    end
  endfunction

  // Reference check byte: XOR of the columns of the set data bits
  function automatic [7:0] model_check(input [63:0] data);
    integer pos;
    reg [7:0] acc;
    acc = 8'd0;
    for (pos = 0; pos < 64; pos = pos + 1) begin
      if (data[pos]) acc = acc ^ code_column(pos);
    end
    model_check = acc;
  endfunction

  function automatic [63:0] random_word(input integer dummy);
    reg [63:0] value;
    value = {$urandom(), $urandom()};
    case (dummy % 4)
      0: random_word = value;
      1: random_word = value & {$urandom(), $urandom()};
      2: random_word = value | {$urandom(), $urandom()};
      default: random_word = (dummy % 8 == 3) ? 64'd0 : ~64'd0;
    endcase
  endfunction

  task automatic check(input cond, input [8*64-1:0] what);
    if (cond) pass_count = pass_count + 1;
    else begin
      fail_count = fail_count + 1;
      if (fail_count < 20) $display("FAIL: %0s", what);
    end
  endtask

  // Drive a code word with an error pattern and let the decoder settle
  task automatic apply(input [63:0] data, input [7:0] check_byte, input [71:0] flip);
    dec_data  = data ^ flip[63:0];
    dec_check = check_byte ^ flip[71:64];
    #1;
  endtask

  integer word_idx;
  integer pos_a;
  integer pos_b;
  integer col_idx;
  integer weight;
  reg [63:0] word;
  reg [7:0] golden;
  reg [71:0] flip;
  reg table_ok;

  initial begin
    pass_count = 0;
    fail_count = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ecc: seed %0d", seed);

    // Check the matrix properties
    $display("tb_ecc: checking the check matrix");
    build_reference();
    table_ok = 1'b1;
    for (pos_a = 0; pos_a < 64; pos_a = pos_a + 1) begin
      if (ARD_ECC_HCOL[pos_a*8+:8] !== ref_col[pos_a]) table_ok = 1'b0;
    end
    check(table_ok, "generated matrix equals the reference matrix");
    check(ARD_ECC_POISON === POISON_SPEC, "generated poison pattern equals the specified one");
    table_ok = 1'b1;
    for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
      weight = $countones(code_column(pos_a));
      if (weight % 2 == 0) table_ok = 1'b0;
      if (code_column(pos_a) == POISON_SPEC) table_ok = 1'b0;
      for (pos_b = pos_a + 1; pos_b < CODE_W; pos_b = pos_b + 1) begin
        if (code_column(pos_a) == code_column(pos_b)) table_ok = 1'b0;
      end
    end
    check(table_ok && POISON_SPEC != 8'd0, "matrix columns distinct and odd, poison not a column");

    // Clean words
    $display("tb_ecc: %0d error-free words", RANDOM_WORDS);
    for (word_idx = 0; word_idx < RANDOM_WORDS; word_idx = word_idx + 1) begin
      word = random_word(word_idx);
      enc_data = word;
      #1;
      golden = model_check(word);
      check(enc_check === golden, "encoder check byte");
      apply(word, golden, 72'd0);
      check(
          dec_data_fixed === word && dec_syndrome === 8'd0 && !dec_corrected && !dec_uncorrectable,
          "clean word passes");
    end

    // Every single-bit error
    $display("tb_ecc: single-bit errors on %0d words", SINGLE_WORDS);
    for (word_idx = 0; word_idx < SINGLE_WORDS; word_idx = word_idx + 1) begin
      word   = random_word(word_idx);
      golden = model_check(word);
      for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
        flip = 72'd1 << pos_a;
        apply(word, golden, flip);
        check(dec_data_fixed === word && dec_syndrome === code_column(pos_a
              ) && dec_corrected && !dec_uncorrectable, "single-bit error corrected");
      end
    end

    // Every double-bit error
    $display("tb_ecc: double-bit errors on %0d words", DOUBLE_WORDS);
    for (word_idx = 0; word_idx < DOUBLE_WORDS; word_idx = word_idx + 1) begin
      word   = random_word(word_idx);
      golden = model_check(word);
      for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
        for (pos_b = pos_a + 1; pos_b < CODE_W; pos_b = pos_b + 1) begin
          flip = (72'd1 << pos_a) | (72'd1 << pos_b);
          apply(word, golden, flip);
          check(dec_syndrome === (code_column(pos_a) ^ code_column(pos_b
                )) && !dec_corrected && dec_uncorrectable, "double-bit error detected");
        end
      end
    end

    // Poisoned words
    $display("tb_ecc: %0d poisoned words", POISON_WORDS);
    for (word_idx = 0; word_idx < POISON_WORDS; word_idx = word_idx + 1) begin
      word = random_word(word_idx);
      apply(word, model_check(word) ^ POISON_SPEC, 72'd0);
      check(dec_syndrome === POISON_SPEC && !dec_corrected && dec_uncorrectable &&
            dec_data_fixed === word, "poisoned word uncorrectable");
    end

    // Every single-bit error in a poisoned word. The reference decode must find no column in the
    // syndrome, and the decoder must leave the word as read.
    $display("tb_ecc: single-bit errors in %0d poisoned words", POISON_FLIP_WORDS);
    for (word_idx = 0; word_idx < POISON_FLIP_WORDS; word_idx = word_idx + 1) begin
      word   = random_word(word_idx);
      golden = model_check(word) ^ POISON_SPEC;
      for (pos_a = 0; pos_a < CODE_W; pos_a = pos_a + 1) begin
        flip = 72'd1 << pos_a;
        apply(word, golden, flip);
        check(ref_position(POISON_SPEC ^ code_column(pos_a)) < 0 &&
              (POISON_SPEC ^ code_column(pos_a)) != 8'd0, "reference finds the flipped poison bad");
        check(dec_syndrome === (POISON_SPEC ^ code_column(pos_a)) && !dec_corrected &&
              dec_uncorrectable && dec_data_fixed === (word ^ flip[63:0]),
              "single-bit error in a poisoned word uncorrectable");
      end
    end

    // Column sweep of the decoder's own table against the model
    for (col_idx = 0; col_idx < 64; col_idx = col_idx + 1) begin
      apply(64'd1 << col_idx, model_check(64'd1 << col_idx), 72'd0);
      check(dec_syndrome === 8'd0, "unit data word clean");
    end

    // Clocked units
    log_test();
    scrub_test();

    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_ecc failed");
    $finish;
  end

  // Clock for the log and scrubber tests
  reg clk;
  reg rst_n;
  integer cycle;
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // Error log under test
  reg [1:0] dp_err_valid;
  reg [1:0] dp_err_ue;
  reg [15:0] dp_err_syndrome;
  reg [28:0] dp_err_beat_addr;
  reg [2:0] dp_err_port;
  reg [1:0] dp_err_src;
  reg log_rearm;
  reg log_cnt_clear;
  wire log_valid;
  wire log_overflow;
  wire [29:0] log_addr;
  wire [7:0] log_syndrome;
  wire log_ue;
  wire [2:0] log_port;
  wire [1:0] log_src;
  wire [31:0] log_ce_count;
  wire [31:0] log_ue_count;
  wire log_ce_event;
  wire log_ue_event;

  ard_ecc_log u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_err_valid    (dp_err_valid),
      .dp_err_ue       (dp_err_ue),
      .dp_err_syndrome (dp_err_syndrome),
      .dp_err_beat_addr(dp_err_beat_addr),
      .dp_err_port     (dp_err_port),
      .dp_err_src      (dp_err_src),
      .log_rearm       (log_rearm),
      .log_cnt_clear   (log_cnt_clear),
      .log_valid       (log_valid),
      .log_overflow    (log_overflow),
      .log_addr        (log_addr),
      .log_syndrome    (log_syndrome),
      .log_ue          (log_ue),
      .log_port        (log_port),
      .log_src         (log_src),
      .log_ce_count    (log_ce_count),
      .log_ue_count    (log_ue_count),
      .log_ce_event    (log_ce_event),
      .log_ue_event    (log_ue_event)
  );

  // Log model
  reg m_valid;
  reg m_overflow;
  reg [29:0] m_addr;
  reg [7:0] m_syn;
  reg m_ue;
  reg [2:0] m_port;
  reg [1:0] m_src;
  longint m_ce;
  longint m_ue_n;
  reg m_ce_ev;
  reg m_ue_ev;

  task automatic log_model_step;
    m_ce_ev = 0;
    m_ue_ev = 0;
    if (log_rearm) begin
      m_valid = 0;
      m_overflow = 0;
    end
    for (int k = 0; k < 2; k++) begin
      if (dp_err_valid[k]) begin
        if (dp_err_ue[k]) m_ue_ev = 1;
        else m_ce_ev = 1;
        begin
          if (!m_valid) begin
            m_valid = 1;
            m_addr = {dp_err_beat_addr, k[0]};
            m_syn = dp_err_syndrome[k*8+:8];
            m_ue = dp_err_ue[k];
            m_port = dp_err_port;
            m_src = dp_err_src;
          end else begin
            m_overflow = 1;
          end
        end
      end
    end
    if (log_cnt_clear) begin
      m_ce = 0;
      m_ue_n = 0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (dp_err_valid[k] && dp_err_ue[k]) m_ue_n++;
        if (dp_err_valid[k] && !dp_err_ue[k]) m_ce++;
      end
      if (m_ce > 32'hFFFF_FFFF) m_ce = 32'hFFFF_FFFF;
      if (m_ue_n > 32'hFFFF_FFFF) m_ue_n = 32'hFFFF_FFFF;
    end
  endtask

  task automatic log_compare(input [8*32-1:0] what);
    check(log_valid === m_valid && log_overflow === m_overflow, {what, ": log valid and overflow"});
    if (m_valid) begin
      check(log_addr === m_addr && log_syndrome === m_syn && log_ue === m_ue && log_port === m_port &&
            log_src === m_src, {what, ": logged error"});
    end
    check(log_ce_count === m_ce[31:0] && log_ue_count === m_ue_n[31:0], {what, ": counts"});
    check(log_ce_event === m_ce_ev && log_ue_event === m_ue_ev, {what, ": interrupt pulses"});
  endtask

  task automatic log_drive_random(input int err_pct);
    dp_err_valid = 2'b00;
    for (int k = 0; k < 2; k++) dp_err_valid[k] = ($urandom % 100) < err_pct;
    dp_err_ue = $urandom;
    dp_err_syndrome = $urandom;
    dp_err_beat_addr = {$urandom};
    dp_err_port = $urandom;
    dp_err_src = $urandom % 3;
    log_rearm = ($urandom % 40) == 0;
    log_cnt_clear = ($urandom % 200) == 0;
  endtask

  task automatic log_test;
    $display("tb_ecc: error log, 4000 random cycles");
    dp_err_valid = 0;
    log_rearm = 0;
    log_cnt_clear = 0;
    m_valid = 0;
    m_overflow = 0;
    m_ce = 0;
    m_ue_n = 0;
    m_ce_ev = 0;
    m_ue_ev = 0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 4000; i++) begin
      @(negedge clk);
      log_drive_random((i / 500) % 2 ? 50 : 5);
      log_model_step();
      @(negedge clk);
      log_compare("random");
      dp_err_valid = 0;
      log_rearm = 0;
      log_cnt_clear = 0;
      log_model_step();
    end

    // Counters hold at the maximum
    $display("tb_ecc: counter saturation");
    // Preset the counters near the top, with the step check of the bound checker paused
    $assertoff(0, u_log.u_log_sva);
    @(negedge clk);
    u_log.log_ce_count = 32'hFFFF_FFFD;
    u_log.log_ue_count = 32'hFFFF_FFFE;
    repeat (2) @(negedge clk);
    $asserton(0, u_log.u_log_sva);
    m_ce = 32'hFFFF_FFFD;
    m_ue_n = 32'hFFFF_FFFE;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      dp_err_valid = 2'b11;
      dp_err_ue = (i % 2) ? 2'b11 : 2'b00;
      log_model_step();
      @(negedge clk);
      log_compare("saturation");
      dp_err_valid = 0;
      log_model_step();
    end
    check(log_ce_count == 32'hFFFF_FFFF && log_ue_count == 32'hFFFF_FFFF, "both counters at the maximum");
  endtask

  // Scrubber under test
  reg csr_ecc_en;
  reg csr_bl32;
  reg csr_scrub_en;
  reg csr_scrub_init;
  reg [26:0] csr_scrub_start;
  reg [26:0] csr_scrub_end;
  reg [23:0] csr_scrub_interval;
  reg [33:0] map_data_limit;
  reg seq_running;
  wire scrub_init_busy;
  wire scrub_init_done;
  wire scrub_req_valid;
  wire scrub_req_write;
  wire [27:0] scrub_req_laddr;
  wire [63:0] scrub_req_mask;
  wire [1:0] scrub_req_src;
  reg scrub_req_ready;
  reg txq_wr_ins_valid;
  reg [27:0] txq_wr_ins_laddr;
  wire scrub_wb_stale;
  reg dp_scrub_rd_done;
  reg [7:0] dp_scrub_rd_ce;
  reg [7:0] dp_scrub_rd_ue;
  reg dp_scrub_wb_done;
  reg txq_scrub_wb_drop;

  ard_ecc_scrub u_scrub (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_ecc_en        (csr_ecc_en),
      .csr_bl32          (csr_bl32),
      .csr_scrub_en      (csr_scrub_en),
      .csr_scrub_init    (csr_scrub_init),
      .csr_scrub_start   (csr_scrub_start),
      .csr_scrub_end     (csr_scrub_end),
      .csr_scrub_interval(csr_scrub_interval),
      .map_data_limit    (map_data_limit),
      .seq_running       (seq_running),
      .scrub_init_busy   (scrub_init_busy),
      .scrub_init_done   (scrub_init_done),
      .scrub_req_valid   (scrub_req_valid),
      .scrub_req_write   (scrub_req_write),
      .scrub_req_laddr   (scrub_req_laddr),
      .scrub_req_mask    (scrub_req_mask),
      .scrub_req_src     (scrub_req_src),
      .scrub_req_ready   (scrub_req_ready),
      .txq_wr_ins_valid  (txq_wr_ins_valid),
      .txq_wr_ins_laddr  (txq_wr_ins_laddr),
      .scrub_wb_stale    (scrub_wb_stale),
      .dp_scrub_rd_done  (dp_scrub_rd_done),
      .dp_scrub_rd_ce    (dp_scrub_rd_ce),
      .dp_scrub_rd_ue    (dp_scrub_rd_ue),
      .dp_scrub_wb_done  (dp_scrub_wb_done),
      .txq_scrub_wb_drop (txq_scrub_wb_drop)
  );

  // Handshakes seen at the scrubber's request port
  typedef struct {
    int cycle;
    bit write;
    reg [27:0] laddr;
    reg [63:0] mask;
    reg [1:0] src;
  } scrub_req_t;
  scrub_req_t req_log[$];
  always @(posedge clk) begin
    if (rst_n && scrub_req_valid && scrub_req_ready) begin
      req_log.push_back('{cycle, scrub_req_write, scrub_req_laddr, scrub_req_mask, scrub_req_src});
    end
  end

  // Valid holds until taken, with stable fields
  reg req_wait_q;
  reg [27:0] req_laddr_q;
  reg req_write_q;
  always @(posedge clk) begin
    if (rst_n && req_wait_q) begin
      check(scrub_req_valid && scrub_req_laddr == req_laddr_q && scrub_req_write == req_write_q,
            "scrub request held until taken");
    end
    req_wait_q  <= rst_n && scrub_req_valid && !scrub_req_ready;
    req_laddr_q <= scrub_req_laddr;
    req_write_q <= scrub_req_write;
  end

  function automatic [63:0] word_bytes(input [7:0] words);
    for (int w = 0; w < 8; w++) word_bytes[w*8+:8] = {8{words[w]}};
  endfunction

  // Initialization writes every access of the range once, with zero data
  task automatic init_case(input bit bl32, input [26:0] start, input [26:0] stop, input [33:0] limit);
    int step;
    longint first;
    longint last;
    longint expect_addr;
    int count;
    int busy_cycles;
    bit done_seen;
    $display("tb_ecc: init %0s, lines 0x%0h to 0x%0h, limit 0x%0h", bl32 ? "BL32" : "BL16", start, stop, limit);
    csr_bl32 = bl32;
    csr_scrub_start = start;
    csr_scrub_end = stop;
    map_data_limit = limit;
    csr_scrub_en = 0;
    step = bl32 ? 2 : 1;
    first = start * 2;
    last = (stop == 0) ? (limit >> 5) : stop * 2;
    repeat (3) @(negedge clk);
    req_log.delete();
    csr_scrub_init = 1;
    @(negedge clk);
    csr_scrub_init = 0;
    check(scrub_init_busy === 1'b1, "init busy after start");
    done_seen = 0;
    busy_cycles = 0;
    while (!done_seen && busy_cycles < 20000) begin
      @(negedge clk);
      scrub_req_ready = ($urandom % 3) != 0;
      seq_running = ($urandom % 20) != 0;
      if (scrub_init_done) done_seen = 1;
      busy_cycles++;
    end
    scrub_req_ready = 0;
    seq_running = 1;
    @(negedge clk);
    check(done_seen && !scrub_init_busy, "init done and idle");
    count = 0;
    expect_addr = first;
    foreach (req_log[i]) begin
      check(req_log[i].write && req_log[i].src == ARD_WSRC_ZERO && req_log[i].mask == '1, "init write");
      check(req_log[i].laddr == expect_addr[27:0], "init writes in address order");
      expect_addr += step;
      count++;
    end
    check(count == ((last > first && csr_ecc_en) ? (last - first + step - 1) / step : 0),
          "every line of the range written once, none with ECC off");
    $display("tb_ecc: %0d init writes", count);
  endtask

  // Scrub walk with answers from a random data path
  task automatic scrub_case(input bit bl32, input [26:0] start, input [26:0] stop, input int interval,
                            input int reads);
    int step;
    longint first;
    longint last;
    longint expect_addr;
    int rd_seen;
    int wb_expected;
    int wb_dropped;
    int last_rd_cycle;
    reg [7:0] ce;
    reg [7:0] ue;
    reg [7:0] fix;
    reg stale;
    int guard;
    $display("tb_ecc: scrub %0s, lines 0x%0h to 0x%0h, interval %0d, %0d reads", bl32 ? "BL32" : "BL16",
             start, stop, interval, reads);
    csr_bl32 = bl32;
    csr_scrub_start = start;
    csr_scrub_end = stop;
    csr_scrub_interval = interval;
    step = bl32 ? 2 : 1;
    first = start * 2;
    last = stop * 2;
    repeat (2) @(negedge clk);
    req_log.delete();
    csr_scrub_en = 1;
    expect_addr = first;
    rd_seen = 0;
    wb_expected = 0;
    wb_dropped = 0;
    last_rd_cycle = -1000000;
    guard = 0;
    while (rd_seen < reads && guard < 200000) begin
      // Wait for the read
      while (req_log.size() == 0 && guard < 200000) begin
        @(negedge clk);
        scrub_req_ready = ($urandom % 2) == 0;
        guard++;
      end
      if (req_log.size() == 0) break;
      check(!req_log[0].write, "scrub starts with a read");
      check(req_log[0].laddr == expect_addr[27:0], "scrub read address");
      check(req_log[0].cycle - last_rd_cycle >= interval, "scrub interval kept");
      last_rd_cycle = req_log[0].cycle;
      void'(req_log.pop_front());
      rd_seen++;
      scrub_req_ready = 0;

      // Other writes, some of them to the scrubbed line
      stale = 0;
      repeat ($urandom % 6) begin
        @(negedge clk);
        txq_wr_ins_valid = ($urandom % 2) == 0;
        txq_wr_ins_laddr = ($urandom % 4 == 0) ? expect_addr[27:0] + (bl32 ? ($urandom % 2) : 0) : $urandom;
        if (txq_wr_ins_valid && ((bl32 && txq_wr_ins_laddr[27:1] == expect_addr[27:1]) ||
                                 txq_wr_ins_laddr == expect_addr[27:0])) stale = 1;
      end
      @(negedge clk);
      txq_wr_ins_valid = 0;

      // Decode result
      ce = ($urandom % 3 == 0) ? $urandom : 8'd0;
      if ($urandom % 8 == 0) ce = 8'hFF;
      ue = ($urandom % 4 == 0 && ce != 8'hFF) ? $urandom : 8'd0;
      if (!bl32) begin
        ce[7:4] = 0;
        ue[7:4] = 0;
      end
      dp_scrub_rd_done = 1;
      dp_scrub_rd_ce = ce;
      dp_scrub_rd_ue = ue;
      @(negedge clk);
      dp_scrub_rd_done = 0;
      // A fully corrected access leaves its top word to the next pass
      fix = ce & ~ue;
      if (fix == (bl32 ? 8'hFF : 8'h0F)) fix[bl32 ? 7 : 3] = 1'b0;
      if ((ce & ~ue) != 0) begin
        if (stale) wb_dropped++;
        else wb_expected++;
        repeat (3) begin
          @(negedge clk);
          scrub_req_ready = !stale && ($urandom % 2) == 0;
        end
        while (!stale && req_log.size() == 0 && guard < 200000) begin
          @(negedge clk);
          scrub_req_ready = ($urandom % 2) == 0;
          guard++;
        end
        scrub_req_ready = 0;
        if (!stale) begin
          check(req_log.size() == 1 && req_log[0].write && req_log[0].src == ARD_WSRC_SCRUB &&
                req_log[0].laddr == expect_addr[27:0] && req_log[0].mask == word_bytes(fix),
                "scrub write-back of the corrected words");
          void'(req_log.pop_front());
          check(scrub_wb_stale === 1'b0, "no stale flag without a write to the line");
          // End the write-back, by its data fetch or a drop at insert
          repeat ($urandom % 4) @(negedge clk);
          if ($urandom % 4 == 0) txq_scrub_wb_drop = 1;
          else dp_scrub_wb_done = 1;
          @(negedge clk);
          txq_scrub_wb_drop = 0;
          dp_scrub_wb_done = 0;
        end else begin
          check(req_log.size() == 0 || !req_log[0].write, "no write-back after a newer write to the line");
        end
      end
      expect_addr += step;
      if (expect_addr >= last) expect_addr = first;
    end
    csr_scrub_en = 0;
    repeat (interval + 10) @(negedge clk);
    check(rd_seen == reads, "scrub reads seen");
    $display("tb_ecc: %0d scrub reads, %0d write-backs, %0d dropped as stale", rd_seen, wb_expected, wb_dropped);
  endtask

  task automatic scrub_test;
    csr_ecc_en = 1;
    csr_bl32 = 1;
    csr_scrub_en = 0;
    csr_scrub_init = 0;
    csr_scrub_start = 0;
    csr_scrub_end = 0;
    csr_scrub_interval = 0;
    map_data_limit = 34'h0_0000_4000;
    seq_running = 1;
    scrub_req_ready = 0;
    txq_wr_ins_valid = 0;
    txq_wr_ins_laddr = 0;
    dp_scrub_rd_done = 0;
    dp_scrub_rd_ce = 0;
    dp_scrub_rd_ue = 0;
    dp_scrub_wb_done = 0;
    txq_scrub_wb_drop = 0;
    init_case(1, 27'd0, 27'd0, 34'h0_0000_4000);
    init_case(0, 27'd5, 27'd69, 34'h0_0000_4000);
    init_case(1, 27'h100, 27'h0, 34'h0_0000_6000);
    init_case(1, 27'd40, 27'd40, 34'h0_0000_6000);
    csr_ecc_en = 0;
    init_case(1, 27'd0, 27'd16, 34'h0_0000_6000);
    csr_ecc_en = 1;
    scrub_case(1, 27'd10, 27'd30, 0, 60);
    scrub_case(0, 27'd3, 27'd9, 7, 40);
    scrub_case(1, 27'd0, 27'd4, 25, 30);

    // Nothing is read with ECC off or while the controller is not running
    $display("tb_ecc: scrub idle with ECC off or traffic stopped");
    req_log.delete();
    csr_scrub_interval = 0;
    for (int pass = 0; pass < 2; pass++) begin
      csr_ecc_en = pass == 1;
      seq_running = pass == 0;
      csr_scrub_en = 1;
      scrub_req_ready = 1;
      repeat (200) @(negedge clk);
      check(req_log.size() == 0, "no scrub request");
      csr_scrub_en = 0;
      scrub_req_ready = 0;
      repeat (2) @(negedge clk);
    end
    csr_ecc_en = 1;
    seq_running = 1;
  endtask

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_limit = 200000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_ecc: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    if (cycle == wd_limit) begin
      $display("tb_ecc: scrubber state %0d, request valid %b, %0d requests logged", u_scrub.scrub_state_q,
               scrub_req_valid, req_log.size());
      $display("0 passed, 1 failed");
      $fatal(1, "tb_ecc: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_ecc: %0d cycles", cycle);

endmodule
