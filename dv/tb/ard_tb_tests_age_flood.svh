// Aged miss among a flood of hits on its bank

  localparam int FLOOD_READER = 4;
  localparam int FLOOD_ROW = 64083;
  localparam int FLOOD_MISS_ROW = 39526;
  localparam int FLOOD_SETTLE = 3000;

  // Load kept until the measured read ends or this many S have passed since its AR handshake
  localparam int FLOOD_HOLD = 3;

  // The load must post a read at least this close to the end of the measured wait
  localparam int FLOOD_LIVE_WINDOW = 1000;

  bit flood_stop;
  bit flood_on;

  // AR handshake and last beat of the measured read, -1 until seen
  longint flood_ar_t;
  longint flood_end_t;

  // Load reads during the measured wait: AR handshakes, the last of them, and last beats
  int flood_load_ars;
  longint flood_load_last_ar;
  int flood_load_reads;

  always @(posedge clk) begin
    if (rst_n && flood_on) begin
      if (s_arvalid[FLOOD_READER] && s_arready[FLOOD_READER] && flood_ar_t < 0) flood_ar_t = cycle;
      if (s_rvalid[FLOOD_READER] && s_rready[FLOOD_READER] && s_rlast[FLOOD_READER] && flood_ar_t >= 0 &&
          flood_end_t < 0)
        flood_end_t = cycle;

      // Count the load while the measured read is open
      if (flood_ar_t >= 0 && flood_end_t < 0)
        for (int p = 0; p < NPORT; p++) begin
          if (p == FLOOD_READER) continue;
          if (s_arvalid[p] && s_arready[p]) begin
            flood_load_ars++;
            flood_load_last_ar = cycle;
          end
          if (s_rvalid[p] && s_rready[p] && s_rlast[p]) flood_load_reads++;
        end
    end
  end

  // Line of a bank, row and 64 B column on the interleaved map with 64 B bursts
  function automatic longint flood_line(input int bank, input int row, input int col);
    if (cfg_org == ARD_ORG_8B) return (longint'(row) << 14) | (longint'(col) << 9) | (longint'(bank) << 6);
    return (longint'(row) << 15) | (longint'(col) << 10) | (longint'(bank) << 6);
  endfunction

  // Keep single-line reads of one row of one bank offered or outstanding
  task automatic flood_reader(input int p, input int bank, input int row);
    /*verilator no_inline_task*/
    int k = 0;
    while (!flood_stop) begin
      post_read(p, flood_line(bank, row, $urandom_range(31)), 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // One best-effort miss of bank B among seven ports that keep the read queue full of hits of B
  task automatic test_insert_age_bank_flood();
    /*verilator no_inline_task*/
    string org_names[3] = '{"8 banks", "16 banks", "4 bank groups"};
    int classes[NPORT];
    int load_class;
    int age;
    int refi;
    int ref_en;
    int org;
    int bank;
    int row;
    int miss_row;
    int settle;
    int hold;
    longint age_value;
    longint queued;
    longint bound;
    longint limit;
    longint line;
    longint t_post;
    longint waited;
    longint refreshes_before;
    bit answered;
    string state;

    // Settings of the case, each open to a plusarg
    if (!$value$plusargs("age_age=%d", age)) age = 169;
    if (!$value$plusargs("age_ref_en=%d", ref_en)) ref_en = 1;
    if (!$value$plusargs("age_org=%d", org)) org = ARD_ORG_BG;
    if (!$value$plusargs("age_bank=%d", bank)) bank = (org == ARD_ORG_8B) ? 6 : 14;
    if (!$value$plusargs("age_row=%d", row)) row = FLOOD_ROW;
    if (!$value$plusargs("age_miss_row=%d", miss_row)) miss_row = FLOOD_MISS_ROW;
    if (!$value$plusargs("age_load_class=%d", load_class)) load_class = ARD_CLASS_LL;
    if (!$value$plusargs("age_settle=%d", settle)) settle = FLOOD_SETTLE;
    if (!$value$plusargs("age_hold=%d", hold)) hold = FLOOD_HOLD;
    if ($value$plusargs("age_refi=%d", refi)) tset[0][ARD_T_REFI] = refi;
    cfg_org = org;
    cfg_page = ARD_PAGE_OPEN;
    $display("%s, bank %0d, hit row %0d, miss row %0d, AGE %0d, REF.EN %0d, REFI %0d, load class %0d",
             org_names[org], bank, row, miss_row, age, ref_en, tset[0][ARD_T_REFI], load_class);

    // Program everything before initialization, so that the load runs from its end
    apply_reset(20);
    repeat (5) @(posedge clk);
    program_controller();
    apb_write(ARD_REG_AGE, age);
    apb_write(ARD_REG_REF, (ref_en << ARD_REF_EN) | cfg_ref_limit);
    for (int p = 0; p < NPORT; p++) classes[p] = (p == FLOOD_READER) ? ARD_CLASS_BE : load_class;
    age_classes(classes, 256);

    // Turn off the device model's refresh interval check when the case turns refresh off on purpose,
    // because the owed count then grows without bound
    if (!ref_en) u_dram.ref_check_en = 0;
    start_controller();
    bound_aging(age_value, queued, bound);
    limit = hold * bound;
    refreshes_before = u_dram.n_cmd[ARD_CMD_REFAB] + u_dram.n_cmd[ARD_CMD_REFPB];

    // Start the load, up to 16 reads per port offered or outstanding
    for (int p = 0; p < NPORT; p++) set_knobs(p, 0, 0, 0, 100, 100, 16);
    set_knobs(FLOOD_READER, 0, 0, 0, 100, 100, 1);
    flood_stop = 0;
    flood_ar_t = -1;
    flood_end_t = -1;
    flood_load_ars = 0;
    flood_load_last_ar = -1;
    flood_load_reads = 0;
    flood_on = 1;
    $display("cycle %0d: seven ports keep 16 reads of row %0d of bank %0d in flight each", cycle, row, bank);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      if (pp == FLOOD_READER) continue;
      fork
        flood_reader(pp, bank, row);
      join_none
    end
    repeat (settle) @(posedge clk);

    // Post the measured read and keep the load until it ends or HOLD x S has passed
    line = flood_line(bank, miss_row, $urandom_range(31));
    t_post = cycle;
    $display("cycle %0d: port %0d reads line 0x%0h, bound S %0d cycles from AR to the last beat, load held up to %0d",
             cycle, FLOOD_READER, line, bound, limit);
    post_read(FLOOD_READER, line, 3, 4, ARD_AXI_INCR, 0);
    while (flood_end_t < 0 && (flood_ar_t < 0 ? cycle - t_post : cycle - flood_ar_t) <= limit) @(posedge clk);
    answered = (flood_end_t >= 0);
    if (answered) state = "ended";
    else state = "still open";
    if (answered) begin
      waited = flood_end_t - flood_ar_t;
      $display("cycle %0d: port %0d's read ended %0d cycles after its AR at cycle %0d, S %0d", cycle, FLOOD_READER,
               waited, flood_ar_t, bound);
    end else if (flood_ar_t < 0) begin
      waited = cycle - t_post;
      $display("cycle %0d: port %0d's AR still not taken %0d cycles after it was posted", cycle, FLOOD_READER,
               waited);
    end else begin
      waited = cycle - flood_ar_t;
      $display("cycle %0d: port %0d's read still waits %0d cycles after its AR at cycle %0d, S %0d", cycle,
               FLOOD_READER, waited, flood_ar_t, bound);
    end
    $display("cycle %0d: load during the wait: %0d AR handshakes, the last at cycle %0d, %0d reads ended", cycle,
             flood_load_ars, flood_load_last_ar, flood_load_reads);
    check(flood_load_last_ar >= cycle - FLOOD_LIVE_WINDOW,
          $sformatf("the load posts reads up to the end of the measured wait (last AR at cycle %0d, end %0d)",
                    flood_load_last_ar, cycle));
    check(answered && waited <= bound,
          $sformatf("port %0d's read ends within S %0d cycles of its AR under the hit load (waited %0d, %s)",
                    FLOOD_READER, bound, waited, state));
    figure("aged_miss_wait", waited, "cycles", "<=", bound);

    // Stop the load and let every read finish, then give the wait of a read that outlived the load
    $display("cycle %0d: load stops", cycle);
    flood_stop = 1;
    wait fork;
    wait_idle(100000, "reads of the flood case");
    if (!answered && flood_end_t >= 0)
      $display("cycle %0d: port %0d's read ended %0d cycles after its AR, once the load had stopped", cycle,
               FLOOD_READER, flood_end_t - flood_ar_t);
    flood_on = 0;
    if (!ref_en)
      check(u_dram.n_cmd[ARD_CMD_REFAB] + u_dram.n_cmd[ARD_CMD_REFPB] == refreshes_before,
            "no refresh while REF.EN is 0");
    else report_figure("refreshes", u_dram.n_cmd[ARD_CMD_REFAB] + u_dram.n_cmd[ARD_CMD_REFPB] - refreshes_before,
                       "commands");
  endtask

  // Dispatch
  task automatic run_age_flood_test(input string name, output bit known);
    known = 1;
    case (name)
      "insert_age_bank_flood": test_insert_age_bank_flood();
      default: known = 0;
    endcase
  endtask
