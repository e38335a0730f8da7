// ECC-on real-time bound cases

  int rt_scrub_rate;
  int rt_ce_count;
  int rt_ue_count;
  longint rt_last_beat;

  // Record the last data-bus beat, so that a run stopped by the watchdog shows when traffic ended
  always @(posedge clk) begin
    if (phy_rd_valid || phy_wr_valid) rt_last_beat = cycle;
    if (cfg_ecc && rt_on && cycle == max_cycles - 1)
      $display("cycle %0d: last data-bus beat at cycle %0d, %0d real-time reads done, worst %0d cycles",
               cycle, rt_last_beat, rt_reads, rt_worst);
  end

  // Return the design document's bound for the programmed burst size and ECC state, or 0 where the
  // document gives none. With ECC on it adds one ECC fill, one write-back that the fill waits on and the
  // write-backs of real-time lookups that pass the write bar, and
  // with a blocking write the RMW fill and merged write of a sub-word blocking write, the older reads of
  // its line and the write-back of a line past the limit, which only inheriting writes can take.
  function automatic int rt_bound_of_mode(input int set, input int deadline, input bit per_bank,
                                          input bit two_ranks, input int reads,
                                          input bit blocking_write, input bit ecc);
    int b = 4;
    int precharge_activate;
    int fill;
    int write_back;
    int columns;
    int rank_switch;
    int rmw_fill;
    int merged_write;
    int sub_word = 0;
    int older_reads = 0;
    int past_limit = 0;
    int rt_write_backs;
    int total;

    // Leave 32 B bursts unchecked, because the bound is stated for a 64 B read in one burst
    if (!cfg_bl32) begin
      $display("bound terms: none, the design document gives no bound for a 64 B read in 32 B bursts");
      return 0;
    end

    total = rt_bound_of(set, deadline, per_bank, two_ranks, reads, blocking_write, 1);
    // The ECC-off chain terms and the ECC terms below are additions of every read, this one and each
    // further read ahead of it, so they are counted reads times
    if (!ecc) return total + (blocking_write ? reads * rt_off_chain_term(set) : 0);

    // Add the ECC terms in the document's order
    precharge_activate = max_int(tset[set][ARD_T_RAS], tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WR]) +
        tset[set][ARD_T_RPPB] + tset[set][ARD_T_FAW] + tset[set][ARD_T_RCD];
    fill = 12 + 4 + precharge_activate + tset[set][ARD_T_RDLAT] + b;
    write_back = precharge_activate + tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WTRL];
    rt_write_backs = tset[set][ARD_T_RTW] + 2 * max_int(b, tset[set][ARD_T_CCDMW]) +
        tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WTRL] + 2 * precharge_activate;
    total += reads * (fill + write_back + rt_write_backs);

    // Add the sub-word blocking write: inheritance, RMW fill, merge and the merged write
    if (blocking_write) begin
      columns = 2 * max_int(b, tset[set][ARD_T_CCDL]);
      rank_switch = two_ranks ? b + tset[set][ARD_T_RKRD] : 0;
      rmw_fill = 4 + columns + precharge_activate + tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WTRL] +
          rank_switch + tset[set][ARD_T_RDLAT] + b;
      merged_write = 4 + columns + tset[set][ARD_T_RTW] + precharge_activate;
      sub_word = 3 + rmw_fill + 12 + merged_write;

      // Older reads of the line that the blocking write waits for, at most 47 with ECC on
      older_reads = 1 + 46 * max_int(b, tset[set][ARD_T_CCDL]) + tset[set][ARD_T_RTW];

      past_limit = rt_past_limit_term(set, per_bank);
      total += reads * (sub_word + older_reads + past_limit);
    end
    $display("bound terms: ECC fill %0d, write-back %0d, real-time write-backs %0d, sub-word blocking write %0d, older reads %0d, line past the limit %0d, each counted %0d times, total with ECC on %0d",
             fill, write_back, rt_write_backs, sub_word, older_reads, past_limit, reads, total);
    return total;
  endfunction

  // Write-back of a line past the limit of 12, which only a write that inherits a late read's priority
  // can take, and which a real-time miss may then wait for
  function automatic int rt_past_limit_term(input int set, input bit per_bank);
    int b = 4;
    int precharge_activate = max_int(tset[set][ARD_T_RAS], tset[set][ARD_T_WDLAT] + b + tset[set][ARD_T_WR]) +
        tset[set][ARD_T_RPPB] + tset[set][ARD_T_FAW] + tset[set][ARD_T_RCD];
    return 17 + 10 * precharge_activate + (per_bank ? tset[set][ARD_T_RFCPB] : tset[set][ARD_T_RFCAB]) +
        tset[set][ARD_T_RTW] + 2 * max_int(b, tset[set][ARD_T_CCDL]);
  endfunction

  // Choose the run-time modes of the mixed case from the seed, so that seeds 1 to 4 take one and two
  // ranks, both refresh modes, both burst sizes (both ECC line sizes) and all three maps
  function automatic void rt_choose_modes(input int s, output int set);
    int pick = (s + 3) % 4;
    int org_of[4] = '{ARD_ORG_BG, ARD_ORG_16B, ARD_ORG_8B, ARD_ORG_BG};
    int map_of[4] = '{ARD_MAP_INTLV, ARD_MAP_XOR, ARD_MAP_CONT, ARD_MAP_XOR};
    int page_of[4] = '{ARD_PAGE_OPEN, ARD_PAGE_CLOSED, ARD_PAGE_TIMER, ARD_PAGE_OPEN};
    int set_of[4] = '{0, 1, 2, 0};
    cfg_org = org_of[pick];
    cfg_two_ranks = (pick == 1 || pick == 2);
    cfg_ref_pb = (pick < 2);
    cfg_bl32 = (pick % 2 == 0);
    cfg_map = map_of[pick];
    cfg_page = page_of[pick];
    set = set_of[pick];
    $display("modes: organization %0d, %0d rank(s), map %0d, page policy %0d, %0d B bursts, %s refresh, set %0d",
             cfg_org, cfg_two_ranks ? 2 : 1, cfg_map, cfg_page, cfg_bl32 ? 64 : 32,
             cfg_ref_pb ? "per-bank" : "all-bank", set);
  endfunction

  // Run random bursts of every kind on one port until told to stop, a quarter in a region that all
  // ports share and the rest in the port's own region in either half of the capacity
  task automatic rt_mixed_traffic(input int p);
    /*verilator no_inline_task*/
    longint own = ((p % 2) ? capacity / 2 : 0) + 64'h100_0000 + p * 64'h40_0000;
    while (!traffic_stop) begin
      bit write = $urandom_range(1);
      bit in_shared = ($urandom_range(3) == 0);
      post(p, rand_cmd(write, in_shared ? 64'h40_0000 : own, in_shared ? 64'h4000 : 64'h40_0000, 4));
    end
  endtask

  // Start the scrubber over the whole data range, one read every rt_scrub_rate cycles
  task automatic rt_ecc_scrub_start();
    /*verilator no_inline_task*/
    if (!$value$plusargs("rt_scrub_rate=%d", rt_scrub_rate)) rt_scrub_rate = 500;
    apb_write(ARD_REG_SCRUB_START, 32'd0);
    apb_write(ARD_REG_SCRUB_END, 32'd0);
    apb_write(ARD_REG_SCRUB_RATE, 32'(rt_scrub_rate));
    apb_write(ARD_REG_ECC_CTRL, 32'd1 << ECC_CTRL_SCRUB_EN);
    $display("cycle %0d: ECC on, data limit 0x%0h, scrubbing the data range every %0d cycles", cycle,
             data_limit, rt_scrub_rate);
  endtask

  // Compare the stored check bytes of one line with its stored data where the model expects them clean
  function automatic int rt_line_check_errors(input longint line, inout int words);
    int bad = 0;
    for (longint a = line; a < line + 64; a += 8) begin
      logic [63:0] word;
      logic [ 7:0] check_byte;
      if (ard_tb_ref_model::ecc_get(a) != ard_tb_ref_model::ECC_CLEAN) continue;
      peek_word(a, word, check_byte);
      words++;
      if (check_byte != ecc_code(word)) begin
        bad++;
        $display("cycle %0d: word 0x%0h data 0x%016h stored check 0x%02h, expected 0x%02h", cycle, a,
                 word, check_byte, ecc_code(word));
      end
    end
    return bad;
  endfunction

  // Stop the scrubber, flush the cache and audit the check bytes of the lines that several ports wrote
  task automatic rt_ecc_wrap_up(input bit mixed);
    /*verilator no_inline_task*/
    logic [31:0] value;
    int words = 0;
    int bad = 0;
    apb_write(ARD_REG_ECC_CTRL, 32'd0);
    apb_read(ARD_REG_ERR_CE_COUNT, value);
    rt_ce_count = value;
    apb_read(ARD_REG_ERR_UE_COUNT, value);
    rt_ue_count = value;
    $display("cycle %0d: error counts CE %0d UE %0d, device saw %0d ECC-region reads and %0d writes%s",
             cycle, rt_ce_count, rt_ue_count, u_dram.n_ecc_rd, u_dram.n_ecc_wr,
             cfg_two_ranks ? " (not counted with two ranks)" : "");
    check(rt_ce_count == 0, $sformatf("%0d corrected errors with no bit flipped", rt_ce_count));
    if (!cfg_two_ranks) begin
      check(u_dram.n_ecc_rd > 0, "ECC fills reached the device");
      if (!$test$plusargs("rt_background_reads"))
        check(u_dram.n_ecc_wr > 0, "ECC write-backs reached the device");
    end
    ecc_flush("real-time run");

    // Audit the shared lines, the chain lines or the shared region of the mixed traffic
    if (mixed) begin
      for (longint line = 64'h40_0000; line < 64'h40_4000; line += 64)
        bad += rt_line_check_errors(line, words);
    end else begin
      for (int i = 0; i < 64; i++) bad += rt_line_check_errors(chain_line(i), words);
    end
    $display("cycle %0d: %0d stored check bytes of the shared lines compared with their data", cycle,
             words);
    check(bad == 0, $sformatf("%0d of %0d stored check bytes of the shared lines disagree with their data",
                              bad, words));
  endtask
