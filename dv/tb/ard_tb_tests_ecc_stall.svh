// ECC-on write insert and lookup stalls

  localparam int STALL_PORT = 2;
  localparam int STALL_ROUNDS = 16;
  localparam longint STALL_LINES = 64'h300_0000;
  localparam longint STALL_WRITES = 64'h400_0000;
  localparam longint STALL_READS = 64'h800_0000;

  bit stall_stop;

  // Work out the wait that a write of a port with no held write may see
  // With ECC on a write that cannot merge is held at insert behind the unissued write of its line, and
  // the held write holds only the writes of its own port. A write of another port waits for its data, the
  // front end and the grants taken ahead of it, and, while the write queue is at WR_HI, for the first WR
  // of write mode, which pays at most the refresh, precharge-activate, turnaround and columns of B0 and an
  // ECC lookup. The case keeps at most 11 ECC lines in use, so no lookup is refused, and at most eight
  // port writes in flight, so the queue never passes WR_HI by more than that. Aged turns at the insert
  // alternate with class turns, so every other port can take one grant of each kind ahead of the write.
  task automatic stall_write_bound(output int bound);
    /*verilator no_inline_task*/
    logic [31:0] value;
    int beats = 4;
    int front = 3;
    int grants = 2 * (NPORT - 1) + 16 + 1;
    int response = 2;
    int lookup = 4;
    int first_write;
    apb_write(ARD_REG_SCHED, {8'd0, 8'd16, 2'd0, 6'd8, 2'd0, 6'd20});
    apb_read(ARD_REG_SCHED, value);
    check(value[5:0] <= 32 - 3 - 8, $sformatf("WR_HI %0d leaves room for the writes in flight", value[5:0]));
    first_write = rt_bound_of(0, 0, cfg_ref_pb, cfg_two_ranks, 1, 0, 0) + lookup;
    bound = beats + front + grants + response + first_write;
    $display("write bound terms: beats %0d, split, arbiter and insert %0d, grants ahead %0d, response %0d,",
             beats, front, grants, response);
    $display("write bound terms: first WR of write mode %0d (B0 and ECC lookup %0d), total %0d", first_write,
             lookup, bound);
  endtask

  // Stream reads of eight lines per port, so that read mode lasts with few ECC lines in use
  task automatic stall_reader(input int p);
    /*verilator no_inline_task*/
    longint k = 0;
    while (!stall_stop) begin
      post_read(p, STALL_READS + p * 64'h1_0000 + (longint'($urandom_range(7)) << 6), 3, 4, ARD_AXI_INCR,
                k % 4);
      k++;
    end
  endtask

  // Stream full-line writes in address order over 16 lines, two ECC lines, per port
  task automatic stall_writer(input int p);
    /*verilator no_inline_task*/
    longint k = 0;
    while (!stall_stop) begin
      post_write(p, STALL_WRITES + p * 64'h40_0000 + (k % 16) * 64, 3, 4, ARD_AXI_INCR, k % 4);
      k++;
    end
  endtask

  // Two writes of one line from one port, the second a sub-word write that never merges
  task automatic stall_pair(input int k);
    /*verilator no_inline_task*/
    longint line = STALL_LINES + (k % 8) * 64;
    if (k % 2 == 0) post_write(STALL_PORT, line, 3, 4, ARD_AXI_INCR, 0);
    else post_write(STALL_PORT, line + 4, 0, 2, ARD_AXI_INCR, 0);
    post_write(STALL_PORT, line + 16, 0, 2, ARD_AXI_INCR, 1);
  endtask

  task automatic test_ecc_wr_stall();
    /*verilator no_inline_task*/
    int bound;
    int worst_other = 0;
    ecc_bring_up();
    wait_set_class(ARD_CLASS_BE);
    set_all_knobs(0, 0, 0, 100, 100, 4);
    for (int p = 3; p <= 5; p++) set_knobs(p, 0, 0, 0, 100, 100, 2);
    set_knobs(STALL_PORT, 0, 0, 0, 100, 100, 2);
    stall_write_bound(bound);
    stall_stop = 0;

    // Start the readers and the writers of other lines
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      if (pp == STALL_PORT) continue;
      fork
        if (pp >= 3 && pp <= 5) stall_writer(pp);
        else stall_reader(pp);
      join_none
    end
    repeat (2000) @(posedge clk);
    for (int p = 3; p <= 5; p++) wr_wait_bound[p] = bound;
    for (int p = 0; p < NPORT; p++) begin
      wr_wait_max[p] = 0;
      wr_wait_count[p] = 0;
    end

    // Send pairs of same-line writes from one port while the others run
    $display("cycle %0d: %0d pairs of same-line writes from port %0d, writes of other lines from ports 3 to 5",
             cycle, STALL_ROUNDS, STALL_PORT);
    for (int k = 0; k < STALL_ROUNDS; k++) begin
      int n = 0;
      stall_pair(k);
      while ((cmdq[STALL_PORT].size() != 0 || outstanding[STALL_PORT] != 0) && n < 20000) begin
        @(posedge clk);
        n++;
      end
      check(n < 20000, $sformatf("pair %0d of port %0d completes", k, STALL_PORT));
      repeat (300) @(posedge clk);
    end

    // Stop the traffic and report the worst wait per port
    stall_stop = 1;
    wait fork;
    wait_idle(100000, "write stall traffic");
    for (int p = 0; p < NPORT; p++) wr_wait_bound[p] = 0;
    for (int p = 0; p < NPORT; p++)
    if (wr_wait_count[p] > 0)
      $display("port %0d: %0d writes, worst wait %0d cycles from AW to B%s", p, wr_wait_count[p],
               wr_wait_max[p], (p >= 3 && p <= 5) ? $sformatf(", bound %0d", bound) : "");
    for (int p = 3; p <= 5; p++) begin
      check(wr_wait_count[p] > 0, $sformatf("port %0d wrote during the pairs", p));
      if (wr_wait_max[p] > worst_other) worst_other = wr_wait_max[p];
    end
    report_figure("held_port_worst_write_wait", wr_wait_max[STALL_PORT], "cycles");
    figure("other_ports_worst_write_wait", worst_other, "cycles", "<=", bound);
  endtask


  // Lookups under the cap of eight writes
  // Sub-word writes behind reads of their own lines ask for their ECC lines early and wait for those
  // reads, while full writes locked by forwards and reads spread over many ECC lines keep 12 lines taken.
  localparam longint CAP_LINES = 64'h600_0000;
  localparam int CAP_ROUNDS = 150;

  // Read a line, then write a word of it, each line in an ECC line of its own
  task automatic cap_pair_stream(input int p);
    /*verilator no_inline_task*/
    for (int k = 0; k < CAP_ROUNDS && !stall_stop; k++) begin
      longint line = CAP_LINES + p * 64'h10_0000 + longint'(k) * 512 + ($urandom_range(7) << 6);
      post_read(p, line, 3, 4, ARD_AXI_INCR, 0);
      post_write(p, line + 4 * $urandom_range(15), 0, 2, ARD_AXI_INCR, 1);
    end
  endtask

  // Write a full line, then read it back twice, so the write is locked by forward copies
  task automatic cap_forward_stream(input int p);
    /*verilator no_inline_task*/
    for (int k = 0; k < CAP_ROUNDS && !stall_stop; k++) begin
      longint line = CAP_LINES + p * 64'h10_0000 + longint'(k) * 512;
      post_write(p, line, 3, 4, ARD_AXI_INCR, 0);
      post_read(p, line, 3, 4, ARD_AXI_INCR, 1);
      post_read(p, line, 3, 4, ARD_AXI_INCR, 2);
    end
  endtask

  // Read lines spread over many ECC lines
  task automatic cap_spread_stream(input int p);
    /*verilator no_inline_task*/
    for (int k = 0; k < 2 * CAP_ROUNDS && !stall_stop; k++)
    post_read(p, CAP_LINES + 64'h100_0000 + (longint'($urandom_range(32'hfff)) << 9), 3, 4, ARD_AXI_INCR, k % 4);
  endtask

  task automatic test_ecc_lookup_cap();
    /*verilator no_inline_task*/
    ecc_bring_up();
    wait_set_class(ARD_CLASS_BE);
    wait_start();
    set_all_knobs(0, 0, 0, 100, 100, 8);
    stall_stop = 0;
    $display("cycle %0d: read and sub-word write pairs on ports 0 to 3, forwards on ports 4 and 5, spread reads on 6 and 7",
             cycle);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        if (pp < 4) cap_pair_stream(pp);
        else if (pp < 6) cap_forward_stream(pp);
        else cap_spread_stream(pp);
      join_none
    end
    wait fork;
    wait_idle(150000, "lookup cap traffic");
    wait_finish();
    ecc_flush("lookup cap traffic");
  endtask

  // Dispatch
  task automatic run_stall_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "ecc_wr_stall": test_ecc_wr_stall();
      "ecc_lookup_cap": test_ecc_lookup_cap();
      default: known = 0;
    endcase
  endtask
