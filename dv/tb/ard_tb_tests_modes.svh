// Random traffic over every run-time mode

  // Derive each mode from the seed with fixed arithmetic, so both simulators run the same modes
  // and seeds 1 to 6 take every value of every mode
  function automatic void choose_modes(input int s, output int org, output bit two_ranks,
                                       output int map, output int page, output bit bl32,
                                       output bit per_bank, output int set, output int mix);
    org = s % 3;
    two_ranks = (s / 3) % 2;
    map = (s / 2) % 3;
    page = (s + s / 3) % 3;
    bl32 = (s / 2) % 2;
    per_bank = ((s + 1) / 3) % 2;
    set = (s / 3 + s) % 3;
    mix = (s * 2) % 3;
  endfunction

  // Program one of three class mixes, with regulators on some best-effort ports
  task automatic program_class_mix(input int mix);
    /*verilator no_inline_task*/
    int cls[NPORT];
    int deadline[NPORT];
    int token[NPORT];
    for (int p = 0; p < NPORT; p++) begin
      cls[p] = ARD_CLASS_BE;
      deadline[p] = 400;
      token[p] = 0;
    end
    case (mix)
      0: begin
        cls[0] = ARD_CLASS_RT;
        cls[1] = ARD_CLASS_LL;
      end
      1: begin
        cls[0] = ARD_CLASS_LL;
        cls[1] = ARD_CLASS_LL;
        cls[2] = ARD_CLASS_RT;
        deadline[2] = 0;
        token[3] = (8 << ARD_QOS_DEPTH_LSB) | 64;
      end
      default: begin
        for (int p = 0; p < 4; p++) begin
          cls[p] = ARD_CLASS_RT;
          deadline[p] = 64 * p;
        end
        cls[4] = ARD_CLASS_LL;
        cls[5] = ARD_CLASS_LL;
        token[7] = (4 << ARD_QOS_DEPTH_LSB) | 32;
      end
    endcase
    for (int p = 0; p < NPORT; p++) begin
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, cls[p]);
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_DEADLINE, deadline[p]);
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_TOKEN, token[p]);
    end
  endtask

  task automatic test_rand_modes();
    /*verilator no_inline_task*/
    int set;
    int mix;
    int per_port;
    string org_name[3] = '{"8 banks", "16 banks", "4 bank groups"};
    string map_name[3] = '{"continuous", "interleaved", "XOR"};
    string page_name[3] = '{"open", "closed", "idle timer"};
    if (!$value$plusargs("per_port=%d", per_port)) per_port = 400;
    choose_modes(seed, cfg_org, cfg_two_ranks, cfg_map, cfg_page, cfg_bl32, cfg_ref_pb, set, mix);
    for (int f = 0; f < ARD_TIM_N; f++) tset[0][f] = tset[set][f];
    $display("modes: %s, %0d rank(s), %s map, %s page, %0d B bursts, %s refresh, set %0d values, class mix %0d",
             org_name[cfg_org], cfg_two_ranks ? 2 : 1, map_name[cfg_map], page_name[cfg_page],
             cfg_bl32 ? 64 : 32, cfg_ref_pb ? "per-bank" : "all-bank", set, mix);
    bring_up();
    program_class_mix(mix);
    random_knobs();

    // Spread private regions over both halves of the capacity, so two ranks both see traffic
    $display("cycle %0d: %0d random transactions per port, capacity 0x%0h", cycle, per_port, capacity);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      automatic longint base = ((pp % 2) ? capacity / 2 : 0) + 64'h100_0000 + pp * 64'h40_0000;
      fork
        random_traffic(pp, per_port, 64'h40_0000, base);
      join_none
    end
    wait fork;
    wait_idle(300000, "random traffic");
    if (cfg_two_ranks)
      check(u_dram.rank_cmds[1] > 0, $sformatf("rank 1 saw %0d commands", u_dram.rank_cmds[1]));
  endtask
