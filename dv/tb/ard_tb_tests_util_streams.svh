// Utilization with separate read streams

  localparam int STREAM_PORTS = 4;
  localparam int STREAM_OUTSTANDING = 16;
  localparam int STREAM_WARMUP = 3000;
  localparam int STREAM_WINDOW = 20000;
  localparam int HELD_PORT = 7;
  localparam int HELD_WINDOW = 15000;
  localparam int HELD_GAP_LIMIT = 2000;

  bit stream_stop;
  bit stream_on;
  longint stream_cycles;
  longint stream_busy;
  longint stream_shadow_cycles;
  longint stream_shadow_busy;
  int stream_refreshes;
  longint stream_shadow_start[$];

  // Lines whose data is already placed in the device model and the reference model
  bit stream_loaded[longint];

  // Count data-bus cycles inside and outside the RFCAB of each REFAB. The span is moved RDLAT cycles
  // later, so that it covers the data-bus cycles that the refresh takes from the reads around it.
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_shadow_start.delete();
    end else begin
      automatic int rfc = tset[0][ARD_T_RFCAB];
      automatic bit shadow;
      for (int s = 0; s < 2; s++)
      if (phy_cmd_valid[s] && phy_cmd_code[s*4+:4] == ARD_CMD_REFAB) begin
        stream_shadow_start.push_back(cycle + tset[0][ARD_T_RDLAT]);
        if (stream_on) stream_refreshes++;
      end
      while (stream_shadow_start.size() > 0 && stream_shadow_start[0] + rfc <= cycle)
        void'(stream_shadow_start.pop_front());
      shadow = stream_shadow_start.size() > 0 && stream_shadow_start[0] <= cycle;
      if (stream_on) begin
        stream_cycles++;
        if (phy_rd_valid || phy_wr_valid) stream_busy++;
        if (shadow) begin
          stream_shadow_cycles++;
          if (phy_rd_valid || phy_wr_valid) stream_shadow_busy++;
        end
      end
    end
  end

  // Place random data for the bytes lo to lo + bytes - 1 in the device model and the reference model,
  // once per line, so that every read byte has a value to check
  function automatic void stream_load(input longint lo, input int bytes);
    int offset;
    if (stream_loaded.exists(lo)) return;
    stream_loaded[lo] = 1;
    for (longint unit_lo = lo; unit_lo < lo + bytes; unit_lo += 32) begin
      automatic int k = dev_key(unit_lo, offset);
      automatic bit [255:0] data = {$urandom, $urandom, $urandom, $urandom,
                                    $urandom, $urandom, $urandom, $urandom};
      u_dram.preload_unit(k, data);
      for (int i = 0; i < 32; i++) ard_tb_ref_model::preload(unit_lo + i, data[i*8+:8]);
    end
  endfunction

  // Bring the controller up with every register but the timing sets and the mode-register table at reset,
  // or with the testbench's own QoS classes when usual_qos is set
  task automatic stream_bring_up(input bit usual_qos = 0);
    /*verilator no_inline_task*/
    apply_reset(20);
    repeat (5) @(posedge clk);
    program_controller();
    if (!usual_qos) begin
      for (int p = 0; p < NPORT; p++) begin
        apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, 32'h0000_0000);
        apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_DEADLINE, 32'h0000_0100);
        apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_TOKEN, 32'h0010_0000);
      end
    end
    start_controller();
  endtask

  // Ports 0 to 3 read sequential 64 B lines upwards from p x 2^shift, each its own stream
  task automatic test_util_seq_streams();
    /*verilator no_inline_task*/
    int shift;
    int row_bits;
    longint span;
    longint highest[STREAM_PORTS];
    real share;
    real outside;
    int acts;
    int reads;
    bit usual_qos;
    bit line_ids;
    int rank_of[STREAM_PORTS];
    int rank_reads[2];
    int rank_log_start;

    if (!$value$plusargs("stream_shift=%d", shift)) begin
      fail("util_seq_streams needs +stream_shift=k");
      return;
    end
    if ($value$plusargs("row_bits=%d", row_bits)) cfg_row_bits = row_bits;
    cfg_page = $test$plusargs("stream_page_timer") ? ARD_PAGE_TIMER : ARD_PAGE_OPEN;
    cfg_ref_pb = $test$plusargs("stream_per_bank");
    cfg_two_ranks = $test$plusargs("stream_two_ranks");
    usual_qos = $test$plusargs("stream_qos");
    line_ids = $test$plusargs("stream_ids");
    stream_bring_up(usual_qos);
    set_all_knobs(0, 0, 0, 100, 100, STREAM_OUTSTANDING);
    span = longint'(1) << shift;
    if (longint'(STREAM_PORTS - 1) * span >= data_limit) begin
      fail($sformatf("stream of port %0d starts at 0x%0h, beyond the data limit 0x%0h", STREAM_PORTS - 1,
                     longint'(STREAM_PORTS - 1) * span, data_limit));
      return;
    end
    $display("cycle %0d: ports 0 to %0d read sequential 64 B lines from p x 0x%0h, %0d row bits", cycle,
             STREAM_PORTS - 1, span, cfg_row_bits);
    $display("cycle %0d: page policy %0d, per-bank refresh %0d, %0d rank(s), testbench QoS %0d, line IDs %0d",
             cycle, cfg_page, cfg_ref_pb, cfg_two_ranks ? 2 : 1, usual_qos, line_ids);

    // Decode each stream's first line by the interleaved map with bank groups (row above bit 14,
    // rank above the row)
    for (int p = 0; p < STREAM_PORTS; p++) begin
      longint a = longint'(p) * span;
      rank_of[p] = cfg_two_ranks ? int'((a >> (15 + cfg_row_bits)) & 1) : 0;
      $display("port %0d starts at 0x%0h: rank %0d, row %0d", p, a, rank_of[p],
               (a >> 15) & ((longint'(1) << cfg_row_bits) - 1));
    end

    // Keep every port's stream offered
    stream_stop = 0;
    for (int p = 0; p < STREAM_PORTS; p++) begin
      automatic int pp = p;
      fork
        begin
          longint a = longint'(pp) * span;
          while (!stream_stop) begin
            stream_load(a, 64);
            post_read(pp, a, 3, 4, ARD_AXI_INCR, line_ids ? int'((a >> 6) % 16) : 0);
            highest[pp] = a;
            a += 64;
          end
        end
      join_none
    end

    // Measure after the warm-up, refresh included
    repeat (STREAM_WARMUP) @(posedge clk);
    util_busy = 0;
    util_cycles = 0;
    stream_cycles = 0;
    stream_busy = 0;
    stream_shadow_cycles = 0;
    stream_shadow_busy = 0;
    stream_refreshes = 0;
    acts = u_dram.n_cmd[ARD_CMD_ACT];
    reads = u_dram.n_cmd[ARD_CMD_RD];
    rank_log_start = u_dram.rd_rank_log.size();
    util_on = 1;
    stream_on = 1;
    $display("cycle %0d: utilization window opens", cycle);
    repeat (STREAM_WINDOW) @(posedge clk);
    util_on = 0;
    stream_on = 0;
    acts = u_dram.n_cmd[ARD_CMD_ACT] - acts;
    reads = u_dram.n_cmd[ARD_CMD_RD] - reads;
    rank_reads = '{0, 0};
    for (int i = rank_log_start; i < u_dram.rd_rank_log.size(); i++) rank_reads[u_dram.rd_rank_log[i]]++;
    $display("cycle %0d: window closed, %0d RD and %0d ACT in it, %0d RD on rank 0 and %0d on rank 1",
             cycle, reads, acts, rank_reads[0], rank_reads[1]);
    for (int p = 0; p < STREAM_PORTS; p++)
      check(rank_reads[rank_of[p]] > 0, $sformatf(
            "rank %0d of port %0d's stream read in the window", rank_of[p], p));

    // Drain, so every read is checked
    stream_stop = 1;
    wait fork;
    wait_idle(50000, "stream reads");
    for (int p = 0; p < STREAM_PORTS; p++) begin
      $display("port %0d read 0x%0h to 0x%0h, %0d bursts", p, longint'(p) * span, highest[p] + 63,
               reads_done[p]);
      check(highest[p] + 64 <= longint'(p + 1) * span, $sformatf(
            "stream of port %0d ran into the next stream", p));
    end

    share = 100.0 * util_busy / util_cycles;
    outside = 100.0 * (stream_busy - stream_shadow_busy) / (stream_cycles - stream_shadow_cycles);
    $display("cycle %0d: window of %0d cycles, %0d with data, %0d REFAB, %0d cycles in RFCAB with %0d of data",
             cycle, util_cycles, util_busy, stream_refreshes, stream_shadow_cycles, stream_shadow_busy);
    report_figure($sformatf("bus_utilization_outside_refresh_k%0d", shift), outside, "%");
    figure($sformatf("bus_utilization_k%0d", shift), share, "%", ">=", 85);
  endtask

  // Seven ports read 128 B bursts at random addresses while port 7 holds its R channel
  task automatic test_util_rand_held();
    /*verilator no_inline_task*/
    int start[NPORT];
    int done[NPORT];
    int last_count[NPORT];
    longint last_t[NPORT];
    longint gap_max[NPORT];
    longint lines;

    cfg_page = ARD_PAGE_OPEN;
    cfg_bl32 = 0;
    stream_bring_up();
    set_all_knobs(0, 0, 0, 100, 100, STREAM_OUTSTANDING);
    set_knobs(HELD_PORT, 0, 0, 0, 100, 0, STREAM_OUTSTANDING);
    lines = data_limit >> 7;
    $display("cycle %0d: random 128 B reads on every port, port %0d holds RREADY low", cycle, HELD_PORT);

    stream_stop = 0;
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        while (!stream_stop) begin
          automatic longint a = longint'($urandom_range(int'(lines - 1))) << 7;
          stream_load(a, 128);
          post_read(pp, a, 7, 4, ARD_AXI_INCR, 0);
        end
      join_none
    end

    // Count finished reads and the longest wait between two of them on every free port
    for (int p = 0; p < NPORT; p++) begin
      start[p] = reads_done[p];
      last_count[p] = reads_done[p];
      last_t[p] = cycle;
      gap_max[p] = 0;
    end
    repeat (HELD_WINDOW) begin
      @(posedge clk);
      for (int p = 0; p < NPORT; p++) begin
        if (reads_done[p] != last_count[p]) begin
          last_count[p] = reads_done[p];
          last_t[p] = cycle;
        end
        if (cycle - last_t[p] > gap_max[p]) gap_max[p] = cycle - last_t[p];
      end
    end
    for (int p = 0; p < NPORT; p++) done[p] = reads_done[p] - start[p];
    $display("cycle %0d: window of %0d cycles closed", cycle, HELD_WINDOW);

    // Release the held port and drain
    r_ready_pct[HELD_PORT] = 100;
    stream_stop = 1;
    wait fork;
    wait_idle(50000, "random reads");

    for (int p = 0; p < NPORT; p++) begin
      $display("port %0d finished %0d reads in the window, longest wait between two %0d cycles", p, done[p],
               gap_max[p]);
      report_figure($sformatf("reads_port%0d", p), done[p], "reads");
      if (p != HELD_PORT)
        check(gap_max[p] <= HELD_GAP_LIMIT, $sformatf(
              "port %0d went %0d cycles without a finished read while port %0d held RREADY low", p,
              gap_max[p], HELD_PORT));
    end
  endtask

  task automatic run_util_streams_test(input string name, output bit known);
    /*verilator no_inline_task*/
    known = 1;
    case (name)
      "util_seq_streams": test_util_seq_streams();
      "util_rand_held": test_util_rand_held();
      default: known = 0;
    endcase
  endtask
