// Command timing checker for the slot interface

module schbnk_timing_chk (
    input             clk,
    input             rst_n,
    input [32*16-1:0] tim,
    input [      1:0] bank_org,
    input             bl32,
    input [      1:0] slot_valid,
    input [  2*4-1:0] slot_code,
    input [      1:0] slot_rank,
    input [  2*4-1:0] slot_bank,
    input [ 2*18-1:0] slot_row,
    input [      1:0] slot_ap
);

  localparam longint NEVER = -100000;
  localparam int MAP_N = 1024;
  // A distance past the limit of the timing sets is timed as the limit
  localparam int DIST_LIMIT = 1024;
  // Read latency at the PHY boundary includes the PHY model's delay, not seen on the DRAM bus
  localparam int PHY_DELAY = 3;

  // Command codes, as on the PHY interface
  localparam bit [3:0] C_ACT = 1, C_RD = 2, C_WR = 3, C_MWR = 4, C_PRE = 5, C_PREA = 6;
  localparam bit [3:0] C_REFAB = 7, C_REFPB = 8;

  int errors;
  longint cyc;
  longint n_rd, n_wr, n_act, n_pre, n_refab, n_refpb;
  // Cases that the auto-precharge and limit rules saw
  longint n_ap_wr_bind, n_ap_wr_tight, n_capped, n_capped_tight;
  bit ap_wr_bind[2][16];

  longint last_act[2][16];
  longint last_pre[2][16];
  longint last_rd[2][16];
  longint last_wr[2][16];
  longint last_mwr[2][16];
  longint ap_close[2][16];
  longint ap_own_from[2][16];
  longint ap_ras_from[2][16];
  longint ap_wr_from[2][16];
  longint ap_rd_from[2][16];
  int ap_own_need[2][16];
  int ap_ras_need[2][16];
  int ap_wr_need[2][16];
  int ap_rd_need[2][16];
  string ap_own_name[2][16];
  longint last_refpb_bank[2][16];
  longint last_rd_grp[2][4];
  longint last_wr_grp[2][4];
  longint last_act_grp[2][4];
  longint last_prea[2];
  longint last_refab[2];
  longint last_refpb[2];
  longint faw_hist[2][4];
  bit is_open[2][16];
  int open_row[2][16];
  longint bus_stamp[MAP_N];

  function automatic int t(input int f);
    return int'(tim[f*16+:16]);
  endfunction

  function automatic int grp(input int b);
    return (bank_org == 2) ? (b & 3) : 0;
  endfunction

  function automatic int maxi(input int a, input int b);
    return a > b ? a : b;
  endfunction

  task automatic fail(input string what, input int r, input int b);
    errors++;
    $display("[%0t] TIMING ERROR: %s (rank %0d bank %0d cycle %0d)", $time, what, r, b, cyc);
  endtask

  // Distance as the timers apply it
  function automatic int capped(input longint d);
    return (d > DIST_LIMIT) ? DIST_LIMIT : int'(d);
  endfunction

  // Check one gap against its minimum, capped at the limit
  task automatic gap(input longint prev, input longint min, input string what, input int r,
                     input int b);
    int need;
    if (prev == NEVER) return;
    need = capped(min);
    if (min > DIST_LIMIT) begin
      n_capped++;
      if (cyc - prev == need) n_capped_tight++;
    end
    if (cyc - prev < need) begin
      if (min > DIST_LIMIT)
        fail($sformatf("%s gap %0d < %0d (%0d capped at the limit)", what, cyc - prev, need, min),
             r, b);
      else fail($sformatf("%s gap %0d < %0d", what, cyc - prev, min), r, b);
    end
  endtask

  task automatic clear();
    errors = 0;
    n_rd = 0;
    n_wr = 0;
    n_act = 0;
    n_pre = 0;
    n_refab = 0;
    n_refpb = 0;
    n_ap_wr_bind = 0;
    n_ap_wr_tight = 0;
    n_capped = 0;
    n_capped_tight = 0;
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < 16; b++) begin
        last_act[r][b] = NEVER;
        last_pre[r][b] = NEVER;
        last_rd[r][b] = NEVER;
        last_wr[r][b] = NEVER;
        last_mwr[r][b] = NEVER;
        ap_close[r][b] = NEVER;
        ap_own_from[r][b] = NEVER;
        ap_ras_from[r][b] = NEVER;
        ap_wr_from[r][b] = NEVER;
        ap_rd_from[r][b] = NEVER;
        ap_own_need[r][b] = 0;
        ap_ras_need[r][b] = 0;
        ap_wr_need[r][b] = 0;
        ap_rd_need[r][b] = 0;
        ap_own_name[r][b] = "";
        ap_wr_bind[r][b] = 0;
        last_refpb_bank[r][b] = NEVER;
        is_open[r][b] = 0;
        open_row[r][b] = 0;
      end
      for (int g = 0; g < 4; g++) begin
        last_rd_grp[r][g] = NEVER;
        last_wr_grp[r][g] = NEVER;
        last_act_grp[r][g] = NEVER;
        faw_hist[r][g] = NEVER;
      end
      last_prea[r]  = NEVER;
      last_refab[r] = NEVER;
      last_refpb[r] = NEVER;
    end
    for (int i = 0; i < MAP_N; i++) bus_stamp[i] = NEVER;
  endtask

  // Mark data cycles on the bus
  task automatic bus(input longint start, input int len, input int r, input int b);
    for (int k = 0; k < len; k++) begin
      if (bus_stamp[(start+k)%MAP_N] == start + k) fail("data bus overlap", r, b);
      bus_stamp[(start+k)%MAP_N] = start + k;
    end
  endtask

  // Closing a bank by precharge: every rule that a PRE must meet
  task automatic pre_rules(input int r, input int b);
    int burst;
    burst = bl32 ? 4 : 2;
    gap(last_act[r][b], t(3), "ACT->PRE tRAS", r, b);
    gap(last_rd[r][b], burst + t(14), "RD->PRE", r, b);
    gap(last_wr[r][b], t(29) + burst + t(13), "WR->PRE", r, b);
  endtask

  // Bank b must be closed and precharged long enough for ACT or REF
  task automatic closed_rules(input int r, input int b, input string what);
    if (is_open[r][b]) fail({what, " to an open bank"}, r, b);
    gap(last_pre[r][b], t(1), {"PRE->", what}, r, b);
    gap(last_prea[r], t(2), {"PREA->", what}, r, b);
    gap(ap_ras_from[r][b], ap_ras_need[r][b], {"auto-precharge ", what, ", ACT + tRAS + tRPpb"}, r,
        b);
    gap(ap_own_from[r][b], ap_own_need[r][b], {"auto-precharge ", what, ", ", ap_own_name[r][b]}, r,
        b);
    gap(ap_rd_from[r][b], ap_rd_need[r][b], {
        "auto-precharge ", what, ", earlier RD + B + tRTP + tRPpb"}, r, b);
    if (what == "ACT" && ap_wr_bind[r][b]) begin
      if (cyc - ap_wr_from[r][b] == capped(ap_wr_need[r][b])) n_ap_wr_tight++;
      ap_wr_bind[r][b] = 0;
    end
    gap(ap_wr_from[r][b], ap_wr_need[r][b], {
        "auto-precharge ", what, ", earlier WR + WDLAT + B + tWR + tRPpb"}, r, b);
    gap(last_refab[r], t(18), {"REFAB->", what}, r, b);
    gap(last_refpb_bank[r][b], t(19), {"REFPB->", what}, r, b);
  endtask

  task automatic check_cmd(input int code, input int r, input int b, input int row, input bit ap);
    int burst;
    int g;
    burst = bl32 ? 4 : 2;
    g = grp(b);
    case (code)
      C_ACT: begin
        n_act++;
        closed_rules(r, b, "ACT");
        gap(last_act[r][b], t(4), "ACT->ACT tRC", r, b);
        for (int gg = 0; gg < 4; gg++) begin
          gap(last_act_grp[r][gg], (gg == g) ? t(5) : t(6), "ACT->ACT tRRD", r, b);
        end
        gap(last_refpb[r], t(5), "REFPB->ACT tRRD", r, b);
        gap(faw_hist[r][0], t(7), "tFAW", r, b);
        for (int k = 0; k < 3; k++) faw_hist[r][k] = faw_hist[r][k+1];
        faw_hist[r][3] = cyc;
        last_act[r][b] = cyc;
        last_act_grp[r][g] = cyc;
        is_open[r][b] = 1;
        open_row[r][b] = row;
      end
      C_RD, C_WR, C_MWR: begin
        longint prev_rd;
        longint prev_wr;
        prev_rd = last_rd[r][b];
        prev_wr = last_wr[r][b];
        if (!is_open[r][b]) fail("column command to a closed bank", r, b);
        else if (open_row[r][b] != row) fail("column command to the wrong row", r, b);
        gap(last_act[r][b], t(0), "ACT->column tRCD", r, b);
        for (int rr = 0; rr < 2; rr++) begin
          for (int gg = 0; gg < 4; gg++) begin
            if (code == C_RD) begin
              if (rr == r) begin
                gap(last_rd_grp[rr][gg], maxi(burst, (gg == g) ? t(8) : t(9)), "RD->RD tCCD", r, b);
                gap(last_wr_grp[rr][gg], t(29) + burst + ((gg == g) ? t(10) : t(11)), "WR->RD tWTR",
                    r, b);
              end else begin
                gap(last_rd_grp[rr][gg], burst + t(16), "RD->RD rank", r, b);
                gap(last_wr_grp[rr][gg], burst + t(17), "WR->RD rank", r, b);
              end
            end else begin
              gap(last_rd_grp[rr][gg], t(12), "RD->WR tRTW", r, b);
              if (rr == r)
                gap(last_wr_grp[rr][gg], maxi(burst, (gg == g) ? t(8) : t(9)), "WR->WR tCCD", r, b);
              else gap(last_wr_grp[rr][gg], burst + t(17), "WR->WR rank", r, b);
            end
          end
        end
        if (code == C_MWR) begin
          gap(last_mwr[r][b], t(15), "MWR->MWR tCCDMW", r, b);
          last_mwr[r][b] = cyc;
        end
        if (code == C_RD) begin
          n_rd++;
          last_rd[r][b] = cyc;
          last_rd_grp[r][g] = cyc;
          bus(cyc + t(28) - PHY_DELAY, burst, r, b);
        end else begin
          n_wr++;
          last_wr[r][b] = cyc;
          last_wr_grp[r][g] = cyc;
          bus(cyc + t(29), burst, r, b);
        end
        // The auto-precharge is the bank's precharge, so it also waits for the column commands
        // issued earlier to the same row. Each term is one distance of the timing rules.
        if (ap) begin
          int rd_pre;
          int wr_pre;
          int own_pre;
          longint close;
          longint wr_act;
          longint other_act;
          rd_pre  = burst + t(14);
          wr_pre  = t(29) + burst + t(13);
          own_pre = (code == C_RD) ? rd_pre : wr_pre;
          if (prev_rd <= last_act[r][b]) prev_rd = NEVER;
          if (prev_wr <= last_act[r][b]) prev_wr = NEVER;
          ap_ras_from[r][b] = last_act[r][b];
          ap_ras_need[r][b] = t(3) + t(1);
          ap_own_from[r][b] = cyc;
          ap_own_need[r][b] = own_pre + t(1);
          ap_own_name[r][b] = (code == C_RD) ? "RD + B + tRTP + tRPpb" :
              "WR + WDLAT + B + tWR + tRPpb";
          ap_rd_from[r][b] = prev_rd;
          ap_rd_need[r][b] = rd_pre + t(1);
          ap_wr_from[r][b] = prev_wr;
          ap_wr_need[r][b] = wr_pre + t(1);

          // Close for a later PREA
          close = last_act[r][b] + capped(t(3));
          if (cyc + capped(own_pre) > close) close = cyc + capped(own_pre);
          if (prev_rd != NEVER && prev_rd + capped(rd_pre) > close)
            close = prev_rd + capped(rd_pre);
          if (prev_wr != NEVER && prev_wr + capped(wr_pre) > close)
            close = prev_wr + capped(wr_pre);
          ap_close[r][b] = close;

          // Count the closes that the earlier write holds back
          other_act = last_act[r][b] + capped(ap_ras_need[r][b]);
          if (cyc + capped(ap_own_need[r][b]) > other_act)
            other_act = cyc + capped(ap_own_need[r][b]);
          if (prev_rd != NEVER && prev_rd + capped(ap_rd_need[r][b]) > other_act)
            other_act = prev_rd + capped(ap_rd_need[r][b]);
          wr_act = prev_wr + capped(ap_wr_need[r][b]);
          ap_wr_bind[r][b] = (prev_wr != NEVER) && (wr_act > other_act);
          if (ap_wr_bind[r][b]) n_ap_wr_bind++;
          is_open[r][b] = 0;
        end
      end
      C_PRE: begin
        n_pre++;
        if (!is_open[r][b]) fail("PRE to a closed bank", r, b);
        pre_rules(r, b);
        last_pre[r][b] = cyc;
        is_open[r][b]  = 0;
      end
      C_PREA: begin
        n_pre++;
        for (int bb = 0; bb < 16; bb++) begin
          pre_rules(r, bb);
          if (ap_close[r][bb] != NEVER && cyc < ap_close[r][bb])
            fail("PREA before auto-precharge ends", r, bb);
          is_open[r][bb] = 0;
        end
        last_prea[r] = cyc;
      end
      C_REFAB: begin
        n_refab++;
        for (int bb = 0; bb < 16; bb++) closed_rules(r, bb, "REFAB");
        last_refab[r] = cyc;
      end
      C_REFPB: begin
        n_refpb++;
        closed_rules(r, b, "REFPB");
        if (bank_org != 0) closed_rules(r, b ^ 8, "REFPB");
        gap(last_refpb[r], t(20), "REFPB->REFPB", r, b);
        last_refpb[r] = cyc;
        last_refpb_bank[r][b] = cyc;
        if (bank_org != 0) last_refpb_bank[r][b^8] = cyc;
      end
      default: fail($sformatf("unexpected command code %0d", code), r, b);
    endcase
  endtask

  initial clear();

  always @(negedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      if (slot_valid[1] && !slot_valid[0]) fail("slot 1 used without slot 0", 0, 0);
      if (slot_valid == 2'b11 && slot_rank[0] == slot_rank[1] &&
          slot_code[0+:4] != C_RD && slot_code[0+:4] != C_WR && slot_code[0+:4] != C_MWR)
        fail("two row commands to one rank in a cycle", slot_rank[0], 0);
      if (slot_valid == 2'b11 && (slot_code[4+:4] == C_RD || slot_code[4+:4] == C_WR ||
          slot_code[4+:4] == C_MWR))
        fail("column command in slot 1", slot_rank[1], 0);
      for (int s = 0; s < 2; s++) begin
        if (slot_valid[s])
          check_cmd(slot_code[s*4+:4], slot_rank[s], slot_bank[s*4+:4], slot_row[s*18+:18],
                    slot_ap[s]);
      end
      cyc <= cyc + 1;
    end
  end

endmodule
